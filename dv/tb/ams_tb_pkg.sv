// Top-level testbench helpers: reference model calls, TCM word coding
package ams_tb_pkg;

  // Reference model
  import "DPI-C" function int ams_model_init(
    input string       hex_path,
    input int unsigned boot_addr,
    input int unsigned hart_id
  );
  import "DPI-C" function int ams_model_image_word(
    input  int unsigned addr,
    output int unsigned word
  );
  import "DPI-C" function void ams_model_set_uncorrectable(
    input int unsigned addr,
    input int          on
  );
  import "DPI-C" function void ams_model_tcm_flip(
    input int unsigned addr,
    input int          bit_index
  );
  import "DPI-C" function void ams_model_tcm_history_unknown();
  import "DPI-C" function void ams_model_slave_traffic();
  import "DPI-C" function int ams_model_tcm_word_fixed(input int unsigned addr);
  import "DPI-C" function int ams_model_step(
    output int unsigned cycle,
    output int unsigned pc,
    output int unsigned instr,
    output int          rd_we,
    output int          rd,
    output int unsigned rd_wdata,
    output int          mem_we,
    output int unsigned mem_addr,
    output int          mem_strb,
    output int unsigned mem_wdata,
    output int          trap,
    output int unsigned cause,
    output int unsigned tval
  );

  // Slot counter value in cycle 0 and slot mode from reset
  import "DPI-C" function void ams_model_set_slot_phase(
    input int unsigned count_at_cycle0,
    input int          slot_mode_from_reset
  );

  // First blocked cycle of the run's core reset
  import "DPI-C" function void ams_model_core_reset_block(input int unsigned cycle);

  // 1 when the last step's rd value cannot be predicted (slot counter, error
  // captures, corrected-error and slot event counters)
  import "DPI-C" function int ams_model_rd_unknown();

  // Peripheral bus: the responder's decode and latency, its memory, and the
  // accesses the model predicts, in order
  import "DPI-C" function void ams_model_set_bus(
    input int          latency,
    input int unsigned mem_base,
    input int unsigned mem_last,
    input int unsigned slverr_base,
    input int unsigned slverr_last,
    input int unsigned decerr_base,
    input int unsigned decerr_last
  );
  import "DPI-C" function void ams_model_bus_write(
    input int unsigned addr,
    input int unsigned word
  );
  import "DPI-C" function int ams_model_bus_next(
    output int          write,
    output int unsigned addr,
    output int          size,
    output int          prot,
    output int          strb,
    output int unsigned wdata,
    output int          resp,
    output int unsigned cycle,
    output int unsigned response
  );
  import "DPI-C" function int ams_model_frame_next(
    output int          write,
    output int unsigned addr,
    output int unsigned low,
    output int unsigned high,
    output int unsigned cycle
  );

  localparam int unsigned BUS_DEFAULT_LATENCY = 2;
  localparam logic [1:0] BUS_RESP_OKAY = 2'b00;
  localparam logic [1:0] BUS_RESP_SLVERR = 2'b10;
  localparam logic [1:0] BUS_RESP_DECERR = 2'b11;

  // One access on the master port. cycle is the cycle in which the address
  // is taken and response the one in which the response is, -1 before the
  // cycle numbering is known. epoch counts hart restarts.
  typedef struct {
    bit          write;
    logic [31:0] addr;
    logic [2:0]  size;
    logic [2:0]  prot;
    logic [3:0]  strb;
    logic [31:0] wdata;
    logic [1:0]  resp;
    int          cycle;
    int          response;
    int          epoch;
  } bus_access_t;

  localparam int unsigned DATA_W = 64;
  localparam int unsigned CHECK_W = 8;
  localparam int unsigned WORD_W = DATA_W + CHECK_W;

  localparam logic [31:0] TOHOST_ADDR = 32'h8010_7FF8;

  // Cycle 0 begins at the fourth edge from the first one that samples
  // core_rst_ni high, which is this many testbench cycles after the release
  localparam int HART_START_OFFSET = 3;

  // One predicted commit
  typedef struct {
    int unsigned cycle;
    int unsigned pc;
    int unsigned instr;
    int          rd_we;
    int          rd;
    int unsigned rd_wdata;
    int          mem_we;
    int unsigned mem_addr;
    int          mem_strb;
    int unsigned mem_wdata;
    int          trap;
    int unsigned cause;
    int unsigned tval;
    int          status;
    int          rd_unknown;
  } model_commit_t;

  // Parity-check columns of the (72,64) code. Data bits 0 to 55 take the
  // byte values of weight 3 in ascending order, bits 56 to 63 the first
  // eight byte values of weight 5.
  function automatic logic [DATA_W-1:0][CHECK_W-1:0] ecc_columns();
    logic        [DATA_W-1:0][CHECK_W-1:0] columns;
    int unsigned                           weight3_count;
    int unsigned                           weight5_count;

    columns = '0;
    weight3_count = 0;
    weight5_count = 0;
    for (int value = 0; value < 256; value++) begin
      if ($countones(value[7:0]) == 3) begin
        columns[weight3_count] = value[7:0];
        weight3_count++;
      end
    end
    for (int value = 0; value < 256; value++) begin
      if ($countones(value[7:0]) == 5 && weight5_count < 8) begin
        columns[56+weight5_count] = value[7:0];
        weight5_count++;
      end
    end
    return columns;
  endfunction

  function automatic logic [WORD_W-1:0] ecc_encode(logic [DATA_W-1:0] data);
    logic [ DATA_W-1:0][CHECK_W-1:0] columns;
    logic [CHECK_W-1:0]              check;

    columns = ecc_columns();
    check   = '0;
    for (int i = 0; i < DATA_W; i++) begin
      if (data[i]) check ^= columns[i];
    end
    return {check, data};
  endfunction

  // TCM placement of a byte address
  typedef enum int {
    TCM_NONE,
    TCM_ITCM_EVEN,
    TCM_ITCM_ODD,
    TCM_DTCM
  } tcm_bank_e;

  function automatic tcm_bank_e tcm_bank(logic [31:0] addr);
    logic [31:0] word;

    if (ams_pkg::in_itcm(addr)) begin
      word = (addr - ams_pkg::ITCM_BASE) >> 3;
      return word[0] ? TCM_ITCM_ODD : TCM_ITCM_EVEN;
    end
    if (ams_pkg::in_dtcm(addr)) return TCM_DTCM;
    return TCM_NONE;
  endfunction

  function automatic int unsigned tcm_index(logic [31:0] addr);
    logic [31:0] word;

    if (ams_pkg::in_itcm(addr)) begin
      word = (addr - ams_pkg::ITCM_BASE) >> 3;
      return word >> 1;
    end
    return (addr - ams_pkg::DTCM_BASE) >> 3;
  endfunction

  // Compared outputs of one hart, as the interface page groups them. ecc
  // holds the reports of the even and odd fetch banks, ITCM data and DTCM
  // data, in that order.
  localparam int unsigned LOCKSTEP_GROUPS = 8;
  localparam logic [LOCKSTEP_GROUPS-1:0] LOCKSTEP_ALL_GROUPS = '1;

  typedef struct packed {
    ams_pkg::itcm_fetch_req_t             fetch;
    ams_pkg::tcm_req_t                    itcm_data;
    ams_pkg::tcm_req_t                    dtcm_data;
    ams_pkg::tcm_ecc_report_t [3:0]       ecc;
    ams_master_pkg::periph_req_t          periph;
    logic                                 periph_ack;
    logic                                 dbg_halted;
    logic                                 dbg_havereset;
    logic                                 dbg_reg_done;
    logic                                 dbg_reg_error;
    logic [31:0]                          dbg_reg_rdata;
    logic                                 sleep;
    logic                                 ecc_uncorrectable;
    logic                                 slot_hold;
    logic                                 arb_slot_mode;
    logic                                 itcm_capture_clear;
    logic                                 dtcm_capture_clear;
    logic [1:0]                           regfile_we;
    logic [1:0][4:0]                      regfile_waddr;
    logic [1:0][31:0]                     regfile_wdata;
  } hart_outputs_t;

  function automatic bit tcm_request_differs(ams_pkg::tcm_req_t early, ams_pkg::tcm_req_t late);
    if ({early.req, early.we} !== {late.req, late.we}) return 1'b1;
    if (early.req && early.addr !== late.addr) return 1'b1;
    return early.req && early.we && early.wdata !== late.wdata;
  endfunction

  // Groups in which the main hart's outputs of cycle t (early) and the
  // checker hart's of cycle t + 2 (late) differ. Payloads count only where
  // the main hart's valid bits of cycle t allow.
  function automatic logic [LOCKSTEP_GROUPS-1:0] lockstep_differences(hart_outputs_t early,
                                                                     hart_outputs_t late);
    logic [LOCKSTEP_GROUPS-1:0] groups;

    groups = '0;

    // Fetch
    if ({early.fetch.req, early.fetch.even_en, early.fetch.odd_en} !==
        {late.fetch.req, late.fetch.even_en, late.fetch.odd_en})
      groups[0] = 1'b1;
    if (early.fetch.req && early.fetch.even_en && early.fetch.even_addr !== late.fetch.even_addr)
      groups[0] = 1'b1;
    if (early.fetch.req && early.fetch.odd_en && early.fetch.odd_addr !== late.fetch.odd_addr)
      groups[0] = 1'b1;

    // TCM data requests
    groups[1] = tcm_request_differs(early.itcm_data, late.itcm_data);
    groups[2] = tcm_request_differs(early.dtcm_data, late.dtcm_data);

    // ECC reports
    for (int i = 0; i < 4; i++) begin
      if (early.ecc[i].valid !== late.ecc[i].valid) groups[3] = 1'b1;
      if (early.ecc[i].valid &&
          {early.ecc[i].uncorrectable, early.ecc[i].addr, early.ecc[i].syndrome, early.ecc[i].data} !==
          {late.ecc[i].uncorrectable, late.ecc[i].addr, late.ecc[i].syndrome,
           late.ecc[i].data})
        groups[3] = 1'b1;
    end

    // Peripheral
    if ({early.periph.valid, early.periph_ack} !== {late.periph.valid, late.periph_ack})
      groups[4] = 1'b1;
    if (early.periph.valid &&
        {early.periph.write, early.periph.addr, early.periph.size, early.periph.wstrb,
         early.periph.priv_m} !==
        {late.periph.write, late.periph.addr, late.periph.size, late.periph.wstrb,
         late.periph.priv_m})
      groups[4] = 1'b1;
    if (early.periph.valid && early.periph.write && early.periph.wdata !== late.periph.wdata)
      groups[4] = 1'b1;

    // Debug
    if ({early.dbg_halted, early.dbg_havereset, early.dbg_reg_done, early.dbg_reg_error} !==
        {late.dbg_halted, late.dbg_havereset, late.dbg_reg_done, late.dbg_reg_error})
      groups[5] = 1'b1;
    if (early.dbg_reg_done && early.dbg_reg_rdata !== late.dbg_reg_rdata) groups[5] = 1'b1;

    // Status
    groups[6] = {early.sleep, early.ecc_uncorrectable, early.slot_hold, early.arb_slot_mode,
                 early.itcm_capture_clear, early.dtcm_capture_clear} !==
        {late.sleep, late.ecc_uncorrectable, late.slot_hold, late.arb_slot_mode,
         late.itcm_capture_clear, late.dtcm_capture_clear};

    // Register-file write ports
    for (int port = 0; port < 2; port++) begin
      if (early.regfile_we[port] !== late.regfile_we[port]) groups[7] = 1'b1;
      if (early.regfile_we[port] &&
          {early.regfile_waddr[port], early.regfile_wdata[port]} !==
          {late.regfile_waddr[port], late.regfile_wdata[port]})
        groups[7] = 1'b1;
    end

    return groups;
  endfunction

endpackage
