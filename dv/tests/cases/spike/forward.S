# The trace keeps memory operations only, so a distance is counted in them and the gaps
# are filled with loads of another line and stores to a third.

  .macro gap_loads n
  .rept \n
  ld t3, 0(s1)
  .endr
  .endm

  .macro gap_stores n
  .rept \n
  sd t4, 8(s2)
  .endr
  .endm

  # store, n loads of another line, load of the stored bytes
  .macro after_loads st, ld, soff, loff, n
  \st a2, \soff(s0)
  gap_loads \n
  \ld a1, \loff(s0)
  addi a2, a2, 0x123
  .endm

  # the same with stores in the gap, so the stored bytes may have left the SQ
  .macro after_stores st, ld, soff, loff, n
  \st a2, \soff(s0)
  gap_stores \n
  \ld a1, \loff(s0)
  addi a2, a2, 0x321
  .endm

  .text
  .globl main
main:
  la s0, target
  la s1, other
  la s2, sink
  li a2, 0x8a7b6c5d4e3f2011
  li t4, 0x5555aaaa5555aaaa
  ld t3, 0(s1)

  # FULL COVER, SAME SIZE
  .irp n, 0, 1, 2, 3, 4, 6, 8, 12, 16, 24, 32
  after_loads sd, ld, 0, 0, \n
  .endr

  # WIDE STORE, NARROW LOADS
  .irp n, 0, 1, 3, 7
  after_loads sd, lb, 8, 15, \n
  after_loads sd, lhu, 8, 9, \n
  after_loads sd, lw, 8, 12, \n
  after_loads sw, lh, 16, 17, \n
  .endr

  # NARROW STORE, WIDE LOAD
  .irp n, 0, 1, 2, 5, 10, 20
  after_loads sb, ld, 27, 24, \n
  after_loads sh, lw, 33, 32, \n
  after_loads sw, ld, 42, 40, \n
  .endr

  # MISALIGNED STORE AND LOAD
  .irp n, 0, 2, 4, 9
  after_loads sd, ld, 49, 49, \n
  after_loads sw, lwu, 51, 53, \n
  .endr

  # STORES IN THE GAP
  .irp n, 0, 4, 12, 23, 24, 25, 30, 40
  after_stores sd, ld, 0, 0, \n
  after_stores sh, ld, 2, 0, \n
  .endr

  # YOUNGEST OF SEVERAL OLDER STORES
  sd a2, 8(s0)
  addi a2, a2, 1
  sw a2, 8(s0)
  addi a2, a2, 1
  sb a2, 9(s0)
  ld a1, 8(s0)
  lb a1, 9(s0)
  lw a1, 10(s0)
  sd t4, 16(s0)
  sb a2, 17(s0)
  sb a2, 18(s0)
  lh a1, 17(s0)
  lhu a1, 16(s0)

  # FENCE BETWEEN STORE AND LOAD
  .irp n, 0, 1, 3
  sd a2, 0(s0)
  fence rw, rw
  gap_loads \n
  ld a1, 0(s0)
  sh a2, 4(s0)
  fence w, r
  lw a1, 4(s0)
  addi a2, a2, 0x77
  .endr

  # FENCE BETWEEN LOADS
  ld a1, 0(s1)
  fence r, r
  ld a1, 8(s0)
  fence
  lw a1, 12(s0)
  fence.tso
  lb a1, 63(s0)

  li a0, 0
  ret

  .bss
  .align 6
target:
  .space 64
other:
  .space 64
sink:
  .space 64
