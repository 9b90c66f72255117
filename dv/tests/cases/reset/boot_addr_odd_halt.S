// Odd boot address with a halt request held through a core reset: dpc reads the
// boot address with bit 0 clear, so a step from there runs the c.li
// below it without a fault
// tb-args: +boot_addr=80000101 +core_reset_at=100 +core_reset_len=8 +end_halted +min_traps=2 +max_cycles=2000
// tb-args: +dbg=hold,r:dpc,r:dcsr,w:dcsr:400000c7,resume,wait,r:x11,r:dpc,r:mcause
#include "boot_program.h"

  BOOT_IMAGE
