  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s0, 300
  li s1, 0x9e3779b97f4a7c15
  li s2, 0
  la s3, handlers

loop:
  slli t0, s1, 13
  xor s1, s1, t0
  srli t0, s1, 7
  xor s1, s1, t0
  slli t0, s1, 17
  xor s1, s1, t0

  # data-dependent branches of every kind
  andi t1, s1, 3
  beqz t1, 1f
  addi s2, s2, 1
1:
  srli t2, s1, 60
  li t3, 8
  bltu t2, t3, 2f
  xori s2, s2, 3
2:
  bge s1, zero, 3f
  addi s2, s2, -2
3:
  slli t4, s1, 32
  blt t4, s1, 4f
  addi s2, s2, 5
4:
  bgeu t4, s1, 5f
  slli s2, s2, 1
5:
  andi t5, s1, 0x30
  bne t5, zero, 6f
  call leaf
6:
  # indirect call through a table
  srli t6, s1, 40
  andi t6, t6, 3
  slli t6, t6, 3
  add t6, s3, t6
  ld t6, 0(t6)
  jalr t6

  addi s0, s0, -1
  bnez s0, loop

  li a0, 6
  call fib
  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret

leaf:
  add s2, s2, s1
  ret
handler0:
  addi s2, s2, 7
  ret
handler1:
  xori s2, s2, 0x11
  ret
handler2:
  srli s2, s2, 1
  jr ra
handler3:
  c.addi s2, 1
  ret

fib:
  li t0, 2
  blt a0, t0, 7f
  addi sp, sp, -32
  sd ra, 24(sp)
  sd a0, 16(sp)
  addi a0, a0, -1
  call fib
  sd a0, 8(sp)
  ld a0, 16(sp)
  addi a0, a0, -2
  call fib
  ld t1, 8(sp)
  add a0, a0, t1
  ld ra, 24(sp)
  addi sp, sp, 32
7:
  ret

  .data
  .align 3
handlers:
  .dword handler0, handler1, handler2, handler3
