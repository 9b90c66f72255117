// Lockstep unit rules: delay lines, detection at t + 4, clear and self-test
module ams_lockstep_checker
  import ams_pkg::*;
  import ams_lockstep_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       hart_rst_ni,
    input logic                       hart_block_i,
    input logic                       checker_rst_no,
    input core_in_t                   main_in_i,
    input core_in_t                   checker_in_o,
    input core_out_t                  main_out_i,
    input core_out_t                  checker_out_i,
    input logic                       clear_i,
    input logic                       test_i,
    input logic                       error_o,
    input logic      [    GROUPS-1:0] groups_o,
    input logic                       test_fail_o,
    input core_out_t                  main_cmp,
    input core_out_t                  checker_cmp,
    input logic      [CORE_OUT_W-1:0] test_flip
);

  localparam int unsigned WIDE = 512;
  localparam int unsigned WALK_LENGTH = $bits(group_ecc_t);

  // Payload fields zeroed where the main hart's valid for them is low
  function automatic core_out_t qualified(core_out_t value, core_out_t main);
    core_out_t result;
    result = value;
    if (!main.fetch.req.req || !main.fetch.req.even_en) result.fetch.req.even_addr = '0;
    if (!main.fetch.req.req || !main.fetch.req.odd_en) result.fetch.req.odd_addr = '0;
    if (!main.itcm_data.req.req) result.itcm_data.req.addr = '0;
    if (!main.itcm_data.req.req || !main.itcm_data.req.we) result.itcm_data.req.wdata = '0;
    if (!main.dtcm_data.req.req) result.dtcm_data.req.addr = '0;
    if (!main.dtcm_data.req.req || !main.dtcm_data.req.we) result.dtcm_data.req.wdata = '0;
    if (!main.ecc.itcm_fetch_even.valid)
      result.ecc.itcm_fetch_even = '{valid: value.ecc.itcm_fetch_even.valid, default: '0};
    if (!main.ecc.itcm_fetch_odd.valid)
      result.ecc.itcm_fetch_odd = '{valid: value.ecc.itcm_fetch_odd.valid, default: '0};
    if (!main.ecc.itcm_data.valid)
      result.ecc.itcm_data = '{valid: value.ecc.itcm_data.valid, default: '0};
    if (!main.ecc.dtcm_data.valid)
      result.ecc.dtcm_data = '{valid: value.ecc.dtcm_data.valid, default: '0};
    if (!main.periph.req.valid) begin
      result.periph.req = '{valid: value.periph.req.valid, size: SIZE_BYTE, default: '0};
    end
    if (!main.periph.req.valid || !main.periph.req.write) result.periph.req.wdata = '0;
    if (!main.debug.reg_done) result.debug.reg_rdata = '0;
    for (int port = 0; port < 2; port++) begin
      if (!main.regfile.we[port]) begin
        result.regfile.waddr[port] = '0;
        result.regfile.wdata[port] = '0;
      end
    end
    return result;
  endfunction

  // Arms assign rather than return, which line coverage counts
  function automatic int unsigned group_size(int unsigned group);
    int unsigned size;
    case (group)
      0: size = $bits(group_fetch_t);
      1, 2: size = $bits(group_tcm_t);
      3: size = $bits(group_ecc_t);
      4: size = $bits(group_periph_t);
      5: size = $bits(group_debug_t);
      6: size = $bits(group_status_t);
      default: size = $bits(group_regfile_t);
    endcase
    return size;
  endfunction

  function automatic logic [WIDE-1:0] group_bits(core_out_t value, int unsigned group);
    logic [WIDE-1:0] bits;
    case (group)
      0: bits = WIDE'(value.fetch);
      1: bits = WIDE'(value.itcm_data);
      2: bits = WIDE'(value.dtcm_data);
      3: bits = WIDE'(value.ecc);
      4: bits = WIDE'(value.periph);
      5: bits = WIDE'(value.debug);
      6: bits = WIDE'(value.status);
      default: bits = WIDE'(value.regfile);
    endcase
    return bits;
  endfunction

  // Cycles since the release of rst_ni, saturating
  logic [2:0] age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else if (age_q != '1) begin
      age_q <= age_q + 3'd1;
    end
  end

  // Main hart's outputs two cycles back, beside the checker hart's of now
  core_out_t main_history_1_q;
  core_out_t main_history_2_q;

  always_ff @(posedge clk_i) begin
    main_history_1_q <= main_out_i;
    main_history_2_q <= main_history_1_q;
  end

  // Checker side as the compare takes it for main cycle t, seen in t + 2:
  // blocked with the main hart's block of cycle t, or while the checker
  // hart's reset (the hart reset of t and t + 1) clears the register
  logic      [1:0] block_history_q;
  logic      [1:0] reset_history_q;
  logic            checker_blocked_c;
  core_out_t       checker_side_c;

  always_ff @(posedge clk_i) begin
    block_history_q <= {block_history_q[0], hart_block_i};
    reset_history_q <= {reset_history_q[0], hart_rst_ni};
  end

  assign checker_blocked_c = block_history_q[1] || !(&reset_history_q);
  assign checker_side_c    = checker_blocked_c ? blocked_out() : checker_out_i;

  // Difference of main(t) and checker(t + 2), seen in t + 2. Samples from
  // before the release of rst_ni never count.
  core_out_t seen_diff_c;
  core_out_t compare_diff_q;

  assign seen_diff_c = age_q >= 3'd2 ? qualified(
      main_history_2_q, main_history_2_q
  ) ^ qualified(
      checker_side_c, main_history_2_q
  ) : '0;

  always_ff @(posedge clk_i) begin
    compare_diff_q <= seen_diff_c;
  end

  // Test compares and their count
  logic        test_active_q;
  int unsigned test_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      test_active_q <= 1'b0;
      test_count_q  <= 0;
    end else begin
      test_active_q <= test_i;
      test_count_q  <= test_active_q ? test_count_q + 1 : 0;
    end
  end

  // What the compare of this cycle must find, group by group
  logic [GROUPS-1:0] compare_result_c;
  logic [GROUPS-1:0] seen_group_c;
  logic              test_fail_cause_c;

  always_comb begin
    for (int unsigned group = 0; group < GROUPS; group++) begin
      logic [WIDE-1:0] walk_bit;
      walk_bit = test_active_q ? WIDE'(1) << (test_count_q % group_size(group)) : '0;
      compare_result_c[group] = |(group_bits(compare_diff_q, group) ^ walk_bit);
      seen_group_c[group] = |group_bits(seen_diff_c, group);
    end
  end

  assign test_fail_cause_c = test_active_q &&
      (!(&compare_result_c) || (!test_i && test_count_q < WALK_LENGTH - 1));

  // Delay lines
  assert property (@(posedge clk_i) disable iff (!rst_ni) age_q >= 3'd2 |-> checker_in_o === $past(
      main_in_i, 2
  ))
  else $error("input delay line is not two cycles");

  assert property (@(posedge clk_i) disable iff (!rst_ni) age_q >= 3'd3 |-> main_cmp === $past(
      main_out_i, 3
  ))
  else $error("main output line is not three cycles");

  assert property (@(posedge clk_i) disable iff (!rst_ni) age_q >= 3'd3 |-> checker_cmp === $past(
      checker_side_c
  ))
  else $error("checker output register is not one cycle, or not blocked with the hart");

  assert property (@(posedge clk_i) disable iff (!rst_ni) age_q >= 3'd2 && !checker_rst_no |=>
    checker_cmp == blocked_out())
  else $error("checker side not blocked while the checker hart is in reset");

  // Checker hart reset
  assert property (@(posedge clk_i) !rst_ni |-> !checker_rst_no)
  else $error("checker hart out of reset during rst_ni");

  assert property (@(posedge clk_i) disable iff (!rst_ni) age_q < 3'd2 |-> !checker_rst_no)
  else $error("checker hart released before its reset line refilled");

  assert property (@(posedge clk_i) disable iff (!rst_ni) age_q >= 3'd2 |-> checker_rst_no == $past(
      hart_rst_ni, 2
  ))
  else $error("checker hart reset is not the hart reset two cycles late");

  // Reset values, sampled at the falling edge: a simulation that starts in
  // reset sees no reset edge, so the flops clear only at the first rising one
  assert property (@(negedge clk_i) !rst_ni |-> !error_o && groups_o == '0 && !test_fail_o)
  else $error("lockstep flags set during rst_ni");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {error_o, groups_o, test_fail_o, checker_rst_no}
  ))
  else $error("lockstep output unknown");

  // Error and flags
  assert property (@(posedge clk_i) disable iff (!rst_ni) error_o == |groups_o)
  else $error("error does not match the group flags");

  for (genvar group = 0; group < GROUPS; group++) begin : gen_group
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      seen_group_c[group] ##1 !test_active_q |-> ##1 groups_o[group] && error_o)
    else $error("group %0d difference not flagged four cycles later", group);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      compare_result_c[group] |=> groups_o[group])
    else $error("group %0d compare did not set its flag", group);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(groups_o[group] && !clear_i) && !compare_result_c[group] |=> !groups_o[group])
    else $error("group %0d flag rose without a difference or a test compare", group);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      groups_o[group] && !clear_i |=> groups_o[group])
    else $error("group %0d flag fell without a clear", group);

    assert property (@(posedge clk_i) disable iff (!rst_ni) test_active_q |-> group_bits(
        core_out_t'(test_flip), group
    ) == WIDE'(1) << (test_count_q % group_size(
        group
    )))
    else $error("group %0d walking bit is not at test compare mod width", group);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |=> groups_o == $past(
      compare_result_c
  ))
  else $error("clear did not leave exactly the groups of the compare at its edge");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !test_active_q |-> test_flip == '0)
  else $error("bit inverted outside a test compare");

  // Self-test fail flag
  assert property (@(posedge clk_i) disable iff (!rst_ni) test_i && !test_active_q |=> !test_fail_o)
  else $error("test fail not cleared by a new test");

  assert property (@(posedge clk_i) disable iff (!rst_ni) test_fail_cause_c |=> test_fail_o)
  else $error("test fail not set by a failed test compare or a short test");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !test_fail_o && !test_fail_cause_c |=> !test_fail_o)
  else $error("test fail set without a cause");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    test_fail_o && !(test_i && !test_active_q) |=> test_fail_o)
  else $error("test fail fell without a new test");

endmodule
