# Workload start-up

  .section .text.start, "ax"
  .globl _start
_start:
  # Point gp and sp at this image, so every address is fixed
  .option push
  .option norelax
  la gp, __global_pointer$
  .option pop
  la sp, stack_top

  # Run the program and exit with its status
  call main
  li a7, 93
  ecall

  .bss
  .balign 16
stack_bottom:
  .space 65536
stack_top:
