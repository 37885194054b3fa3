  .globl main
main:
  li s0, 1000
  la s1, table
  li s2, 0x2545f4914f6cdd1d
  li s3, 0

loop:
  andi t0, s0, 63
  slli t0, t0, 3
  add t1, s1, t0
  ld t2, 0(t1)
  ld t3, 8(t1)
  xor t4, t2, s2
  add t5, t3, s0
  srli t6, t4, 7
  slli a1, t5, 3
  or a2, t6, a1
  sub a3, a2, t2
  andi a4, a3, 255
  sltu a5, a4, t0
  beqz a5, 1f
  addi a3, a3, 1
1:
  sd a3, 0(t1)
  lw a6, 4(t1)
  add s3, s3, a6
  xori s3, s3, 0x55
  sw a4, 512(s1)
  addiw a7, a6, -3
  bltz a7, 2f
  ori s3, s3, 1
2:
  addi s0, s0, -1
  bnez s0, loop

  li a0, 0
  ret

  .data
  .align 3
table:
  .fill 80, 8, 0x0f1e2d3c4b5a6978
