// Current-loop requests of the stacked FOC program
#ifndef FOC_STACK_H
#define FOC_STACK_H

// Source and priority of the current loop
#define FOC_STACK_SOURCE 5
#define FOC_STACK_PRIORITY 6

// The line rises right after the edge that begins cycle FIRST + k * PERIOD
// for step k and falls two cycles later, as the tb-args line of
// foc_stack.c lists. The controller sees it two cycles later, in cycle 0
// of the request.
#define FOC_STACK_FIRST 11000
#define FOC_STACK_PERIOD 800
#define FOC_STACK_REQUEST(step) (FOC_STACK_FIRST + (step) * FOC_STACK_PERIOD + 2)

// A request must find the thread in its wfi with this many cycles to spare
#define FOC_STACK_MARGIN 20

#define FOC_STACK_TEXT(value) #value
#define FOC_STACK_STRING(value) FOC_STACK_TEXT(value)

#endif
