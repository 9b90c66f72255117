// Every PMP entry off, for the restore task that closes without the PMP
module ams_stack_restore_pmp_off_env #(
    parameter int unsigned PMP_ENTRIES = 16
) (
    input logic [PMP_ENTRIES-1:0][7:0] pmp_cfg_i
);

  always_comb begin
    pmp_entries_off : assume (pmp_cfg_i == '0);
  end

endmodule
