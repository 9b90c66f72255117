// Slave writes into ITCM around a write to a controller CSR, in slot mode
// tb-args: +slot_phase=0 +irq=418:1:1,419:1:0,460:2:1,461:2:0,547:1:1,548:1:0,588:2:1,589:2:0,676:1:1,677:1:0,716:2:1,717:2:0,805:1:1,806:1:0,844:2:1,845:2:0,934:1:1,935:1:0,972:2:1,973:2:0,1058:3:1,1059:3:0,1100:2:1,1101:2:0,1187:3:1,1188:3:0,1228:2:1,1229:2:0,1316:3:1,1317:3:0,1356:2:1,1357:2:0,1445:3:1,1446:3:0,1484:2:1,1485:2:0,1574:3:1,1575:3:0,1612:2:1,1613:2:0 +dma_itcm_write=458:@itcm_target:@itcm_source:1,586:@itcm_target:@itcm_source:1,714:@itcm_target:@itcm_source:1,842:@itcm_target:@itcm_source:1,970:@itcm_target:@itcm_source:1,1098:@itcm_target:@itcm_source:1,1226:@itcm_target:@itcm_source:1,1354:@itcm_target:@itcm_source:1,1482:@itcm_target:@itcm_source:1,1610:@itcm_target:@itcm_source:1
#include "dma_itcm_irqcsr.h"

  DMA_ITCM_IRQCSR_BODY 1, 1750
