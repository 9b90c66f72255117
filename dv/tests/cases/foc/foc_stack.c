// FOC step in the current-loop interrupt handler, a plain C function behind
// a call and mret, with register stacking on. The line of source 5 rises
// every 800 cycles from cycle 11000, as foc_stack.h describes.
// tb-args: +dump=@foc_stack_measure:9 +irq=11000:5:1,11002:5:0,11800:5:1,11802:5:0,12600:5:1,12602:5:0,13400:5:1,13402:5:0,14200:5:1,14202:5:0,15000:5:1,15002:5:0,15800:5:1,15802:5:0,16600:5:1,16602:5:0,17400:5:1,17402:5:0,18200:5:1,18202:5:0,19000:5:1,19002:5:0,19800:5:1,19802:5:0,20600:5:1,20602:5:0,21400:5:1,21402:5:0,22200:5:1,22202:5:0,23000:5:1,23002:5:0
#include "foc.h"
#include "foc_expected.h"
#include "foc_stack.h"

// Read by the testbench at the end: steps, output errors, interrupted
// registers found changed, late steps, the least and most cycles of the
// entry and of the return, and the cycles of the handler, all steps summed
struct {
  uint32_t steps;
  uint32_t errors;
  uint32_t register_errors;
  uint32_t late;
  uint32_t entry_min;
  uint32_t entry_max;
  uint32_t return_min;
  uint32_t return_max;
  uint32_t handler_cycles;
} foc_stack_measure;

static foc_state_t foc_state;
static volatile uint32_t handler_entry_cycle;
static volatile uint32_t handler_exit_cycle;

static inline uint32_t read_mcycle(void) {
  uint32_t value;
  __asm__ volatile("csrr %0, mcycle" : "=r"(value) : : "memory");
  return value;
}

static int differs(const foc_output_t *out, const foc_output_t *expected) {
  return out->id != expected->id || out->iq != expected->iq || out->vd != expected->vd ||
         out->vq != expected->vq || out->duty_a != expected->duty_a ||
         out->duty_b != expected->duty_b || out->duty_c != expected->duty_c ||
         out->sector != expected->sector;
}

static void note_range(uint32_t value, uint32_t *least, uint32_t *most) {
  if (value < *least) *least = value;
  if (value > *most) *most = value;
}

void foc_current_loop(uint32_t entry_cycle);

#ifdef FOC_STACK_SOFTWARE
// Stacking stays off and the compiler's interrupt attribute saves and
// restores the registers, for a comparison with the frame
__attribute__((interrupt("machine"))) void foc_stack_entry(void);

void foc_stack_entry(void) { foc_current_loop(read_mcycle()); }

#define FOC_STACK_ENABLE ""
#else
// The frame holds every register that C lets the handler clobber, so the
// entry only stamps the cycle into a0 and calls the handler, and the return
// is the mret
__asm__(
    "  .section .text\n"
    "  .balign 4\n"
    "foc_stack_entry:\n"
    "  csrr a0, mcycle\n"
    "  call foc_current_loop\n"
    "  mret\n");

#define FOC_STACK_ENABLE "csrwi 0x7C9, 1\n\t"
#endif

// Vector table of the current-loop source
__asm__(
    "  .section .text\n"
    "  .balign 4\n"
    "foc_stack_stray:\n"
    "  li a0, 0x200\n"
    "  la a1, tohost\n"
    "  sw a0, 0(a1)\n"
    "1:\n"
    "  j 1b\n"
    "  .section .rodata\n"
    "  .balign 4\n"
    "foc_stack_vectors:\n"
    "  .rept " FOC_STACK_STRING(FOC_STACK_SOURCE) "\n"
    "  .word foc_stack_stray\n"
    "  .endr\n"
    "  .word foc_stack_entry\n"
    "  .text\n");

void foc_current_loop(uint32_t entry_cycle) {
  uint32_t step = foc_stack_measure.steps;
  uint32_t request = FOC_STACK_REQUEST(step);
  foc_input_t in;
  foc_output_t out;

  handler_entry_cycle = entry_cycle;
  note_range(entry_cycle - request, &foc_stack_measure.entry_min, &foc_stack_measure.entry_max);
  foc_make_input((int)step, &in);
  foc_step(&foc_state, &in, &out);
  if (differs(&out, &foc_expected[step])) foc_stack_measure.errors++;
  foc_stack_measure.steps = step + 1;
  handler_exit_cycle = read_mcycle();
}

