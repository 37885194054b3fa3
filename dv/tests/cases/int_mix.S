  .globl main
main:
  li s0, 120
  li s1, 0x0123456789abcdef
  li s4, 6364136223846793005
  li s5, 1442695040888963407
  li s2, 0

  # overflow and divide-by-zero corners
  li t0, -1
  li t1, 1
  slli t1, t1, 63
  div a0, t1, t0
  rem a1, t1, t0
  divw a2, t1, t0
  divu a3, t0, zero
  remu a4, t0, zero
  div a5, t0, zero
  lui a6, 0x80000
  auipc a7, 0

loop:
  mul s1, s1, s4
  add s1, s1, s5
  srli t0, s1, 33
  srai t1, s1, 17
  xor t2, t0, t1
  or t3, t0, s2
  and t4, t1, s1
  sll t5, t2, t0
  srl t6, s1, t1
  sra a1, s1, t0
  slt a2, t0, t1
  sltu a3, t1, t0
  addw a4, t0, t1
  subw a5, t1, t0
  sllw a6, t2, t0
  srlw a7, s1, t1
  sraw a4, t2, a4
  sub s3, t3, t4
  mulh a5, s1, t2
  mulhu a6, s1, t1
  mulhsu a7, t1, s1
  mulw a1, t0, t1
  andi t0, s1, 7
  div a2, s1, t0
  divu a3, t1, t0
  rem a4, t1, t0
  remu a5, s1, t2
  divw a6, t1, a3
  divuw a7, t2, t0
  remw a1, t2, a4
  remuw a2, s1, t0
  xor s2, s2, a1
  add s2, s2, a2
  xor s2, s2, a5
  addi s0, s0, -1
  bnez s0, loop

  li a0, 0
  ret
