// MEM stage and the WB stage registers. MEM takes the load data and the
// PMP and ECC faults from the load-store unit, and WB holds a waiting wfi, a
// stacked mret that reads its frame and a peripheral access. The access goes out from WB and the whole hart waits
// for its response, which WB then presents to commit and to the EX bypass.
module ams_mem_wb
  import ams_pkg::*;
  import ams_backend_pkg::*;
  import ams_master_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              freeze_i,
    input  pipe_entry_t [NUM_PIPES-1:0]       mem_i,
    input  logic        [NUM_PIPES-1:0]       mem_btic_hit_i,
    input  logic        [NUM_PIPES-1:0][31:0] mem_next_pc_i,
    input  logic                              mem_itcm_store_i,
    input  logic        [         31:0]       mem_load_data_i,
    input  logic                              mem_ecc_fault_i,
    input  logic                              mem_pmp_fault_i,
    input  logic                              wb_redirect_i,
    input  logic                              wb_hold_i,
    output pipe_entry_t [NUM_PIPES-1:0]       wb_o,
    output pipe_entry_t [NUM_PIPES-1:0]       wb_view_o,
    output logic        [NUM_PIPES-1:0]       wb_btic_hit_o,
    output logic        [NUM_PIPES-1:0][31:0] wb_next_pc_o,
    output logic                              wb_itcm_store_o,
    output logic                              periph_live_o,
    output periph_req_t                       periph_req_o,
    input  periph_rsp_t                       periph_rsp_i,
    output logic                              periph_ack_o,
    output logic                              periph_stall_o
);

  logic stage_en;

  assign stage_en = !freeze_i;

  // MEM

  pipe_entry_t [NUM_PIPES-1:0] wb_q;
  pipe_entry_t [NUM_PIPES-1:0] wb_d;

  always_comb begin
    wb_d = mem_i;
    for (int unsigned pipe = 0; pipe < NUM_PIPES; pipe++) begin
      wb_d[pipe].valid = mem_i[pipe].valid && !wb_redirect_i;
    end
    if (mem_i[1].dec.cls == CLASS_LOAD) begin
      wb_d[1].result = mem_load_data_i;
    end
    // A PMP refusal and an uncorrectable word give the same access fault, and
    // only the uncorrectable word raises the error pulse
    if (is_mem(
            mem_i[1].dec.cls
        ) && !mem_i[1].exc.valid && (mem_ecc_fault_i || mem_pmp_fault_i)) begin
      wb_d[1].exc = '{
          valid: 1'b1,
          cause: (mem_i[1].dec.cls == CLASS_STORE) ? EXC_STORE_ACCESS : EXC_LOAD_ACCESS,
          tval: mem_i[1].mem_addr,
          ecc: mem_ecc_fault_i,
          debug: 1'b0
      };
    end
  end

  // A waiting wfi or a stacked mret stays in WB, and issue is blocked behind it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_q <= '0;
    end else if (stage_en && !wb_hold_i) begin
      wb_q <= wb_d;
    end
  end

  assign wb_o = wb_q;

  // Transfer and refetch data beside the stage registers
  logic [NUM_PIPES-1:0]       wb_btic_hit_q;
  logic [NUM_PIPES-1:0][31:0] wb_next_pc_q;
  logic                       wb_itcm_store_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_btic_hit_q   <= '0;
      wb_next_pc_q    <= '0;
      wb_itcm_store_q <= 1'b0;
    end else if (stage_en && !wb_hold_i) begin
      wb_btic_hit_q   <= mem_btic_hit_i;
      wb_next_pc_q    <= mem_next_pc_i;
      wb_itcm_store_q <= mem_itcm_store_i;
    end
  end

  assign wb_btic_hit_o   = wb_btic_hit_q;
  assign wb_next_pc_o    = wb_next_pc_q;
  assign wb_itcm_store_o = wb_itcm_store_q;

  // Peripheral access

  logic        periph_live;
  logic [31:0] periph_load_data;

  // The access goes out unless it or the older instruction of its pair traps.
  // Pipe 0 can hold only an instruction without a memory op beside it.
  assign periph_live = wb_q[1].valid && wb_q[1].periph && !wb_q[1].exc.valid &&
      !(wb_q[1].slot_b && wb_q[0].valid && wb_q[0].exc.valid);
  assign periph_live_o = periph_live;
  assign periph_stall_o = periph_live && !periph_rsp_i.valid;
  assign periph_ack_o = periph_live && periph_rsp_i.valid && !freeze_i;

  always_comb begin
    periph_req_o        = '0;
    periph_req_o.valid  = periph_live;
    periph_req_o.write  = wb_q[1].dec.cls == CLASS_STORE;
    periph_req_o.addr   = wb_q[1].mem_addr;
    periph_req_o.size   = wb_q[1].dec.mem_size;
    periph_req_o.priv_m = wb_q[1].priv_m;
    if (periph_req_o.write) begin
      periph_req_o.wdata =
          lane_data(wb_q[1].dec.mem_size, wb_q[1].mem_addr[1:0], wb_q[1].store_data);
      periph_req_o.wstrb = lane_strobe(wb_q[1].dec.mem_size, wb_q[1].mem_addr[1:0]);
    end
  end

  // WB as commit and the EX bypass see it. A peripheral load carries the bus
  // data in its response cycle, and an error response is an access fault.
  assign periph_load_data = load_extend(
      wb_q[1].dec.mem_size, wb_q[1].dec.mem_unsigned, wb_q[1].mem_addr[1:0], periph_rsp_i.rdata
  );

  always_comb begin
    wb_view_o = wb_q;
    if (wb_q[1].periph && (wb_q[1].dec.cls == CLASS_LOAD)) begin
      wb_view_o[1].result = periph_load_data;
    end
    if (periph_live && periph_rsp_i.valid && periph_rsp_i.error) begin
      wb_view_o[1].exc = '{
          valid: 1'b1,
          cause: (wb_q[1].dec.cls == CLASS_STORE) ? EXC_STORE_ACCESS : EXC_LOAD_ACCESS,
          tval: wb_q[1].mem_addr,
          ecc: 1'b0,
          debug: 1'b0
      };
    end
  end

endmodule
