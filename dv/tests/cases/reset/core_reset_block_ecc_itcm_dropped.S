// The ITCM load reports its corrected word in the first blocked cycle, so the report is neither captured nor scrubbed
// tb-args: +flip=@ecc_itcm_word:5 +core_reset_ecc=0 +core_reset_at=62
#include "core_reset_block.h"

  ECC_REPORT_BODY 1