// Fourteen caller-saved registers hold known values across the wait, and t6
// takes the cycle after it. The handler clobbers them, and only the frame
// brings them back. The wfi is woken by the request and commits in the take,
// so the csrr after it is the first instruction of the thread after the
// return.
static inline uint32_t held_value(uint32_t seed, uint32_t index) {
  return (seed * 16 + index) * 0x9E3779B9u;
}

#define FOC_STACK_HELD(reg, index) \
  register uint32_t held_##reg __asm__(#reg) = held_value(seed, index)

#define FOC_STACK_CHANGED(reg, index) (held_##reg != held_value(seed, index))

static uint32_t wait_for_step(uint32_t seed, uint32_t *returned) {
  FOC_STACK_HELD(t0, 1);
  FOC_STACK_HELD(t1, 2);
  FOC_STACK_HELD(t2, 3);
  FOC_STACK_HELD(t3, 4);
  FOC_STACK_HELD(t4, 5);
  FOC_STACK_HELD(t5, 6);
  FOC_STACK_HELD(a0, 7);
  FOC_STACK_HELD(a1, 8);
  FOC_STACK_HELD(a2, 9);
  FOC_STACK_HELD(a3, 10);
  FOC_STACK_HELD(a4, 11);
  FOC_STACK_HELD(a5, 12);
  FOC_STACK_HELD(a6, 13);
  FOC_STACK_HELD(a7, 14);
  register uint32_t cycle __asm__("t6");

  __asm__ volatile("wfi\n\tcsrr %0, mcycle"
                   : "=r"(cycle), "+r"(held_t0), "+r"(held_t1), "+r"(held_t2), "+r"(held_t3),
                     "+r"(held_t4), "+r"(held_t5), "+r"(held_a0), "+r"(held_a1), "+r"(held_a2),
                     "+r"(held_a3), "+r"(held_a4), "+r"(held_a5), "+r"(held_a6), "+r"(held_a7)
                   :
                   : "memory");
  *returned = cycle;

  return FOC_STACK_CHANGED(t0, 1) + FOC_STACK_CHANGED(t1, 2) + FOC_STACK_CHANGED(t2, 3) +
         FOC_STACK_CHANGED(t3, 4) + FOC_STACK_CHANGED(t4, 5) + FOC_STACK_CHANGED(t5, 6) +
         FOC_STACK_CHANGED(a0, 7) + FOC_STACK_CHANGED(a1, 8) + FOC_STACK_CHANGED(a2, 9) +
         FOC_STACK_CHANGED(a3, 10) + FOC_STACK_CHANGED(a4, 11) + FOC_STACK_CHANGED(a5, 12) +
         FOC_STACK_CHANGED(a6, 13) + FOC_STACK_CHANGED(a7, 14);
}

int main(void) {
  foc_init(&foc_state);
  foc_stack_measure.entry_min = ~0u;
  foc_stack_measure.return_min = ~0u;

  // Current-loop source: rising edge, its own vector, MEIE, stacking, MIE
  __asm__ volatile(
      "la t0, foc_stack_vectors\n\t"
      "csrw 0xBC8, t0\n\t"
      "li t0, %0\n\t"
      "csrw 0xBC4, t0\n\t"
      "li t0, %1\n\t"
      "csrw 0xBD0, t0\n\t"
      "li t0, %0\n\t"
      "csrw 0xBC0, t0\n\t"
      "li t0, 0x800\n\t"
      "csrw mie, t0\n\t"
      FOC_STACK_ENABLE
      "csrsi mstatus, 8"
      :
      : "i"(1 << FOC_STACK_SOURCE), "i"(FOC_STACK_PRIORITY << (4 * FOC_STACK_SOURCE))
      : "t0", "memory");

  // The first request must find the thread waiting
  if (read_mcycle() + FOC_STACK_MARGIN > FOC_STACK_REQUEST(0)) foc_stack_measure.late++;

  for (uint32_t step = 0; step < FOC_STEPS; step++) {
    uint32_t returned;

    foc_stack_measure.register_errors += wait_for_step(step, &returned);
    note_range(returned - handler_exit_cycle, &foc_stack_measure.return_min,
               &foc_stack_measure.return_max);
    foc_stack_measure.handler_cycles += handler_exit_cycle - handler_entry_cycle;

    // Each step must be done, and its return made, before the next request
    if (foc_stack_measure.steps != step + 1 ||
        returned + FOC_STACK_MARGIN > FOC_STACK_REQUEST(step + 1))
      foc_stack_measure.late++;
  }
  __asm__ volatile("csrci mstatus, 8");

  return foc_stack_measure.errors == 0 && foc_stack_measure.register_errors == 0 &&
                 foc_stack_measure.late == 0
             ? 1
             : 2;
}
