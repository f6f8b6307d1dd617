  .section .text.start, "ax"
  .globl _start
_start:
  # clear every register, so the trace does not depend on reset values
  li x1, 0
  li x3, 0
  li x4, 0
  li x5, 0
  li x6, 0
  li x7, 0
  li x8, 0
  li x9, 0
  li x10, 0
  li x11, 0
  li x12, 0
  li x13, 0
  li x14, 0
  li x15, 0
  li x16, 0
  li x17, 0
  li x18, 0
  li x19, 0
  li x20, 0
  li x21, 0
  li x22, 0
  li x23, 0
  li x24, 0
  li x25, 0
  li x26, 0
  li x27, 0
  li x28, 0
  li x29, 0
  li x30, 0
  li x31, 0
  la sp, stack_top
  call main

  # spike stops on the tohost write, qemu-riscv64 on the exit call, the testbench on ecall
  # main's result stays in a0 and in the trace, so spike exits with 0
  la t0, tohost
  li t1, 1
  sd t1, 0(t0)
  li a7, 93
  ecall

  .section .tohost, "aw", @progbits
  .balign 64
  .globl tohost
tohost:
  .dword 0
  .balign 64
  .globl fromhost
fromhost:
  .dword 0

  .bss
  .balign 16
  .space 2048
stack_top:
