# One-block loops with a load

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  li a5, 0

  # Fill the array with a ramp of step 3
  la a1, array
  li t1, 2048
  li t2, -3000
1:
  sd t2, 0(a1)
  addi t2, t2, 3
  addi a1, a1, 8
  addi t1, t1, -1
  bnez t1, 1b

  li s0, 4
pass:
  # Sum the array, one block a loop iteration
  la a1, array
  li t1, 2048
  li a0, 0
  .balign 32
2:
  ld t2, 0(a1)
  addi a1, a1, 8
  add a0, a0, t2
  addi t1, t1, -1
  bnez t1, 2b
  add a5, a5, a0

  # Count in memory, so the load sees a stride of one
  la a2, counter
  sd zero, 0(a2)
  li t1, 2048
  .balign 32
3:
  ld t2, 0(a2)
  addi t2, t2, 1
  sd t2, 0(a2)
  addi t1, t1, -1
  bnez t1, 3b
  add a5, a5, t2

  # Reload a constant, so the load repeats its last value
  la a3, constant
  li t1, 2048
  .balign 32
4:
  lw t2, 0(a3)
  add a5, a5, t2
  addi t1, t1, -1
  bnez t1, 4b

  addi s0, s0, -1
  bnez s0, pass

  # Check the total for four passes
  li t1, 2048
  li t2, 2047
  mul t2, t1, t2
  srai t2, t2, 1
  li t3, 3
  mul t2, t2, t3
  li t3, -3000
  mul t3, t3, t1
  add t2, t2, t3
  add t2, t2, t1
  li t3, -77
  mul t3, t3, t1
  add t2, t2, t3
  slli t2, t2, 2
  sub a0, a5, t2
  snez a0, a0
  ld ra, 0(sp)
  addi sp, sp, 16
  ret

  .section .rodata
  .balign 4
constant:
  .word -77

  .bss
  .balign 8
counter:
  .space 8
array:
  .space 2048 * 8
