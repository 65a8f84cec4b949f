# Start and exit of the trace programs

  .section .text.start
  .globl _start
_start:
  # Set the global pointer without relaxation, which would use it before it is set
  .option push
  .option norelax
  la gp, __global_pointer$
  .option pop

  # Run main and pass its value to the exit system call
  call main
  li a7, 93
  ecall
1:
  j 1b
