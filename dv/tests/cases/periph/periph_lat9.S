// Peripheral loads and stores with a response latency of 9 cycles
// tb-args: +periph_mem=40000000:40000fff +periph_slverr=40001000:400010ff +periph_decerr=40000f00:40000fff +periph_latency=9
#define LATENCY 9
#include "periph_access.h"
