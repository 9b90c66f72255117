// DTCM errors under loads and stores in slot mode, where every slot cycle
// freezes the hart and leaves DTCM to the scrubber, at every phase
// tb-args: +flip=@dtcm_once:5,@dtcm_twice:66,@dtcm_store:40,@dtcm_late:63,@dtcm_missed:7 +double=@dtcm_bad +slot_phase=random
// tb-seeds: 1 2 3 4
#include "ecc_dtcm.h"

  ECC_DTCM_BODY 1
