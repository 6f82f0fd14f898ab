  .macro load_every op, bytes, base
  .set off, 0
  .rept 64 - \bytes + 1
  \op a1, off(\base)
  .set off, off + 1
  .endr
  .endm

  .text
  .globl main
main:
  la s0, table
  la s1, scratch

  # EVERY OFFSET OF A COLD LINE
  load_every lb, 1, s0
  load_every lbu, 1, s0
  load_every lh, 2, s0
  load_every lhu, 2, s0
  load_every lw, 4, s0
  load_every lwu, 4, s0
  load_every ld, 8, s0

  # LINE END WITHOUT CROSSING
  ld a1, 120(s0)
  lw a1, 124(s0)
  lh a1, 126(s0)
  lb a1, 127(s0)
  ld a1, 119(s0)
  lw a1, 123(s0)
  lhu a1, 125(s0)

  # STORES OF EVERY SIZE AND ALIGNMENT
  li a2, 0x8091a2b3c4d5e6f7
  li a3, 0x0f1e2d3c4b5a6978
  sb a2, 0(s1)
  sb a3, 1(s1)
  sb a2, 7(s1)
  sh a2, 2(s1)
  sh a3, 5(s1)
  sw a3, 9(s1)
  sw a2, 14(s1)
  sw a3, 20(s1)
  sd a2, 24(s1)
  sd a3, 33(s1)
  sd a2, 43(s1)
  sd a3, 56(s1)
  sh a2, 62(s0)
  sb a3, 63(s1)

  # READ BACK
  .set off, 0
  .rept 8
  ld a1, off(s1)
  .set off, off + 8
  .endr
  lw a1, 1(s1)
  lh a1, 5(s1)
  lhu a1, 13(s1)
  lwu a1, 34(s1)
  lb a1, 44(s1)
  lbu a1, 63(s1)
  ld a1, 55(s1)

  # SECOND LINE OF THE TABLE
  .set off, 64
  .rept 8
  lw a1, off+3(s0)
  lwu a1, off+2(s0)
  .set off, off + 8
  .endr

  li a0, 0
  ret

  .data
  .align 6
table:
  .set k, 0
  .rept 128
  .byte (k * 59 + 133) & 0xff
  .set k, k + 1
  .endr

  .bss
  .align 6
scratch:
  .space 64
