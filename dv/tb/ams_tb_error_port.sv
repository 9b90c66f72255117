// Checks ecc_uncorrectable_o against the pulses the model predicts from its traps
module ams_tb_error_port (
    input logic clk_i,
    input logic running_i,
    input logic cycle_known_i,
    input int   cycle_i,
    input int   epoch_i,
    input logic hart_in_reset_i,
    input logic ecc_uncorrectable_i
);

  import "DPI-C" function int ams_model_ecc_pulse_next(output int unsigned cycle);

  int unsigned error_count;
  int unsigned pulses_checked;

  int          expected    [$];
  int          epoch;
  int          last_cycle;
  int          cut_cycle;
  bit          was_in_reset;

  function automatic void fail(string text);
    error_count++;
    $error("ams_tb_error_port: %s", text);
  endfunction

  function automatic void take_predictions();
    int unsigned cycle;

    while (ams_model_ecc_pulse_next(cycle) != 0) expected.push_back(int'(cycle));
  endfunction

  // Pulses the model predicted up to `last` that never came. Predictions
  // behind a reset are dropped, because the reset cut the hart off first.
  function automatic void close_epoch(int last);
    foreach (expected[i]) begin
      if (expected[i] <= last) begin
        fail($sformatf("cycle %0d: ecc_uncorrectable_o expected 1 seen 0 (run %0d)", expected[i],
                       epoch));
      end else begin
        $display("ams_tb_error_port: pulse predicted for cycle %0d dropped by the reset",
                 expected[i]);
      end
    end
    expected.delete();
  endfunction

  initial begin
    error_count = 0;
    pulses_checked = 0;
    epoch = 0;
    last_cycle = -1;
    cut_cycle = -1;
    was_in_reset = 1'b0;
  end

  // The port is a flop, so its value 1 ns after the edge is the value of the
  // cycle that the edge begins, cycle_i + 1
  always begin
    @(posedge clk_i);
    #1;

    if (epoch_i != epoch) begin
      close_epoch(cut_cycle >= 0 && cut_cycle < last_cycle ? cut_cycle : last_cycle);
      epoch = epoch_i;
      last_cycle = -1;
      cut_cycle = -1;
    end
    take_predictions();

    // A core reset stops the hart from the third edge that sees it, so only
    // the cycle after the one it was asserted in is still compared
    if (hart_in_reset_i && !was_in_reset && cut_cycle < 0 && cycle_known_i) cut_cycle = cycle_i + 1;
    was_in_reset = hart_in_reset_i;

    if (running_i && cycle_known_i) begin
      int  cycle;
      bit  predicted;
      bit  compare;

      cycle = cycle_i + 1;
      last_cycle = cycle;
      compare = cut_cycle < 0 || cycle <= cut_cycle;
      predicted = 1'b0;
      for (int i = expected.size() - 1; i >= 0; i--) begin
        if (expected[i] == cycle) begin
          predicted = 1'b1;
          expected.delete(i);
        end else if (expected[i] < cycle && compare) begin
          fail($sformatf("cycle %0d: ecc_uncorrectable_o expected 1 seen 0", expected[i]));
          expected.delete(i);
        end
      end
      if (compare && ecc_uncorrectable_i !== predicted) begin
        fail($sformatf("cycle %0d: ecc_uncorrectable_o expected %0b seen %0b", cycle, predicted,
                       ecc_uncorrectable_i));
      end else if (compare && predicted) begin
        pulses_checked++;
        $display("ams_tb_error_port: pulse in cycle %0d as predicted", cycle);
      end
    end else if (running_i && !hart_in_reset_i && ecc_uncorrectable_i !== 1'b0) begin
      fail($sformatf("ecc_uncorrectable_o is %b before the first commit of run %0d",
                     ecc_uncorrectable_i, epoch));
    end
  end

  // At the end of the program, after the last cycle was compared
  function automatic void report();
    take_predictions();
    close_epoch(32'h7fff_ffff);
    $display("ams_tb_error_port: %0d pulses of ecc_uncorrectable_o checked", pulses_checked);
  endfunction

endmodule
