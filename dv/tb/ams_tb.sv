// Top-level testbench: runs one program and checks every commit against the reference model
module ams_tb #(
    parameter bit          LOCKSTEP          = 1'b1,
    parameter int unsigned BTIC_ENTRIES      = ams_pkg::BTIC_ENTRIES_DEFAULT,
    parameter int unsigned FETCH_QUEUE_DEPTH = ams_pkg::FETCH_QUEUE_DEPTH_DEFAULT,
    parameter int unsigned NUM_IRQ           = ams_pkg::NUM_IRQ_DEFAULT
);
  import ams_pkg::*;
  import ams_tb_pkg::*;

  localparam int unsigned S_AXI_ID_W = 4;
  localparam int unsigned HALF_PERIOD = 5;

  // The first instruction issues in cycle 3 and commits three cycles later
  localparam int unsigned FIRST_COMMIT_CYCLE = 6;

  // ams_model_step's answer for a debug-mode entry
  localparam int MODEL_HALTED = 2;

  // ---------------------------------------------------------------------------
  // Clock, resets and configuration
  // ---------------------------------------------------------------------------

  logic clk;
  logic rst_n;
  logic core_rst_n;
  logic [31:0] boot_addr;
  logic [31:0] hart_id;

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------

  logic                  m_awvalid;
  logic                  m_awready;
  logic [           0:0] m_awid;
  logic [          31:0] m_awaddr;
  logic [           7:0] m_awlen;
  logic [           2:0] m_awsize;
  logic [           1:0] m_awburst;
  logic                  m_awlock;
  logic [           3:0] m_awcache;
  logic [           2:0] m_awprot;
  logic                  m_wvalid;
  logic                  m_wready;
  logic [          31:0] m_wdata;
  logic [           3:0] m_wstrb;
  logic                  m_wlast;
  logic                  m_bvalid;
  logic                  m_bready;
  logic [           0:0] m_bid;
  logic [           1:0] m_bresp;
  logic                  m_arvalid;
  logic                  m_arready;
  logic [           0:0] m_arid;
  logic [          31:0] m_araddr;
  logic [           7:0] m_arlen;
  logic [           2:0] m_arsize;
  logic [           1:0] m_arburst;
  logic                  m_arlock;
  logic [           3:0] m_arcache;
  logic [           2:0] m_arprot;
  logic                  m_rvalid;
  logic                  m_rready;
  logic [           0:0] m_rid;
  logic [          31:0] m_rdata;
  logic [           1:0] m_rresp;
  logic                  m_rlast;

  logic                  s_awvalid;
  logic                  s_awready;
  logic [S_AXI_ID_W-1:0] s_awid;
  logic [          31:0] s_awaddr;
  logic [           7:0] s_awlen;
  logic [           2:0] s_awsize;
  logic [           1:0] s_awburst;
  logic                  s_awlock;
  logic [           3:0] s_awcache;
  logic [           2:0] s_awprot;
  logic                  s_wvalid;
  logic [          63:0] s_wdata;
  logic [           7:0] s_wstrb;
  logic                  s_wlast;
  logic                  s_bready;
  logic                  s_arvalid;
  logic [S_AXI_ID_W-1:0] s_arid;
  logic [          31:0] s_araddr;
  logic [           7:0] s_arlen;
  logic [           2:0] s_arsize;
  logic [           1:0] s_arburst;
  logic                  s_arlock;
  logic [           3:0] s_arcache;
  logic [           2:0] s_arprot;
  logic                  s_rready;
  logic                  s_wready;
  logic                  s_bvalid;
  logic [S_AXI_ID_W-1:0] s_bid;
  logic [           1:0] s_bresp;
  logic                  s_arready;
  logic                  s_rvalid;
  logic [S_AXI_ID_W-1:0] s_rid;
  logic [          63:0] s_rdata;
  logic [           1:0] s_rresp;
  logic                  s_rlast;

  logic                  dbg_halt_req;
  logic                  dbg_resume_req;
  logic                  dbg_ackhavereset;
  logic                  dbg_reg_req;
  logic                  dbg_reg_we;
  logic [          15:0] dbg_reg_regno;
  logic [          31:0] dbg_reg_wdata;
  logic                  dbg_halted;
  logic                  dbg_running;
  logic                  dbg_havereset;
  logic [          31:0] dbg_reg_rdata;
  logic                  dbg_reg_done;
  logic                  dbg_reg_error;
  logic                  sleep;
  logic                  ecc_uncorrectable;
  logic [   NUM_IRQ-1:0] irq;
  logic                  lockstep_error;
  logic [           7:0] lockstep_groups;
  logic                  lockstep_clear;
  logic                  lockstep_test;
  logic                  lockstep_test_fail;

  ams_top #(
      .BTIC_ENTRIES     (BTIC_ENTRIES),
      .FETCH_QUEUE_DEPTH(FETCH_QUEUE_DEPTH),
      .NUM_IRQ          (NUM_IRQ),
      .S_AXI_ID_W       (S_AXI_ID_W),
      .LOCKSTEP         (LOCKSTEP)
  ) dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .core_rst_ni        (core_rst_n),
      .boot_addr_i        (boot_addr),
      .hart_id_i          (hart_id),
      .irq_i              (irq),
      .m_axi_awvalid_o    (m_awvalid),
      .m_axi_awready_i    (m_awready),
      .m_axi_awid_o       (m_awid),
      .m_axi_awaddr_o     (m_awaddr),
      .m_axi_awlen_o      (m_awlen),
      .m_axi_awsize_o     (m_awsize),
      .m_axi_awburst_o    (m_awburst),
      .m_axi_awlock_o     (m_awlock),
      .m_axi_awcache_o    (m_awcache),
      .m_axi_awprot_o     (m_awprot),
      .m_axi_wvalid_o     (m_wvalid),
      .m_axi_wready_i     (m_wready),
      .m_axi_wdata_o      (m_wdata),
      .m_axi_wstrb_o      (m_wstrb),
      .m_axi_wlast_o      (m_wlast),
      .m_axi_bvalid_i     (m_bvalid),
      .m_axi_bready_o     (m_bready),
      .m_axi_bid_i        (m_bid),
      .m_axi_bresp_i      (m_bresp),
      .m_axi_arvalid_o    (m_arvalid),
      .m_axi_arready_i    (m_arready),
      .m_axi_arid_o       (m_arid),
      .m_axi_araddr_o     (m_araddr),
      .m_axi_arlen_o      (m_arlen),
      .m_axi_arsize_o     (m_arsize),
      .m_axi_arburst_o    (m_arburst),
      .m_axi_arlock_o     (m_arlock),
      .m_axi_arcache_o    (m_arcache),
      .m_axi_arprot_o     (m_arprot),
      .m_axi_rvalid_i     (m_rvalid),
      .m_axi_rready_o     (m_rready),
      .m_axi_rid_i        (m_rid),
      .m_axi_rdata_i      (m_rdata),
      .m_axi_rresp_i      (m_rresp),
      .m_axi_rlast_i      (m_rlast),
      .s_axi_awvalid_i    (s_awvalid),
      .s_axi_awready_o    (s_awready),
      .s_axi_awid_i       (s_awid),
      .s_axi_awaddr_i     (s_awaddr),
      .s_axi_awlen_i      (s_awlen),
      .s_axi_awsize_i     (s_awsize),
      .s_axi_awburst_i    (s_awburst),
      .s_axi_awlock_i     (s_awlock),
      .s_axi_awcache_i    (s_awcache),
      .s_axi_awprot_i     (s_awprot),
      .s_axi_wvalid_i     (s_wvalid),
      .s_axi_wready_o     (s_wready),
      .s_axi_wdata_i      (s_wdata),
      .s_axi_wstrb_i      (s_wstrb),
      .s_axi_wlast_i      (s_wlast),
      .s_axi_bvalid_o     (s_bvalid),
      .s_axi_bready_i     (s_bready),
      .s_axi_bid_o        (s_bid),
      .s_axi_bresp_o      (s_bresp),
      .s_axi_arvalid_i    (s_arvalid),
      .s_axi_arready_o    (s_arready),
      .s_axi_arid_i       (s_arid),
      .s_axi_araddr_i     (s_araddr),
      .s_axi_arlen_i      (s_arlen),
      .s_axi_arsize_i     (s_arsize),
      .s_axi_arburst_i    (s_arburst),
      .s_axi_arlock_i     (s_arlock),
      .s_axi_arcache_i    (s_arcache),
      .s_axi_arprot_i     (s_arprot),
      .s_axi_rvalid_o     (s_rvalid),
      .s_axi_rready_i     (s_rready),
      .s_axi_rid_o        (s_rid),
      .s_axi_rdata_o      (s_rdata),
      .s_axi_rresp_o      (s_rresp),
      .s_axi_rlast_o      (s_rlast),
      .dbg_halt_req_i     (dbg_halt_req),
      .dbg_resume_req_i   (dbg_resume_req),
      .dbg_halted_o       (dbg_halted),
      .dbg_running_o      (dbg_running),
      .dbg_havereset_o    (dbg_havereset),
      .dbg_ackhavereset_i (dbg_ackhavereset),
      .dbg_reg_req_i      (dbg_reg_req),
      .dbg_reg_we_i       (dbg_reg_we),
      .dbg_reg_regno_i    (dbg_reg_regno),
      .dbg_reg_wdata_i    (dbg_reg_wdata),
      .dbg_reg_rdata_o    (dbg_reg_rdata),
      .dbg_reg_done_o     (dbg_reg_done),
      .dbg_reg_error_o    (dbg_reg_error),
      .sleep_o            (sleep),
      .ecc_uncorrectable_o(ecc_uncorrectable),
      .lockstep_error_o    (lockstep_error),
      .lockstep_groups_o   (lockstep_groups),
      .lockstep_clear_i    (lockstep_clear),
      .lockstep_test_i     (lockstep_test),
      .lockstep_test_fail_o(lockstep_test_fail)
  );

  // DMA master on the slave port
  ams_tb_dma #(
      .ID_W(S_AXI_ID_W)
  ) u_dma (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cycle_known_i(ams_tb.offset_known && ams_tb.running),
      .cycle_i      (ams_tb.run_cycle - ams_tb.cycle_offset),
      .awvalid_o(s_awvalid),
      .awready_i(s_awready),
      .awid_o   (s_awid),
      .awaddr_o (s_awaddr),
      .awlen_o  (s_awlen),
      .awsize_o (s_awsize),
      .awburst_o(s_awburst),
      .awlock_o (s_awlock),
      .awcache_o(s_awcache),
      .awprot_o (s_awprot),
      .wvalid_o (s_wvalid),
      .wready_i (s_wready),
      .wdata_o  (s_wdata),
      .wstrb_o  (s_wstrb),
      .wlast_o  (s_wlast),
      .bvalid_i (s_bvalid),
      .bready_o (s_bready),
      .bid_i    (s_bid),
      .bresp_i  (s_bresp),
      .arvalid_o(s_arvalid),
      .arready_i(s_arready),
      .arid_o   (s_arid),
      .araddr_o (s_araddr),
      .arlen_o  (s_arlen),
      .arsize_o (s_arsize),
      .arburst_o(s_arburst),
      .arlock_o (s_arlock),
      .arcache_o(s_arcache),
      .arprot_o (s_arprot),
      .rvalid_i (s_rvalid),
      .rready_o (s_rready),
      .rid_i    (s_rid),
      .rdata_i  (s_rdata),
      .rresp_i  (s_rresp),
      .rlast_i  (s_rlast)
  );

  // ---------------------------------------------------------------------------
  // Run options
  // ---------------------------------------------------------------------------

  string       hex_path;
  int unsigned max_cycles;
  int unsigned max_errors;
  int unsigned init_wait;
  int          start_offset;
  int          core_reset_at;
  int unsigned core_reset_len;
  int          sys_reset_at;
  int unsigned sys_reset_len;
  bit          preload;
  bit          preload_active;
  bit          trace_on;
  string       flip_list;
  string       double_list;
  string       dump_list;
  int unsigned error_count;
  bit          dma_boot;
  bit          dma_traffic;
  bit          dma_early;
  int unsigned dma_hold;
  int unsigned dma_double;
  int unsigned dma_single;
  string       dma_readback;
  bit          dma_used;
  bit          check_memory;
  int          slot_phase;
  bit          periph_off;
  bit          end_halted;
  int unsigned min_traps;

  // ---------------------------------------------------------------------------
  // TCM backdoor
  // ---------------------------------------------------------------------------

  function automatic void tcm_write(logic [31:0] addr, logic [WORD_W-1:0] word);
    case (tcm_bank(
        addr
    ))
      TCM_ITCM_EVEN: dut.u_itcm.u_ram_even.backdoor_write(tcm_index(addr), word);
      TCM_ITCM_ODD:  dut.u_itcm.u_ram_odd.backdoor_write(tcm_index(addr), word);
      TCM_DTCM:      dut.u_dtcm.u_ram.backdoor_write(tcm_index(addr), word);
      default:       $fatal(1, "ams_tb: backdoor write outside the TCMs at %08h", addr);
    endcase
  endfunction

  function automatic logic [WORD_W-1:0] tcm_read(logic [31:0] addr);
    case (tcm_bank(
        addr
    ))
      TCM_ITCM_EVEN: return dut.u_itcm.u_ram_even.backdoor_read(tcm_index(addr));
      TCM_ITCM_ODD:  return dut.u_itcm.u_ram_odd.backdoor_read(tcm_index(addr));
      TCM_DTCM:      return dut.u_dtcm.u_ram.backdoor_read(tcm_index(addr));
      default:       $fatal(1, "ams_tb: backdoor read outside the TCMs at %08h", addr);
    endcase
    return '0;
  endfunction

  // Every bit flipped since the last load, for the model after a restart
  // and for the final compare
  logic        [31:0] flip_addr    [$];
  int unsigned        flip_bit     [$];

  function automatic void tcm_flip(logic [31:0] addr, int unsigned bit_index);
    flip_addr.push_back(addr & ~32'(TCM_WORD_BYTES - 1));
    flip_bit.push_back(bit_index);
    ams_model_tcm_flip(addr, bit_index);
    case (tcm_bank(
        addr
    ))
      TCM_ITCM_EVEN: dut.u_itcm.u_ram_even.flip_bit(tcm_index(addr), bit_index);
      TCM_ITCM_ODD:  dut.u_itcm.u_ram_odd.flip_bit(tcm_index(addr), bit_index);
      TCM_DTCM:      dut.u_dtcm.u_ram.flip_bit(tcm_index(addr), bit_index);
      default:       $fatal(1, "ams_tb: bit flip outside the TCMs at %08h", addr);
    endcase
  endfunction

  // Every 8-byte word that holds a byte of the image, with fresh check bits
  logic [      31:0] image_addr[$];
  logic [WORD_W-1:0] image_word[$];

  function automatic void collect_region(logic [31:0] base, logic [31:0] bytes);
    for (
        logic [32:0] addr = {1'b0, base};
        addr < {1'b0, base} + {1'b0, bytes};
        addr += TCM_WORD_BYTES
    ) begin
      int unsigned low;
      int unsigned high;
      int          low_present;
      int          high_present;

      low_present  = ams_model_image_word(addr[31:0], low);
      high_present = ams_model_image_word(addr[31:0] + 4, high);
      if (low_present != 0 || high_present != 0) begin
        image_addr.push_back(addr[31:0]);
        image_word.push_back(ecc_encode({high, low}));
      end
    end
  endfunction

  function automatic void collect_image();
    image_addr.delete();
    image_word.delete();
    collect_region(ITCM_BASE, ITCM_BYTES);
    collect_region(DTCM_BASE, DTCM_BYTES);
  endfunction

  function automatic void write_image();
    foreach (image_addr[i]) tcm_write(image_addr[i], image_word[i]);
  endfunction

  function automatic void image_to_reference();
    foreach (image_addr[i]) u_dma.ref_set_word(image_addr[i], image_word[i][DATA_W-1:0]);
  endfunction

  function automatic void load_image();
    collect_image();
    write_image();
    image_to_reference();
    $display("ams_tb: loaded %0d TCM words", image_addr.size());
  endfunction

  // Boot by DMA: the same words through the slave port, then every one read
  // back by backdoor with its check bits
  task automatic dma_load_image();
    logic        [      31:0] addr  [$];
    logic        [DATA_W-1:0] words [$];
    int unsigned              wrong;

    collect_image();
    foreach (image_addr[i]) begin
      addr.push_back(image_addr[i]);
      words.push_back(image_word[i][DATA_W-1:0]);
    end
    u_dma.load_words(addr, words);
    wrong = 0;
    foreach (image_addr[i]) begin
      if (tcm_read(image_addr[i]) !== image_word[i]) begin
        wrong++;
        if (wrong <= 4) begin
          $error("ams_tb: %s word at %08h after the DMA load: expected %018h seen %018h", hex_path,
                 image_addr[i], image_word[i], tcm_read(image_addr[i]));
        end
      end
    end
    error_count += wrong;
    $display("ams_tb: loaded %0d TCM words through the slave port", image_addr.size());
  endtask

  // ---------------------------------------------------------------------------
  // Option lists: comma-separated items
  // ---------------------------------------------------------------------------

  function automatic void split_list(string text, ref string items[$]);
    int start;

    items.delete();
    start = 0;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == ",") begin
        if (i > start) items.push_back(text.substr(start, i - 1));
        start = i + 1;
      end
    end
  endfunction

  // +flip=ADDR:BIT flips one bit of the 72-bit word, +double=ADDR flips two
  // data bits of the addressed byte and tells the model the word is lost
  function automatic void inject_faults();
    string items[$];

    flip_addr.delete();
    flip_bit.delete();

    split_list(flip_list, items);
    foreach (items[i]) begin
      int unsigned addr;
      int unsigned bit_index;

      if ($sscanf(items[i], "%h:%d", addr, bit_index) != 2) begin
        $fatal(1, "ams_tb: bad +flip item '%s'", items[i]);
      end
      tcm_flip(addr, bit_index);
      u_dma.mark_skip(addr);
      $display("ams_tb: flipped bit %0d of the word at %08h", bit_index, addr);
    end

    split_list(double_list, items);
    foreach (items[i]) begin
      int unsigned addr;

      if ($sscanf(items[i], "%h", addr) != 1) $fatal(1, "ams_tb: bad +double item '%s'", items[i]);
      tcm_flip(addr, 8 * (addr % TCM_WORD_BYTES));
      tcm_flip(addr, 8 * (addr % TCM_WORD_BYTES) + 1);
      ams_model_set_uncorrectable(addr, 1);
      u_dma.mark_bad(addr);
      $display("ams_tb: double error in the word at %08h", addr);
    end
  endfunction

  // Only the model learns of the double errors again after a core reset,
  // because the TCM contents survive it
  function automatic void mark_uncorrectable();
    string items[$];

    split_list(double_list, items);
    foreach (items[i]) begin
      int unsigned addr;

      if ($sscanf(items[i], "%h", addr) == 1) ams_model_set_uncorrectable(addr, 1);
    end
    foreach (flip_addr[i]) ams_model_tcm_flip(flip_addr[i], int'(flip_bit[i]));
    ams_model_tcm_history_unknown();
  endfunction

  // Errors in words of the DMA regions, which the hart never touches: double
  // errors answer SLVERR until a full write, single ones are corrected
  function automatic void inject_dma_faults();
    logic [31:0] addr;
    int unsigned first;

    for (int unsigned n = 0; n < dma_double + dma_single; n++) begin
      do addr = u_dma.random_region_word(n % 2 == 1); while (u_dma.is_skipped(addr));
      if (n < dma_double) begin
        first = $urandom_range(62);
        tcm_flip(addr, first);
        tcm_flip(addr, first + 1 + $urandom_range(62 - first));
        u_dma.mark_bad(addr);
        $display("ams_tb: double error in the DMA word at %08h", addr);
      end else begin
        tcm_flip(addr, $urandom_range(WORD_W - 1));
        u_dma.mark_skip(addr);
        $display("ams_tb: single error in the DMA word at %08h", addr);
      end
    end
  endfunction

  // A flipped word that a load, a store or a slave access corrected must
  // hold corrected data with valid check bits. A slave read back corrects it
  // when no other word with an error is read back from its TCM, because the
  // scrubber holds one scrub.
  function automatic bit read_back(logic [31:0] addr);
    string items[$];

    split_list(dma_readback, items);
    foreach (items[i]) begin
      int unsigned base;
      int unsigned count;

      if ($sscanf(items[i], "%h:%d", base, count) == 2 && addr >= (base & ~32'h7) &&
          addr < (base & ~32'h7) + 8 * count)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit scrub_expected(logic [31:0] addr);
    bit flipped;
    bit alone;

    flipped = 1'b0;
    foreach (flip_addr[i]) flipped |= flip_addr[i] == addr;
    if (!flipped || u_dma.is_bad(addr)) return 1'b0;
    if (ams_model_tcm_word_fixed(addr) != 0) return 1'b1;
    if (!read_back(addr)) return 1'b0;
    alone = 1'b1;
    foreach (flip_addr[i]) begin
      if (flip_addr[i] != addr && tcm_bank(flip_addr[i]) != TCM_NONE &&
          (tcm_bank(flip_addr[i]) == TCM_DTCM) == (tcm_bank(addr) == TCM_DTCM) &&
          read_back(flip_addr[i]))
        alone = 1'b0;
    end
    return alone;
  endfunction

  // Every word of both TCMs against the reference, check bits included
  function automatic void check_memory_contents();
    int unsigned              wrong;
    int unsigned              checked;
    int unsigned              scrubbed;
    logic        [      31:0] addr;
    logic        [WORD_W-1:0] expected;
    logic        [WORD_W-1:0] seen;

    wrong    = 0;
    checked  = 0;
    scrubbed = 0;
    for (int unsigned word = 0; word < ITCM_WORDS + DTCM_WORDS; word++) begin
      addr = (word < ITCM_WORDS) ? ITCM_BASE + 8 * word : DTCM_BASE + 8 * (word - ITCM_WORDS);
      if (u_dma.is_skipped(addr)) begin
        if (!scrub_expected(addr)) continue;
        scrubbed++;
      end
      checked++;
      expected = ecc_encode(u_dma.ref_word(addr));
      seen = tcm_read(addr);
      if (seen !== expected) begin
        wrong++;
        if (wrong <= 8) begin
          $error("ams_tb: %s TCM word at %08h: expected %018h seen %018h", hex_path, addr,
                 expected, seen);
        end
      end
    end
    error_count += wrong;
    $display("ams_tb: memory compare, %0d words checked (%0d of them corrected), %0d wrong",
             checked, scrubbed, wrong);
  endfunction

  task automatic dma_readback_ranges();
    string items[$];

    split_list(dma_readback, items);
    foreach (items[i]) begin
      int unsigned addr;
      int unsigned count;

      if ($sscanf(items[i], "%h:%d", addr, count) != 2)
        $fatal(1, "ams_tb: bad +dma_readback item '%s'", items[i]);
      u_dma.read_range(addr, count);
    end
  endtask

  function automatic void dump_words();
    string items[$];

    split_list(dump_list, items);
    foreach (items[i]) begin
      int unsigned              addr;
      int unsigned              count;
      logic        [WORD_W-1:0] word;
      logic        [      31:0] value;

      if ($sscanf(items[i], "%h:%d", addr, count) != 2)
        $fatal(1, "ams_tb: bad +dump item '%s'", items[i]);
      for (int unsigned n = 0; n < count; n++) begin
        word  = tcm_read(addr + 4 * n);
        value = ((addr + 4 * n) % 8 == 4) ? word[63:32] : word[31:0];
        $display("ams_tb: dump %08h %08h %0d", addr + 4 * n, value, value);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Commit check
  // ---------------------------------------------------------------------------

  bit            running;
  bit            program_done;
  int            run_cycle;
  bit            offset_known;
  int            cycle_offset;
  bit            have_pending;
  model_commit_t pending;
  bit            late_reported;
  bit            cycle_check_off;
  bit            in_reset;
  int unsigned   commit_count;
  int unsigned   traps_checked;
  int unsigned   total_cycles;
  int unsigned   restarts;
  bus_access_t   model_bus     [$];
  int unsigned   bus_checked;

  // The reset whose release starts the count
  function automatic string reset_name();
    if (preload) return "rst_ni";
    return "core_rst_ni";
  endfunction

  // Frame writes of stacked takes that the DMA master's copy has yet to take
  typedef struct {
    logic [31:0] addr;
    logic [63:0] data;
    int          cycle;
  } frame_write_t;

  frame_write_t frame_writes[$];
  int unsigned  frame_writes_taken;

  function automatic void model_start();
    // Accesses of the run that ends are compared as far as both sides got
    check_bus(1'b0);
    model_bus.delete();
    if (ams_model_init(hex_path, boot_addr, hart_id) != 0) begin
      $fatal(1, "ams_tb: the model could not load %s", hex_path);
    end
    u_irq.tell_model();
    u_dma.tell_model();
    if (dma_traffic || dma_early || dma_hold > 0 || $test$plusargs("dma_itcm_write_running") ||
        $test$plusargs("dma_dtcm_write"))
      ams_model_slave_traffic();
    frame_writes.delete();
    u_debug.tell_model();
    if (!periph_off) u_periph.tell_model();
    have_pending = 1'b0;
    offset_known = 1'b0;
    late_reported = 1'b0;
    run_cycle = -1;
  endfunction

  // The slot counter reads 0 in the cycle that begins at the second rising
  // edge that sees rst_ni high, and cycle 0 begins at the third edge after
  // the first one that sees core_rst_ni high. Called just after the core
  // reset is released.
  int unsigned sys_edges;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sys_edges <= 0;
    else sys_edges <= sys_edges + 1;
  end

  function automatic int unsigned slot_phase_at_release();
    return (sys_edges + 2) % 16;
  endfunction

  function automatic void model_slot_phase();
    ams_model_set_slot_phase(slot_phase_at_release(), 0);
    $display("ams_tb: the slot counter reads %0d in cycle 0", slot_phase_at_release());
  endfunction

  // The core reset of the run drops core_rst_ni after the check of run
  // cycle R, so its request block begins two edges later, in run cycle R + 2.
  // The model needs it before its first step, which is before the first
  // commit fixes the offset, so the start rule's offset is assumed here and
  // checked at that commit.
  int block_cycle;
  bit blocked_before;

  // Blocks told to the model, as counts of checked cycles since the start.
  // A core reset shorter than two cycles blocks only after its release.
  int unsigned block_due[$];

  function automatic void model_block();
    block_cycle = -1;
    if (core_reset_at < 0 || core_reset_at + 2 < HART_START_OFFSET) return;
    block_cycle = core_reset_at + 2 - HART_START_OFFSET;
    block_due.push_back(total_cycles + 1 + core_reset_at + 2);
    ams_model_core_reset_block(block_cycle);
    $display("ams_tb: the request block of the core reset begins in cycle %0d", block_cycle);
  endfunction

  function automatic void fetch_pending();
    pending.status = ams_model_step(
        pending.cycle,
        pending.pc,
        pending.instr,
        pending.rd_we,
        pending.rd,
        pending.rd_wdata,
        pending.mem_we,
        pending.mem_addr,
        pending.mem_strb,
        pending.mem_wdata,
        pending.trap,
        pending.cause,
        pending.tval
    );
    if (pending.status < 0) $fatal(1, "ams_tb: model error after %0d commits", commit_count);
    // A debug-mode entry is no commit: the debug module checks it
    if (pending.status == MODEL_HALTED) begin
      u_debug.halt_predicted(pending.cycle, pending.pc, pending.cause);
      return;
    end
    pending.rd_unknown = ams_model_rd_unknown();
    have_pending = 1'b1;
    late_reported = 1'b0;
  endfunction

  function automatic void mismatch(string field, logic [31:0] pc, logic [31:0] expected,
                                   logic [31:0] seen);
    error_count++;
    $error("ams_tb: %s cycle %0d pc %08h: %s expected %08h seen %08h", hex_path, pending.cycle, pc,
           field, expected, seen);
    if (error_count >= max_errors) $fatal(1, "ams_tb: %0d errors, stopping", error_count);
  endfunction

  function automatic void check_lane(commit_lane_t lane, logic [31:0] trace_cycle, int lane_index);
    int design_cycle;

    if (!have_pending && !u_debug.model_halted) fetch_pending();
    if (!have_pending) begin
      error_count++;
      $error("ams_tb: %s pc %08h commits in cycle %0d, but the model has the hart in debug mode",
             hex_path, lane.pc, trace_cycle);
      if (error_count >= max_errors) $fatal(1, "ams_tb: %0d errors, stopping", error_count);
      return;
    end
    commit_count++;

    if (trace_on) begin
      $display(
          "ams_tb: commit %0d lane %0d pc %08h instr %08h rd %0d/%0b %08h mem %0b %08h %h %08h trap %0b %0d %08h",
          trace_cycle, lane_index, lane.pc, lane.instr, lane.rd, lane.rd_we, lane.rd_wdata,
          lane.mem_we, lane.mem_addr, lane.mem_strb, lane.mem_wdata, lane.trap, lane.trap_cause,
          lane.trap_tval);
    end

    // Cycle, as the design numbers it and as the testbench counts it. Without
    // the cycle check the design's own number of the first commit places
    // cycle 0.
    if (!offset_known) begin
      offset_known = 1'b1;
      cycle_offset = run_cycle - int'(cycle_check_off ? trace_cycle : pending.cycle);
      $display("ams_tb: cycle 0 lies %0d cycles after the %s release", cycle_offset, reset_name());
      if (start_offset >= 0 && cycle_offset != start_offset) begin
        error_count++;
        $error("ams_tb: %s cycle 0 lies %0d cycles after the %s release, expected %0d", hex_path,
               cycle_offset, reset_name(), start_offset);
      end
      if (block_cycle >= 0 && cycle_offset != HART_START_OFFSET) begin
        error_count++;
        $error("ams_tb: %s the model has the request block in cycle %0d for cycle 0 %0d cycles after the release, but it lies %0d after",
               hex_path, block_cycle, HART_START_OFFSET, cycle_offset);
      end
      if (pending.pc == boot_addr && pending.cycle != FIRST_COMMIT_CYCLE) begin
        error_count++;
        $error("ams_tb: %s the model commits the first instruction in cycle %0d, expected %0d",
               hex_path, pending.cycle, FIRST_COMMIT_CYCLE);
      end
    end
    design_cycle = run_cycle - cycle_offset;
    if (cycle_check_off) begin
      if (trace_cycle !== 32'(design_cycle))
        mismatch("commit trace cycle against the count", lane.pc, 32'(design_cycle), trace_cycle);
    end else begin
      if (trace_cycle !== pending.cycle)
        mismatch("commit trace cycle", lane.pc, pending.cycle, trace_cycle);
      if (design_cycle != int'(pending.cycle))
        mismatch("commit cycle", lane.pc, pending.cycle, 32'(design_cycle));
    end

    // Instruction
    if (lane.pc !== pending.pc) mismatch("pc", lane.pc, pending.pc, lane.pc);
    // The bits of an instruction that failed to fetch have no defined value:
    // the model gives the image, the design what it read
    if (!(pending.trap != 0 && pending.cause == 32'(EXC_INSTR_ACCESS)) && lane.instr !== pending.instr) begin
      mismatch("instr", lane.pc, pending.instr, lane.instr);
    end
    if (lane.trap !== (pending.trap != 0))
      mismatch("trap", lane.pc, 32'(pending.trap != 0), 32'(lane.trap));
    if (pending.trap != 0) begin
      if (lane.trap_cause !== pending.cause)
        mismatch("mcause", lane.pc, pending.cause, lane.trap_cause);
      if (lane.trap_tval !== pending.tval) mismatch("mtval", lane.pc, pending.tval, lane.trap_tval);
      traps_checked++;
    end

    // Register write
    if (lane.rd_we !== (pending.rd_we != 0))
      mismatch("rd write", lane.pc, 32'(pending.rd_we != 0), 32'(lane.rd_we));
    if (pending.rd_we != 0) begin
      if (lane.rd !== pending.rd[4:0]) mismatch("rd", lane.pc, pending.rd, 32'(lane.rd));
      if (pending.rd_unknown == 0 && lane.rd_wdata !== pending.rd_wdata)
        mismatch("rd data", lane.pc, pending.rd_wdata, lane.rd_wdata);
    end

    // Memory write
    if (lane.mem_we !== (pending.mem_we != 0))
      mismatch("store", lane.pc, 32'(pending.mem_we != 0), 32'(lane.mem_we));
    if (pending.mem_we != 0) begin
      if (lane.mem_addr !== pending.mem_addr)
        mismatch("store address", lane.pc, pending.mem_addr, lane.mem_addr);
      if (lane.mem_strb !== pending.mem_strb[3:0])
        mismatch("store strobes", lane.pc, pending.mem_strb, 32'(lane.mem_strb));
      if (lane.mem_wdata !== pending.mem_wdata)
        mismatch("store data", lane.pc, pending.mem_wdata, lane.mem_wdata);
    end

    if (pending.mem_we != 0)
      u_dma.ref_store(pending.mem_addr, pending.mem_strb[3:0], pending.mem_wdata);

    // End of program
    if (pending.status == 1) begin
      program_done = 1'b1;
      if (lane.mem_we !== 1'b1 || lane.mem_addr !== TOHOST_ADDR) begin
        error_count++;
        $error("ams_tb: %s the model ends at pc %08h but the design does not store to tohost",
               hex_path, pending.pc);
      end else if (lane.mem_wdata !== 32'd1) begin
        error_count++;
        $error("ams_tb: %s the program reports failure code %0d (0x%0h)", hex_path, lane.mem_wdata,
               lane.mem_wdata);
      end
    end
    have_pending = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Frame writes: stacked takes write DTCM without a commit, so the DMA
  // master's copy takes each doubleword from the model once the cycle of its
  // request has passed. A core reset then drops the writes it cut off, and a
  // slave write that lands later replaces the word, as in the design.
  // ---------------------------------------------------------------------------

  function automatic void take_frame_writes(int design_cycle);
    int          write;
    int unsigned addr;
    int unsigned low;
    int unsigned high;
    int unsigned cycle;

    while (ams_model_frame_next(write, addr, low, high, cycle) != 0) begin
      if (write != 0) frame_writes.push_back('{addr, {high, low}, int'(cycle)});
    end
    while (frame_writes.size() > 0 && frame_writes[0].cycle < design_cycle) begin
      u_dma.ref_set_word(frame_writes[0].addr, frame_writes[0].data);
      frame_writes_taken++;
      void'(frame_writes.pop_front());
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Bus check: every access the responder completed against the model's
  // predictions, in order
  // ---------------------------------------------------------------------------

  function automatic void bus_mismatch(string field, bus_access_t seen, logic [31:0] expected,
                                       logic [31:0] value);
    error_count++;
    $error("ams_tb: %s bus %s at %08h taken in cycle %0d: %s expected %08h seen %08h", hex_path,
           seen.write ? "write" : "read", seen.addr, seen.cycle, field, expected, value);
    if (error_count >= max_errors) $fatal(1, "ams_tb: %0d errors, stopping", error_count);
  endfunction

  function automatic void compare_bus(bus_access_t expected, bus_access_t seen);
    if (seen.write != expected.write)
      bus_mismatch("write", seen, 32'(expected.write), 32'(seen.write));
    if (seen.addr !== expected.addr) bus_mismatch("address", seen, expected.addr, seen.addr);
    if (seen.size !== expected.size) bus_mismatch("size", seen, 32'(expected.size), 32'(seen.size));
    if (seen.prot !== expected.prot) bus_mismatch("prot", seen, 32'(expected.prot), 32'(seen.prot));
    if (expected.write) begin
      if (seen.strb !== expected.strb)
        bus_mismatch("wstrb", seen, 32'(expected.strb), 32'(seen.strb));
      if (seen.wdata !== expected.wdata) bus_mismatch("wdata", seen, expected.wdata, seen.wdata);
    end
    if (seen.resp !== expected.resp)
      bus_mismatch("response", seen, 32'(expected.resp), 32'(seen.resp));
    if (seen.cycle != expected.cycle)
      bus_mismatch("address cycle", seen, expected.cycle, seen.cycle);
    if (seen.response != expected.response)
      bus_mismatch("response cycle", seen, expected.response, seen.response);
  endfunction

  function automatic void check_bus(bit final_check);
    bus_access_t entry;
    int          write;
    int unsigned addr;
    int          size;
    int          prot;
    int          strb;
    int unsigned wdata;
    int          resp;
    int unsigned cycle;
    int unsigned response;

    while (ams_model_bus_next(
        write, addr, size, prot, strb, wdata, resp, cycle, response
    ) != 0) begin
      entry = '{
          write: write[0],
          addr: addr,
          size: size[2:0],
          prot: prot[2:0],
          strb: strb[3:0],
          wdata: wdata,
          resp: resp[1:0],
          cycle: int'(cycle),
          response: int'(response),
          epoch: int'(restarts)
      };
      model_bus.push_back(entry);
    end

    // The response of an access that a core reset cut off is dropped
    while (u_periph.log_done.size() > 0 && u_periph.log_done[0].epoch != int'(restarts)) begin
      entry = u_periph.log_done.pop_front();
      $display("ams_tb: bus %s at %08h from before the restart completed in cycle %0d of the rerun",
               entry.write ? "write" : "read", entry.addr, entry.response);
    end

    while (u_periph.log_done.size() > 0 && model_bus.size() > 0) begin
      compare_bus(model_bus.pop_front(), u_periph.log_done.pop_front());
      bus_checked++;
    end

    if (final_check) begin
      if (bus_checked > 0) $display("ams_tb: %0d bus accesses checked", bus_checked);
      foreach (u_periph.log_done[i]) begin
        error_count++;
        $error("ams_tb: %s bus %s at %08h in cycle %0d that the model does not predict", hex_path,
               u_periph.log_done[i].write ? "write" : "read", u_periph.log_done[i].addr,
               u_periph.log_done[i].cycle);
      end
      foreach (model_bus[i]) begin
        error_count++;
        $error("ams_tb: %s no bus %s at %08h, predicted in cycle %0d", hex_path,
               model_bus[i].write ? "write" : "read", model_bus[i].addr, model_bus[i].cycle);
      end
      if (u_periph.busy()) begin
        error_count++;
        $error("ams_tb: %s a bus access is still open at the end", hex_path);
      end
    end
  endfunction

  // After a fault in the main hart the model no longer follows it, so only
  // the program's own result in tohost is checked
  bit model_stopped;

  function automatic void watch_lane(commit_lane_t lane);
    if (!lane.valid || program_done) return;
    commit_count++;
    if (lane.mem_we && lane.mem_addr == TOHOST_ADDR) begin
      program_done = 1'b1;
      if (lane.mem_wdata !== 32'd1) begin
        error_count++;
        $error("ams_tb: %s the program reports failure code %0d (0x%0h)", hex_path, lane.mem_wdata,
               lane.mem_wdata);
      end
    end
  endfunction

  function automatic void watch_for_end(commit_trace_t trace);
    watch_lane(trace.lane0);
    watch_lane(trace.lane1);
  endfunction

  // Lanes in order, lane 0 the older
  function automatic void check_cycle();
    commit_trace_t trace;

    trace = dut.commit_trace;
    if (model_stopped) begin
      watch_for_end(trace);
      return;
    end
    if ($isunknown(trace.lane0.valid) || $isunknown(trace.lane1.valid)) begin
      error_count++;
      $error("ams_tb: %s unknown commit valid in run cycle %0d", hex_path, run_cycle);
      return;
    end
    if (trace.lane1.valid && !trace.lane0.valid) begin
      error_count++;
      $error("ams_tb: %s lane 1 commits without lane 0 in cycle %0d", hex_path, trace.cycle);
    end
    if (trace.lane0.valid) check_lane(trace.lane0, trace.cycle, 0);
    if (trace.lane1.valid && !program_done) check_lane(trace.lane1, trace.cycle, 1);
    check_bus(1'b0);

    // A predicted commit that has not come. The hart runs in the first
    // blocked cycle, so a commit predicted there is late in the next one.
    if (!cycle_check_off && !program_done && !trace.lane0.valid && offset_known &&
        (!in_reset || run_cycle - cycle_offset <= block_cycle + 1) && !u_debug.model_halted) begin
      if (!have_pending) fetch_pending();
      if (have_pending && run_cycle - cycle_offset > int'(pending.cycle) && !late_reported) begin
        late_reported = 1'b1;
        error_count++;
        $error("ams_tb: %s no commit of pc %08h, predicted in cycle %0d", hex_path, pending.pc,
               pending.cycle);
        if (error_count >= max_errors) $fatal(1, "ams_tb: %0d errors, stopping", error_count);
      end
    end
  endfunction

  // The hart's requests are blocked from the second edge that sees the core
  // reset asserted. No bus address may be taken from then on, and a debug
  // access whose done has not come is dropped.
  logic [1:0] core_reset_sync;
  logic       hart_blocked;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) core_reset_sync <= '0;
    else core_reset_sync <= {core_reset_sync[0], core_rst_n};
  end

  assign hart_blocked = !core_reset_sync[1];

  // The block must begin where the model expects it, as the testbench's copy
  // of the synchronizer sees it
  function automatic void check_block_start();
    int unsigned due;

    if (!running || !hart_blocked || blocked_before) return;
    // A run that ended early, or a system reset, leaves its block behind
    while (block_due.size() > 0 && block_due[0] < total_cycles) void'(block_due.pop_front());
    if (block_due.size() == 0) begin
      error_count++;
      $error("ams_tb: %s the request block begins in run cycle %0d, but the model was not told",
             hex_path, run_cycle);
      return;
    end
    due = block_due.pop_front();
    if (total_cycles != due) begin
      error_count++;
      $error("ams_tb: %s the request block begins %0d cycles from the start, the model has it %0d from the start",
             hex_path, total_cycles, due);
    end
  endfunction

  // Debug module, from the same cycle numbering
  ams_tb_debug u_debug (
      .clk_i          (clk),
      .cycle_known_i  (offset_known && running),
      .cycle_i        (run_cycle - cycle_offset),
      .hart_in_reset_i(in_reset),
      .hart_blocked_i (hart_blocked),
      .halt_req_o     (dbg_halt_req),
      .resume_req_o   (dbg_resume_req),
      .ackhavereset_o (dbg_ackhavereset),
      .reg_req_o      (dbg_reg_req),
      .reg_we_o       (dbg_reg_we),
      .reg_regno_o    (dbg_reg_regno),
      .reg_wdata_o    (dbg_reg_wdata),
      .halted_i       (dbg_halted),
      .running_i      (dbg_running),
      .havereset_i    (dbg_havereset),
      .reg_rdata_i    (dbg_reg_rdata),
      .reg_done_i     (dbg_reg_done),
      .reg_error_i    (dbg_reg_error)
  );

  // Interrupt sources, from the cycle numbering of the commit check
  ams_tb_irq #(
      .NUM_IRQ(NUM_IRQ)
  ) u_irq (
      .clk_i          (clk),
      .cycle_known_i  (offset_known && running),
      .cycle_i        (run_cycle - cycle_offset),
      .hart_in_reset_i(in_reset),
      .irq_o          (irq)
  );

  ams_tb_error_port u_error_port (
      .clk_i              (clk),
      .running_i          (running),
      .cycle_known_i      (offset_known && running),
      .cycle_i            (run_cycle - cycle_offset),
      .epoch_i            (int'(restarts)),
      .hart_in_reset_i    (in_reset),
      .ecc_uncorrectable_i(ecc_uncorrectable)
  );

  // ---------------------------------------------------------------------------
  // Delayed lockstep
  // ---------------------------------------------------------------------------

  hart_outputs_t main_outputs;
  hart_outputs_t checker_outputs;

`define AMS_TB_HART_OUTPUTS(outputs, hart) \
  assign outputs.fetch              = hart.itcm_fetch_req_o; \
  assign outputs.itcm_data          = hart.itcm_data_req_o; \
  assign outputs.dtcm_data          = hart.dtcm_data_req_o; \
  assign outputs.ecc[0]             = hart.itcm_fetch_even_ecc_o; \
  assign outputs.ecc[1]             = hart.itcm_fetch_odd_ecc_o; \
  assign outputs.ecc[2]             = hart.itcm_data_ecc_o; \
  assign outputs.ecc[3]             = hart.dtcm_data_ecc_o; \
  assign outputs.periph             = hart.periph_req_o; \
  assign outputs.periph_ack         = hart.periph_ack_o; \
  assign outputs.dbg_halted         = hart.dbg_halted_o; \
  assign outputs.dbg_havereset      = hart.dbg_havereset_o; \
  assign outputs.dbg_reg_done       = hart.dbg_reg_done_o; \
  assign outputs.dbg_reg_error      = hart.dbg_reg_error_o; \
  assign outputs.dbg_reg_rdata      = hart.dbg_reg_rdata_o; \
  assign outputs.sleep              = hart.sleep_o; \
  assign outputs.ecc_uncorrectable  = hart.ecc_uncorrectable_o; \
  assign outputs.slot_hold          = hart.slot_hold_o; \
  assign outputs.arb_slot_mode      = hart.arb_slot_mode_o; \
  assign outputs.itcm_capture_clear = hart.itcm_capture_clear_o; \
  assign outputs.dtcm_capture_clear = hart.dtcm_capture_clear_o; \
  assign outputs.regfile_we         = hart.regfile_we_o; \
  assign outputs.regfile_waddr      = hart.regfile_waddr_o; \
  assign outputs.regfile_wdata      = hart.regfile_wdata_o;

  `AMS_TB_HART_OUTPUTS(main_outputs, dut.u_core)

  if (LOCKSTEP) begin : gen_checker_outputs
    `AMS_TB_HART_OUTPUTS(checker_outputs, dut.gen_lockstep.u_checker_core)
  end else begin : gen_no_checker
    assign checker_outputs = '0;
  end

`undef AMS_TB_HART_OUTPUTS

  ams_tb_lockstep #(
      .LOCKSTEP(LOCKSTEP)
  ) u_lockstep (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cycle_known_i(offset_known && running),
      .cycle_i      (run_cycle - cycle_offset),
      .epoch_i      (int'(restarts)),
      .main_i       (main_outputs),
      .checker_i    (checker_outputs),
      .error_i      (lockstep_error),
      .groups_i     (lockstep_groups),
      .test_fail_i  (lockstep_test_fail),
      .clear_o      (lockstep_clear),
      .test_o       (lockstep_test)
  );

  // Fault runs: +lockstep_fault=SITE:HART:BIT:CYCLE,... inverts one bit of a
  // flop of the main hart (0) or the checker hart (1), CYCLE written as for
  // +lockstep_clear. The bound checkers of a disturbed hart are switched off
  // from its first flip on, since the fault breaks their invariants on
  // purpose. With
  // +lockstep_model_stops the commit check ends at the first fault, for a
  // fault in the main hart that the model cannot follow.
  typedef struct {
    string site;
    int    hart;
    int    bit_index;
    int    epoch;
    int    cycle;
    bit    done;
  } fault_t;

  fault_t fault_plan[$];
  bit     model_stops;

  initial begin
    string text;
    string items[$];

    model_stopped = 1'b0;
    model_stops = $test$plusargs("lockstep_model_stops");
    if ($value$plusargs("lockstep_fault=%s", text)) begin
      split_list(text, items);
      foreach (items[i]) begin
        fault_t fault;
        string  fields[$];
        string  item;
        int     start;

        item = items[i];
        fields.delete();
        start = 0;
        for (int j = 0; j <= item.len(); j++) begin
          if (j == item.len() || item[j] == ":") begin
            fields.push_back(item.substr(start, j - 1));
            start = j + 1;
          end
        end
        if (fields.size() != 4) $fatal(1, "ams_tb: bad +lockstep_fault item '%s'", item);
        fault.site = fields[0];
        fault.hart = fields[1].atoi();
        fault.bit_index = fields[2].atoi();
        u_lockstep.parse_cycle(fields[3], fault.epoch, fault.cycle);
        fault.done = 1'b0;
        fault_plan.push_back(fault);
      end
    end
    foreach (fault_plan[i]) begin
      if (fault_plan[i].hart != 0 && fault_plan[i].hart != 1) begin
        $fatal(1, "ams_tb: no hart %0d", fault_plan[i].hart);
      end
    end
  end

  // The fault sites name flops of the checker hart and the lockstep unit,
  // so they exist only in the default build. 1 ns in, the plan above is
  // complete and no clock edge has come yet.
  if (LOCKSTEP) begin : gen_faults
`include "ams_tb_fault_sites.svh"

    function automatic int fault_site(string name);
      case (name)
        "regfile":      return FAULT_SITE_REGFILE;
        "if1_addr":     return FAULT_SITE_IF1_ADDR;
        "if2":          return FAULT_SITE_IF2;
        "if3":          return FAULT_SITE_IF3;
        "queue":        return FAULT_SITE_QUEUE;
        "ex":           return FAULT_SITE_EX;
        "mem":          return FAULT_SITE_MEM;
        "wb":           return FAULT_SITE_WB;
        "mstatus":      return FAULT_SITE_MSTATUS;
        "mepc":         return FAULT_SITE_MEPC;
        "btic_fill":    return FAULT_SITE_BTIC_FILL;
        "btic_locked":  return FAULT_SITE_BTIC_LOCKED;
        "irq_level":    return FAULT_SITE_IRQ_LEVEL;
        "lockstep_in":  return FAULT_SITE_LOCKSTEP_IN;
        "lockstep_out": return FAULT_SITE_LOCKSTEP_OUT;
        "fpu":          return FAULT_SITE_FPU;
        "stack_index":  return FAULT_SITE_STACK_INDEX;
        default:        $fatal(1, "ams_tb: no fault site '%s'", name);
      endcase
      return -1;
    endfunction

    initial begin
      #1;
      foreach (fault_plan[i]) void'(fault_site(fault_plan[i].site));
    end

    // The checkers of the disturbed hart go off just before its first flip.
    // Only assert directives are killed (control 5, every assertion type,
    // directive 1), so the cover points keep counting. A kill also drops the
    // attempts already under way, such as one that began at a stacked take
    // and would see the flipped frame end early. A flip in a
    // delay line disturbs the lockstep unit, whose checker goes off too, and
    // one in the main side of the output delay line disturbs neither hart.
    function automatic void checkers_off(int hart, string site);
      if (site == "lockstep_in" || site == "lockstep_out") begin
        $assertcontrol(5, 15, 1, 0, dut.gen_lockstep.u_lockstep);
      end
      if (site == "lockstep_out") return;
      if (hart == 0) $assertcontrol(5, 15, 1, 0, dut.u_core);
      else $assertcontrol(5, 15, 1, 0, dut.gen_lockstep.u_checker_core);
    endfunction

    // Flips land 2 ns after the rising edge, so that the whole cycle, as the
    // checks sample it at the falling edge, sees the flipped flop
    always @(posedge clk) begin
      #2;
      foreach (fault_plan[i]) begin
        if (!fault_plan[i].done && u_lockstep.known && u_lockstep.epoch == fault_plan[i].epoch &&
            u_lockstep.cycle == fault_plan[i].cycle) begin
          fault_plan[i].done = 1'b1;
          checkers_off(fault_plan[i].hart, fault_plan[i].site);
          fault_flip(fault_site(fault_plan[i].site), fault_plan[i].hart, fault_plan[i].bit_index);
          $display("ams_tb: fault: bit %0d of %s in hart %0d flipped in cycle %0d (run %0d)",
                   fault_plan[i].bit_index, fault_plan[i].site, fault_plan[i].hart,
                   fault_plan[i].cycle, fault_plan[i].epoch);
          if (model_stops && !model_stopped) begin
            model_stopped = 1'b1;
            $display("ams_tb: the commit check stops at the fault, the model cannot follow it");
          end
        end
      end
    end
  end else begin : gen_no_faults
    initial begin
      #1;
      if (fault_plan.size() > 0) $fatal(1, "ams_tb: fault runs need the checker hart");
    end
  end

  function automatic void report_faults();
    foreach (fault_plan[i]) begin
      if (!fault_plan[i].done) begin
        error_count++;
        $error("ams_tb: %s the fault in %s of hart %0d due in cycle %0d (run %0d) was never applied",
               hex_path, fault_plan[i].site, fault_plan[i].hart, fault_plan[i].cycle,
               fault_plan[i].epoch);
      end
    end
  endfunction

  // Peripheral bus, with the same cycle numbering
  ams_tb_axi_responder #(
      .ID_W  (1),
      .DATA_W(32)
  ) u_periph (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cycle_known_i (offset_known && running),
      .cycle_i       (run_cycle - cycle_offset),
      .epoch_i       (int'(restarts)),
      .hart_blocked_i(hart_blocked),
      .awvalid_i     (m_awvalid),
      .awready_o     (m_awready),
      .awid_i        (m_awid),
      .awaddr_i      (m_awaddr),
      .awlen_i       (m_awlen),
      .awsize_i      (m_awsize),
      .awburst_i     (m_awburst),
      .awlock_i      (m_awlock),
      .awcache_i     (m_awcache),
      .awprot_i      (m_awprot),
      .wvalid_i      (m_wvalid),
      .wready_o      (m_wready),
      .wdata_i       (m_wdata),
      .wstrb_i       (m_wstrb),
      .wlast_i       (m_wlast),
      .bvalid_o      (m_bvalid),
      .bready_i      (m_bready),
      .bid_o         (m_bid),
      .bresp_o       (m_bresp),
      .arvalid_i     (m_arvalid),
      .arready_o     (m_arready),
      .arid_i        (m_arid),
      .araddr_i      (m_araddr),
      .arlen_i       (m_arlen),
      .arsize_i      (m_arsize),
      .arburst_i     (m_arburst),
      .arlock_i      (m_arlock),
      .arcache_i     (m_arcache),
      .arprot_i      (m_arprot),
      .rvalid_o      (m_rvalid),
      .rready_i      (m_rready),
      .rid_o         (m_rid),
      .rdata_o       (m_rdata),
      .rresp_o       (m_rresp),
      .rlast_o       (m_rlast)
  );

  // What a core reset blocks, from our own model of its synchronizer
  ams_tb_core_reset u_core_reset (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .core_rst_ni        (core_rst_n),
      .main_i             (main_outputs),
      .sleep_i            (sleep),
      .dbg_halted_i       (dbg_halted),
      .dbg_reg_done_i     (dbg_reg_done),
      .dbg_reg_error_i    (dbg_reg_error),
      .dbg_reg_rdata_i    (dbg_reg_rdata),
      .dbg_havereset_i    (dbg_havereset),
      .ecc_uncorrectable_i(ecc_uncorrectable),
      .lockstep_error_i   (lockstep_error),
      .s_bvalid_i         (s_bvalid),
      .s_bready_i         (s_bready)
  );

  // +core_reset_more=R,...: one more core reset in each rerun, at run cycle R
  int core_reset_more[$];

  initial begin
    string text;
    string items[$];

    text = "";
    void'($value$plusargs("core_reset_more=%s", text));
    split_list(text, items);
    foreach (items[i]) core_reset_more.push_back(items[i].atoi());
  end

  // Only to show that the bus model's reset check can fail: in every period
  // of rst_ni, awvalid, wvalid and arvalid are forced high for one cycle each
  initial begin
    if ($test$plusargs("force_valid_in_reset")) begin
      forever begin
        wait (rst_n === 1'b0);
        @(negedge clk);
        #1 force m_awvalid = 1'b1;
        @(negedge clk);
        #1 release m_awvalid;
        force m_wvalid = 1'b1;
        @(negedge clk);
        #1 release m_wvalid;
        force m_arvalid = 1'b1;
        @(negedge clk);
        #1 release m_arvalid;
        wait (rst_n === 1'b1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reset and load sequence
  // ---------------------------------------------------------------------------

  // rst_ni release, initializer, program load, then the hart's own reset
  // release. With +preload the hart is let go together with rst_ni and the
  // image is written again at every falling edge until the first commit, so
  // that it is in place however the initializer ends and the hart's first
  // fetch comes right behind it. Inputs change 1 ns after a falling edge, so
  // the checker at that edge has already counted the cycle.
  task automatic bring_up();
    @(negedge clk);
    #1;
    rst_n = 1'b1;
    model_start();
    if (dma_early) u_dma.kick(1'b0);
    if (preload) begin
      collect_image();
      image_to_reference();
      core_rst_n = 1'b1;
      preload_active = 1'b1;
      running = 1'b1;
    end else begin
      repeat (init_wait) @(negedge clk);
      if (dma_boot) dma_load_image();
      else load_image();
      inject_faults();
      inject_dma_faults();

      // Traffic with the hart in reset may write ITCM
      if (dma_hold > 0) begin
        u_dma.itcm_write_ok = 1'b1;
        u_dma.traffic_on = 1'b1;
        repeat (dma_hold) @(negedge clk);
        u_dma.drain();
        u_dma.itcm_write_ok = 1'b0;
        $display("ams_tb: DMA traffic with the hart in reset done");
      end

      @(negedge clk);
      #1;
      while (slot_phase >= 0 && slot_phase_at_release() != slot_phase) begin
        @(negedge clk);
        #1;
      end
      core_rst_n = 1'b1;
      model_slot_phase();
      model_block();
      running = 1'b1;
      u_dma.traffic_on = dma_traffic;

      // Only to show that the commit check sees slave slots: ITCM writes
      // open slots that the model does not know of
      u_dma.itcm_write_ok = $test$plusargs("dma_itcm_write_running");
    end
  endtask

  // DMA work after the end of the program, then the memory compare and the
  // verdict
  task automatic finish_run();
    if (dma_used) begin
      repeat (4) @(negedge clk);
      u_dma.drain();
      dma_readback_ranges();
      u_dma.report();
    end
    if (frame_writes_taken > 0)
      $display("ams_tb: %0d frame doublewords written by stacked takes", frame_writes_taken);
    // Queued scrubs take the first cycles the TCMs are left free
    if (check_memory && !model_stopped) begin
      if (flip_addr.size() > 0) repeat (16) @(negedge clk);
      check_memory_contents();
    end
    if (!model_stopped) check_bus(1'b1);
    error_count += u_periph.error_count;
    error_count += u_dma.error_count;
    error_count += u_irq.error_count;
    u_debug.report();
    error_count += u_debug.error_count;
    u_error_port.report();
    error_count += u_error_port.error_count;
    u_lockstep.report();
    error_count += u_lockstep.error_count;
    u_core_reset.report();
    error_count += u_core_reset.error_count;
    report_faults();
    if (min_traps > 0) begin
      $display("ams_tb: %0d traps compared with the model", traps_checked);
      if (traps_checked < min_traps) begin
        error_count++;
        $error("ams_tb: %s %0d traps compared with the model, at least %0d required", hex_path,
               traps_checked, min_traps);
      end
    end
    dump_words();
    if (error_count == 0) begin
      $display("ams_tb: PASS %s, %0d commits, %0d cycles after the last start, %0d restarts%s",
               hex_path, commit_count, run_cycle - cycle_offset, restarts,
               cycle_check_off ? ", commit cycles not compared" : "");
    end else begin
      $display("ams_tb: FAIL %s, %0d errors", hex_path, error_count);
    end
    $finish;
  endtask

  initial begin
    rst_n = 1'b0;
    core_rst_n = 1'b0;
    running = 1'b0;
    in_reset = 1'b0;
    block_cycle = -1;
    blocked_before = 1'b1;
    program_done = 1'b0;
    commit_count = 0;
    traps_checked = 0;
    error_count = 0;
    total_cycles = 0;
    frame_writes_taken = 0;
    restarts = 0;
    bus_checked = 0;

    if (!$value$plusargs("hex=%s", hex_path)) $fatal(1, "ams_tb: no +hex=<program>");
    boot_addr = ams_pkg::ITCM_BASE;
    void'($value$plusargs("boot_addr=%h", boot_addr));
    hart_id = 0;
    void'($value$plusargs("hart_id=%h", hart_id));
    max_cycles = 300000;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    max_errors = 10;
    void'($value$plusargs("max_errors=%d", max_errors));
    init_wait = ams_pkg::TCM_INIT_CYCLES + 64;
    void'($value$plusargs("init_wait=%d", init_wait));
    start_offset = -1;
    void'($value$plusargs("start_offset=%d", start_offset));
    core_reset_at = -1;
    void'($value$plusargs("core_reset_at=%d", core_reset_at));
    core_reset_len = 4;
    void'($value$plusargs("core_reset_len=%d", core_reset_len));
    sys_reset_at = -1;
    void'($value$plusargs("sys_reset_at=%d", sys_reset_at));
    sys_reset_len = 4;
    void'($value$plusargs("sys_reset_len=%d", sys_reset_len));
    trace_on  = $test$plusargs("trace");
    $display("ams_tb: %0d BTIC entries, a fetch queue of %0d packets, %0d interrupt sources",
             BTIC_ENTRIES, FETCH_QUEUE_DEPTH, NUM_IRQ);
    // Commits keep every value check but not the model's cycle. A fetch queue
    // below the default depth may issue later than the timing rules give, so
    // the switch is refused for any other build.
    cycle_check_off = $test$plusargs("no_cycle_check");
    if (cycle_check_off && FETCH_QUEUE_DEPTH >= ams_pkg::FETCH_QUEUE_DEPTH_DEFAULT) begin
      $fatal(1, "ams_tb: +no_cycle_check needs a fetch queue below %0d packets, this build has %0d",
             ams_pkg::FETCH_QUEUE_DEPTH_DEFAULT, FETCH_QUEUE_DEPTH);
    end
    flip_list = "";
    void'($value$plusargs("flip=%s", flip_list));
    double_list = "";
    void'($value$plusargs("double=%s", double_list));
    dump_list = "";
    void'($value$plusargs("dump=%s", dump_list));
    preload = $test$plusargs("preload");
    dma_boot = $test$plusargs("dma_boot");
    dma_traffic = $test$plusargs("dma_traffic");
    dma_early = $test$plusargs("dma_early");
    dma_hold = 0;
    void'($value$plusargs("dma_hold=%d", dma_hold));
    dma_double = 0;
    void'($value$plusargs("dma_double=%d", dma_double));
    dma_single = 0;
    void'($value$plusargs("dma_single=%d", dma_single));
    dma_readback = "";
    void'($value$plusargs("dma_readback=%s", dma_readback));
    dma_used = dma_boot || dma_traffic || dma_early || dma_hold > 0 || dma_readback != "" ||
        $test$plusargs("dma_itcm_write") || $test$plusargs("dma_dtcm_write");
    check_memory = !$test$plusargs("no_check_memory");
    periph_off = $test$plusargs("periph_off");
    end_halted = $test$plusargs("end_halted");
    min_traps = 0;
    void'($value$plusargs("min_traps=%d", min_traps));
    if (end_halted && min_traps == 0) $fatal(1, "ams_tb: +end_halted needs +min_traps=N, N at least 1");
    begin
      string phase_text;

      slot_phase = -1;
      if ($value$plusargs("slot_phase=%s", phase_text)) begin
        slot_phase = (phase_text == "random") ? $urandom_range(15) : phase_text.atoi() % 16;
      end
    end
    if (preload && (dma_boot || dma_hold > 0 || slot_phase >= 0)) begin
      $fatal(1, "ams_tb: +preload does not take +dma_boot, +dma_hold or +slot_phase");
    end
    preload_active = 1'b0;
    if (preload && (flip_list != "" || double_list != "")) begin
      $fatal(1, "ams_tb: +preload does not take +flip or +double");
    end
    // The first run's request block is placed by the start rule's offset
    if (preload && core_reset_at >= 0) $fatal(1, "ams_tb: +preload does not take +core_reset_at");

    repeat (8) @(negedge clk);
    bring_up();
  end

  // One step a cycle at the falling edge: count, check, then apply any reset
  // due in this cycle
  always @(negedge clk) begin
    if (running) begin
      run_cycle++;
      total_cycles++;
      check_block_start();
      // A hart halted from cycle 0 commits nothing to place cycle 0 by
      if (!offset_known && !preload && u_debug.halt_through_reset &&
          run_cycle == HART_START_OFFSET) begin
        offset_known = 1'b1;
        cycle_offset = HART_START_OFFSET;
      end
      if (offset_known && !in_reset) take_frame_writes(run_cycle - cycle_offset);
      check_cycle();
      if (offset_known && !in_reset) u_debug.check_cycle(run_cycle - cycle_offset);
      if (preload_active) begin
        if (offset_known) preload_active = 1'b0;
        else write_image();
      end

      // A hart that never reaches tohost ends halted, once the debug script
      // has read what it checks
      if (end_halted && !program_done && u_debug.script_done) begin
        program_done = 1'b1;
        $display("ams_tb: the debug script is done, so the run ends");
      end

      if (program_done) begin
        running = 1'b0;
        fork
          finish_run();
        join_none
      end

      if (total_cycles >= max_cycles) begin
        $fatal(1, "ams_tb: %s watchdog, %0d cycles without the end of the program", hex_path,
               total_cycles);
      end

      // Hart reset alone: the TCMs keep the program, a fresh model follows
      // the rerun
      if (core_reset_at >= 0 && run_cycle == core_reset_at) begin
        core_reset_at = -1;
        core_rst_n = 1'b0;
        in_reset = 1'b1;
        $display("ams_tb: core_rst_ni asserted in run cycle %0d", run_cycle);
        fork
          begin
            // Open bursts run on through the reset, and new ones wait for
            // the release
            @(negedge clk);
            u_dma.traffic_on = 1'b0;
          end
          begin
            repeat (core_reset_len) @(negedge clk);
            #1;
            running = 1'b0;
            core_rst_n = 1'b1;
            restarts++;
            core_reset_at = core_reset_more.size() > 0 ? core_reset_more.pop_front() : -1;
            model_start();
            model_slot_phase();
            model_block();
            mark_uncorrectable();
            if (dma_traffic) begin
              u_dma.traffic_on = 1'b1;
              u_dma.kick(1'b1);
            end
            in_reset = 1'b0;
            running  = 1'b1;
            $display("ams_tb: core_rst_ni released");
          end
        join_none
      end

      // Full reset: the initializer runs again and the program is reloaded
      if (sys_reset_at >= 0 && run_cycle == sys_reset_at) begin
        sys_reset_at = -1;
        running = 1'b0;
        rst_n = 1'b0;
        $display("ams_tb: rst_ni asserted in run cycle %0d", run_cycle);
        fork
          begin
            repeat (2) @(negedge clk);
            core_rst_n = 1'b0;
            repeat (sys_reset_len) @(negedge clk);
            restarts++;
            bring_up();
          end
        join_none
      end
    end
    blocked_before = hart_blocked;
  end

endmodule
