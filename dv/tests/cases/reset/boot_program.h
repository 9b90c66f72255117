// Image of the boot programs: c.li and wfi at 0x8000_0100, nothing else
#ifndef BOOT_PROGRAM_H
#define BOOT_PROGRAM_H

.macro BOOT_IMAGE
  .section .text.init, "ax"
  .org 0x100
  .globl _start
_start:
  c.li a1, 3
  wfi
.endm

#endif
