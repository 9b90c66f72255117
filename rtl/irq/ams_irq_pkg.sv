// Interrupt controller definitions
package ams_irq_pkg;

  // Sizes
  localparam int unsigned IRQ_MAX = 64;
  localparam int unsigned IRQ_ID_W = 6;
  localparam int unsigned IRQ_PRIO_W = 4;
  localparam int unsigned IRQ_GROUP_SIZE = 8;
  localparam int unsigned IRQ_PRIO_PER_CSR = 8;

  // mirqlevel fields
  localparam int unsigned LEVEL_CURRENT_LSB = 0;
  localparam int unsigned LEVEL_SAVED_LSB = 4;

  // mirqvec base field
  localparam int unsigned VEC_BASE_LSB = 2;
  localparam int unsigned VEC_BASE_W = 30;

  // One contender in the priority tree. Priority 0 marks a source that does
  // not request, so no separate valid bit is carried.
  typedef struct packed {
    logic [IRQ_PRIO_W-1:0] prio;
    logic [IRQ_ID_W-1:0]   id;
  } irq_cand_t;

endpackage
