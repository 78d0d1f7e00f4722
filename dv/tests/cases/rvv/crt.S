# Start-up code of the RVV programs

  .section .text.init
  .globl _start
_start:
  # Enable the vector and FP units
  li t0, (1 << 9) | (1 << 13)
  csrs mstatus, t0
  la sp, stack_top
  call main

  # Report the exit code to the host and stop
  la t0, tohost
  slli a0, a0, 1
  ori a0, a0, 1
  sd a0, 0(t0)
1:
  j 1b

  .section .tohost, "aw"
  .align 6
  .globl tohost
tohost:
  .dword 0
  .align 6
  .globl fromhost
fromhost:
  .dword 0

  .section .stack, "aw", @nobits
  .align 4
  .space 16384
stack_top:
