// Cover points of the delayed lockstep, at the block's ports
module ams_lockstep_cover (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       core_rst_ni,
    input logic       lockstep_error_o,
    input logic [7:0] lockstep_groups_o,
    input logic       lockstep_clear_i,
    input logic       lockstep_test_i,
    input logic       lockstep_test_fail_o
);
  default clocking @(posedge clk_i);
  endclocking

  // A group raised by a difference of the harts, with no test compare in
  // the two cycles before it
  fetch_group_differs : cover property (disable iff (!rst_ni)
      $rose(lockstep_groups_o[0]) && !$past(lockstep_test_i, 1)
      && !$past(lockstep_test_i, 2));
  itcm_data_group_differs : cover property (disable iff (!rst_ni)
      $rose(lockstep_groups_o[1]) && !$past(lockstep_test_i, 1)
      && !$past(lockstep_test_i, 2));
  dtcm_data_group_differs : cover property (disable iff (!rst_ni)
      $rose(lockstep_groups_o[2]) && !$past(lockstep_test_i, 1)
      && !$past(lockstep_test_i, 2));
  ecc_group_differs : cover property (disable iff (!rst_ni)
      $rose(lockstep_groups_o[3]) && !$past(lockstep_test_i, 1)
      && !$past(lockstep_test_i, 2));
  peripheral_group_differs : cover property (disable iff (!rst_ni)
      $rose(lockstep_groups_o[4]) && !$past(lockstep_test_i, 1)
      && !$past(lockstep_test_i, 2));
  debug_group_differs : cover property (disable iff (!rst_ni)
      $rose(lockstep_groups_o[5]) && !$past(lockstep_test_i, 1)
      && !$past(lockstep_test_i, 2));
  status_group_differs : cover property (disable iff (!rst_ni)
      $rose(lockstep_groups_o[6]) && !$past(lockstep_test_i, 1)
      && !$past(lockstep_test_i, 2));
  register_file_group_differs : cover property (disable iff (!rst_ni)
      $rose(lockstep_groups_o[7]) && !$past(lockstep_test_i, 1)
      && !$past(lockstep_test_i, 2));

  // Self-test held for the whole walk of 348 compares and passed
  self_test_walk_completed : cover property (disable iff (!rst_ni)
      lockstep_test_i [* 348] ##1 !lockstep_test_i ##1 !lockstep_test_fail_o && lockstep_error_o
      && (&lockstep_groups_o));

  // Clears: one with the error set, and one at the edge at which a
  // difference sets its groups, so that the error stays
  clear_with_error_set : cover property (disable iff (!rst_ni)
      lockstep_clear_i && lockstep_error_o ##1 !lockstep_error_o);
  clear_meets_difference : cover property (disable iff (!rst_ni)
      lockstep_clear_i && !$past(lockstep_test_i) ##1 lockstep_error_o);

  // Resets with the error set
  core_reset_with_error_set : cover property (disable iff (!rst_ni)
      lockstep_error_o && $fell(core_rst_ni));
  system_reset_with_error_set : cover property (lockstep_error_o && rst_ni ##1 !rst_ni);
endmodule

bind ams_top ams_lockstep_cover u_lockstep_cover (.*);
