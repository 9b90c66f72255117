// Load-store unit.
// EX decodes the byte address, checks alignment and requests a read of the
// 64-bit word from ITCM or DTCM. MEM corrects the returned word, extends a
// load, and for a store merges the bytes, encodes and writes the word back in
// the same cycle. A word that waits across frozen cycles is held and follows
// every write that another requester makes to it, so it is never read again.
// MEM also checks the access against the PMP from the registered address, and
// a refused store writes nothing. A peripheral access makes no TCM request
// here, is checked by the PMP in MEM as well, and goes on to the master port
// from WB.
module ams_lsu
  import ams_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic en_i,

    // EX
    input  logic             ex_valid_i,
    input  logic             ex_store_i,
    input  mem_size_e        ex_size_i,
    input  logic             ex_unsigned_i,
    input  logic      [31:0] ex_addr_i,
    input  logic      [31:0] ex_store_data_i,
    input  priv_e            ex_priv_i,
    output logic             ex_misaligned_o,
    output logic             ex_fault_o,
    output logic             ex_itcm_o,
    output logic             ex_periph_o,

    // MEM
    input  logic        mem_kill_i,
    output logic [31:0] mem_load_data_o,
    output logic        mem_ecc_fault_o,
    output logic        mem_pmp_fault_o,

    // PMP check of the word that holds the op in MEM, answered in the same cycle
    output logic  [31:0] mem_check_addr_o,
    output logic         mem_check_read_o,
    output logic         mem_check_write_o,
    output priv_e        mem_check_priv_o,
    input  logic         mem_check_allow_i = 1'b1,

    // ITCM
    output tcm_req_t                         itcm_req_o,
    // Core data requests win arbitration whenever the hart runs and is not blocked
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                             itcm_gnt_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            [TCM_WORD_W-1:0] itcm_even_rdata_i,
    input  logic            [TCM_WORD_W-1:0] itcm_odd_rdata_i,
    input  tcm_req_t                         itcm_snoop_i,
    output tcm_ecc_report_t                  itcm_ecc_o,

    // DTCM
    output tcm_req_t                         dtcm_req_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                             dtcm_gnt_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            [TCM_WORD_W-1:0] dtcm_rdata_i,
    input  tcm_req_t                         dtcm_snoop_i,
    output tcm_ecc_report_t                  dtcm_ecc_o
);

  localparam int unsigned WordBytes = TCM_WORD_BYTES;
  localparam int unsigned OffsetW = TCM_BYTE_OFFSET_W;

  // MEM stage state
  typedef struct packed {
    logic                   valid;          // TCM access
    logic                   periph;         // peripheral access
    logic                   store;
    logic                   itcm;
    mem_size_e              size;
    logic                   unsigned_load;
    logic [OffsetW-1:0]     offset;
    logic [TCM_WORD_AW-1:0] word_addr;
    logic [31:2]            addr;
    priv_e                  priv;
    logic [31:0]            store_data;
  } mem_op_t;

  // EX: decode, alignment and read request

  logic                   ex_aligned;
  logic                   ex_hit_itcm;
  logic                   ex_hit_dtcm;
  logic                   ex_hit_periph;
  logic                   ex_access;
  logic [TCM_WORD_AW-1:0] ex_word_addr;

  always_comb begin
    unique case (ex_size_i)
      SIZE_BYTE: ex_aligned = 1'b1;
      SIZE_HALF: ex_aligned = !ex_addr_i[0];
      default:   ex_aligned = ex_addr_i[1:0] == 2'b00;
    endcase
  end

  assign ex_hit_itcm = in_itcm(ex_addr_i);
  assign ex_hit_dtcm = in_dtcm(ex_addr_i);
  assign ex_hit_periph = in_periph(ex_addr_i);

  assign ex_misaligned_o = ex_valid_i && !ex_aligned;
  assign ex_fault_o = ex_valid_i && ex_aligned && !ex_hit_itcm && !ex_hit_dtcm && !ex_hit_periph;
  assign ex_itcm_o = ex_valid_i && ex_aligned && ex_hit_itcm;
  assign ex_periph_o = ex_valid_i && ex_aligned && ex_hit_periph;
  assign ex_access = ex_valid_i && ex_aligned && (ex_hit_itcm || ex_hit_dtcm);

  // ITCM word address bit 0 is the bank; DTCM has one bank and one bit less
  always_comb begin
    ex_word_addr = '0;
    if (ex_hit_itcm) begin
      ex_word_addr = ex_addr_i[OffsetW+:ITCM_WORD_AW];
    end else begin
      ex_word_addr[DTCM_WORD_AW-1:0] = ex_addr_i[OffsetW+:DTCM_WORD_AW];
    end
  end

  // EX to MEM register

  mem_op_t mem_op_d;
  mem_op_t mem_op_q;

  always_comb begin
    mem_op_d               = '0;
    mem_op_d.valid         = ex_access;
    mem_op_d.periph        = ex_periph_o;
    mem_op_d.store         = ex_store_i;
    mem_op_d.itcm          = ex_hit_itcm;
    mem_op_d.size          = ex_size_i;
    mem_op_d.unsigned_load = ex_unsigned_i;
    mem_op_d.offset        = ex_addr_i[OffsetW-1:0];
    mem_op_d.word_addr     = ex_word_addr;
    mem_op_d.addr          = ex_addr_i[31:2];
    mem_op_d.priv          = ex_priv_i;
    mem_op_d.store_data    = ex_store_data_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_op_q <= '0;
    end else if (en_i) begin
      mem_op_q <= mem_op_d;
    end
  end

  // MEM: word select and held copy

  // The read data bus shows the word only in the cycle after the read. When
  // that cycle is frozen we keep the word, and every write granted to it by
  // another requester replaces the kept copy, so the merge is never stale.
  logic [TCM_WORD_W-1:0] mem_live_word;
  logic [TCM_WORD_W-1:0] mem_word;
  logic                  mem_itcm_snoop_hit;
  logic                  mem_dtcm_snoop_hit;
  logic                  mem_held_valid_q;
  logic [TCM_WORD_W-1:0] mem_held_word_q;
  logic [TCM_WORD_W-1:0] mem_held_word_kept;
  logic [TCM_WORD_W-1:0] mem_held_word_d;
  logic                  mem_held_load;

  always_comb begin
    if (!mem_op_q.itcm) begin
      mem_live_word = dtcm_rdata_i;
    end else if (mem_op_q.word_addr[0]) begin
      mem_live_word = itcm_odd_rdata_i;
    end else begin
      mem_live_word = itcm_even_rdata_i;
    end
  end

  assign mem_word      = mem_held_valid_q ? mem_held_word_q : mem_live_word;
  assign mem_held_load = mem_op_q.valid && !en_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_held_valid_q <= 1'b0;
    end else if (en_i) begin
      mem_held_valid_q <= 1'b0;
    end else if (mem_op_q.valid) begin
      mem_held_valid_q <= 1'b1;
    end
  end

  // The snoops arrive late in the cycle, so each one is compared on its own
  // and picks its write data last, in front of the flops.
  assign mem_itcm_snoop_hit = mem_held_load && mem_op_q.itcm && itcm_snoop_i.req && itcm_snoop_i.we
                            && itcm_snoop_i.addr == mem_op_q.word_addr;
  assign mem_dtcm_snoop_hit = mem_held_load && !mem_op_q.itcm && dtcm_snoop_i.req && dtcm_snoop_i.we
                            && dtcm_snoop_i.addr == mem_op_q.word_addr;
  assign mem_held_word_kept = mem_held_load ? mem_word : mem_held_word_q;

  always_comb begin
    mem_held_word_d = mem_held_word_kept;
    if (mem_itcm_snoop_hit) mem_held_word_d = itcm_snoop_i.wdata;
    if (mem_dtcm_snoop_hit) mem_held_word_d = dtcm_snoop_i.wdata;
  end

  always_ff @(posedge clk_i) begin
    mem_held_word_q <= mem_held_word_d;
  end

  // MEM: correction

  logic [ TCM_DATA_W-1:0] mem_data;
  logic [TCM_CHECK_W-1:0] mem_syndrome;
  logic                   mem_corrected;
  logic                   mem_uncorrectable;

  ams_secded_dec u_secded_dec (
      .word_i         (mem_word),
      .data_o         (mem_data),
      .syndrome_o     (mem_syndrome),
      .corrected_o    (mem_corrected),
      .uncorrectable_o(mem_uncorrectable)
  );

  assign mem_ecc_fault_o = mem_op_q.valid && mem_uncorrectable;

  // MEM: PMP check

  // The grain is 4 bytes and the access is aligned, so the word that holds it
  // gets the same answer. Checking the word keeps the request legal even for
  // the random contents of this register before its first reset.
  // The read has already been made in EX, so a refused access still reports
  // an error in its word, and its freezes stay as they are.
  logic mem_pmp_allow;

  assign mem_check_addr_o  = {mem_op_q.addr[31:2], 2'b00};
  assign mem_check_read_o  = (mem_op_q.valid || mem_op_q.periph) && !mem_op_q.store;
  assign mem_check_write_o = (mem_op_q.valid || mem_op_q.periph) && mem_op_q.store;
  assign mem_check_priv_o  = mem_op_q.priv;
  assign mem_pmp_allow     = mem_check_allow_i;

  assign mem_pmp_fault_o   = (mem_op_q.valid || mem_op_q.periph) && !mem_pmp_allow;

  // MEM: load align and extend

  logic [31:0] mem_load_word;
  logic [15:0] mem_load_half;
  logic [ 7:0] mem_load_byte;

  assign mem_load_word = mem_op_q.offset[2] ? mem_data[63:32] : mem_data[31:0];
  assign mem_load_half = mem_op_q.offset[1] ? mem_load_word[31:16] : mem_load_word[15:0];
  assign mem_load_byte = mem_op_q.offset[0] ? mem_load_half[15:8] : mem_load_half[7:0];

  always_comb begin
    unique case (mem_op_q.size)
      SIZE_BYTE: begin
        mem_load_data_o = {{24{mem_load_byte[7] && !mem_op_q.unsigned_load}}, mem_load_byte};
      end
      SIZE_HALF: begin
        mem_load_data_o = {{16{mem_load_half[15] && !mem_op_q.unsigned_load}}, mem_load_half};
      end
      default: begin
        mem_load_data_o = mem_load_word;
      end
    endcase
  end

  // MEM: store merge and encode

  logic [ WordBytes-1:0] mem_byte_en;
  logic [TCM_DATA_W-1:0] mem_store_lanes;
  logic [TCM_DATA_W-1:0] mem_merged;
  logic [TCM_WORD_W-1:0] mem_write_word;
  logic                  mem_write;

  always_comb begin
    unique case (mem_op_q.size)
      SIZE_BYTE: begin
        mem_byte_en     = WordBytes'(8'b0000_0001) << mem_op_q.offset;
        mem_store_lanes = {8{mem_op_q.store_data[7:0]}};
      end
      SIZE_HALF: begin
        mem_byte_en     = WordBytes'(8'b0000_0011) << mem_op_q.offset;
        mem_store_lanes = {4{mem_op_q.store_data[15:0]}};
      end
      default: begin
        mem_byte_en     = WordBytes'(8'b0000_1111) << mem_op_q.offset;
        mem_store_lanes = {2{mem_op_q.store_data}};
      end
    endcase
  end

  always_comb begin
    for (int unsigned b = 0; b < WordBytes; b++) begin
      mem_merged[8*b+:8] = mem_byte_en[b] ? mem_store_lanes[8*b+:8] : mem_data[8*b+:8];
    end
  end

  ams_secded_enc u_secded_enc (
      .data_i(mem_merged),
      .word_o(mem_write_word)
  );

  assign mem_write = en_i && mem_op_q.valid && mem_op_q.store && !mem_kill_i && !mem_uncorrectable
                   && mem_pmp_allow;

  // TCM requests: EX read, or MEM write of a store

  logic ex_read;

  assign ex_read = en_i && ex_access;

  always_comb begin
    itcm_req_o = '0;
    dtcm_req_o = '0;

    if (mem_write && mem_op_q.itcm) begin
      itcm_req_o.req   = 1'b1;
      itcm_req_o.we    = 1'b1;
      itcm_req_o.addr  = mem_op_q.word_addr;
      itcm_req_o.wdata = mem_write_word;
    end else if (ex_read && ex_hit_itcm) begin
      itcm_req_o.req  = 1'b1;
      itcm_req_o.addr = ex_word_addr;
    end

    if (mem_write && !mem_op_q.itcm) begin
      dtcm_req_o.req   = 1'b1;
      dtcm_req_o.we    = 1'b1;
      dtcm_req_o.addr  = mem_op_q.word_addr;
      dtcm_req_o.wdata = mem_write_word;
    end else if (ex_read && ex_hit_dtcm) begin
      dtcm_req_o.req  = 1'b1;
      dtcm_req_o.addr = ex_word_addr;
    end
  end

  // Error reports

  // A store reports the word it writes rather than the corrected old word, so
  // a scrub queued by the report can never put back the bytes it replaced.
  tcm_ecc_report_t mem_report;

  always_comb begin
    mem_report               = '0;
    mem_report.valid         = en_i && mem_op_q.valid && (mem_corrected || mem_uncorrectable);
    mem_report.uncorrectable = mem_uncorrectable;
    mem_report.addr          = mem_op_q.word_addr;
    mem_report.syndrome      = mem_syndrome;
    mem_report.data          = mem_write ? mem_merged : mem_data;
  end

  always_comb begin
    itcm_ecc_o = '0;
    dtcm_ecc_o = '0;
    if (mem_op_q.itcm) begin
      itcm_ecc_o = mem_report;
    end else begin
      dtcm_ecc_o = mem_report;
    end
  end

endmodule
