# Control transfers at the last halfword of a fetch window

  .macro pad_to_last_halfword
  .balign 32
  .option push
  .option norvc
  .rept 7
  nop
  .endr
  .option rvc
  c.nop
  .option pop
  .endm

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  li a0, 0
  li s0, 1500

round:
  # Branch at offset 30, taken on odd rounds
  andi t1, s0, 1
  pad_to_last_halfword
  .option push
  .option norvc
  bnez t1, odd
  .option pop
  addi a0, a0, 2
  j joined
odd:
  addi a0, a0, 1
joined:

  # Jump and call at offset 30
  pad_to_last_halfword
  .option push
  .option norvc
  j jumped
  .option pop
  li a0, -1
jumped:
  pad_to_last_halfword
  .option push
  .option norvc
  call leaf
  .option pop

  # Compressed branch in the last halfword, taken every fourth round
  andi a4, s0, 3
  pad_to_last_halfword
  c.bnez a4, skip
  addi a0, a0, 5
skip:

  # Load at offset 30
  la a1, word
  pad_to_last_halfword
  .option push
  .option norvc
  ld t2, 0(a1)
  .option pop
  add a0, a0, t2

  addi s0, s0, -1
  bnez s0, round

  # Expect 1500 * (1.5 + 7 + 9) + 375 * 5 for the 1500 rounds
  li t1, 26250 + 1875
  sub a0, a0, t1
  snez a0, a0
  ld ra, 0(sp)
  addi sp, sp, 16
  ret

# Return from offset 30
leaf:
  addi a0, a0, 7
  pad_to_last_halfword
  .option push
  .option norvc
  ret
  .option pop

  .section .rodata
  .balign 8
word:
  .dword 9
