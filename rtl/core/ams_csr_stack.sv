// mstack CSR
module ams_csr_stack
  import ams_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       we_i,
    input  logic [2:0] wdata_i,
    // Trap of this cycle
    input  logic       trap_i,
    input  logic       interrupt_i,
    // Failed frame
    input  logic       fail_i,
    input  logic       fail_pframe_i,
    // Returning mret and the frame's bits
    input  logic       mret_i,
    input  logic       restore_i,
    input  logic       restore_frame_i,
    input  logic       restore_pframe_i,
    output logic [2:0] rdata_o,
    output logic       enable_o,
    output logic       frame_o,
    output logic       take_o,
    output logic       written_frame_o,
    output logic       written_pframe_o
);

  logic en_q;
  logic frame_q;
  logic pframe_q;
  logic written_en;
  logic written_frame;
  logic written_pframe;

  // A write in the take cycle is applied before the take, as for mstatus,
  // because the take must see the written bits.
  always_comb begin
    written_en     = en_q;
    written_frame  = frame_q;
    written_pframe = pframe_q;
    if (we_i) begin
      written_en     = wdata_i[MSTACK_EN_BIT];
      written_frame  = wdata_i[MSTACK_FRAME_BIT];
      written_pframe = wdata_i[MSTACK_PFRAME_BIT];
    end
  end

  assign take_o = trap_i && interrupt_i && written_en;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      en_q <= 1'b0;
    end else if (we_i) begin
      en_q <= written_en;
    end
  end

  // FRAME and PFRAME, left alone by a chain or a debug entry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_q  <= 1'b0;
      pframe_q <= 1'b0;
    end else if (take_o) begin
      frame_q  <= 1'b1;
      pframe_q <= 1'b0;
    end else if (trap_i) begin
      frame_q  <= 1'b0;
      pframe_q <= written_frame;
    end else if (fail_i) begin
      frame_q  <= 1'b0;
      pframe_q <= fail_pframe_i;
    end else if (mret_i && restore_i) begin
      frame_q  <= restore_frame_i;
      pframe_q <= restore_pframe_i;
    end else if (mret_i) begin
      frame_q <= pframe_q;
    end else if (we_i) begin
      frame_q  <= written_frame;
      pframe_q <= written_pframe;
    end
  end

  always_comb begin
    rdata_o                    = '0;
    rdata_o[MSTACK_EN_BIT]     = en_q;
    rdata_o[MSTACK_FRAME_BIT]  = frame_q;
    rdata_o[MSTACK_PFRAME_BIT] = pframe_q;
  end

  assign enable_o         = en_q;
  assign frame_o          = frame_q;
  assign written_frame_o  = written_frame;
  assign written_pframe_o = written_pframe;

endmodule
