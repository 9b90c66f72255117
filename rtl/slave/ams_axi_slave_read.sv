// Read channel of the AXI4 slave port.
// One read burst is open at a time and asks for one TCM word per beat, as long
// as the response queue has room for every beat in flight. The word returns in
// the next cycle, is corrected there and enters the queue with its response,
// while beats outside the TCMs skip the TCM and carry DECERR and zero data.
module ams_axi_slave_read
  import ams_pkg::*;
  import ams_axi_slave_pkg::*;
#(
    parameter int unsigned ID_W = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic tcm_ready_i,

    // AXI read address and data
    input  logic                  s_axi_arvalid_i,
    output logic                  s_axi_arready_o,
    input  logic [      ID_W-1:0] s_axi_arid_i,
    input  logic [          31:0] s_axi_araddr_i,
    input  logic [ AXI_LEN_W-1:0] s_axi_arlen_i,
    input  logic [           2:0] s_axi_arsize_i,
    input  logic [           1:0] s_axi_arburst_i,
    output logic                  s_axi_rvalid_o,
    input  logic                  s_axi_rready_i,
    output logic [      ID_W-1:0] s_axi_rid_o,
    output logic [TCM_DATA_W-1:0] s_axi_rdata_o,
    output logic [           1:0] s_axi_rresp_o,
    output logic                  s_axi_rlast_o,

    // TCM access
    output beat_req_t                        read_sched_req_o,
    input  logic                             sched_read_gnt_i,
    input  logic            [TCM_WORD_W-1:0] itcm_even_rdata_i,
    input  logic            [TCM_WORD_W-1:0] itcm_odd_rdata_i,
    input  logic            [TCM_WORD_W-1:0] dtcm_rdata_i,
    output tcm_ecc_report_t                  read_ecc_o,
    output logic                             read_ecc_dtcm_o
);

  localparam int unsigned QUEUE_DEPTH = 3;
  localparam int unsigned QUEUE_PTR_W = 2;
  localparam int unsigned QUEUE_COUNT_W = 2;
  localparam int unsigned ROOM_W = QUEUE_COUNT_W + 1;

  typedef struct packed {
    logic [ID_W-1:0]       id;
    logic [TCM_DATA_W-1:0] data;
    logic [1:0]            resp;
    logic                  last;
  } read_beat_t;

  typedef struct packed {
    logic                   valid;
    target_e                target;
    logic [TCM_WORD_AW-1:0] addr;
    logic [ID_W-1:0]        id;
    logic                   last;
  } read_flight_t;

  // Open burst
  logic                    open_q;
  burst_t                  burst_q;
  logic    [AXI_LEN_W-1:0] left_q;
  logic    [     ID_W-1:0] id_q;
  logic    [         31:0] next_addr;
  target_e                 target;
  logic                    ar_accept;
  logic                    room;
  logic                    issue;
  logic                    advance;
  logic                    last_beat;

  ams_axi_slave_burst u_burst (
      .burst_i    (burst_q),
      .next_addr_o(next_addr)
  );

  assign target          = decode_target(burst_q.addr);
  assign last_beat       = left_q == '0;
  assign s_axi_arready_o = tcm_ready_i && !open_q;
  assign ar_accept       = s_axi_arvalid_i && s_axi_arready_o;

  // Queue space for the beat in flight, so rready never reaches the TCM request
  logic         [QUEUE_COUNT_W-1:0] count_q;
  read_flight_t                     flight_q;

  assign room    = (ROOM_W'(count_q) + ROOM_W'(flight_q.valid)) < ROOM_W'(QUEUE_DEPTH);
  assign issue   = open_q && room;
  assign advance = issue && ((target == TARGET_NONE) || sched_read_gnt_i);

  always_comb begin
    read_sched_req_o       = '0;
    read_sched_req_o.req   = issue && (target != TARGET_NONE);
    read_sched_req_o.dtcm  = target == TARGET_DTCM;
    read_sched_req_o.we    = 1'b0;
    read_sched_req_o.addr  = word_addr(burst_q.addr, target == TARGET_DTCM);
    read_sched_req_o.wdata = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else if (ar_accept || (advance && last_beat)) begin
      open_q <= ar_accept;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_q <= '0;
      left_q  <= '0;
      id_q    <= '0;
    end else if (ar_accept) begin
      burst_q <= burst_start(s_axi_araddr_i, s_axi_arlen_i, s_axi_arsize_i, s_axi_arburst_i);
      left_q  <= s_axi_arlen_i;
      id_q    <= s_axi_arid_i;
    end else if (advance) begin
      burst_q.addr <= next_addr;
      left_q       <= left_q - 1'b1;
    end
  end

  // Beat in flight, one cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
    end else begin
      flight_q.valid <= advance;
      if (advance) begin
        flight_q.target <= target;
        flight_q.addr   <= read_sched_req_o.addr;
        flight_q.id     <= id_q;
        flight_q.last   <= last_beat;
      end
    end
  end

  // Correction of the returned word
  logic       [ TCM_WORD_W-1:0] raw_word;
  logic       [ TCM_DATA_W-1:0] corrected_data;
  logic       [TCM_CHECK_W-1:0] syndrome;
  logic                         corrected;
  logic                         uncorrectable;
  logic                         from_tcm;
  read_beat_t                   push_beat;

  always_comb begin
    if (flight_q.target == TARGET_DTCM) begin
      raw_word = dtcm_rdata_i;
    end else if (flight_q.addr[0]) begin
      raw_word = itcm_odd_rdata_i;
    end else begin
      raw_word = itcm_even_rdata_i;
    end
  end

  ams_secded_dec u_dec (
      .word_i         (raw_word),
      .data_o         (corrected_data),
      .syndrome_o     (syndrome),
      .corrected_o    (corrected),
      .uncorrectable_o(uncorrectable)
  );

  assign from_tcm = flight_q.valid && (flight_q.target != TARGET_NONE);

  always_comb begin
    push_beat.id   = flight_q.id;
    push_beat.last = flight_q.last;
    push_beat.data = '0;
    push_beat.resp = AXI_RESP_OKAY;
    if (!from_tcm) begin
      push_beat.resp = AXI_RESP_DECERR;
    end else if (uncorrectable) begin
      push_beat.resp = AXI_RESP_SLVERR;
    end else begin
      push_beat.data = corrected_data;
    end
  end

  always_comb begin
    read_ecc_o               = '0;
    read_ecc_o.valid         = from_tcm && (corrected || uncorrectable);
    read_ecc_o.uncorrectable = uncorrectable;
    read_ecc_o.addr          = flight_q.addr;
    read_ecc_o.syndrome      = syndrome;
    read_ecc_o.data          = corrected_data;
  end

  assign read_ecc_dtcm_o = flight_q.target == TARGET_DTCM;

  // Response queue
  read_beat_t                   queue_q     [QUEUE_DEPTH];
  read_beat_t                   head;
  logic       [QUEUE_PTR_W-1:0] write_ptr_q;
  logic       [QUEUE_PTR_W-1:0] read_ptr_q;
  logic                         push;
  logic                         pop;

  assign push = flight_q.valid;
  assign pop  = s_axi_rvalid_o && s_axi_rready_i;

  function automatic logic [QUEUE_PTR_W-1:0] ptr_next(logic [QUEUE_PTR_W-1:0] ptr);
    return (ptr == QUEUE_PTR_W'(QUEUE_DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Three entries, so the pointers never reach the fourth code
  for (genvar entry = 0; entry < QUEUE_DEPTH; entry++) begin : g_entry
    always_ff @(posedge clk_i) begin
      if (push && (write_ptr_q == QUEUE_PTR_W'(entry))) begin
        queue_q[entry] <= push_beat;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
    end else if (push) begin
      write_ptr_q <= ptr_next(write_ptr_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q <= '0;
    end else if (pop) begin
      read_ptr_q <= ptr_next(read_ptr_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (push != pop) begin
      count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  assign s_axi_rvalid_o = count_q != '0;

  always_comb begin
    head = queue_q[0];
    for (int unsigned entry = 1; entry < QUEUE_DEPTH; entry++) begin
      if (read_ptr_q == QUEUE_PTR_W'(entry)) begin
        head = queue_q[entry];
      end
    end
  end

  assign s_axi_rid_o   = head.id;
  assign s_axi_rdata_o = head.data;
  assign s_axi_rresp_o = head.resp;
  assign s_axi_rlast_o = head.last;

endmodule
