  .section .text.init
  .globl _start
_start:
  .irp reg, 1,2,3,4,5,6,7,8,9,10,11,12,13,14,15,16,17,18,19,20,21,22,23,24,25,26,27,28,29,30,31
  li x\reg, 0
  .endr
  .option push
  .option norelax
  la gp, __global_pointer$
  .option pop
  la sp, __stack_top
  la t0, unexpected_trap
  csrw mtvec, t0

  # fp unit on and dirty, so no simulator logs an mstatus write on first use
  li t0, 0x6000
  csrs mstatus, t0
  csrwi fcsr, 0
  .irp reg, 0,1,2,3,4,5,6,7,8,9,10,11,12,13,14,15,16,17,18,19,20,21,22,23,24,25,26,27,28,29,30,31
  fmv.d.x f\reg, zero
  .endr

  call main

  # exit code in a0, written to tohost as (code << 1) | 1
  .globl exit
exit:
  slli a0, a0, 1
  ori a0, a0, 1
  la t0, tohost
  sd a0, 0(t0)
1:
  j 1b

  .align 2
unexpected_trap:
  csrr a0, mcause
  addi a0, a0, 0x100
  j exit

  .section .tohost, "aw", @progbits
  .align 6
  .globl tohost
tohost:
  .dword 0
  .align 6
  .globl fromhost
fromhost:
  .dword 0
