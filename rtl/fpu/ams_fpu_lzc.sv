// Leading-zero count as a binary tree of fixed depth. The input is padded
// below with a one, so an all-zero input counts exactly WIDTH.
module ams_fpu_lzc #(
    parameter  int unsigned WIDTH   = 76,
    localparam int unsigned COUNT_W = $clog2(WIDTH + 1)
) (
    input  logic [  WIDTH-1:0] value_i,
    output logic [COUNT_W-1:0] count_o
);

  localparam int unsigned LEAVES = 2 ** COUNT_W;
  localparam int unsigned PAD_W = LEAVES - WIDTH;

  logic [LEAVES-1:0] padded;

  if (PAD_W > 1) begin : g_pad
    assign padded = {value_i, 1'b1, {(PAD_W - 1) {1'b0}}};
  end else begin : g_no_pad
    assign padded = {value_i, 1'b1};
  end

  // Level 0 holds single bits, level COUNT_W the whole word
  for (genvar level = 0; level <= COUNT_W; level++) begin : g_level
    localparam int unsigned NODES = LEAVES >> level;

    logic [NODES-1:0]              empty;
    logic [NODES-1:0][COUNT_W-1:0] count;

    for (genvar node = 0; node < NODES; node++) begin : g_node
      if (level == 0) begin : g_leaf
        assign empty[node] = !padded[node];
        assign count[node] = '0;
      end else begin : g_merge
        logic upper_empty;
        assign upper_empty = g_level[level-1].empty[2*node+1];
        assign empty[node] = upper_empty && g_level[level-1].empty[2*node];
        assign count[node] = upper_empty ?
            (g_level[level-1].count[2*node] | COUNT_W'(LEAVES >> (COUNT_W - level + 1))) :
            g_level[level-1].count[2*node+1];
      end
    end
  end

  assign count_o = g_level[COUNT_W].count[0];

endmodule
