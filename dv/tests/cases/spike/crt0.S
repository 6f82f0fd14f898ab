  .section .text.init
  .globl _start
_start:
  la sp, stack_top
  call main

  # HTIF exit: (code << 1) | 1 written to tohost
  slli a0, a0, 1
  ori a0, a0, 1
  la t0, tohost
  sd a0, 0(t0)
1:
  j 1b

  .section .tohost, "aw", @progbits
  .align 6
  .globl tohost
tohost:
  .dword 0
  .align 6
  .globl fromhost
fromhost:
  .dword 0

  .bss
  .align 4
  .space 4096
stack_top:
