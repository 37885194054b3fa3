  .equ NODES, 64
  .globl main
main:
  # ring of nodes, next(i) = (i * 5 + 3) mod NODES
  la s0, nodes
  li t0, 0
1:
  li t1, 5
  mul t2, t0, t1
  addi t2, t2, 3
  andi t2, t2, NODES - 1
  slli t2, t2, 4
  add t2, s0, t2
  slli t3, t0, 4
  add t3, s0, t3
  sd t2, 0(t3)
  sd t0, 8(t3)
  addi t0, t0, 1
  li t1, NODES
  blt t0, t1, 1b

  # pointer chase
  li s1, 300
  mv s2, s0
  li s3, 0
2:
  ld t0, 8(s2)
  add s3, s3, t0
  ld s2, 0(s2)
  addi s1, s1, -1
  bnez s1, 2b

  # load after store to the same address
  la s4, scratch
  li s5, 40
3:
  sd s3, 0(s4)
  ld t0, 0(s4)
  addi t0, t0, 1
  sw t0, 8(s4)
  lw t1, 8(s4)
  add s3, s3, t1
  addi s5, s5, -1
  bnez s5, 3b

  # stores and loads of overlapping bytes
  li t0, 0x1122334455667788
  sd t0, 16(s4)
  li t1, 0xa5
  sb t1, 17(s4)
  li t1, -2
  sh t1, 20(s4)
  li t1, 0x0badcafe
  sw t1, 24(s4)
  lb a0, 17(s4)
  lbu a1, 17(s4)
  lh a2, 20(s4)
  lhu a3, 18(s4)
  lw a4, 20(s4)
  lwu a5, 16(s4)
  ld a6, 16(s4)
  lw a7, 20(s4)
  sd a6, 32(s4)
  fld ft0, 32(s4)
  fsw ft0, 36(s4)
  ld t2, 32(s4)
  lh t3, 38(s4)

  li a0, 0
  ret

  .bss
  .align 4
nodes:
  .zero NODES * 16
scratch:
  .zero 64
