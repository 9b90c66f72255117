// Slave writes into ITCM around a write to a controller CSR, in strict mode
// tb-args: +slot_phase=0 +irq=420:1:1,421:1:0,460:2:1,461:2:0,549:1:1,550:1:0,588:2:1,589:2:0,678:1:1,679:1:0,716:2:1,717:2:0,807:1:1,808:1:0,844:2:1,845:2:0,936:1:1,937:1:0,972:2:1,973:2:0,1060:3:1,1061:3:0,1100:2:1,1101:2:0,1189:3:1,1190:3:0,1228:2:1,1229:2:0,1318:3:1,1319:3:0,1356:2:1,1357:2:0,1447:3:1,1448:3:0,1484:2:1,1485:2:0,1576:3:1,1577:3:0,1612:2:1,1613:2:0 +dma_itcm_write=458:@itcm_target:@itcm_source:1,586:@itcm_target:@itcm_source:1,714:@itcm_target:@itcm_source:1,842:@itcm_target:@itcm_source:1,970:@itcm_target:@itcm_source:1,1098:@itcm_target:@itcm_source:1,1226:@itcm_target:@itcm_source:1,1354:@itcm_target:@itcm_source:1,1482:@itcm_target:@itcm_source:1,1610:@itcm_target:@itcm_source:1
#include "dma_itcm_irqcsr.h"

  DMA_ITCM_IRQCSR_BODY 0, 1750
