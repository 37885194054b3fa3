  .globl main
main:
  la s0, vector_d
  la s1, vector_s
  li s2, 16
  fmv.d.x fs0, zero
  fmv.w.x fs1, zero
  li t0, 0x3ff0000000000000
  fmv.d.x fs2, t0

loop:
  # dot products, double and single
  fld fa0, 0(s0)
  fld fa1, 8(s0)
  fmadd.d fs0, fa0, fa1, fs0
  flw fa2, 0(s1)
  flw fa3, 4(s1)
  fmadd.s fs1, fa2, fa3, fs1
  fnmsub.s ft0, fa2, fa3, fs1
  fmsub.d ft1, fa0, fa1, fs0

  # newton step for 1 / sqrt(x) checked against fsqrt and fdiv
  fsqrt.d ft2, fa0
  fdiv.d ft3, fs2, ft2
  fmul.d ft4, ft3, ft3
  fmul.d ft4, ft4, fa0
  fsub.d ft4, fs2, ft4
  fsqrt.s ft5, fa2
  fdiv.s ft6, fa3, ft5

  # conversions and moves
  fcvt.s.d ft7, fa0
  fcvt.d.s ft8, fa2
  fadd.d ft8, ft8, ft1
  fcvt.l.d t1, ft8, rtz
  fcvt.w.s t2, fa2
  fcvt.d.w ft9, t2
  fcvt.s.l ft10, t1
  fmv.x.d t3, ft4
  fmv.x.w t4, ft6
  xor t3, t3, t4
  fmv.d.x ft11, t3
  fsgnjn.d fa4, fa0, fa1
  fsgnjx.s fa5, fa2, fa3
  fsgnj.d fa6, fa1, fa4
  fabs.s fa7, fa5

  # compares, classify, min and max
  flt.d t5, fa0, fa1
  fle.s t6, fa2, fa3
  feq.d a0, ft11, ft11
  fclass.d a1, ft11
  fclass.s a2, fa5
  fmin.d fs3, fa0, fa1
  fmax.s fs4, fa2, fa3
  add t5, t5, t6
  add t5, t5, a0
  beqz t5, 1f
  fadd.d fs0, fs0, fs3
1:
  fsd ft4, 0(s0)
  fsw ft6, 0(s1)
  addi s0, s0, 8
  addi s1, s1, 4
  addi s2, s2, -1
  bnez s2, loop

  fcvt.w.d a0, fs0
  fcvt.w.s a1, fs1
  li a0, 0
  ret

  .data
  .align 3
vector_d:
  .double 2.0, 0.5, 3.25, -1.5, 7.0, 100.0, 0.001, 1e6
  .double 9.0, 0.25, 12.5, 4.0, 1e-3, 6.0, 2.5, 81.0, 1.0
  .align 2
vector_s:
  .float 2.0, 0.5, 3.25, 1.5, 7.0, 100.0, 0.001, 1e6
  .float 9.0, 0.25, 12.5, 4.0, 1e-3, 6.0, 2.5, 81.0, 1.0
