// Cover points of the load-store unit
module ams_lsu_cover
  import ams_pkg::*;
#(
    localparam int unsigned MEM_OP_W = 87
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  en_i,
    input logic                  ex_valid_i,
    input mem_size_e             ex_size_i,
    input logic       [    31:0] ex_addr_i,
    input logic                  ex_fault_o,
    input logic                  mem_kill_i,
    input logic                  mem_corrected,
    input logic                  mem_uncorrectable,
    input logic                  mem_itcm_snoop_hit,
    input logic                  mem_dtcm_snoop_hit,
    input logic       [MEM_OP_W-1:0] mem_op_q
);
  // Same layout as the MEM stage register of the unit
  typedef struct packed {
    logic                   valid;
    logic                   periph;
    logic                   store;
    logic                   itcm;
    mem_size_e              size;
    logic                   unsigned_load;
    logic [2:0]             offset;
    logic [TCM_WORD_AW-1:0] word_addr;
    logic [31:2]            addr;
    priv_e                  priv;
    logic [31:0]            store_data;
  } mem_op_t;

  mem_op_t mem_op;
  logic    mem_taken;
  logic    hole_low;
  logic    hole_between;
  logic    hole_high;

  assign mem_op       = mem_op_t'(mem_op_q);
  assign mem_taken    = en_i && mem_op.valid;
  assign hole_low     = ex_addr_i < 32'h4000_0000;
  assign hole_between = ex_addr_i >= ITCM_BASE + ITCM_BYTES && ex_addr_i < DTCM_BASE;
  assign hole_high    = ex_addr_i >= DTCM_BASE + DTCM_BYTES;

  // Size and offset of every access that reaches MEM, by TCM
  logic [5:0] sampled_access;

  covergroup cg_lsu_alignment;
    access: coverpoint sampled_access {
      bins dtcm_byte[] = {[6'b0_00_000 : 6'b0_00_111]};
      bins dtcm_half[] = {6'b0_01_000, 6'b0_01_010, 6'b0_01_100, 6'b0_01_110};
      bins dtcm_word[] = {6'b0_10_000, 6'b0_10_100};
      bins itcm_byte[] = {[6'b1_00_000 : 6'b1_00_111]};
      bins itcm_half[] = {6'b1_01_000, 6'b1_01_010, 6'b1_01_100, 6'b1_01_110};
      bins itcm_word[] = {6'b1_10_000, 6'b1_10_100};
    }
  endgroup

  cg_lsu_alignment alignment = new();

  always @(posedge clk_i) begin
    if (rst_ni && mem_taken) begin
      sampled_access = {mem_op.itcm, mem_op.size, mem_op.offset};
      alignment.sample();
    end
  end

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Misaligned cases
  half_at_offset_1 : cover property (ex_valid_i && ex_size_i == SIZE_HALF && ex_addr_i[1:0] == 2'd1);
  half_at_offset_3 : cover property (ex_valid_i && ex_size_i == SIZE_HALF && ex_addr_i[1:0] == 2'd3);
  word_at_offset_1 : cover property (ex_valid_i && ex_size_i == SIZE_WORD && ex_addr_i[1:0] == 2'd1);
  word_at_offset_2 : cover property (ex_valid_i && ex_size_i == SIZE_WORD && ex_addr_i[1:0] == 2'd2);
  word_at_offset_3 : cover property (ex_valid_i && ex_size_i == SIZE_WORD && ex_addr_i[1:0] == 2'd3);

  // Holes of the map
  hole_below_peripherals : cover property (ex_fault_o && hole_low);
  hole_between_tcms : cover property (ex_fault_o && hole_between);
  hole_above_dtcm : cover property (ex_fault_o && hole_high);

  // Errors
  load_corrected : cover property (mem_taken && !mem_op.store && mem_corrected);
  load_uncorrectable : cover property (mem_taken && !mem_op.store && mem_uncorrectable);
  store_read_corrected : cover property (mem_taken && mem_op.store && mem_corrected);
  store_read_uncorrectable : cover property (mem_taken && mem_op.store && mem_uncorrectable);

  // Stores held in MEM
  store_killed_in_mem : cover property (mem_taken && mem_op.store && mem_kill_i);
  store_held_word_snooped : cover property (!en_i && mem_op.valid && mem_op.store
                                     && (mem_itcm_snoop_hit || mem_dtcm_snoop_hit));
endmodule

bind ams_lsu ams_lsu_cover u_lsu_cover (.*);
