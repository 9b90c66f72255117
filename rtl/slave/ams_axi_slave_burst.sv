// Next beat address of an AXI burst, inside its 4 KiB page
module ams_axi_slave_burst
  import ams_axi_slave_pkg::*;
(
    input  burst_t        burst_i,
    output logic   [31:0] next_addr_o
);

  logic [AXI_PAGE_W-1:0] beat_mask;
  logic [AXI_PAGE_W-1:0] aligned;
  logic [AXI_PAGE_W-1:0] stepped;
  logic [AXI_PAGE_W-1:0] wrapped;
  logic [AXI_PAGE_W-1:0] offset;

  assign beat_mask = ~(AXI_PAGE_W'('1) << burst_i.size);
  assign aligned   = burst_i.addr[AXI_PAGE_W-1:0] & ~beat_mask;
  assign stepped   = aligned + (AXI_PAGE_W'(1) << burst_i.size);
  assign wrapped   = (aligned & ~burst_i.wrap_mask) | (stepped & burst_i.wrap_mask);

  // The reserved burst type runs as INCR
  always_comb begin
    case (burst_i.burst)
      AXI_BURST_FIXED: offset = burst_i.addr[AXI_PAGE_W-1:0];
      AXI_BURST_WRAP:  offset = wrapped;
      default:         offset = stepped;
    endcase
  end

  assign next_addr_o = {burst_i.addr[31:AXI_PAGE_W], offset};

endmodule
