// Every valid BTIC entry holds a line of the shape a fill collects
module ams_btic_line_checker
  import ams_pkg::*;
  import ams_fetch_pkg::*;
#(
    parameter int unsigned ENTRIES = BTIC_ENTRIES_DEFAULT
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic       [ENTRIES-1:0]       entry_valid_q,
    input logic       [ENTRIES-1:0][31:1] entry_tag_q,
    input btic_line_t [ENTRIES-1:0]       entry_line_q
);

  logic tags_distinct;

  always_comb begin
    tags_distinct = 1'b1;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      for (int unsigned f = e + 1; f < ENTRIES; f++) begin
        if (entry_valid_q[e] && entry_valid_q[f] && entry_tag_q[e] == entry_tag_q[f]) begin
          tags_distinct = 1'b0;
        end
      end
    end
  end

  valid_tags_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tags_distinct);

  for (genvar e = 0; e < ENTRIES; e++) begin : gen_entry
    valid_entry_line_sound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      entry_valid_q[e] |-> ams_btic_line_pkg::btic_line_sound(
        entry_tag_q[e], entry_line_q[e]
    ));
  end

endmodule
