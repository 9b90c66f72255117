// The frame tracker's PMP store result taken from the frame sequencer's two
// PMP units. The tracker's own result is cut free, and this assumption gives
// it the value of the hart's units for a write due on a good base whenever
// their inputs are exactly those of the two units in
// ams_stack_frame_pmp_equal_props. The frame_pmp_equal task proves that the
// tracker's circuit has that value there. Elsewhere the result stays free,
// and the tracker does not use it.
module ams_stack_frame_pmp_shared_env
  import ams_pkg::*;
#(
    parameter int unsigned PMP_ENTRIES = 16
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    // Tracker
    input logic  [PMP_ENTRIES-1:0][ 7:0] track_cfg_i,
    input logic  [PMP_ENTRIES-1:0][31:0] track_pmp_addr_i,
    input logic  [           31:0]       track_write_addr_i,
    input logic                          track_write_due_i,
    input logic                          track_good_now_i,
    input logic                          track_write_allowed_i,
    // Sequencer's unit of the low word
    input logic  [PMP_ENTRIES-1:0][ 7:0] low_cfg_i,
    input logic  [PMP_ENTRIES-1:0][31:0] low_pmp_addr_i,
    input priv_e                         low_priv_i,
    input logic  [           31:0]       low_check_addr_i,
    input logic  [            1:0]       low_check_size_i,
    input logic                          low_check_exec_i,
    input logic                          low_check_read_i,
    input logic                          low_check_write_i,
    input logic                          low_allow_i,
    // Sequencer's unit of the high word
    input logic  [PMP_ENTRIES-1:0][ 7:0] high_cfg_i,
    input logic  [PMP_ENTRIES-1:0][31:0] high_pmp_addr_i,
    input priv_e                         high_priv_i,
    input logic  [           31:0]       high_check_addr_i,
    input logic  [            1:0]       high_check_size_i,
    input logic                          high_check_exec_i,
    input logic                          high_check_read_i,
    input logic                          high_check_write_i,
    input logic                          high_allow_i
);

  logic started;

  ams_formal_reset u_reset (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .started_o(started)
  );

  // Same inputs as the proved units
  logic low_same;
  logic high_same;

  assign low_same = low_cfg_i == track_cfg_i
      && low_pmp_addr_i == track_pmp_addr_i
      && low_priv_i == PRIV_M
      && low_check_addr_i == {track_write_addr_i[31:3], 1'b0, 2'b00}
      && low_check_size_i == SIZE_WORD
      && !low_check_exec_i
      && !low_check_read_i
      && low_check_write_i;

  assign high_same = high_cfg_i == track_cfg_i
      && high_pmp_addr_i == track_pmp_addr_i
      && high_priv_i == PRIV_M
      && high_check_addr_i == {track_write_addr_i[31:3], 1'b1, 2'b00}
      && high_check_size_i == SIZE_WORD
      && !high_check_exec_i
      && !high_check_read_i
      && high_check_write_i;

  always_comb begin
    if (started && track_write_due_i && track_good_now_i && low_same && high_same) begin
      track_pmp_from_hart : assume (track_write_allowed_i == (low_allow_i && high_allow_i));
    end
  end

endmodule
