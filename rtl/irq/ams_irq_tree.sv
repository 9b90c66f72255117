// Combinational priority tree: highest priority wins, ties go to the lower index
module ams_irq_tree
  import ams_irq_pkg::*;
#(
    parameter int unsigned WIDTH = IRQ_GROUP_SIZE
) (
    input  irq_cand_t cand_i[WIDTH],
    output irq_cand_t win_o
);

  localparam int unsigned LEAVES = (WIDTH > 1) ? (2 ** $clog2(WIDTH)) : 1;
  localparam int unsigned NODES = 2 * LEAVES - 1;
  localparam int unsigned FIRST_LEAF = LEAVES - 1;

  // Heap order: node n has children 2n+1 (lower indices) and 2n+2
  irq_cand_t node[NODES];

  // Leaves, padded with idle contenders
  for (genvar leaf = 0; leaf < LEAVES; leaf++) begin : gen_leaf
    if (leaf < WIDTH) begin : gen_used
      assign node[FIRST_LEAF+leaf] = cand_i[leaf];
    end else begin : gen_pad
      assign node[FIRST_LEAF+leaf] = '0;
    end
  end

  // Inner nodes
  for (genvar n = 0; n < FIRST_LEAF; n++) begin : gen_node
    assign node[n] = (node[2*n+1].prio >= node[2*n+2].prio) ? node[2*n+1] : node[2*n+2];
  end

  assign win_o = node[0];

endmodule
