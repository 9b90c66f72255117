// Cover points of the PMP check. The checker has no clock, so its points are
// immediate covers and count evaluations rather than cycles.
module ams_pmp_cover
  import ams_pkg::*;
#(
    parameter int unsigned ENTRIES = 16
) (
    input logic  [ENTRIES-1:0][ 7:0] cfg_i,
    input logic  [ENTRIES-1:0][31:0] addr_i,
    input priv_e                     priv_i,
    input logic  [          31:0]    check_addr_i,
    input logic  [           1:0]    check_size_i,
    input logic                      check_exec_i,
    input logic                      check_read_i,
    input logic                      check_write_i,
    input logic  [   ENTRIES-1:0]    match,
    input logic  [   ENTRIES-1:0]    winner
);
  localparam logic [1:0] MODE_TOR = 2'd1;
  localparam logic [1:0] MODE_NA4 = 2'd2;
  localparam logic [1:0] MODE_NAPOT = 2'd3;
  localparam int unsigned LOCK_BIT = 7;
  localparam int unsigned MODE_LSB = 3;
  localparam int unsigned NAPOT_ONES_MAX = 30;

  logic                  checking;
  logic            [1:0] winner_mode;
  logic                  winner_locked;
  logic                  empty_tor;
  logic                  partial_overlap;
  logic            [7:0] napot_ones;
  logic            [33:0] access_first;
  logic            [33:0] access_last;
  logic            [33:0] region_base;
  logic            [33:0] region_top;

  assign checking = check_exec_i || check_read_i || check_write_i;

  // Deciding entry, empty TOR regions, and the bytes of the access against
  // the deciding TOR region
  always_comb begin
    winner_mode     = '0;
    winner_locked   = 1'b0;
    empty_tor       = 1'b0;
    partial_overlap = 1'b0;
    napot_ones      = '0;
    access_first    = 34'(check_addr_i);
    access_last     = 34'(check_addr_i) + (34'd1 << check_size_i) - 34'd1;
    region_base     = '0;
    region_top      = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (winner[entry]) begin
        winner_mode   = cfg_i[entry][MODE_LSB+:2];
        winner_locked = cfg_i[entry][LOCK_BIT];
        if (winner_mode == MODE_TOR) begin
          region_base     = (entry == 0) ? 34'd0 : {addr_i[entry-1], 2'b00};
          region_top      = {addr_i[entry], 2'b00};
          partial_overlap = access_last >= region_top || access_first < region_base;
        end
        if (winner_mode == MODE_NAPOT) begin
          for (int unsigned bit_index = 0; bit_index < 32; bit_index++) begin
            if (addr_i[entry][bit_index] && napot_ones == 8'(bit_index)) begin
              napot_ones = 8'(bit_index + 1);
            end
          end
        end
      end
      if (entry > 0 && cfg_i[entry][MODE_LSB+:2] == MODE_TOR && addr_i[entry-1] >= addr_i[entry]) begin
        empty_tor = 1'b1;
      end
    end
  end

  logic [7:0] sampled_ones;

  covergroup cg_pmp_napot_size;
    napot_trailing_ones: coverpoint sampled_ones {bins ones[] = {[0 : NAPOT_ONES_MAX]};}
  endgroup

  cg_pmp_napot_size napot_size = new();

  always_comb begin
    if (checking && winner_mode == MODE_NAPOT) begin
      sampled_ones = napot_ones;
      napot_size.sample();
    end else begin
      sampled_ones = '0;
    end
  end

  always_comb begin
    if (checking) begin
      // Deciding entry by mode and lock
      tor_unlocked : cover ((|winner) && winner_mode == MODE_TOR && !winner_locked);
      tor_locked : cover ((|winner) && winner_mode == MODE_TOR && winner_locked);
      na4_unlocked : cover ((|winner) && winner_mode == MODE_NA4 && !winner_locked);
      na4_locked : cover ((|winner) && winner_mode == MODE_NA4 && winner_locked);
      napot_unlocked : cover ((|winner) && winner_mode == MODE_NAPOT && !winner_locked);
      napot_locked : cover ((|winner) && winner_mode == MODE_NAPOT && winner_locked);

      // Regions
      overlapping_regions : cover (!$onehot0(match));
      partial_overlap_lowest_match : cover ((|winner) && winner_mode == MODE_TOR && partial_overlap);
      tor_base_at_or_above_top : cover (empty_tor);

      // Privilege and access type
      machine_exec : cover (priv_i == PRIV_M && check_exec_i);
      machine_read : cover (priv_i == PRIV_M && check_read_i);
      machine_write : cover (priv_i == PRIV_M && check_write_i);
      user_exec : cover (priv_i == PRIV_U && check_exec_i);
      user_read : cover (priv_i == PRIV_U && check_read_i);
      user_write : cover (priv_i == PRIV_U && check_write_i);
    end
  end
endmodule

bind ams_pmp ams_pmp_cover #(.ENTRIES(ENTRIES)) u_pmp_cover (.*);
