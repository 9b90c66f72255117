// Cover points of the AXI4 slave port

// Burst classes of both address channels
module ams_axi_slave_cover (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       s_axi_awvalid_i,
    input logic       s_axi_awready_o,
    input logic [7:0] s_axi_awlen_i,
    input logic [2:0] s_axi_awsize_i,
    input logic [1:0] s_axi_awburst_i,
    input logic       s_axi_arvalid_i,
    input logic       s_axi_arready_o,
    input logic [7:0] s_axi_arlen_i,
    input logic [2:0] s_axi_arsize_i,
    input logic [1:0] s_axi_arburst_i
);
  covergroup cg_slave_write_burst @(posedge clk_i);
    write_type: coverpoint s_axi_awburst_i iff (rst_ni && s_axi_awvalid_i && s_axi_awready_o) {
      bins fixed = {0}; bins incr = {1}; bins wrap = {2}; bins reserved = {3};
    }
    write_size: coverpoint s_axi_awsize_i iff (rst_ni && s_axi_awvalid_i && s_axi_awready_o) {
      bins bytes_1 = {0}; bins bytes_2 = {1}; bins bytes_4 = {2}; bins bytes_8 = {3};
      bins above_8 = {[4 : 7]};
    }
    write_length: coverpoint s_axi_awlen_i iff (rst_ni && s_axi_awvalid_i && s_axi_awready_o) {
      bins single = {0}; bins up_to_16 = {[1 : 15]}; bins up_to_255 = {[16 : 254]};
      bins beats_256 = {255};
    }
  endgroup

  covergroup cg_slave_read_burst @(posedge clk_i);
    read_type: coverpoint s_axi_arburst_i iff (rst_ni && s_axi_arvalid_i && s_axi_arready_o) {
      bins fixed = {0}; bins incr = {1}; bins wrap = {2}; bins reserved = {3};
    }
    read_size: coverpoint s_axi_arsize_i iff (rst_ni && s_axi_arvalid_i && s_axi_arready_o) {
      bins bytes_1 = {0}; bins bytes_2 = {1}; bins bytes_4 = {2}; bins bytes_8 = {3};
      bins above_8 = {[4 : 7]};
    }
    read_length: coverpoint s_axi_arlen_i iff (rst_ni && s_axi_arvalid_i && s_axi_arready_o) {
      bins single = {0}; bins up_to_16 = {[1 : 15]}; bins up_to_255 = {[16 : 254]};
      bins beats_256 = {255};
    }
  endgroup

  cg_slave_write_burst write_bursts = new();
  cg_slave_read_burst read_bursts = new();
endmodule

// Write beats
module ams_axi_slave_write_cover
  import ams_pkg::*;
  import ams_axi_slave_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        open_q,
    input logic        head_valid,
    input beat_state_e state_q,
    input target_e     target,
    input logic        full,
    input logic        empty_strobe,
    input logic        snoop_hit,
    input logic        corrected,
    input logic        uncorrectable
);
  logic issuing;

  assign issuing = state_q == BEAT_ISSUE && head_valid && target != TARGET_NONE;

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  full_strobe_beat : cover property (issuing && full);
  partial_strobe_beat : cover property (issuing && !full && !empty_strobe);
  empty_strobe_beat : cover property (issuing && empty_strobe);
  write_beat_outside_tcms : cover property (state_q == BEAT_ISSUE && head_valid && target == TARGET_NONE);
  // The snoop is registered, so a write in the return cycle shows in the
  // first write cycle
  held_word_written_in_return_cycle :
  cover property (state_q == BEAT_WRITE && $past(state_q) == BEAT_READ && snoop_hit);
  held_word_written_while_waiting : cover property (state_q == BEAT_WRITE && snoop_hit);
  partial_write_corrected : cover property (state_q == BEAT_READ && corrected);
  partial_write_uncorrectable : cover property (state_q == BEAT_READ && uncorrectable);
  reset_in_write_burst :
  cover property (@(posedge clk_i) disable iff (1'b0) !rst_ni && $past(rst_ni) && $past(open_q));
endmodule

// Read beats
module ams_axi_slave_read_cover
  import ams_pkg::*;
  import ams_axi_slave_pkg::*;
(
    input logic    clk_i,
    input logic    rst_ni,
    input logic    open_q,
    input logic    issue,
    input target_e target,
    input logic    from_tcm,
    input logic    corrected,
    input logic    uncorrectable
);
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  read_beat_outside_tcms : cover property (issue && target == TARGET_NONE);
  read_corrected : cover property (from_tcm && corrected);
  read_uncorrectable : cover property (from_tcm && uncorrectable);
  reset_in_read_burst :
  cover property (@(posedge clk_i) disable iff (1'b0) !rst_ni && $past(rst_ni) && $past(open_q));
endmodule

bind ams_axi_slave ams_axi_slave_cover u_axi_slave_cover (.*);
bind ams_axi_slave_write ams_axi_slave_write_cover u_axi_slave_write_cover (.*);
bind ams_axi_slave_read ams_axi_slave_read_cover u_axi_slave_read_cover (.*);
