// Interrupt sources: drives irq_i from the +irq schedule and tells the model
module ams_tb_irq #(
    parameter int unsigned NUM_IRQ = ams_pkg::NUM_IRQ_DEFAULT
) (
    input  logic               clk_i,
    input  logic               cycle_known_i,
    input  int                 cycle_i,
    input  logic               hart_in_reset_i,
    output logic [NUM_IRQ-1:0] irq_o
);

  import "DPI-C" function void ams_model_irq_present(input int on);
  import "DPI-C" function void ams_model_irq_event(
    input int unsigned cycle0,
    input int          source,
    input int          level
  );

  // A line changes 1 ns after the edge that begins its cycle, so the next
  // edge samples it and the controller sees it two cycles later
  localparam int unsigned SYNC_CYCLES = 2;

  // The cycle numbering is known from the first commit (cycle 6) on
  localparam int unsigned FIRST_CYCLE = 8;

  // The synchronizers are reset with the hart, so a line held high through
  // the release reaches the controller at the fifth edge from the first one
  // that samples core_rst_ni high, which begins cycle 1
  localparam int unsigned HELD_LINE_CYCLE0 = 1;

  typedef struct {
    int unsigned cycle;
    int unsigned source;
    bit          level;
  } irq_change_t;

  irq_change_t        schedule  [$];
  logic [NUM_IRQ-1:0] held_lines;
  bit                 controller_on;
  int unsigned next_change;
  int unsigned error_count;

  // +irq=CYCLE:SOURCE:LEVEL,... in the design's cycle numbering. The design
  // always has the controller, so the model has it too unless +irq_off asks
  // for the model without it.
  initial begin
    string text;
    string item;
    int    start;

    irq_o = '0;
    next_change = 0;
    error_count = 0;
    controller_on = !$test$plusargs("irq_off");

    // +irq_hold=SOURCE,...: high through every hart reset, until the
    // schedule changes the line
    held_lines = '0;
    text = "";
    void'($value$plusargs("irq_hold=%s", text));
    start = 0;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == ",") begin
        if (i > start) begin
          int unsigned source;

          item = text.substr(start, i - 1);
          if ($sscanf(item, "%d", source) != 1 || source >= NUM_IRQ)
            $fatal(1, "ams_tb_irq: bad +irq_hold item '%s'", item);
          held_lines[source] = 1'b1;
        end
        start = i + 1;
      end
    end
    if (held_lines != '0 && $test$plusargs("preload"))
      $fatal(1, "ams_tb_irq: +irq_hold needs the hart released after the initializer");
    irq_o = held_lines;

    text = "";
    void'($value$plusargs("irq=%s", text));
    start = 0;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == ",") begin
        if (i > start) begin
          irq_change_t change;
          int unsigned level;

          item = text.substr(start, i - 1);
          if ($sscanf(item, "%d:%d:%d", change.cycle, change.source, level) != 3 ||
              change.source >= NUM_IRQ || level > 1) begin
            $fatal(1, "ams_tb_irq: bad +irq item '%s'", item);
          end
          if (change.cycle < FIRST_CYCLE) begin
            $fatal(1, "ams_tb_irq: +irq item '%s' lies before cycle %0d", item, FIRST_CYCLE);
          end
          change.level = level[0];
          schedule.push_back(change);
        end
        start = i + 1;
      end
    end
    schedule.sort(change) with (change.cycle);
    if (schedule.size() > 0 || held_lines != '0) controller_on = 1'b1;
    if ($test$plusargs("irq_on")) controller_on = 1'b1;
    if (controller_on) $display("ams_tb_irq: %0d line changes scheduled", schedule.size());
  end

  // Called right after every model init: the whole schedule goes to the model
  // at once, because it predicts commits ahead of the design
  function automatic void tell_model();
    irq_o = held_lines;
    next_change = 0;
    if (!controller_on) return;
    ams_model_irq_present(1);
    for (int source = 0; source < NUM_IRQ; source++) begin
      if (held_lines[source]) ams_model_irq_event(HELD_LINE_CYCLE0, source, 1);
    end
    foreach (schedule[i]) begin
      ams_model_irq_event(schedule[i].cycle + SYNC_CYCLES, int'(schedule[i].source),
                          int'(schedule[i].level));
    end
  endfunction

  always @(posedge hart_in_reset_i) irq_o |= held_lines;

  // cycle_i is the cycle checked at the last falling edge, so the edge now
  // begins cycle_i + 1
  always begin
    @(posedge clk_i);
    #1;
    if (cycle_known_i) begin
      while (next_change < schedule.size() && schedule[next_change].cycle <= cycle_i + 1) begin
        if (schedule[next_change].cycle != cycle_i + 1) begin
          error_count++;
          $error("ams_tb_irq: line change for cycle %0d missed (now %0d)",
                 schedule[next_change].cycle, cycle_i + 1);
        end
        irq_o[schedule[next_change].source] = schedule[next_change].level;
        next_change++;
      end
    end
  end

endmodule
