// Float CSRs: fflags and frm, and fcsr as both of them. A stacked mret
// restores fcsr from its frame.
module ams_csr_float
  import ams_pkg::*;
  import ams_fpu_pkg::*;
#(
    localparam int unsigned FCSR_W = FRM_W + FFLAGS_W
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    en_i,
    input  logic       [      11:0] addr_i,
    input  logic                    we_i,
    input  logic       [FCSR_W-1:0] wdata_i,
    input  fpu_flags_t              flags_set_i,
    input  logic                    restore_i,
    input  logic       [FCSR_W-1:0] restore_fcsr_i,
    output logic       [      31:0] rdata_o,
    output logic       [ FRM_W-1:0] frm_o,
    output fpu_flags_t              fflags_o
);

  localparam int unsigned FCSR_FRM_LSB = FFLAGS_W;

  fpu_flags_t             fflags_q;
  fpu_flags_t             fflags_d;
  logic       [FRM_W-1:0] frm_q;
  logic                   we_fflags;
  logic                   we_frm;
  logic                   we_fcsr;

  assign we_fflags = we_i && (addr_i == CSR_FFLAGS);
  assign we_frm    = we_i && (addr_i == CSR_FRM);
  assign we_fcsr   = we_i && (addr_i == CSR_FCSR);

  // Read
  always_comb begin
    rdata_o = '0;
    unique case (addr_i)
      CSR_FFLAGS: rdata_o[FFLAGS_W-1:0] = fflags_q;
      CSR_FRM:    rdata_o[FRM_W-1:0] = frm_q;
      default:    rdata_o[FCSR_FRM_LSB+FRM_W-1:0] = {frm_q, fflags_q};
    endcase
  end

  // A float op that commits with the write is younger than it, so its flags
  // go on top of the written value
  always_comb begin
    fflags_d = fflags_q;
    if (we_fflags || we_fcsr) begin
      fflags_d = wdata_i[FFLAGS_W-1:0];
    end
    if (restore_i) begin
      fflags_d = restore_fcsr_i[FFLAGS_W-1:0];
    end
    if (en_i) begin
      fflags_d = fflags_d | flags_set_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fflags_q <= '0;
    end else begin
      fflags_q <= fflags_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frm_q <= '0;
    end else if (restore_i) begin
      frm_q <= restore_fcsr_i[FCSR_FRM_LSB+:FRM_W];
    end else if (we_frm) begin
      frm_q <= wdata_i[FRM_W-1:0];
    end else if (we_fcsr) begin
      frm_q <= wdata_i[FCSR_FRM_LSB+:FRM_W];
    end
  end

  assign frm_o    = frm_q;
  assign fflags_o = fflags_q;

endmodule
