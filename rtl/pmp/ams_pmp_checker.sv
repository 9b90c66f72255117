// PMP check invariants
// The block has no clock, so every check is a deferred immediate assertion
// that looks at the settled values of a time step.
module ams_pmp_checker
  import ams_pkg::*;
#(
    parameter int unsigned ENTRIES = 16
) (
    input logic  [ENTRIES-1:0][ 7:0] cfg_i,
    input logic  [ENTRIES-1:0][31:0] addr_i,
    input priv_e                     priv_i,
    input logic  [       31:0]       check_addr_i,
    input logic  [        1:0]       check_size_i,
    input logic                      check_exec_i,
    input logic                      check_read_i,
    input logic                      check_write_i,
    input logic                      allow_o
);

  localparam int unsigned CfgRead = 0;
  localparam int unsigned CfgWrite = 1;
  localparam int unsigned CfgExec = 2;
  localparam int unsigned CfgModeLsb = 3;
  localparam int unsigned CfgLock = 7;

  logic               request;
  logic               inputs_known;
  logic               priv_m;
  logic [ENTRIES-1:0] active;
  logic [ENTRIES-1:0] permitted;
  logic [ENTRIES-1:0] locked;

  assign request = check_exec_i || check_read_i || check_write_i;
  assign inputs_known = !$isunknown(
      {cfg_i, addr_i, priv_i, check_addr_i, check_exec_i, check_read_i, check_write_i}
  );
  assign priv_m = priv_i == PRIV_M;

  for (genvar i = 0; i < ENTRIES; i++) begin : g_entry
    assign active[i] = cfg_i[i][CfgModeLsb+:2] != 2'b00;
    assign locked[i] = cfg_i[i][CfgLock];
    assign permitted[i] = (!check_exec_i || cfg_i[i][CfgExec])
                       && (!check_read_i || cfg_i[i][CfgRead])
                       && (!check_write_i || cfg_i[i][CfgWrite]);
  end

  // Caller's side
  always_comb begin
    if (request && inputs_known) begin
      assert final (check_size_i != 2'b11)
      else $error("PMP access of an unknown size");
      assert final (check_size_i != SIZE_HALF || !check_addr_i[0])
      else $error("PMP half access not aligned");
      assert final (check_size_i != SIZE_WORD || check_addr_i[1:0] == 2'b00)
      else $error("PMP word access not aligned");
      assert final (priv_i == PRIV_M || priv_i == PRIV_U)
      else $error("PMP access with a privilege other than M or U");
    end
  end

  // Outcome
  always_comb begin
    if (inputs_known) begin
      assert final (!$isunknown(allow_o))
      else $error("PMP allow unknown with known inputs");
      if (active == '0) begin
        assert final (allow_o == priv_m)
        else $error("PMP with every entry off must allow M and refuse U");
      end
      if (priv_m && !allow_o) begin
        assert final ((active & ~permitted & locked) != '0)
        else $error("PMP refused M-mode without a locked entry lacking the permission");
      end
      if (!priv_m && allow_o) begin
        assert final ((active & permitted) != '0)
        else $error("PMP allowed U-mode without an entry granting the permission");
      end
    end
  end

endmodule
