// The stacked FOC program with stacking off and a handler that saves the
// registers itself, for the comparison in make ipc
// tb-args: +dump=@foc_stack_measure:9 +irq=11000:5:1,11002:5:0,11800:5:1,11802:5:0,12600:5:1,12602:5:0,13400:5:1,13402:5:0,14200:5:1,14202:5:0,15000:5:1,15002:5:0,15800:5:1,15802:5:0,16600:5:1,16602:5:0,17400:5:1,17402:5:0,18200:5:1,18202:5:0,19000:5:1,19002:5:0,19800:5:1,19802:5:0,20600:5:1,20602:5:0,21400:5:1,21402:5:0,22200:5:1,22202:5:0,23000:5:1,23002:5:0
#define FOC_STACK_SOFTWARE
#include "foc_stack.c"
