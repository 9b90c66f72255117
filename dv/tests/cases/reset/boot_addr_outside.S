// Even boot address outside ITCM
// tb-args: +boot_addr=00000100 +start_offset=3 +end_halted +min_traps=6 +max_cycles=2000
// tb-args: +dbg=halt:8,r:mcause,r:mtval,r:mepc,r:dpc,resume,halt:+37,r:mcause,r:mtval,r:mepc,r:dpc
#include "boot_program.h"

  BOOT_IMAGE
