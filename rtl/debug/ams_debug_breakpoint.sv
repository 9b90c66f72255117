// Breakpoint comparators. Each comparator holds a halfword address and is
// compared with the pc of both fetch slots in ID. A match turns the
// instruction into a breakpoint exception or a debug entry before it issues,
// and when several comparators match the lowest-numbered one decides.
module ams_debug_breakpoint
  import ams_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // CSR access
    input  logic [           11:0]       csr_addr_i,
    output logic                         csr_hit_o,
    output logic [           31:0]       csr_rdata_o,
    input  logic                         csr_we_i,
    input  logic [           31:0]       csr_wdata_i,
    // ID
    input  logic [ISSUE_WIDTH-1:0][31:0] id_pc_i,
    output logic [ISSUE_WIDTH-1:0]       match_o,
    output logic [ISSUE_WIDTH-1:0]       enter_debug_o
);

  localparam int unsigned NumComparators = 4;
  localparam int unsigned ActionLsb = 4;

  logic [NumComparators-1:0][31:1] address_q;
  logic [NumComparators-1:0]       enable_q;
  logic [NumComparators-1:0]       action_q;
  logic                            address_hit;
  logic                            ctrl_hit;

  // CSR decode
  assign address_hit = (csr_addr_i[11:2] == CSR_MBPADDR0[11:2]);
  assign ctrl_hit    = (csr_addr_i == CSR_MBPCTRL);
  assign csr_hit_o   = address_hit || ctrl_hit;

  always_comb begin
    csr_rdata_o = '0;
    if (address_hit) begin
      csr_rdata_o = {address_q[csr_addr_i[1:0]], 1'b0};
    end else if (ctrl_hit) begin
      csr_rdata_o[NumComparators-1:0]        = enable_q;
      csr_rdata_o[ActionLsb+:NumComparators] = action_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      address_q <= '0;
      enable_q  <= '0;
      action_q  <= '0;
    end else if (csr_we_i) begin
      if (address_hit) begin
        address_q[csr_addr_i[1:0]] <= csr_wdata_i[31:1];
      end else if (ctrl_hit) begin
        enable_q <= csr_wdata_i[NumComparators-1:0];
        action_q <= csr_wdata_i[ActionLsb+:NumComparators];
      end
    end
  end

  // Compare
  for (genvar slot = 0; slot < ISSUE_WIDTH; slot++) begin : gen_slot
    logic [NumComparators-1:0] hits;

    for (genvar index = 0; index < NumComparators; index++) begin : gen_compare
      assign hits[index] = enable_q[index] && (address_q[index] == id_pc_i[slot][31:1]);
    end

    assign match_o[slot] = |hits;

    always_comb begin
      enter_debug_o[slot] = 1'b0;
      for (int index = NumComparators - 1; index >= 0; index--) begin
        if (hits[index]) begin
          enter_debug_o[slot] = action_q[index];
        end
      end
    end
  end

endmodule
