// Cover points of the CSR file and its counters
module ams_csr_cover
  import ams_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    en_i,
    input logic                    csr_valid_i,
    input logic             [11:0] csr_addr_i,
    input logic                    csr_write_i,
    input priv_e                   priv_q,
    input logic                    exists,
    input logic                    priv_too_low,
    input logic                    read_only_write,
    input logic                    user_counter_denied,
    input logic                    we_mstatus,
    input logic                    mpp_legal,
    input logic                    mret_take,
    input logic                    chain_take,
    input logic                    fault_take,
    input logic                    mstatus_mprv_q,
    input priv_e                   mstatus_mpp_q,
    input logic                    btic_tag_we_o,
    input logic                    irq_csr_valid_o,
    input logic                    irq_pending_i,
    input logic                    irq_enabled_o,
    input logic                    run_q,
    input logic                    tcm_arb_slot_q,
    input logic             [ 6:0] mcountinhibit_q,
    input logic                    itcm_capture_clear_o,
    input logic                    dtcm_capture_clear_o,
    input tcm_ecc_capture_t        itcm_capture_i,
    input tcm_ecc_capture_t        dtcm_capture_i,
    input logic             [63:0] corrected_count
);
  localparam int unsigned INHIBIT_CYCLE = 0;
  localparam int unsigned INHIBIT_INSTRET = 2;

  logic access;
  logic user;

  assign access = en_i && csr_valid_i;
  assign user   = priv_q == PRIV_U;

  // Every CSR by privilege and direction
  covergroup cg_csr_access @(posedge clk_i);
    csr_name: coverpoint csr_addr_i iff (rst_ni && access) {
      bins mstatus = {CSR_MSTATUS};
      bins misa = {CSR_MISA};
      bins mie = {CSR_MIE};
      bins mtvec = {CSR_MTVEC};
      bins mcounteren = {CSR_MCOUNTEREN};
      bins mstatush = {CSR_MSTATUSH};
      bins mcountinhibit = {CSR_MCOUNTINHIBIT};
      bins mhpmevent = {[CSR_MHPMEVENT3 : 12'h33F]};
      bins mscratch = {CSR_MSCRATCH};
      bins mepc = {CSR_MEPC};
      bins mcause = {CSR_MCAUSE};
      bins mtval = {CSR_MTVAL};
      bins mip = {CSR_MIP};
      bins pmpcfg = {[CSR_PMPCFG0 : CSR_PMPCFG3]};
      bins pmpaddr = {[CSR_PMPADDR0 : CSR_PMPADDR15]};
      bins debug = {[CSR_DCSR : CSR_DSCRATCH0]};
      bins mbticsel = {CSR_MBTICSEL};
      bins mbtictag = {CSR_MBTICTAG};
      bins mtcmarb = {CSR_MTCMARB};
      bins mitcmerr = {CSR_MITCMERR};
      bins mitcmsyn = {CSR_MITCMSYN};
      bins mdtcmerr = {CSR_MDTCMERR};
      bins mdtcmsyn = {CSR_MDTCMSYN};
      bins breakpoint = {[CSR_MBPADDR0 : CSR_MBPCTRL]};
      bins mcycle = {CSR_MCYCLE};
      bins minstret = {CSR_MINSTRET};
      bins mhpmcounter = {[CSR_MHPMCOUNTER3 : CSR_MHPMCOUNTER6]};
      bins mcycleh = {CSR_MCYCLEH};
      bins minstreth = {CSR_MINSTRETH};
      bins mhpmcounterh = {[CSR_MHPMCOUNTER3H : CSR_MHPMCOUNTER6H]};
      bins irq = {[CSR_MIRQEN0 : CSR_MIRQID]};
      bins irq_priority = {[CSR_MIRQPRIO0 : CSR_MIRQPRIO7]};
      bins cycle = {CSR_CYCLE};
      bins instret = {CSR_INSTRET};
      bins hpmcounter = {[CSR_HPMCOUNTER3 : CSR_HPMCOUNTER6]};
      bins cycleh = {CSR_CYCLEH};
      bins instreth = {CSR_INSTRETH};
      bins hpmcounterh = {[CSR_HPMCOUNTER3H : CSR_HPMCOUNTER6H]};
      bins mvendorid = {CSR_MVENDORID};
      bins marchid = {CSR_MARCHID};
      bins mimpid = {CSR_MIMPID};
      bins mhartid = {CSR_MHARTID};
      bins mconfigptr = {CSR_MCONFIGPTR};
      bins mslotcnt = {CSR_MSLOTCNT};
      bins unimplemented = {12'h000, 12'hC01, CSR_TSELECT};
    }
    privilege: coverpoint user iff (rst_ni && access) {bins machine = {0}; bins user = {1};}
    direction: coverpoint csr_write_i iff (rst_ni && access) {bins read = {0}; bins write = {1};}
    csr_by_privilege_and_direction: cross csr_name, privilege, direction;
  endgroup

  cg_csr_access csr_accesses = new();

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Illegal accesses, one reason each
  illegal_not_implemented : cover property (access && !exists);
  illegal_privilege : cover property (access && exists && priv_too_low);
  illegal_read_only_write : cover property (access && exists && !priv_too_low && read_only_write);
  illegal_user_counter : cover property (access && exists && user_counter_denied);

  // mstatus and mret
  unsupported_mpp_written : cover property (en_i && we_mstatus && !mpp_legal);
  mret_to_machine_with_mprv : cover property (mret_take && mstatus_mprv_q && mstatus_mpp_q == PRIV_M);
  mret_to_user_with_mprv : cover property (mret_take && mstatus_mprv_q && mstatus_mpp_q == PRIV_U);
  chain_on_mret : cover property (chain_take);
  vector_fault : cover property (fault_take);
  interrupts_enabled : cover property ($rose(irq_enabled_o));
  interrupts_disabled : cover property ($fell(irq_enabled_o));

  // Units behind the CSR file
  mbtictag_written : cover property (btic_tag_we_o);
  mbtictag_read : cover property (access && !csr_write_i && csr_addr_i == CSR_MBTICTAG);
  irq_csr_read : cover property (irq_csr_valid_o && !csr_write_i);
  irq_csr_written : cover property (irq_csr_valid_o && csr_write_i);
  mip_meip_read : cover property (access && csr_addr_i == CSR_MIP && irq_pending_i);

  // Slot mode while the hart runs
  slot_mode_on_while_running : cover property (run_q && $rose(tcm_arb_slot_q));
  slot_mode_off_while_running : cover property (run_q && $fell(tcm_arb_slot_q));

  // A corrected error counted and captured, then cleared
  corrected_captured_then_cleared :
  cover property (corrected_count != '0 && ((itcm_capture_clear_o && itcm_capture_i.valid
      && !itcm_capture_i.uncorrectable) || (dtcm_capture_clear_o && dtcm_capture_i.valid
      && !dtcm_capture_i.uncorrectable)));

  // Counters read back while inhibited
  mcycle_read_inhibited :
  cover property (access && !csr_write_i && csr_addr_i == CSR_MCYCLE && mcountinhibit_q[INHIBIT_CYCLE]);
  minstret_read_inhibited :
  cover property (access && !csr_write_i && csr_addr_i == CSR_MINSTRET
      && mcountinhibit_q[INHIBIT_INSTRET]);
