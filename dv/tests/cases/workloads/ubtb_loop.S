# Hot loop nest in few fetch blocks

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  li a0, 0
  li s0, 8

outer:
  # Walk the table 125 times. Every value is positive, so the sign branch is never taken.
  li t1, 1000
  la a2, table
  .balign 32
inner:
  andi t3, t1, 7
  slli t3, t3, 3
  add t3, t3, a2
  ld t2, 0(t3)
  bltz t2, negative
  add a0, a0, t2
  j next
negative:
  sub a0, a0, t2
next:
  addi t1, t1, -1
  bnez t1, inner

  # Call a leaf once per outer iteration
  mv a3, s0
  call twice
  add a0, a0, a3
  addi s0, s0, -1
  bnez s0, outer

  # Expect 8 * 125 * 36 for the walks plus 2 * (8 + 7 + ... + 1)
  li t1, 8 * 125 * 36 + 72
  sub a0, a0, t1
  snez a0, a0
  ld ra, 0(sp)
  addi sp, sp, 16
  ret

twice:
  slli a3, a3, 1
  ret

  .section .rodata
  .balign 8
table:
  .dword 1, 2, 3, 4, 5, 6, 7, 8
