# Deep recursion and repeated leaf calls

  .text
  .globl main
main:
  addi sp, sp, -32
  sd ra, 0(sp)
  sd s0, 8(sp)
  sd s1, 16(sp)
  li s0, 60
  li s1, 0

round:
  # Recurse 32 levels, then 40 levels
  li a0, 32
  call descend
  add s1, s1, a0
  li a0, 40
  call descend
  add s1, s1, a0

  # Call a leaf 40 times from one caller
  call caller
  add s1, s1, a0

  # Call a helper that links through t0
  mv a0, s1
  jal t0, fold
  mv s1, a0

  addi s0, s0, -1
  bnez s0, round

  # Compare the sum with the value for 60 rounds
  li t1, 60
  mv a0, s1
  call expected
  sub a0, a0, s1
  snez a0, a0
  ld ra, 0(sp)
  ld s0, 8(sp)
  ld s1, 16(sp)
  addi sp, sp, 32
  ret

# Return the sum of depth..1 weights, one frame a level
descend:
  addi sp, sp, -16
  sd ra, 0(sp)
  sd a0, 8(sp)
  beqz a0, 1f
  addi a0, a0, -1
  call descend
  ld t1, 8(sp)
  la t2, weights
  andi t1, t1, 7
  slli t1, t1, 3
  add t2, t2, t1
  ld t2, 0(t2)
  add a0, a0, t2
1:
  ld ra, 0(sp)
  addi sp, sp, 16
  ret

caller:
  addi sp, sp, -32
  sd ra, 0(sp)
  sd s0, 8(sp)
  sd s1, 16(sp)
  li s0, 40
  li s1, 0
1:
  mv a0, s0
  call leaf
  add s1, s1, a0
  addi s0, s0, -1
  bnez s0, 1b
  mv a0, s1
  ld ra, 0(sp)
  ld s0, 8(sp)
  ld s1, 16(sp)
  addi sp, sp, 32
  ret

leaf:
  la t1, weights
  andi a0, a0, 7
  slli a0, a0, 3
  add t1, t1, a0
  ld a0, 0(t1)
  ret

fold:
  srli t1, a0, 13
  xor a0, a0, t1
  jr t0

# Replay the rounds arithmetically: t1 rounds, result in a0
expected:
  li a0, 0
  la t2, weights
  li a1, 0
  li a2, 0
  # Weight sums over 32 and 40 levels and over leaf arguments 40..1
  li a3, 32
1:
  andi a4, a3, 7
  slli a4, a4, 3
  add a4, a4, t2
  ld a4, 0(a4)
  add a1, a1, a4
  addi a3, a3, -1
  bnez a3, 1b
  li a3, 40
2:
  andi a4, a3, 7
  slli a4, a4, 3
  add a4, a4, t2
  ld a4, 0(a4)
  add a2, a2, a4
  addi a3, a3, -1
  bnez a3, 2b
  # One round adds both descents and the caller, then folds
3:
  add a0, a0, a1
  add a0, a0, a2
  add a0, a0, a2
  srli a4, a0, 13
  xor a0, a0, a4
  addi t1, t1, -1
  bnez t1, 3b
  ret

  .section .rodata
  .balign 8
weights:
  .dword 3, -5, 70000, 11, -123456789, 2, 40000, -1
