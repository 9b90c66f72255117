// Load-store unit testbench with behavioral TCMs, a slave-port writer and error injection
module tb_lsu;
  import ams_pkg::*;

  localparam int unsigned Tcms = 2;
  localparam int unsigned TcmItcm = 0;
  localparam int unsigned TcmDtcm = 1;
  localparam int unsigned PoolWords = 6;
  localparam int unsigned ResetEvery = 6000;

  // ---------------------------------------------------------------------------
  // Independent SECDED code, built from the column rule
  // ---------------------------------------------------------------------------

  logic [7:0] column[64];

  function automatic int unsigned weight(logic [7:0] value);
    int unsigned count = 0;
    for (int unsigned b = 0; b < 8; b++) count += value[b];
    return count;
  endfunction

  function automatic void build_columns();
    int unsigned next = 0;
    for (int unsigned v = 0; v < 256; v++) begin
      if (weight(8'(v)) == 3) begin
        column[next] = 8'(v);
        next++;
      end
    end
    for (int unsigned v = 0; v < 256 && next < 64; v++) begin
      if (weight(8'(v)) == 5) begin
        column[next] = 8'(v);
        next++;
      end
    end
  endfunction

  function automatic logic [71:0] encode(logic [63:0] data);
    logic [7:0] check = '0;
    for (int unsigned i = 0; i < 64; i++) begin
      if (data[i]) check ^= column[i];
    end
    return {check, data};
  endfunction

  // Syndrome that a set of flipped bits produces
  function automatic logic [7:0] flip_syndrome(logic [71:0] flips);
    logic [7:0] syndrome = '0;
    for (int unsigned i = 0; i < 64; i++) begin
      if (flips[i]) syndrome ^= column[i];
    end
    for (int unsigned j = 0; j < 8; j++) begin
      if (flips[64+j]) syndrome[j] ^= 1'b1;
    end
    return syndrome;
  endfunction

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  logic                             en;
  logic                             ex_valid;
  logic                             ex_store;
  mem_size_e                        ex_size;
  logic                             ex_unsigned;
  logic            [          31:0] ex_addr;
  logic            [          31:0] ex_store_data;
  logic                             ex_misaligned;
  logic                             ex_fault;
  logic                             ex_periph;
  logic                             ex_itcm;
  logic                             mem_kill;
  logic            [          31:0] mem_load_data;
  logic                             mem_ecc_fault;
  tcm_req_t                         itcm_req;
  tcm_req_t                         dtcm_req;
  logic            [TCM_WORD_W-1:0] itcm_even_rdata;
  logic            [TCM_WORD_W-1:0] itcm_odd_rdata;
  logic            [TCM_WORD_W-1:0] dtcm_rdata;
  tcm_req_t                         itcm_snoop;
  tcm_req_t                         dtcm_snoop;
  tcm_ecc_report_t                  itcm_ecc;
  tcm_ecc_report_t                  dtcm_ecc;

  ams_lsu dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .en_i             (en),
      .ex_valid_i       (ex_valid),
      .ex_store_i       (ex_store),
      .ex_size_i        (ex_size),
      .ex_unsigned_i    (ex_unsigned),
      .ex_addr_i        (ex_addr),
      .ex_store_data_i  (ex_store_data),
      .ex_priv_i        (PRIV_M),
      .ex_misaligned_o  (ex_misaligned),
      .ex_fault_o       (ex_fault),
      .ex_periph_o      (ex_periph),
      .ex_itcm_o        (ex_itcm),
      .mem_kill_i       (mem_kill),
      .mem_load_data_o  (mem_load_data),
      .mem_ecc_fault_o  (mem_ecc_fault),
      .itcm_req_o       (itcm_req),
      .itcm_gnt_i       (itcm_req.req),
      .itcm_even_rdata_i(itcm_even_rdata),
      .itcm_odd_rdata_i (itcm_odd_rdata),
      .itcm_snoop_i     (itcm_snoop),
      .itcm_ecc_o       (itcm_ecc),
      .dtcm_req_o       (dtcm_req),
      .dtcm_gnt_i       (dtcm_req.req),
      .dtcm_rdata_i     (dtcm_rdata),
      .dtcm_snoop_i     (dtcm_snoop),
      .dtcm_ecc_o       (dtcm_ecc)
  );

  // ---------------------------------------------------------------------------
  // Behavioral TCMs and the slave-port writer
  // ---------------------------------------------------------------------------

  // Word index 0 to 8191 for ITCM (bit 0 is the bank), 0 to 4095 for DTCM
  logic        [71:0] tcm_mem     [Tcms][ITCM_WORDS];

  logic               slave_req;
  logic               slave_we;
  int unsigned        slave_tcm;
  logic        [12:0] slave_addr;
  logic        [71:0] slave_wdata;
  logic               slave_gnt;

  assign slave_gnt = slave_req && !((slave_tcm == TcmItcm) ? itcm_req.req : dtcm_req.req);

  always_comb begin
    itcm_snoop = '0;
    dtcm_snoop = '0;
    if (slave_gnt && slave_we) begin
      if (slave_tcm == TcmItcm) begin
        itcm_snoop = '{req: 1'b1, we: 1'b1, addr: slave_addr, wdata: slave_wdata};
      end else begin
        dtcm_snoop = '{req: 1'b1, we: 1'b1, addr: slave_addr, wdata: slave_wdata};
      end
    end
  end

  // Read data shows a word only in the cycle after its read, noise otherwise
  always @(posedge clk) begin
    logic even_read;
    logic odd_read;
    logic dtcm_read;
    logic [12:0] even_addr;
    logic [12:0] odd_addr;
    logic [12:0] dtcm_addr;

    even_read = 1'b0;
    odd_read  = 1'b0;
    dtcm_read = 1'b0;
    even_addr = '0;
    odd_addr  = '0;
    dtcm_addr = '0;

    if (itcm_req.req && !itcm_req.we) begin
      if (itcm_req.addr[0]) begin
        odd_read = 1'b1;
        odd_addr = itcm_req.addr;
      end else begin
        even_read = 1'b1;
        even_addr = itcm_req.addr;
      end
    end else if (slave_gnt && !slave_we && slave_tcm == TcmItcm) begin
      if (slave_addr[0]) begin
        odd_read = 1'b1;
        odd_addr = slave_addr;
      end else begin
        even_read = 1'b1;
        even_addr = slave_addr;
      end
    end
    if (dtcm_req.req && !dtcm_req.we) begin
      dtcm_read = 1'b1;
      dtcm_addr = dtcm_req.addr;
    end else if (slave_gnt && !slave_we && slave_tcm == TcmDtcm) begin
      dtcm_read = 1'b1;
      dtcm_addr = slave_addr;
    end

    itcm_even_rdata <= even_read ? tcm_mem[TcmItcm][even_addr] : 72'({$urandom, $urandom, $urandom});
    itcm_odd_rdata <= odd_read ? tcm_mem[TcmItcm][odd_addr] : 72'({$urandom, $urandom, $urandom});
    dtcm_rdata <= dtcm_read ? tcm_mem[TcmDtcm][dtcm_addr] : 72'({$urandom, $urandom, $urandom});

    if (itcm_req.req && itcm_req.we) tcm_mem[TcmItcm][itcm_req.addr] <= itcm_req.wdata;
    if (dtcm_req.req && dtcm_req.we) tcm_mem[TcmDtcm][dtcm_req.addr] <= dtcm_req.wdata;
    if (itcm_snoop.req) tcm_mem[TcmItcm][itcm_snoop.addr] <= itcm_snoop.wdata;
    if (dtcm_snoop.req) tcm_mem[TcmDtcm][dtcm_snoop.addr] <= dtcm_snoop.wdata;
  end

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------

  // Intended data of every word and the bits flipped in storage
  logic [63:0] ref_data[Tcms][ITCM_WORDS];
  logic [71:0] ref_flips[Tcms][ITCM_WORDS];

  // A word pool per TCM so that the slave often meets the core on one word
  logic [12:0] pool[Tcms][PoolWords];

  typedef struct {
    logic        valid;
    logic        store;
    mem_size_e   size;
    logic        is_unsigned;
    logic [31:0] addr;
    logic [31:0] store_data;
    int unsigned tcm;
    logic [12:0] word;
    // Word as it was read, then updated by later writes of others
    logic [63:0] held_data;
    logic [71:0] held_flips;
  } op_t;

  op_t ex_op;
  op_t mem_op;

  int unsigned errors = 0;
  int unsigned count_load = 0;
  int unsigned count_store = 0;
  int unsigned count_misaligned = 0;
  int unsigned count_fault = 0;
  int unsigned count_corrected = 0;
  int unsigned count_uncorrectable = 0;
  int unsigned count_held = 0;
  int unsigned count_held_update = 0;
  int unsigned count_killed = 0;
  int unsigned count_itcm = 0;

  function automatic op_t idle_op();
    op_t op;
    op.valid       = 1'b0;
    op.store       = 1'b0;
    op.size        = SIZE_BYTE;
    op.is_unsigned = 1'b0;
    op.addr        = '0;
    op.store_data  = '0;
    op.tcm         = 0;
    op.word        = '0;
    op.held_data   = '0;
    op.held_flips  = '0;
    return op;
  endfunction

  function automatic bit ref_in_itcm(logic [31:0] addr);
    return addr >= 32'h8000_0000 && addr < 32'h8001_0000;
  endfunction

  function automatic bit ref_in_dtcm(logic [31:0] addr);
    return addr >= 32'h8010_0000 && addr < 32'h8010_8000;
  endfunction

  function automatic bit ref_in_periph(logic [31:0] addr);
    return addr >= 32'h4000_0000 && addr <= 32'h7FFF_FFFF;
  endfunction

  function automatic bit ref_aligned(mem_size_e size, logic [31:0] addr);
    case (size)
      SIZE_BYTE: return 1'b1;
      SIZE_HALF: return addr % 2 == 0;
      default:   return addr % 4 == 0;
    endcase
  endfunction

  function automatic int unsigned size_bytes(mem_size_e size);
    case (size)
      SIZE_BYTE: return 1;
      SIZE_HALF: return 2;
      default:   return 4;
    endcase
  endfunction

  function automatic logic [31:0] ref_load(logic [63:0] data, op_t op);
    int unsigned offset = op.addr % 8;
    int unsigned bytes = size_bytes(op.size);
    logic [31:0] value = '0;
    for (int unsigned b = 0; b < bytes; b++) value[8*b+:8] = data[8*(offset+b)+:8];
    if (!op.is_unsigned && value[8*bytes-1]) begin
      for (int unsigned b = 8 * bytes; b < 32; b++) value[b] = 1'b1;
    end
    return value;
  endfunction

  function automatic logic [63:0] ref_merge(logic [63:0] data, op_t op);
    int unsigned offset = op.addr % 8;
    logic [63:0] merged = data;
    for (int unsigned b = 0; b < size_bytes(op.size); b++) begin
      merged[8*(offset+b)+:8] = op.store_data[8*b+:8];
    end
    return merged;
  endfunction

  function automatic logic [12:0] word_of(logic [31:0] addr, int unsigned tcm);
    return (tcm == TcmItcm) ? 13'((addr - 32'h8000_0000) / 8) : 13'((addr - 32'h8010_0000) / 8);
  endfunction

  // Fill both TCMs with valid random words and pick the shared word pool
  task automatic init_memory();
    for (int unsigned t = 0; t < Tcms; t++) begin
      for (int unsigned w = 0; w < ITCM_WORDS; w++) begin
        ref_data[t][w]  = {$urandom, $urandom};
        ref_flips[t][w] = '0;
        tcm_mem[t][w]   = encode(ref_data[t][w]);
      end
      for (int unsigned p = 0; p < PoolWords; p++) begin
        pool[t][p] = 13'($urandom_range((t == TcmItcm) ? ITCM_WORDS - 1 : DTCM_WORDS - 1));
      end
    end
  endtask

  // Flip one or two distinct bits of a stored word
  task automatic inject(int unsigned tcm, logic [12:0] word);
    int unsigned first;
    int unsigned second;
    logic [71:0] flips;
    if (ref_flips[tcm][word] != '0) return;
    first = $urandom_range(71);
    flips = 72'd1 << first;
    if ($urandom_range(3) == 0) begin
      do second = $urandom_range(71); while (second == first);
      flips |= 72'd1 << second;
    end
    ref_flips[tcm][word] = flips;
    tcm_mem[tcm][word] ^= flips;
  endtask

  // Next op for EX
  task automatic new_op(output op_t op);
    int unsigned pick = $urandom_range(99);
    int unsigned tcm;
    logic [31:0] base;
    op = idle_op();
    if (pick < 15) return;
    op.valid       = 1'b1;
    op.store       = 1'($urandom_range(1));
    op.size        = mem_size_e'($urandom_range(2));
    op.is_unsigned = 1'($urandom_range(1));
    op.store_data  = $urandom;
    pick           = $urandom_range(99);
    if (pick < 8) begin
      // Outside the TCMs: just past each end, peripherals, anything
      case ($urandom_range(
          4
      ))
        0: op.addr = 32'h8001_0000 + 32'($urandom_range(64));
        1: op.addr = 32'h8010_8000 + 32'($urandom_range(64));
        2: op.addr = 32'h7FFF_FFF8 + 32'($urandom_range(7));
        3: op.addr = 32'h4000_0000 + 32'($urandom_range(32'h00FF_FFFF));
        default: op.addr = $urandom;
      endcase
      return;
    end
    tcm  = (pick < 50) ? TcmItcm : TcmDtcm;
    base = (tcm == TcmItcm) ? 32'h8000_0000 : 32'h8010_0000;
    if ($urandom_range(99) < 70) begin
      op.addr = base + 32'(pool[tcm][$urandom_range(PoolWords-1)]) * 8;
    end else begin
      op.addr = base + 32'($urandom_range((tcm == TcmItcm) ? ITCM_WORDS - 1 : DTCM_WORDS - 1)) * 8;
    end
    op.addr += 32'($urandom_range(7));
    if ($urandom_range(99) < 75) op.addr &= ~32'(size_bytes(op.size) - 1);
  endtask

  task automatic check(bit condition, string what);
    if (!condition) begin
      errors++;
      $error("cycle %0t: %s", $time, what);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus and checks, one loop iteration a cycle
  // ---------------------------------------------------------------------------

  int unsigned cycles;

  initial begin
    op_t                    next;
    bit                     ex_access;
    int unsigned            ex_tcm;
    bit                     expect_write;
    logic            [63:0] expect_merged;
    int unsigned            bits_flipped;
    bit                     slave_write_granted;
    tcm_ecc_report_t        report;

    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 30000;
    build_columns();
    init_memory();

    en = 1'b0;
    ex_valid = 1'b0;
    ex_store = 1'b0;
    ex_size = SIZE_BYTE;
    ex_unsigned = 1'b0;
    ex_addr = '0;
    ex_store_data = '0;
    mem_kill = 1'b0;
    slave_req = 1'b0;
    slave_we = 1'b0;
    slave_tcm = 0;
    slave_addr = '0;
    slave_wdata = '0;
    ex_op = idle_op();
    mem_op = idle_op();

    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    new_op(ex_op);

    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);

      // Reset in mid-traffic: the op in MEM is dropped and nothing is written
      if (cycle % ResetEvery == ResetEvery - 1) begin
        rst_n     = 1'b0;
        ex_valid  = 1'b0;
        slave_req = 1'b0;
        #1;
        check(!itcm_req.req && !dtcm_req.req, "request during reset");
        mem_op = idle_op();
        @(negedge clk);
        rst_n = 1'b1;
      end

      // Inputs of this cycle
      en = $urandom_range(99) >= 25;
      mem_kill = mem_op.valid && ($urandom_range(99) < 10);

      ex_valid = ex_op.valid;
      ex_store = ex_op.store;
      ex_size = ex_op.size;
      ex_unsigned = ex_op.is_unsigned;
      ex_addr = ex_op.addr;
      ex_store_data = ex_op.store_data;

      ex_access = ex_op.valid && ref_aligned(ex_op.size, ex_op.addr) &&
          (ref_in_itcm(ex_op.addr) || ref_in_dtcm(ex_op.addr));
      ex_tcm = ref_in_itcm(ex_op.addr) ? TcmItcm : TcmDtcm;

      // Slave traffic, aimed at the word held in MEM half of the time
      slave_req = $urandom_range(99) < 40;
      slave_we = $urandom_range(99) < 75;
      if (mem_op.valid && $urandom_range(1) == 1) begin
        slave_tcm  = mem_op.tcm;
        slave_addr = mem_op.word;
      end else begin
        slave_tcm  = $urandom_range(1);
        slave_addr = pool[slave_tcm][$urandom_range(PoolWords-1)];
      end
      slave_wdata = encode({$urandom, $urandom});
      #1;

      // EX outputs
      check(ex_misaligned == (ex_op.valid && !ref_aligned(ex_op.size, ex_op.addr)), $sformatf(
            "ex_misaligned_o %0b for address 0x%08h", ex_misaligned, ex_op.addr));
      check(ex_fault == (ex_op.valid && ref_aligned(ex_op.size, ex_op.addr) && !ref_in_itcm(
            ex_op.addr) && !ref_in_dtcm(ex_op.addr) && !ref_in_periph(ex_op.addr)), $sformatf(
            "ex_fault_o %0b for address 0x%08h", ex_fault, ex_op.addr));
      check(ex_periph == (ex_op.valid && ref_aligned(ex_op.size, ex_op.addr) && ref_in_periph(
            ex_op.addr)), $sformatf("ex_periph_o %0b for address 0x%08h", ex_periph, ex_op.addr));
      check(ex_itcm == (ex_access && ex_tcm == TcmItcm), $sformatf(
            "ex_itcm_o %0b for address 0x%08h", ex_itcm, ex_op.addr));

      // MEM outputs, in the enabled cycle after the read
      expect_write  = 1'b0;
      expect_merged = '0;
      if (en && mem_op.valid) begin
        bits_flipped  = $countones(mem_op.held_flips);
        expect_write  = mem_op.store && !mem_kill && bits_flipped < 2;
        expect_merged = ref_merge(mem_op.held_data, mem_op);
        check(mem_ecc_fault == (bits_flipped >= 2), $sformatf(
              "mem_ecc_fault_o %0b with %0d flipped bits", mem_ecc_fault, bits_flipped));
        if (!mem_op.store && bits_flipped < 2) begin
          check(mem_load_data == ref_load(mem_op.held_data, mem_op), $sformatf(
                "load 0x%08h size %0d: got 0x%08h, expected 0x%08h",
                mem_op.addr,
                mem_op.size,
                mem_load_data,
                ref_load(
                    mem_op.held_data, mem_op
                )
                ));
        end

        report = (mem_op.tcm == TcmItcm) ? itcm_ecc : dtcm_ecc;
        check(report.valid == (bits_flipped != 0), $sformatf(
              "report valid %0b with %0d flipped bits", report.valid, bits_flipped));
        check(((mem_op.tcm == TcmItcm) ? dtcm_ecc.valid : itcm_ecc.valid) == 1'b0,
              "report on the other TCM");
        if (bits_flipped != 0) begin
          check(report.uncorrectable == (bits_flipped >= 2), "report uncorrectable flag");
          check(report.addr == mem_op.word, "report word address");
          check(report.syndrome == flip_syndrome(mem_op.held_flips), $sformatf(
                "report syndrome 0x%02h, expected 0x%02h",
                report.syndrome,
                flip_syndrome(
                    mem_op.held_flips
                )
                ));
          if (bits_flipped == 1) begin
            check(report.data == (expect_write ? expect_merged : mem_op.held_data), "report data");
            count_corrected++;
          end else begin
            count_uncorrectable++;
          end
        end
        if (mem_op.store) count_store++;
        else count_load++;
        if (mem_kill) count_killed++;
      end else begin
        check(!itcm_ecc.valid && !dtcm_ecc.valid, "error report without an op in MEM");
      end

      // Requests: the store write of MEM, else the read of EX
      for (int unsigned t = 0; t < Tcms; t++) begin
        tcm_req_t seen;
        bit       expect_read;
        seen = (t == TcmItcm) ? itcm_req : dtcm_req;
        expect_read = en && ex_access && ex_tcm == t;
        if (expect_write && mem_op.tcm == t) begin
          check(seen.req && seen.we && seen.addr == mem_op.word, $sformatf(
                "store write expected at word 0x%0h of TCM %0d", mem_op.word, t));
          check(seen.wdata == encode(expect_merged), $sformatf(
                "store word 0x%018h, expected 0x%018h", seen.wdata, encode(expect_merged)));
        end else if (expect_read) begin
          check(seen.req && !seen.we && seen.addr == word_of(ex_op.addr, t), $sformatf(
                "read expected at word 0x%0h of TCM %0d", word_of(ex_op.addr, t), t));
        end else begin
          check(!seen.req, $sformatf("unexpected request on TCM %0d", t));
        end
      end

      slave_write_granted = slave_gnt && slave_we;
      @(posedge clk);
      #1;

      // Reference memory follows the granted writes of this cycle
      if (expect_write) begin
        ref_data[mem_op.tcm][mem_op.word]  = expect_merged;
        ref_flips[mem_op.tcm][mem_op.word] = '0;
      end
      if (slave_write_granted) begin
        ref_data[slave_tcm][slave_addr]  = slave_wdata[63:0];
        ref_flips[slave_tcm][slave_addr] = '0;
        if (!en && mem_op.valid && mem_op.tcm == slave_tcm && mem_op.word == slave_addr) begin
          mem_op.held_data  = slave_wdata[63:0];
          mem_op.held_flips = '0;
          count_held_update++;
        end
      end

      // Pipeline advance
      if (en) begin
        if (ex_op.valid && !ref_aligned(ex_op.size, ex_op.addr)) count_misaligned++;
        else if (ex_op.valid && !ex_access) count_fault++;
        if (ex_access && ex_tcm == TcmItcm) count_itcm++;

        mem_op = ex_op;
        mem_op.valid = ex_access;
        if (ex_access) begin
          mem_op.tcm        = ex_tcm;
          mem_op.word       = word_of(ex_op.addr, ex_tcm);
          mem_op.held_data  = ref_data[ex_tcm][mem_op.word];
          mem_op.held_flips = ref_flips[ex_tcm][mem_op.word];
        end

        // No memory op follows a store directly
        if (ex_access && ex_op.store) begin
          ex_op = idle_op();
        end else begin
          new_op(next);
          ex_op = next;
          if (ex_op.valid && ref_in_itcm(ex_op.addr) && $urandom_range(99) < 20) begin
            inject(TcmItcm, word_of(ex_op.addr, TcmItcm));
          end else if (ex_op.valid && ref_in_dtcm(ex_op.addr) && $urandom_range(99) < 20) begin
            inject(TcmDtcm, word_of(ex_op.addr, TcmDtcm));
          end
        end
      end else if (mem_op.valid) begin
        count_held++;
      end
    end

    // Storage must match the reference everywhere
    @(negedge clk);
    en = 1'b0;
    slave_req = 1'b0;
    for (int unsigned t = 0; t < Tcms; t++) begin
      for (int unsigned w = 0; w < ((t == TcmItcm) ? ITCM_WORDS : DTCM_WORDS); w++) begin
        if (tcm_mem[t][w] != (encode(ref_data[t][w]) ^ ref_flips[t][w])) begin
          errors++;
          $error("TCM %0d word 0x%0h holds 0x%018h, expected 0x%018h", t, w, tcm_mem[t][w], encode(
                 ref_data[t][w]) ^ ref_flips[t][w]);
        end
      end
    end

    $display("lsu: %0d loads, %0d stores, %0d misaligned, %0d outside, %0d ITCM", count_load,
             count_store, count_misaligned, count_fault, count_itcm);
    $display("lsu: %0d corrected, %0d uncorrectable, %0d held cycles, %0d held updates, %0d killed",
             count_corrected, count_uncorrectable, count_held, count_held_update, count_killed);

    // Every case must have been reached, or the run proves nothing
    check(count_load > 100 && count_store > 100, "too few loads or stores");
    check(count_misaligned > 10 && count_fault > 10 && count_itcm > 100, "too few EX cases");
    check(count_corrected > 10 && count_uncorrectable > 10, "too few injected errors seen");
    check(count_held > 100 && count_held_update > 10 && count_killed > 10, "too few held words");

    if (errors != 0) $fatal(1, "lsu: %0d errors", errors);
    $display("lsu: PASS");
    $finish;
  end

endmodule
