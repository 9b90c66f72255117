// The DTCM load reports its corrected word in cycle 61, two cycles before the first blocked one, so it is captured and scrubbed
// tb-args: +flip=@ecc_dtcm_word:5 +core_reset_ecc=-2 +core_reset_at=64
#include "core_reset_block.h"

  ECC_REPORT_BODY 0
