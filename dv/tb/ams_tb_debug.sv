// Debug module model: runs the +dbg script on the hart's debug ports and checks them
module ams_tb_debug (
    input  logic        clk_i,
    input  logic        cycle_known_i,
    input  int          cycle_i,
    input  logic        hart_in_reset_i,
    input  logic        hart_blocked_i,
    output logic        halt_req_o,
    output logic        resume_req_o,
    output logic        ackhavereset_o,
    output logic        reg_req_o,
    output logic        reg_we_o,
    output logic [15:0] reg_regno_o,
    output logic [31:0] reg_wdata_o,
    input  logic        halted_i,
    input  logic        running_i,
    input  logic        havereset_i,
    input  logic [31:0] reg_rdata_i,
    input  logic        reg_done_i,
    input  logic        reg_error_i
);

  import "DPI-C" function void ams_model_debug_halt_request(input int unsigned cycle);
  import "DPI-C" function void ams_model_debug_halt_from_reset();
  import "DPI-C" function int ams_model_debug_resume(input int unsigned cycle);
  import "DPI-C" function int ams_model_slot_cycle(input int unsigned cycle);
  import "DPI-C" function int ams_model_debug_access(
    input  int unsigned cycle,
    input  int          write,
    input  int unsigned regno,
    input  int unsigned wdata,
    output int unsigned rdata,
    output int          unknown
  );

  localparam int unsigned WAIT_LIMIT = 20000;
  localparam int unsigned GPR_BASE = 32'h1000;

  // A request raised this many cycles into a core reset, when the hart's own
  // reset is certainly asserted
  localparam int unsigned RESET_SETTLE = 4;

  typedef enum int {
    ITEM_HALT,
    ITEM_HALT_AFTER,
    ITEM_WAIT,
    ITEM_READ,
    ITEM_WRITE,
    ITEM_HIDDEN_WRITE,
    ITEM_RESUME,
    ITEM_ACK,
    ITEM_AT,
    ITEM_IDLE,
    ITEM_READ_IN_RESET,
    ITEM_HALT_THROUGH_RESET
  } item_kind_e;

  typedef struct {
    item_kind_e  kind;
    int unsigned number;
    int unsigned regno;
    int unsigned value;
    string       text;
  } item_t;

  item_t       script[$];
  int unsigned error_count;
  int unsigned accesses;
  int unsigned reads_compared;
  int unsigned halts;
  bit          script_done;

  // The run ends at the end of the script instead of at tohost
  bit          end_halted;

  // What the ports must show, from the model's halts and the script's
  // resumes. The model may predict the next halt while the hart still shows
  // the last one, so the last finished halt is kept as well.
  bit          model_halted;
  int          halted_from;
  int          running_from;
  int          last_halted_from;
  int          last_running_from;
  bit          havereset_expected;
  int          havereset_low_from;
  bit          access_open;
  bit          checks_on;

  // The halt request is held through the hart's reset release, so no commit
  // will place cycle 0 and the testbench takes it from the reset rule
  bit          halt_through_reset;

  // Falling edges since the release of the last core reset, the first one
  // being 0. It is -1 while the hart is in reset and -2 before any core reset.
  int          since_release;

  // Blocked cycles so far, counted at the falling edges. Only to show that
  // the drop check can fail, +dbg_block_delay=N has an access see the
  // request block N cycles late.
  int unsigned blocked_for;
  int unsigned block_delay;

  function automatic void fail(string text);
    error_count++;
    $error("ams_tb_debug: %s", text);
  endfunction

  // ---------------------------------------------------------------------------
  // Script
  // ---------------------------------------------------------------------------

  function automatic int unsigned register_number(string name);
    int unsigned number;

    case (name)
      "dcsr":      return 32'h07B0;
      "dpc":       return 32'h07B1;
      "dscratch0": return 32'h07B2;
      "tselect":   return 32'h07A0;
      "mbpaddr0":  return 32'h07E0;
      "mbpaddr1":  return 32'h07E1;
      "mbpaddr2":  return 32'h07E2;
      "mbpaddr3":  return 32'h07E3;
      "mbpctrl":   return 32'h07E4;
      "mstatus":   return 32'h0300;
      "misa":      return 32'h0301;
      "mtvec":     return 32'h0305;
      "mscratch":  return 32'h0340;
      "mepc":      return 32'h0341;
      "mcause":    return 32'h0342;
      "mtval":     return 32'h0343;
      "mcycle":    return 32'h0B00;
      "minstret":  return 32'h0B02;
      "mimpid":    return 32'h0F13;
      default:     ;
    endcase
    if (name.len() > 1 && name[0] == "x" && $sscanf(name.substr(1, name.len() - 1), "%d", number) == 1)
      return GPR_BASE + number;
    if ($sscanf(name, "%h", number) != 1) $fatal(1, "ams_tb_debug: unknown register '%s'", name);
    return number;
  endfunction

  // Items are separated by commas, fields by colons. Cycles are decimal,
  // register numbers and data hex, and registers may also go by name:
  //   halt:N       raise dbg_halt_req_i in cycle N until the hart is halted
  //   halt:+N      the same, N cycles after the last resume request
  //   wait         until the hart is halted (ebreak, comparator, step)
  //   r:REG        read through the port and compare with the model
  //   w:REG:DATA   write through the port
  //   resume       raise dbg_resume_req_i until the hart runs
  //   ack          dbg_ackhavereset_i for one cycle
  //   at:N         until cycle N
  //   idle:N       N cycles
  //   rr:REG       a read raised during a core reset, held until done
  //   rr:REG:N     the same, raised N cycles after the first cycle that
  //                sees the core reset asserted
  //   hold         raise dbg_halt_req_i during the next core reset and hold
  //                it through the release until the hart is halted
  //   hw:REG:DATA  a write the model is not told of, only to show that the
  //                checks see it
  // A halt item must follow a resume, or begin the script, with only items
  // that the hart runs through in between, because the model has to learn
  // of the request before it decides that cycle.
  function automatic void parse_script(string text);
    string fields[$];
    int    start;

    start = 0;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == ",") begin
        if (i > start) begin
          item_t item;
          string word;
          int    field_start;

          word = text.substr(start, i - 1);
          fields.delete();
          field_start = 0;
          for (int j = 0; j <= word.len(); j++) begin
            if (j == word.len() || word[j] == ":") begin
              fields.push_back(j > field_start ? word.substr(field_start, j - 1) : "");
              field_start = j + 1;
            end
          end
          item.text = word;
          item.number = 0;
          item.regno = 0;
          item.value = 0;
          case (fields[0])
            "halt": begin
              if (fields.size() != 2) $fatal(1, "ams_tb_debug: bad item '%s'", word);
              if (fields[1][0] == "+") begin
                item.kind = ITEM_HALT_AFTER;
                item.number = fields[1].substr(1, fields[1].len() - 1).atoi();
              end else begin
                item.kind = ITEM_HALT;
                item.number = fields[1].atoi();
              end
            end
            "wait":   item.kind = ITEM_WAIT;
            "rr": begin
              if (fields.size() < 2 || fields.size() > 3)
                $fatal(1, "ams_tb_debug: bad item '%s'", word);
              item.kind   = ITEM_READ_IN_RESET;
              item.regno  = register_number(fields[1]);
              item.number = fields.size() == 3 ? fields[2].atoi() : RESET_SETTLE;
            end
            "hold":   item.kind = ITEM_HALT_THROUGH_RESET;
            "resume": item.kind = ITEM_RESUME;
            "ack":    item.kind = ITEM_ACK;
            "r": begin
              if (fields.size() != 2) $fatal(1, "ams_tb_debug: bad item '%s'", word);
              item.kind  = ITEM_READ;
              item.regno = register_number(fields[1]);
            end
            "w": begin
              if (fields.size() != 3 || $sscanf(fields[2], "%h", item.value) != 1)
                $fatal(1, "ams_tb_debug: bad item '%s'", word);
              item.kind  = ITEM_WRITE;
              item.regno = register_number(fields[1]);
            end
            "hw": begin
              if (fields.size() != 3 || $sscanf(fields[2], "%h", item.value) != 1)
                $fatal(1, "ams_tb_debug: bad item '%s'", word);
              item.kind  = ITEM_HIDDEN_WRITE;
              item.regno = register_number(fields[1]);
            end
            "at": begin
              if (fields.size() != 2) $fatal(1, "ams_tb_debug: bad item '%s'", word);
              item.kind   = ITEM_AT;
              item.number = fields[1].atoi();
            end
            "idle": begin
              if (fields.size() != 2) $fatal(1, "ams_tb_debug: bad item '%s'", word);
              item.kind   = ITEM_IDLE;
              item.number = fields[1].atoi();
            end
            default: $fatal(1, "ams_tb_debug: unknown item '%s'", word);
          endcase
          script.push_back(item);
        end
        start = i + 1;
      end
    end
  endfunction

  int unsigned next_item;
  int          last_resume;

  initial begin
    string text;

    halt_req_o = 1'b0;
    resume_req_o = 1'b0;
    ackhavereset_o = 1'b0;
    reg_req_o = 1'b0;
    reg_we_o = 1'b0;
    reg_regno_o = '0;
    reg_wdata_o = '0;
    error_count = 0;
    accesses = 0;
    reads_compared = 0;
    halts = 0;
    script_done = 1'b0;
    end_halted = $test$plusargs("end_halted");
    next_item = 0;
    last_resume = -1;
    access_open = 1'b0;
    halt_through_reset = 1'b0;
    since_release = -2;
    blocked_for = 0;
    block_delay = 0;
    void'($value$plusargs("dbg_block_delay=%d", block_delay));
    text = "";
    void'($value$plusargs("dbg=%s", text));
    parse_script(text);
    if (script.size() > 0) $display("ams_tb_debug: %0d script items", script.size());
  end

  // The model learns of the next halt request as soon as it is known: an
  // absolute cycle, or one counted from the last resume. Items that the hart
  // runs through (waits, accesses, acknowledges) may come before it.
  function automatic void tell_next_request(int unsigned first);
    for (int unsigned index = first; index < script.size(); index++) begin
      case (script[index].kind)
        ITEM_HALT: begin
          ams_model_debug_halt_request(script[index].number);
          return;
        end
        ITEM_HALT_AFTER: begin
          if (last_resume < 0)
            $fatal(1, "ams_tb_debug: '%s' comes before any resume", script[index].text);
          ams_model_debug_halt_request(last_resume + script[index].number);
          return;
        end
        ITEM_HALT_THROUGH_RESET: begin
          // Told at the restart, while the request is already high
          if (halt_req_o) begin
            ams_model_debug_halt_from_reset();
            halt_through_reset = 1'b1;
          end
          return;
        end
        ITEM_WAIT, ITEM_RESUME: return;
        default: ;
      endcase
    end
  endfunction

  // Called right after every model init: a hart reset sets have-reset and
  // the hart runs
  function automatic void tell_model();
    model_halted = 1'b0;
    halted_from = -1;
    running_from = -1;
    last_halted_from = -1;
    last_running_from = -1;
    havereset_expected = 1'b1;
    havereset_low_from = -1;
    last_resume = -1;
    tell_next_request(next_item);
  endfunction

  // The model enters debug mode in cycle `cycle`: halted from the next one
  function automatic void halt_predicted(int unsigned cycle, int unsigned dpc, int unsigned cause);
    model_halted = 1'b1;
    last_halted_from = halted_from;
    last_running_from = running_from;
    halted_from = int'(cycle) + 1;
    running_from = -1;
    halts++;
    $display("ams_tb_debug: the model halts the hart in cycle %0d, cause %0d, dpc %08h", cycle, cause,
             dpc);
  endfunction

  // From `first` on and before `after`, which is -1 while open
  function automatic bit in_span(int cycle, int first, int after);
    return first >= 0 && cycle >= first && (after < 0 || cycle < after);
  endfunction

  function automatic bit halted_expected(int cycle);
    return in_span(cycle, last_halted_from, last_running_from) || in_span(cycle, halted_from, running_from);
  endfunction

  always @(negedge clk_i) begin
    if (hart_in_reset_i) since_release = -1;
    else if (since_release >= -1) since_release++;
    blocked_for = hart_blocked_i === 1'b1 ? blocked_for + 1 : 0;
  end

  // ---------------------------------------------------------------------------
  // Per-cycle checks, called at the falling edge after the commit check
  // ---------------------------------------------------------------------------

  function automatic void check_cycle(int cycle);
    bit halted;

    halted = halted_expected(cycle);
    if (halted_i !== halted)
      fail($sformatf("cycle %0d: dbg_halted_o expected %0b seen %0b", cycle, halted, halted_i));
    if (running_i !== !halted)
      fail($sformatf("cycle %0d: dbg_running_o expected %0b seen %0b", cycle, !halted, running_i));
    if (havereset_low_from >= 0 && cycle >= havereset_low_from) havereset_expected = 1'b0;
    if (havereset_i !== havereset_expected) begin
      fail($sformatf("cycle %0d: dbg_havereset_o expected %0b seen %0b", cycle,
                     havereset_expected, havereset_i));
    end
    if (reg_done_i !== 1'b0 && !access_open)
      fail($sformatf("cycle %0d: dbg_reg_done_o without a request", cycle));
  endfunction

  // ---------------------------------------------------------------------------
  // Script execution, one action 1 ns after the edge that begins a cycle
  // ---------------------------------------------------------------------------

  // Cycle that began at the last rising edge
  function automatic int now();
    return cycle_i + 1;
  endfunction

  task automatic next_cycle();
    @(posedge clk_i);
    #1;
  endtask

  // Outputs are sampled at the falling edge, like the commit trace. The
  // 1 ns lets the testbench count the cycle first, so that cycle_i names
  // the cycle sampled.
  task automatic sample_point();
    @(negedge clk_i);
    #1;
  endtask

  task automatic wait_halted(string what);
    int unsigned waited;

    waited = 0;
    while (!(halted_i === 1'b1 && model_halted)) begin
      next_cycle();
      if (cycle_known_i) waited++;
      if (waited > WAIT_LIMIT) $fatal(1, "ams_tb_debug: %s: the hart never halted", what);
    end
  endtask

  task automatic run_halt(int unsigned cycle, string what);
    while (!cycle_known_i || now() < int'(cycle)) next_cycle();
    if (now() != int'(cycle)) fail($sformatf("%s: cycle %0d already passed (now %0d)", what, cycle, now()));
    halt_req_o = 1'b1;
    // Drop the request once the hart shows halted
    do next_cycle(); while (halted_i !== 1'b1 && now() < int'(cycle) + int'(WAIT_LIMIT));
    halt_req_o = 1'b0;
    wait_halted(what);
  endtask

  task automatic run_resume();
    int resume_cycle;
    int unsigned waited;

    if (!model_halted) fail($sformatf("resume in cycle %0d while the model has the hart running", now()));
    resume_req_o = 1'b1;
    last_resume  = now();
    resume_cycle = ams_model_debug_resume(now());
    if (resume_cycle < 0) $fatal(1, "ams_tb_debug: the model cannot resume in cycle %0d", now());
    model_halted = 1'b0;
    running_from = resume_cycle + 1;
    $display("ams_tb_debug: resume requested in cycle %0d, taken in %0d", now(), resume_cycle);
    tell_next_request(next_item + 1);
    waited = 0;
    do begin
      next_cycle();
      waited++;
    end while (running_i !== 1'b1 && waited < WAIT_LIMIT);
    resume_req_o = 1'b0;
  endtask

  // One access: captured in a, made in a+1, done in a+2. A slot cycle puts
  // the access off by one cycle each. A core reset whose request block
  // begins before done drops the access, and the request is then held until
  // the restarted hart answers it.
  task automatic run_access(bit write, int unsigned regno, int unsigned value, bit hidden);
    int          start;
    int          access_cycle;
    bit          expect_error;
    int unsigned expect_rdata;
    int          unknown;
    int unsigned waited;
    bit          dropped;

    while (!cycle_known_i) next_cycle();
    start = now();
    access_cycle = start + 1;
    while (ams_model_slot_cycle(access_cycle) != 0) access_cycle++;
    unknown = 0;
    expect_rdata = 0;
    if (hidden) begin
      expect_error = 1'b0;
      unknown = 1;
    end else if (halted_expected(start) && halted_expected(access_cycle) && model_halted) begin
      int unsigned model_rdata;

      expect_error = ams_model_debug_access(access_cycle, int'(write), regno, value, model_rdata,
                                            unknown) != 0;
      expect_rdata = model_rdata;
    end else begin
      expect_error = 1'b1;
    end
    reg_req_o = 1'b1;
    reg_we_o = write;
    reg_regno_o = regno[15:0];
    reg_wdata_o = value;
    access_open = 1'b1;
    accesses++;

    // done is sampled at the falling edges
    waited = 0;
    dropped = 1'b0;
    forever begin
      sample_point();
      if (blocked_for > block_delay) begin
        dropped = 1'b1;
        break;
      end
      if (reg_done_i === 1'b1) break;
      waited++;
      if (waited > 64) begin
        fail($sformatf("%s %04h from cycle %0d: no dbg_reg_done_o", write ? "write" : "read", regno,
                       start));
        break;
      end
    end

    if (dropped) begin
      $display("ams_tb_debug: %s %04h in cycle %0d dropped by the request block in cycle %0d",
               write ? "write" : "read", regno, start, cycle_i);
      if (cycle_i > access_cycle + 1)
        fail($sformatf("%s %04h in cycle %0d: no dbg_reg_done_o in cycle %0d, before the request block",
                       write ? "write" : "read", regno, start, access_cycle + 1));
      if (reg_done_i !== 1'b0)
        fail($sformatf("%s %04h in cycle %0d: dbg_reg_done_o in cycle %0d, after the request block",
                       write ? "write" : "read", regno, start, cycle_i));
      if (hart_in_reset_i !== 1'b1)
        fail($sformatf("%s %04h in cycle %0d: dropped by a reset other than a core reset",
                       write ? "write" : "read", regno, start));
      else answer_after_reset(write ? "write" : "read", regno, "held through the reset");
      return;
    end

    if (reg_done_i === 1'b1) begin
      if (cycle_i != access_cycle + 1)
        fail($sformatf("%s %04h requested in cycle %0d: done in cycle %0d, expected %0d",
                       write ? "write" : "read", regno, start, cycle_i, access_cycle + 1));
      if (reg_error_i !== expect_error)
        fail($sformatf("%s %04h in cycle %0d: error expected %0b seen %0b", write ? "write" : "read",
                       regno, start, expect_error, reg_error_i));
      else if (expect_error && reg_rdata_i !== 32'h0)
        fail($sformatf("failed %s %04h in cycle %0d: rdata expected 0 seen %08h",
                       write ? "write" : "read", regno, start, reg_rdata_i));
      else if (!write && unknown == 0 && reg_rdata_i !== expect_rdata)
        fail($sformatf("read %04h in cycle %0d: rdata expected %08h seen %08h", regno, start,
                       expect_rdata, reg_rdata_i));
      if (!write && !expect_error && unknown == 0) reads_compared++;
      $display("ams_tb_debug: %s %04h in cycle %0d: data %08h error %0b", write ? "write" : "read",
               regno, start, write ? value : reg_rdata_i, reg_error_i);
    end

    // The request falls in the cycle after done, and done lasts one cycle
    next_cycle();
    reg_req_o = 1'b0;
    reg_we_o = 1'b0;
    sample_point();
    if (reg_done_i !== 1'b0) fail($sformatf("dbg_reg_done_o high for more than one cycle (cycle %0d)", cycle_i));
    access_open = 1'b0;
    next_cycle();
  endtask

  // A read raised during a core reset and held. A read raised in the first
  // cycle that sees the reset would be done two cycles later, after the
  // request block has begun, so it is dropped as well.
  task automatic run_read_in_reset(int unsigned regno, int unsigned delay);
    while (hart_in_reset_i !== 1'b1) next_cycle();
    repeat (delay) next_cycle();
    if (hart_in_reset_i !== 1'b1) $fatal(1, "ams_tb_debug: the core reset is too short for 'rr'");
    reg_req_o = 1'b1;
    reg_we_o = 1'b0;
    reg_regno_o = regno[15:0];
    reg_wdata_o = '0;
    access_open = 1'b1;
    accesses++;
    answer_after_reset("read", regno, "raised in reset");
  endtask

  // An access held through a core reset: no answer while the hart is in
  // reset, then the error of a hart that is not halted, in cycle 1
  task automatic answer_after_reset(string kind, int unsigned regno, string what);
    int unsigned waited;
    int          done_cycle;

    waited = 0;
    forever begin
      sample_point();
      if (reg_done_i === 1'b1) break;
      if (hart_in_reset_i !== 1'b1) waited++;
      if (waited > 64) break;
    end
    done_cycle = since_release - ams_tb_pkg::HART_START_OFFSET;
    if (reg_done_i !== 1'b1) begin
      fail($sformatf("%s %04h, %s: no dbg_reg_done_o after the reset", kind, regno, what));
    end else if (hart_in_reset_i === 1'b1 || since_release < 0) begin
      fail($sformatf("%s %04h, %s: answered while the hart is in reset", kind, regno, what));
    end else begin
      if (done_cycle != 1)
        fail($sformatf("%s %04h, %s: done in cycle %0d, expected 1", kind, regno, what, done_cycle));
      if (reg_error_i !== 1'b1 || reg_rdata_i !== 32'h0)
        fail($sformatf("%s %04h, %s: error expected 1 seen %0b, rdata %08h", kind, regno, what,
                       reg_error_i, reg_rdata_i));
      $display("ams_tb_debug: %s %04h, %s, answered in cycle %0d: error %0b", kind, regno, what,
               done_cycle, reg_error_i);
    end
    next_cycle();
    reg_req_o = 1'b0;
    reg_we_o = 1'b0;
    sample_point();
    access_open = 1'b0;
    next_cycle();
  endtask

  // A halt request raised in a core reset and held through its release: the
  // model halts the hart in cycle 0
  task automatic run_halt_through_reset(string what);
    int unsigned waited;

    while (hart_in_reset_i !== 1'b1) next_cycle();
    repeat (RESET_SETTLE) next_cycle();
    if (hart_in_reset_i !== 1'b1) $fatal(1, "ams_tb_debug: the core reset is too short for 'hold'");
    halt_req_o = 1'b1;
    while (hart_in_reset_i === 1'b1) next_cycle();
    if (!halt_through_reset) fail($sformatf("%s: the model was not told of the request", what));
    waited = 0;
    do begin
      next_cycle();
      waited++;
    end while (halted_i !== 1'b1 && waited < WAIT_LIMIT);
    halt_req_o = 1'b0;
    wait_halted(what);
    halt_through_reset = 1'b0;
  endtask

  task automatic run_ack();
    int cycle;

    cycle = now();
    ackhavereset_o = 1'b1;
    havereset_low_from = cycle + 1;
    next_cycle();
    ackhavereset_o = 1'b0;
  endtask

  initial begin
    @(posedge clk_i);
    #1;
    while (next_item < script.size()) begin
      item_t item;

      // next_item stays on the item while it runs
      item = script[next_item];
      case (item.kind)
        ITEM_HALT: run_halt(item.number, item.text);
        ITEM_HALT_AFTER: run_halt(last_resume + item.number, item.text);
        ITEM_WAIT: wait_halted(item.text);
        ITEM_READ: run_access(1'b0, item.regno, 0, 1'b0);
        ITEM_WRITE: run_access(1'b1, item.regno, item.value, 1'b0);
        ITEM_HIDDEN_WRITE: run_access(1'b1, item.regno, item.value, 1'b1);
        ITEM_RESUME: run_resume();
        ITEM_ACK: run_ack();
        ITEM_AT: while (!cycle_known_i || now() < int'(item.number)) next_cycle();
        ITEM_IDLE: repeat (item.number) next_cycle();
        ITEM_READ_IN_RESET: run_read_in_reset(item.regno, item.number);
        ITEM_HALT_THROUGH_RESET: run_halt_through_reset(item.text);
        default: ;
      endcase
      next_item++;
    end
    if (script.size() > 0) $display("ams_tb_debug: script done, %0d halts, %0d accesses", halts, accesses);
    script_done = 1'b1;
  end

  // Every item must have run by the end of the program
  function automatic void report();
    if (next_item < script.size() || access_open)
      fail($sformatf("the program ended before script item %0d ('%s')", next_item,
                     next_item < script.size() ? script[next_item].text : "access"));
    if (!end_halted && model_halted) fail("the program ended with the hart halted");
    if (end_halted) begin
      if (!model_halted || halted_i !== 1'b1) fail("the script ended with the hart running");
      if (reads_compared == 0) fail("the script compared no register read with the model");
      $display("ams_tb_debug: %0d register reads compared with the model", reads_compared);
    end
  endfunction

endmodule
