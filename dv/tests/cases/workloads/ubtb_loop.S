# Hot loop nest in few fetch blocks

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  li a0, 0
  la a1, table
  li s0, 600

outer:
  # Walk eight table entries, branching on each value
  li t1, 8
  mv a2, a1
inner:
  ld t2, 0(a2)
  andi t3, t2, 1
  beqz t3, even
  add a0, a0, t2
  j next
even:
  sub a0, a0, t2
next:
  addi a2, a2, 8
  addi t1, t1, -1
  bnez t1, inner

  # Call a leaf once per outer iteration
  mv a3, s0
  call mix
  add a0, a0, a3
  addi s0, s0, -1
  bnez s0, outer

  # Each pass adds 1 + 3 + 5 + 7 - 2 - 4 - 6 - 8 plus the leaf results
  li t1, 600 * -4
  li t2, 600 * 601 / 2 * 2
  add t1, t1, t2
  sub a0, a0, t1
  snez a0, a0
  ld ra, 0(sp)
  addi sp, sp, 16
  ret

mix:
  slli a3, a3, 1
  ret

  .section .rodata
  .balign 8
table:
  .dword 1, 2, 3, 4, 5, 6, 7, 8
