  .macro amo_both op
  \op\().w a1, a2, (t0)
  lw a3, 0(t0)
  \op\().d a1, a3, (t1)
  ld a3, 0(t1)
  .endm

  .text
  .globl main
main:
  la s0, words
  li a2, 0x80000001
  addi t0, s0, 0
  addi t1, s0, 8

  # AMO FUNCTIONS
  amo_both amoswap
  amo_both amoadd
  amo_both amoxor
  amo_both amoand
  amo_both amoor
  li a2, -5
  amo_both amomin
  amo_both amomax
  amo_both amominu
  amo_both amomaxu
  amoadd.w.aq a1, a2, (t0)
  amoadd.d.rl a1, a2, (t1)
  amoswap.d.aqrl a1, a2, (t1)
  lw a3, 4(t0)

  # LR/SC THAT SUCCEED
  addi t2, s0, 64
  li a2, 0x1234
1:
  lr.d a1, (t2)
  addi a1, a1, 7
  sc.d a4, a1, (t2)
  bnez a4, 1b
  addi t3, t2, 8
2:
  lr.w.aq a1, (t3)
  add a1, a1, a2
  sc.w.rl a4, a1, (t3)
  bnez a4, 2b
  ld a3, 0(t2)
  lw a3, 8(t2)

  # SC WITHOUT A RESERVATION
  sc.d a4, a2, (t2)
  ld a3, 0(t2)

  # ATOMICS BETWEEN PLAIN ACCESSES OF THE LINE
  addi t3, t2, 16
  addi t4, t2, 24
  sd a2, 0(t3)
  amoadd.d a1, a2, (t3)
  ld a3, 0(t3)
  sw a2, 0(t4)
  lr.w a1, (t4)
  sc.w a4, a2, (t4)
  lwu a3, 0(t4)

  li a0, 0
  ret

  .data
  .align 6
words:
  .dword 0x00000000fffffff0, 0x7ffffffffffffff0, 0x0123456789abcdef, 0
  .dword 0, 0, 0, 0
  .dword 0x1111111111111111, 0x2222222222222222, 0, 0
  .dword 0, 0, 0, 0
