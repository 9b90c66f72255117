// Combinational priority tree: highest priority wins, ties go to the lower index
module ams_irq_tree
  import ams_irq_pkg::*;
#(
    parameter int unsigned WIDTH = IRQ_GROUP_SIZE
) (
    input  irq_cand_t cand_i[WIDTH],
    output irq_cand_t win_o
);

  localparam int unsigned LEVELS = (WIDTH > 1) ? $clog2(WIDTH) : 0;
  localparam int unsigned LEAVES = 2 ** LEVELS;

  // Level 0 holds the padded inputs, each level above halves the count
  for (genvar level = 0; level <= LEVELS; level++) begin : gen_level
    irq_cand_t node[LEAVES>>level];

    for (genvar index = 0; index < (LEAVES >> level); index++) begin : gen_node
      if (level == 0) begin : gen_leaf
        if (index < WIDTH) begin : gen_used
          assign node[index] = cand_i[index];
        end else begin : gen_pad
          assign node[index] = '0;
        end
      end else begin : gen_pick
        irq_cand_t lower;
        irq_cand_t upper;

        assign lower = gen_level[level-1].node[2*index];
        assign upper = gen_level[level-1].node[2*index+1];
        assign node[index] = (lower.prio >= upper.prio) ? lower : upper;
      end
    end
  end

  assign win_o = gen_level[LEVELS].node[0];

endmodule
