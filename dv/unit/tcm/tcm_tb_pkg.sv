// Reference model of the TCM subsystem, written from doc/tcm.rst

// Checks pass values of many widths through one wide compare
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
package tcm_tb_pkg;

  import ams_pkg::*;

  localparam int unsigned DATA_W = 64;
  localparam int unsigned CHECK_W = 8;
  localparam int unsigned WORD_W = 72;
  localparam int unsigned BANK_WORDS = 4096;
  localparam int unsigned INIT_CYCLES = 4096;

  // ---------------------------------------------------------------------------
  // SECDED code, built from the column rule
  // ---------------------------------------------------------------------------

  typedef struct {
    logic [DATA_W-1:0]  data;
    logic [CHECK_W-1:0] syndrome;
    bit                 corrected;
    bit                 uncorrectable;
  } decode_t;

  function automatic int unsigned popcount8(int unsigned value);
    int unsigned count = 0;
    for (int b = 0; b < 8; b++) begin
      count += (value >> b) & 1;
    end
    return count;
  endfunction

  // Weight-3 bytes in ascending order, then the first eight weight-5 bytes
  function automatic void build_columns(output logic [CHECK_W-1:0] columns[DATA_W]);
    int unsigned n = 0;
    for (int unsigned v = 0; v < 256; v++) begin
      if (popcount8(v) == 3) begin
        columns[n] = CHECK_W'(v);
        n++;
      end
    end
    for (int unsigned v = 0; v < 256 && n < DATA_W; v++) begin
      if (popcount8(v) == 5) begin
        columns[n] = CHECK_W'(v);
        n++;
      end
    end
  endfunction

  function automatic logic [CHECK_W-1:0] column(int unsigned i);
    logic [CHECK_W-1:0] columns[DATA_W];
    build_columns(columns);
    return columns[i];
  endfunction

  function automatic logic [CHECK_W-1:0] check_bits(logic [DATA_W-1:0] data);
    logic [CHECK_W-1:0] columns[DATA_W];
    logic [CHECK_W-1:0] check = '0;
    build_columns(columns);
    for (int unsigned i = 0; i < DATA_W; i++) begin
      if (data[i]) begin
        check ^= columns[i];
      end
    end
    return check;
  endfunction

  function automatic logic [WORD_W-1:0] encode(logic [DATA_W-1:0] data);
    return {check_bits(data), data};
  endfunction

  function automatic decode_t decode(logic [WORD_W-1:0] word);
    logic [CHECK_W-1:0] columns[DATA_W];
    decode_t result;
    build_columns(columns);
    result.data          = word[DATA_W-1:0];
    result.syndrome      = check_bits(word[DATA_W-1:0]) ^ word[WORD_W-1:DATA_W];
    result.corrected     = 0;
    result.uncorrectable = 0;
    if (result.syndrome != 0) begin
      if (popcount8(result.syndrome) == 1) begin
        result.corrected = 1;
      end else begin
        result.uncorrectable = 1;
        for (int unsigned i = 0; i < DATA_W; i++) begin
          if (columns[i] == result.syndrome) begin
            result.data[i]       = !result.data[i];
            result.corrected     = 1;
            result.uncorrectable = 0;
          end
        end
      end
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // One TCM: arbitration, memory, initializer, error capture and scrubber
  // ---------------------------------------------------------------------------

  typedef enum int {
    OWNER_NONE,
    OWNER_INIT,
    OWNER_SLAVE_SLOT,
    OWNER_DATA,
    OWNER_FETCH,
    OWNER_SLAVE,
    OWNER_SCRUB
  } owner_e;

  // Requests of one cycle; reports in rank order (data, fetch even, fetch
  // odd, slave for ITCM; data, slave for DTCM)
  typedef struct {
    bit              fetch_req;
    bit              fetch_even_en;
    bit              fetch_odd_en;
    int unsigned     fetch_even_addr;
    int unsigned     fetch_odd_addr;
    tcm_req_t        data;
    tcm_req_t        slave;
    bit              slot;
    bit              hart_block;
    tcm_ecc_report_t reports[4];
    int unsigned     num_reports;
    bit              capture_clear;
  } cycle_in_t;

  typedef struct {
    owner_e            owner;
    bit                write;
    int unsigned       write_addr;
    logic [WORD_W-1:0] write_word;
    bit                read[2];
    int unsigned       read_index[2];
    bit                corrected;
  } cycle_out_t;

  class tcm_model;
    string                         name;
    int unsigned                   num_banks;
    int unsigned                   word_aw;
    logic             [WORD_W-1:0] mem              [2][BANK_WORDS];
    int unsigned                   init_count;
    tcm_ecc_capture_t              capture;
    bit                            scrub_valid;
    int unsigned                   scrub_addr;
    logic             [DATA_W-1:0] scrub_data;
    bit                            last_write_valid;
    int unsigned                   last_write_addr;
    int unsigned                   scrubs_written;
    int unsigned                   scrubs_dropped;
    int unsigned                   scrubs_skipped;

    function new(string name, int unsigned num_banks);
      this.name      = name;
      this.num_banks = num_banks;
      this.word_aw   = num_banks == 2 ? 13 : 12;
      reset();
    endfunction

    function void reset();
      init_count       = 0;
      capture          = '0;
      scrub_valid      = 0;
      last_write_valid = 0;
    endfunction

    function bit init_busy();
      return init_count < INIT_CYCLES;
    endfunction

    // Word address to bank and index
    function int unsigned bank_of(int unsigned addr);
      return num_banks == 2 ? (addr & 1) : 0;
    endfunction

    function int unsigned index_of(int unsigned addr);
      return num_banks == 2 ? ((addr >> 1) % BANK_WORDS) : (addr % BANK_WORDS);
    endfunction

    function int unsigned word_of(int unsigned addr);
      return addr % (1 << word_aw);
    endfunction

    function logic [WORD_W-1:0] read_word(int unsigned addr);
      return mem[bank_of(addr)][index_of(addr)];
    endfunction

    // Arbitration in priority order
    function owner_e winner(input cycle_in_t in);
      if (init_busy()) return OWNER_INIT;
      if (in.slave.req && in.slot) return OWNER_SLAVE_SLOT;
      if (in.data.req && !in.hart_block) return OWNER_DATA;
      if (in.fetch_req && !in.hart_block) return OWNER_FETCH;
      if (in.slave.req) return OWNER_SLAVE;
      if (scrub_valid) return OWNER_SCRUB;
      return OWNER_NONE;
    endfunction

    // Evaluate one cycle and advance to the next clock edge
    function cycle_out_t step(input cycle_in_t in);
      cycle_out_t       out;
      tcm_req_t         access;
      bit               have_access;
      bit               load_candidate;
      tcm_ecc_report_t  candidate;
      tcm_ecc_capture_t next_capture;

      out.owner = winner(in);
      out.write = 0;
      out.read = '{0, 0};
      have_access = 0;
      access = '0;

      case (out.owner)
        OWNER_SLAVE_SLOT, OWNER_SLAVE: begin
          access      = in.slave;
          have_access = 1;
        end
        OWNER_DATA: begin
          access      = in.data;
          have_access = 1;
        end
        OWNER_SCRUB: begin
          access.req   = 1;
          access.we    = 1;
          access.addr  = TCM_WORD_AW'(scrub_addr);
          access.wdata = encode(scrub_data);
          have_access  = 1;
        end
        OWNER_FETCH: begin
          out.read[0]       = in.fetch_even_en;
          out.read_index[0] = in.fetch_even_addr;
          out.read[1]       = in.fetch_odd_en;
          out.read_index[1] = in.fetch_odd_addr;
        end
        default: ;
      endcase

      if (have_access) begin
        if (access.we) begin
          out.write      = 1;
          out.write_addr = access.addr;
          out.write_word = access.wdata;
        end else begin
          out.read[bank_of(access.addr)]       = 1;
          out.read_index[bank_of(access.addr)] = index_of(access.addr);
        end
      end

      // Error capture: clear first, then the highest ranked report
      out.corrected = 0;
      next_capture  = in.capture_clear ? '0 : capture;
      begin
        int unsigned reports_seen = 0;
        for (int unsigned r = 0; r < in.num_reports; r++) begin
          if (in.reports[r].valid) begin
            if (!in.reports[r].uncorrectable) out.corrected = 1;
            if (!next_capture.valid) begin
              next_capture.valid         = 1;
              next_capture.uncorrectable = in.reports[r].uncorrectable;
              next_capture.addr          = in.reports[r].addr;
              next_capture.syndrome      = in.reports[r].syndrome;
            end else begin
              next_capture.overflow = 1;
            end
            reports_seen++;
          end
        end
      end
      capture = next_capture;

      // Scrub queue
      load_candidate = 0;
      candidate = '0;
      for (int r = int'(in.num_reports) - 1; r >= 0; r--) begin
        if (in.reports[r].valid && !in.reports[r].uncorrectable) begin
          candidate      = in.reports[r];
          load_candidate = 1;
        end
      end
      if (scrub_valid) begin
        if (out.owner == OWNER_SCRUB) begin
          scrub_valid = 0;
          scrubs_written++;
        end else if (out.write && word_of(out.write_addr) == scrub_addr) begin
          scrub_valid = 0;
          scrubs_dropped++;
        end
      end else if (load_candidate) begin
        if ((out.write && word_of(
                out.write_addr
            ) == word_of(
                candidate.addr
            )) || (last_write_valid && last_write_addr == word_of(
                candidate.addr
            ))) begin
          scrubs_skipped++;
        end else begin
          scrub_valid = 1;
          scrub_addr  = word_of(candidate.addr);
          scrub_data  = candidate.data;
        end
      end
      last_write_valid = out.write;
      last_write_addr  = word_of(out.write_addr);

      // Memory at the clock edge
      if (out.owner == OWNER_INIT) begin
        for (int unsigned b = 0; b < num_banks; b++) begin
          mem[b][init_count] = encode('0);
        end
        init_count++;
      end else if (out.write) begin
        mem[bank_of(out.write_addr)][index_of(out.write_addr)] = out.write_word;
      end
      return out;
    endfunction
  endclass

endpackage
