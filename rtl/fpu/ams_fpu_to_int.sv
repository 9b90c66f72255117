// Rounding of an aligned significand to a 32-bit integer for fcvt.w.s and
// fcvt.wu.s. The aligner has placed the integer part in the top 32 bits of
// the window. Out-of-range and NaN inputs saturate with NV and without NX.
module ams_fpu_to_int
  import ams_fpu_pkg::*;
(
    input  logic       [FMA_WINDOW_W-1:0] window_i,
    input  logic                          sticky_i,
    input  logic                          sign_i,
    input  logic                          unsigned_i,
    input  logic                          nan_i,
    input  logic                          too_large_i,  // magnitude at or above 2^32
    input  fpu_rm_e                       rm_i,
    output logic       [            31:0] result_o,
    output fpu_flags_t                    flags_o
);

  localparam int unsigned INT_W = 32;
  localparam int unsigned FRACTION_W = FMA_WINDOW_W - INT_W;

  logic [INT_W-1:0] truncated;
  logic             guard;
  logic             sticky;
  logic             increment;
  logic [  INT_W:0] rounded;
  logic             inexact;
  logic             below_range;
  logic             above_range;
  logic [INT_W-1:0] in_range_result;

  assign truncated = window_i[FMA_WINDOW_W-1:FRACTION_W];
  assign guard = window_i[FRACTION_W-1];
  assign sticky = |window_i[FRACTION_W-2:0] || sticky_i;
  assign inexact = guard || sticky;
  assign increment = round_up(rm_i, sign_i, truncated[0], guard, sticky);
  assign rounded = {1'b0, truncated} + (INT_W + 1)'(increment);

  // Range of the rounded value
  always_comb begin
    if (unsigned_i) begin
      below_range = sign_i && (rounded != '0);
      above_range = !sign_i && rounded[INT_W];
    end else begin
      below_range = sign_i && (rounded > (INT_W + 1)'(33'h0_8000_0000));
      above_range = !sign_i && (rounded >= (INT_W + 1)'(33'h0_8000_0000));
    end
  end

  assign in_range_result = sign_i ? -rounded[INT_W-1:0] : rounded[INT_W-1:0];

  always_comb begin
    flags_o = '0;
    if (nan_i) begin
      result_o   = unsigned_i ? 32'hFFFF_FFFF : 32'h7FFF_FFFF;
      flags_o.nv = 1'b1;
    end else if ((too_large_i || below_range) && sign_i) begin
      result_o   = unsigned_i ? 32'h0000_0000 : 32'h8000_0000;
      flags_o.nv = 1'b1;
    end else if (too_large_i || above_range) begin
      result_o   = unsigned_i ? 32'hFFFF_FFFF : 32'h7FFF_FFFF;
      flags_o.nv = 1'b1;
    end else begin
      result_o   = in_range_result;
      flags_o.nx = inexact;
    end
  end

endmodule
