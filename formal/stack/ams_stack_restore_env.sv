// Stacking enable held clear for the restore proof. FRAME stays free, so a
// program may set it with a CSR write and an mret then reads a frame that the
// program stored.
module ams_stack_restore_env (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i
);

  always_comb begin
    stacking_disabled : assume (!enable_i);
  end

endmodule
