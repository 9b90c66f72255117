// Slave slots counted in mhpmcounter6 in strict mode, where the counter
// opens a slot for every ITCM write
// tb-args: +slot_phase=random +dma_itcm_write=150:@slot_target:@slot_source:2,420:@slot_target:@slot_source:1:0f,800:@slot_target:@slot_source:3,1300:@slot_target:@slot_source:1:f0,1900:@slot_target:@slot_source:2
// tb-seeds: 1 2 3
#include "ecc_slots.h"

  ECC_SLOTS_BODY 0
