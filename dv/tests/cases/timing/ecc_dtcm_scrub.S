// DTCM errors under loads and stores, in strict mode
// tb-args: +flip=@dtcm_once:5,@dtcm_twice:66,@dtcm_store:40,@dtcm_late:63,@dtcm_missed:7 +double=@dtcm_bad
#include "ecc_dtcm.h"

  ECC_DTCM_BODY 0
