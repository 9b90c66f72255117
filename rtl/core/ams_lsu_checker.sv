// Load-store unit request checks
module ams_lsu_checker
  import ams_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       en_i,
    input logic                       ex_read,
    input logic                       ex_store_i,
    input logic                       ex_hit_itcm,
    input logic     [TCM_WORD_AW-1:0] ex_word_addr,
    input logic                       mem_write,
    input logic                       mem_kill_i,
    input logic                       mem_uncorrectable,
    input logic                       mem_pmp_allow,
    input logic                       mem_held_valid_q,
    // Write data is not checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input tcm_req_t                   itcm_req_o,
    input logic                       itcm_gnt_i,
    input tcm_req_t                   dtcm_req_o,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       dtcm_gnt_i
);

  // A store in MEM and any op in EX never meet on one TCM
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(mem_write && ex_read && ((itcm_req_o.we && ex_hit_itcm) || (dtcm_req_o.we && !ex_hit_itcm))))
  else $error("store write and EX read on one TCM in one cycle");

  // Frozen cycles make no request
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !en_i |-> !itcm_req_o.req && !dtcm_req_o.req)
  else $error("TCM request in a frozen cycle");

  // Core data requests lose only in the cycle in which the hart's requests are
  // blocked ahead of its reset
  assert property (@(posedge clk_i) disable iff (!rst_ni) itcm_req_o.req && !itcm_gnt_i |=> !rst_ni)
  else $error("ITCM data request refused while the hart runs");

  assert property (@(posedge clk_i) disable iff (!rst_ni) dtcm_req_o.req && !dtcm_gnt_i |=> !rst_ni)
  else $error("DTCM data request refused while the hart runs");

  // Store read to write
  logic                   store_pending_q;
  logic                   store_itcm_q;
  logic [TCM_WORD_AW-1:0] store_addr_q;
  logic                   store_write_seen;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_pending_q <= 1'b0;
      store_itcm_q    <= 1'b0;
      store_addr_q    <= '0;
    end else if (en_i) begin
      store_pending_q <= ex_read && ex_store_i;
      store_itcm_q    <= ex_hit_itcm;
      store_addr_q    <= ex_word_addr;
    end
  end

  assign store_write_seen = store_itcm_q
      ? itcm_req_o.req && itcm_req_o.we && (itcm_req_o.addr == store_addr_q)
      : dtcm_req_o.req && dtcm_req_o.we && (dtcm_req_o.addr == store_addr_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    en_i && store_pending_q |-> store_write_seen || mem_kill_i || mem_uncorrectable
                                 || !mem_pmp_allow)
  else $error("store read at word 0x%0h not followed by its write", store_addr_q);

  // A store that the PMP refuses writes nothing
  assert property (@(posedge clk_i) disable iff (!rst_ni) mem_write |-> mem_pmp_allow)
  else $error("TCM write of a store that the PMP refused");

  // Writes happen only in a store's first enabled cycle after its read
  assert property (@(posedge clk_i) disable iff (!rst_ni) mem_write |-> store_pending_q)
  else $error("TCM write without a store read in the previous enabled cycle");

  // The held copy is used only after a frozen cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni) mem_held_valid_q |-> $past(!en_i))
  else $error("held word valid without a frozen cycle");

endmodule

bind ams_lsu ams_lsu_checker u_lsu_checker (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .en_i             (en_i),
    .ex_read          (ex_read),
    .ex_store_i       (ex_store_i),
    .ex_hit_itcm      (ex_hit_itcm),
    .ex_word_addr     (ex_word_addr),
    .mem_write        (mem_write),
    .mem_kill_i       (mem_kill_i),
    .mem_uncorrectable(mem_uncorrectable),
    .mem_pmp_allow    (mem_pmp_allow),
    .mem_held_valid_q (mem_held_valid_q),
    .itcm_req_o       (itcm_req_o),
    .itcm_gnt_i       (itcm_gnt_i),
    .dtcm_req_o       (dtcm_req_o),
    .dtcm_gnt_i       (dtcm_gnt_i)
);
