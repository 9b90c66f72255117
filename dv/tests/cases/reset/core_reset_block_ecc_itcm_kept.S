// The ITCM load reports its corrected word in the cycle before the first blocked one, so it is captured and scrubbed
// tb-args: +flip=@ecc_itcm_word:5 +core_reset_ecc=-1 +core_reset_at=63
#include "core_reset_block.h"

  ECC_REPORT_BODY 1
