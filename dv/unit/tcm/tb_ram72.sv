// Testbench of the synthesis build of the RAM wrapper, on macro models
module tb_ram72;

  localparam int unsigned LARGE_WORDS = 4096;
  localparam int unsigned SMALL_WORDS = 2048;
  localparam int unsigned NUM_RAMS = 2;

  logic clk = 1'b0;

  always #5 clk = !clk;

  logic        en          [NUM_RAMS];
  logic        we          [NUM_RAMS];
  logic [11:0] addr        [NUM_RAMS];
  logic [71:0] wdata       [NUM_RAMS];
  logic [71:0] rdata_large;
  logic [71:0] rdata_small;

  ams_ram72 #(
      .WORDS(LARGE_WORDS)
  ) u_ram_large (
    .clk_i  (clk),
    .en_i   (en[0]),
    .we_i   (we[0]),
    .addr_i (addr[0]),
    .wdata_i(wdata[0]),
    .rdata_o(rdata_large)
  );

  ams_ram72 #(
      .WORDS(SMALL_WORDS)
  ) u_ram_small (
    .clk_i  (clk),
    .en_i   (en[1]),
    .we_i   (we[1]),
    .addr_i (addr[1][10:0]),
    .wdata_i(wdata[1]),
    .rdata_o(rdata_small)
  );

  logic        [71:0] model      [NUM_RAMS] [LARGE_WORDS];
  logic        [71:0] expected   [NUM_RAMS];
  bit                 data_known [NUM_RAMS];
  int unsigned        errors = 0;
  int unsigned        checks = 0;

  function automatic int unsigned words_of(int unsigned r);
    return r == 0 ? LARGE_WORDS : SMALL_WORDS;
  endfunction

  function automatic logic [71:0] rdata_of(int unsigned r);
    return r == 0 ? rdata_large : rdata_small;
  endfunction

  // One cycle: drive at the falling edge, check read data before the rising one
  task automatic cycle(bit fill, int unsigned fill_index);
    @(negedge clk);
    for (int unsigned r = 0; r < NUM_RAMS; r++) begin
      if (data_known[r]) begin
        checks++;
        if (rdata_of(r) !== expected[r]) begin
          errors++;
          $error("ram %0d: read %0h, expected %0h", r, rdata_of(r), expected[r]);
        end
      end
      if (fill) begin
        en[r]   = fill_index < words_of(r);
        we[r]   = 1'b1;
        addr[r] = 12'(fill_index);
      end else begin
        en[r]   = $urandom_range(3) != 0;
        we[r]   = $urandom_range(2) == 0;
        addr[r] = 12'($urandom_range(words_of(r) - 1));
      end
      wdata[r] = {8'($urandom()), $urandom(), $urandom()};
      if (en[r] && we[r]) begin
        model[r][addr[r]] = wdata[r];
        data_known[r]     = 0;
      end else if (en[r]) begin
        expected[r]   = model[r][addr[r]];
        data_known[r] = 1;
      end
    end
  endtask

  initial begin
    en         = '{0, 0};
    we         = '{0, 0};
    addr       = '{0, 0};
    wdata      = '{'0, '0};
    data_known = '{0, 0};
    for (int unsigned i = 0; i < LARGE_WORDS; i++) begin
      cycle(1, i);
    end
    repeat (40000) cycle(0, 0);
    if (errors == 0) begin
      $display("TEST PASSED: %0d checks", checks);
    end else begin
      $error("TEST FAILED: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
