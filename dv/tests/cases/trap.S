  .globl main
main:
  la t0, handler
  csrw mtvec, t0
  la s0, record
  mv s1, s0

  li a7, 64
  ecall
1:
  .word 0xc0001073
2:
  li a7, 93
  ecall
3:
  .half 0
4:
  c.ebreak
5:
  li a7, 17
  ecall
6:

  # each trap must have left its cause and address
  la t0, expected
  li t1, 6
7:
  ld t2, 0(t0)
  ld t3, 0(s0)
  bne t2, t3, fail
  ld t2, 8(t0)
  ld t3, 8(s0)
  bne t2, t3, fail
  addi t0, t0, 16
  addi s0, s0, 16
  addi t1, t1, -1
  bnez t1, 7b
  bne s0, s1, fail
  li a0, 0
  ret
fail:
  li a0, 1
  ret

  .align 2
handler:
  csrr t4, mcause
  csrr t5, mepc
  sd t4, 0(s1)
  sd t5, 8(s1)
  addi s1, s1, 16

  # step over the trapping instruction, 2 or 4 bytes
  lhu t6, 0(t5)
  andi t6, t6, 3
  addi t5, t5, 2
  li t4, 3
  bne t6, t4, 8f
  addi t5, t5, 2
8:
  csrw mepc, t5
  mret

  .data
  .align 3
expected:
  .dword 11, 1b - 4, 2, 1b, 11, 3b - 4, 2, 3b, 3, 4b, 11, 6b - 4
record:
  .zero 6 * 16
