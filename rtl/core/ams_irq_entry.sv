// Interrupt entry after the take in WB. The redirect names a vector table
// entry, fetch reads the handler address from it, and slave slots are held
// off until the handler issues, or until the frame check cycle of a stacked
// entry. A bad entry traps as an instruction access fault through the trap
// inputs of the CSR file, and so does the frame fault of a stacked entry as
// a store access fault.
module ams_irq_entry
  import ams_pkg::*;
  import ams_backend_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        freeze_i,
    input  logic        redirect_i,
    input  logic        redirect_irq_i,
    input  logic [31:0] redirect_target_i,
    input  logic        vector_done_i,
    input  logic        vector_fault_i,
    input  logic        vector_ecc_i,
    input  logic        wb_trap_i,
    input  logic [ 4:0] wb_trap_cause_i,
    input  logic [31:0] wb_trap_tval_i,
    input  logic        wb_ecc_uncorrectable_i,
    input  logic        slot_hold_i,
    input  logic        periph_stall_i,
    input  logic        stack_save_i,
    input  logic        frame_fault_i,
    input  logic [31:0] frame_fault_tval_i,
    output logic        csr_trap_o,
    output logic [ 4:0] csr_trap_cause_o,
    output logic [31:0] csr_trap_tval_o,
    output logic        csr_vector_fault_o,
    output logic        vector_fault_o,
    output logic        ecc_uncorrectable_o,
    output logic        slot_hold_o,
    output logic        entry_busy_o
);

  logic        stage_en;
  logic        vector_fault;
  logic [31:0] vector_entry_q;
  logic [ 2:0] irq_window_q;

  assign stage_en = !freeze_i;

  // The vector read comes back in the third cycle after the redirect, long
  // before anything can commit or trap again, so a bad entry reuses the trap
  // inputs of the CSR file in that cycle.
  assign vector_fault = stage_en && vector_done_i && vector_fault_i;

  always_comb begin
    csr_trap_o       = wb_trap_i;
    csr_trap_cause_o = wb_trap_cause_i;
    csr_trap_tval_o  = wb_trap_tval_i;
    if (vector_fault) begin
      csr_trap_cause_o = EXC_INSTR_ACCESS;
      csr_trap_tval_o  = vector_entry_q;
    end else if (frame_fault_i) begin
      csr_trap_cause_o = EXC_STORE_ACCESS;
      csr_trap_tval_o  = frame_fault_tval_i;
    end
  end

  assign csr_vector_fault_o  = vector_fault || frame_fault_i;
  assign vector_fault_o      = vector_fault;
  assign ecc_uncorrectable_o = wb_ecc_uncorrectable_i || (vector_fault && vector_ecc_i);

  // Vector table entry of the entry in progress, for mtval
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vector_entry_q <= '0;
    end else if (stage_en && redirect_i && redirect_irq_i) begin
      vector_entry_q <= redirect_target_i;
    end
  end

  // Slots are held off from the take to the handler's issue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_window_q <= '0;
    end else if (stage_en && redirect_i && redirect_irq_i) begin
      irq_window_q <= 3'(IRQ_ENTRY_CYCLES);
    end else if (irq_window_q != '0) begin
      irq_window_q <= irq_window_q - 1'b1;
    end
  end

  // A take due during a peripheral wait happens in the response cycle, so
  // slots are held only from then on
  assign slot_hold_o  = (slot_hold_i && !periph_stall_i) || (irq_window_q != '0) || stack_save_i;
  assign entry_busy_o = (irq_window_q != '0) || stack_save_i;

endmodule
