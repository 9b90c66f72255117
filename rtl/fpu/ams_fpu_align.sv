// Right shift of a significand from the top of the sum window. Bits shifted
// out below the window are ORed into the sticky bit. A shift of exactly
// FMA_WINDOW_W moves the whole significand below the window.
module ams_fpu_align
  import ams_fpu_pkg::*;
(
    input  logic [       SIG_W-1:0] significand_i,
    input  logic [ FMA_SHIFT_W-1:0] shift_i,
    output logic [FMA_WINDOW_W-1:0] window_o,
    output logic                    sticky_o
);

  localparam int unsigned FIELD_W = FMA_WINDOW_W + SIG_W;

  logic [FIELD_W-1:0] field;

  assign field = {significand_i, {FMA_WINDOW_W{1'b0}}} >> shift_i;
  assign window_o = field[FIELD_W-1:SIG_W];
  assign sticky_o = |field[SIG_W-1:0];

endmodule
