// Shape of a BTIC line as a fill collects it, for the fetch proofs and checkers
package ams_btic_line_pkg;

  import ams_pkg::*;
  import ams_fetch_pkg::*;

  // The line must hold the stream from its tag as IF3 predecodes it, up to 16
  // bytes or exactly to the end of the first predicted-taken transfer, with
  // every field past the count at zero. A packet outside ITCM gives zeros
  // with a fault, and inside ITCM only an uncorrectable error faults.
  function automatic logic btic_line_sound(logic [31:1] tag, btic_line_t line);
    logic                     sound;
    logic              [31:1] address;
    logic                     in_itcm;
    logic                     begins;
    logic                     is32;
    logic                     complete;
    logic                     clean;
    logic                     found;
    logic              [31:0] instr;
    logic              [ 3:0] expect_count;
    logic              [31:1] expect_target;
    logic              [ 7:0] expect_is32;
    logic              [ 7:0] expect_taken;
    fetch_prediction_t        rule;

    sound = line.count != '0 && 32'(line.count) <= BTIC_HW;

    // Halfwords and faults
    for (int unsigned i = 0; i < BTIC_HW; i++) begin
      address = tag + 31'(i);
      in_itcm = address[31:16] == ITCM_BASE[31:16];
      if (32'(line.count) > i) begin
        if (!in_itcm) begin
          sound &= line.hw[i] == '0 && line.fault[i] && !line.fault_ecc[i];
        end else begin
          sound &= line.fault_ecc[i] == line.fault[i];
        end
        if (i > 0 && address[2:1] != 2'd0) begin
          sound &= line.fault[i] == line.fault[i-1];
        end
      end else begin
        sound &= line.hw[i] == '0 && !line.fault[i] && !line.fault_ecc[i];
      end
    end

    // Boundaries and the first predicted-taken transfer
    begins        = 1'b1;
    found         = 1'b0;
    expect_count  = 4'(BTIC_HW);
    expect_target = '0;
    expect_is32   = '0;
    expect_taken  = '0;
    for (int unsigned i = 0; i < BTIC_HW; i++) begin
      is32 = begins && !line.fault[i] && line.hw[i][1:0] == 2'b11;
      if (i + 1 < BTIC_HW) begin
        instr    = {line.hw[i+1], line.hw[i]};
        complete = !is32 || 32'(line.count) > i + 1;
        clean    = !line.fault[i] && !(is32 && line.fault[i+1]);
      end else begin
        instr    = {16'h0000, line.hw[i]};
        complete = !is32;
        clean    = !line.fault[i];
      end
      rule = static_prediction(instr);
      if (!found && 32'(line.count) > i) begin
        expect_is32[i] = is32;
        if (begins && complete && clean && rule.taken) begin
          found         = 1'b1;
          expect_count  = 4'(i + 1 + 32'(is32));
          expect_target = 31'(({tag + 31'(i), 1'b0} + rule.offset) >> 1);
          if (is32) begin
            expect_taken[(i+1)%BTIC_HW] = 1'b1;
          end else begin
            expect_taken[i] = 1'b1;
          end
        end
      end
      begins = !is32;
    end

    sound &= line.count == expect_count && line.transfer == found
           && line.transfer_target == expect_target && line.is32 == expect_is32
           && line.taken == expect_taken;
    return sound;
  endfunction

endpackage