endmodule

// Each counter inhibited, written, and carried into its high half
module ams_csr_counters_cover
  import ams_pkg::*;
#(
    parameter int unsigned HpmCount = 4
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            en_i,
    input logic                            run_i,
    input logic         [             6:0] inhibit_i,
    input logic         [             1:0] retire_cnt_i,
    input logic         [             1:0] mcycle_we_i,
    input logic         [             1:0] minstret_we_i,
    input logic         [HpmCount-1:0][1:0] hpm_we_i,
    input logic         [            63:0] mcycle_q,
    input logic         [            63:0] minstret_q,
    input logic         [HpmCount-1:0][63:0] hpm_q,
    input logic         [HpmCount-1:0][63:0] hpm_event,
    input logic         [HpmCount-1:0][63:0] hpm_step
);
  localparam logic [31:0] LOW_FULL = '1;

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // mcycle
  mcycle_inhibited : cover property (run_i && inhibit_i[0]);
  mcycle_written : cover property (mcycle_we_i != '0);
  mcycle_carry : cover property (run_i && !inhibit_i[0] && mcycle_we_i == '0
      && mcycle_q[31:0] == LOW_FULL ##1 mcycle_q[31:0] == '0);

  // minstret
  minstret_inhibited : cover property (en_i && retire_cnt_i != '0 && inhibit_i[2]);
  minstret_written : cover property (minstret_we_i != '0);
  minstret_carry : cover property (en_i && !inhibit_i[2] && retire_cnt_i != '0
      && minstret_we_i == '0 && minstret_q[31:0] + 32'(retire_cnt_i) < minstret_q[31:0]);

  // mhpmcounter3 to 6
  hpm3_inhibited : cover property (hpm_event[0] != '0 && inhibit_i[3]);
  hpm3_written : cover property (hpm_we_i[0] != '0);
  hpm3_carry : cover property (hpm_we_i[0] == '0 && hpm_step[0] != '0
      && hpm_q[0][31:0] + hpm_step[0][31:0] < hpm_q[0][31:0]);
  hpm4_inhibited : cover property (hpm_event[1] != '0 && inhibit_i[4]);
  hpm4_written : cover property (hpm_we_i[1] != '0);
  hpm4_carry : cover property (hpm_we_i[1] == '0 && hpm_step[1] != '0
      && hpm_q[1][31:0] + hpm_step[1][31:0] < hpm_q[1][31:0]);
  hpm5_inhibited : cover property (hpm_event[2] != '0 && inhibit_i[5]);
  hpm5_written : cover property (hpm_we_i[2] != '0);
  hpm5_carry : cover property (hpm_we_i[2] == '0 && hpm_step[2] != '0
      && hpm_q[2][31:0] + hpm_step[2][31:0] < hpm_q[2][31:0]);
  hpm6_inhibited : cover property (hpm_event[3] != '0 && inhibit_i[6]);
  hpm6_written : cover property (hpm_we_i[3] != '0);
  hpm6_carry : cover property (hpm_we_i[3] == '0 && hpm_step[3] != '0
      && hpm_q[3][31:0] + hpm_step[3][31:0] < hpm_q[3][31:0]);
endmodule

// Locked PMP entries and the address below a locked TOR entry
module ams_csr_pmp_regs_cover #(
    parameter int unsigned Entries = 16
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic [Entries/4-1:0]        cfg_we_i,
    input logic [  Entries-1:0]        addr_we_i,
    input logic [  Entries-1:0][7:0]   cfg_q,
    input logic [  Entries-1:0]        locked
);
  localparam int unsigned MODE_LSB = 3;

  logic [3:0] locked_mode_written;
  logic       below_locked_tor_written;

  always_comb begin
    locked_mode_written      = '0;
    below_locked_tor_written = 1'b0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      if (locked[entry] && (cfg_we_i[entry/4] || addr_we_i[entry])) begin
        locked_mode_written[cfg_q[entry][MODE_LSB+:2]] = 1'b1;
      end
      if (entry + 1 < Entries && locked[entry+1] && cfg_q[entry+1][MODE_LSB+:2] == 2'd1
          && !locked[entry] && addr_we_i[entry]) begin
        below_locked_tor_written = 1'b1;
      end
    end
  end

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  locked_off_written : cover property (locked_mode_written[0]);
  locked_tor_written : cover property (locked_mode_written[1]);
  locked_na4_written : cover property (locked_mode_written[2]);
  locked_napot_written : cover property (locked_mode_written[3]);
  address_below_locked_tor_written : cover property (below_locked_tor_written);
endmodule

bind ams_csr ams_csr_cover u_csr_cover (
    .*,
    .corrected_count(hpm[2])
);
bind ams_csr_counters ams_csr_counters_cover #(.HpmCount(HpmCount)) u_csr_counters_cover (.*);
bind ams_csr_pmp_regs ams_csr_pmp_regs_cover #(.Entries(Entries)) u_csr_pmp_regs_cover (.*);
