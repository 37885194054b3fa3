  .macro both fmt, a, b, c
  fadd.\fmt ft0, \a, \b
  fsub.\fmt ft1, \a, \b
  fmul.\fmt ft2, \a, \b
  fdiv.\fmt ft3, \a, \b
  fsqrt.\fmt ft4, \a
  fmin.\fmt ft5, \a, \b
  fmax.\fmt ft6, \a, \b
  fsgnj.\fmt ft7, \a, \b
  fsgnjn.\fmt ft8, \a, \b
  fsgnjx.\fmt ft9, \a, \b
  fmadd.\fmt ft10, \a, \b, \c
  fmsub.\fmt ft11, \a, \b, \c
  fnmsub.\fmt ft0, \a, \b, \c
  fnmadd.\fmt ft1, \a, \b, \c
  fadd.\fmt ft2, \a, \c, rtz
  fsub.\fmt ft3, \a, \c, rdn
  fmul.\fmt ft4, \a, \c, rup
  fdiv.\fmt ft5, \a, \c, rmm
  fmadd.\fmt ft6, \a, \b, \c, rdn
  fsqrt.\fmt ft7, \a, rup
  feq.\fmt t0, \a, \b
  flt.\fmt t1, \a, \b
  fle.\fmt t2, \a, \b
  fclass.\fmt t3, \a
  fcvt.w.\fmt t4, \a, rtz
  fcvt.wu.\fmt t5, \a, rne
  fcvt.l.\fmt t6, \a
  fcvt.lu.\fmt a2, \a, rup
  fcvt.w.\fmt a3, \a, rmm
  fcvt.l.\fmt a4, \a, rdn
  fcvt.\fmt\().l ft8, a0
  fcvt.\fmt\().lu ft9, a0, rtz
  fcvt.\fmt\().w ft10, a1
  fcvt.\fmt\().wu ft11, a1
  .endm

  .data
  .align 3
doubles:
  .double 1.0, -2.5, 0.1, 3.0
  .dword 0, 0x8000000000000000, 0x7ff0000000000000, 0xfff0000000000000
  .dword 0x7ff8000000000000, 0x7ff0000000000001, 1, 0x7fefffffffffffff
  .double 1e10, -1e-300, 9223372036854775808.0, -2147483648.5
  .double 4294967295.5, 2.5, -0.5, 1.5, 0.75, -3.75, 1e300, 1.0000000000000002
  .double 3.0, -7.0
  .equ ROWS, 24

  .align 2
singles:
  .float 1.0, -2.5, 0.1, 3.0
  .word 0, 0x80000000, 0x7f800000, 0xff800000
  .word 0x7fc00000, 0x7f800001, 1, 0x7f7fffff
  .float 1e10, -1e-30, 9223372036854775808.0, -2147483904.0
  .float 3e9, 2.5, -0.5, 1.5, 0.75, -3.75, 1e30, 1.0000001
  .float 3.0, -7.0

  .align 3
unboxed:
  .dword 0x000000003f800000

  .text
  .globl main
main:
  li s3, 0

  # one pass in round-to-nearest and one in round-down, set through frm
pass:
  csrw frm, s3
  la s0, doubles
  la s1, singles
  li s2, ROWS
row:
  fld fa0, 0(s0)
  fld fa1, 8(s0)
  fld fa2, 16(s0)
  flw fs0, 0(s1)
  flw fs1, 4(s1)
  flw fs2, 8(s1)
  ld a0, 0(s0)
  lw a1, 0(s1)
  both d, fa0, fa1, fa2
  both s, fs0, fs1, fs2
  fcvt.s.d ft0, fa0
  fcvt.s.d ft1, fa1, rtz
  fcvt.d.s ft2, fs0
  fmv.x.d t0, fa0
  fmv.x.w t1, fs0
  fmv.w.x ft3, a0
  fmv.d.x ft4, a1
  addi s0, s0, 8
  addi s1, s1, 4
  addi s2, s2, -1
  bnez s2, row
  addi s3, s3, 2
  li t0, 4
  bne s3, t0, pass

  # single inputs that are not nan-boxed read as the canonical nan
  csrwi frm, 0
  la t0, unboxed
  fld fa3, 0(t0)
  fadd.s ft0, fa3, fs0
  fsgnj.s ft1, fa3, fs0
  fclass.s t1, fa3
  fmv.x.w t2, fa3
  fcvt.d.s ft2, fa3
  fmadd.s ft3, fs0, fs1, fa3
  fmin.s ft4, fa3, fs0
  fsw fa3, 0(t0)

  li a0, 0
  ret
