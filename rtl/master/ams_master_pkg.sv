// Peripheral access between the hart and the AXI4 master port
package ams_master_pkg;

  import ams_pkg::*;

  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  // Port state: idle, address and write channels open, waiting for the
  // response, response held for the hart
  typedef enum logic [1:0] {
    STATE_IDLE,
    STATE_ADDR,
    STATE_RESP,
    STATE_HELD
  } master_state_e;

  // Access presented by WB
  typedef struct packed {
    logic        valid;
    logic        write;
    logic [31:0] addr;
    mem_size_e   size;
    logic [31:0] wdata;   // store data in its byte lanes
    logic [3:0]  wstrb;
    logic        priv_m;  // data privilege is M
  } periph_req_t;

  // Response offered to WB, valid until the hart takes it
  typedef struct packed {
    logic        valid;
    logic        error;  // SLVERR or DECERR
    logic [31:0] rdata;
  } periph_rsp_t;

  function automatic logic [3:0] lane_strobe(mem_size_e size, logic [1:0] offset);
    unique case (size)
      SIZE_BYTE: return 4'b0001 << offset;
      SIZE_HALF: return 4'b0011 << offset;
      default:   return 4'b1111;
    endcase
  endfunction

  // Store data moved into the byte lanes of the aligned word, other lanes zero
  function automatic logic [31:0] lane_data(mem_size_e size, logic [1:0] offset, logic [31:0] data);
    logic [31:0] shifted;
    logic [ 3:0] strobe;
    shifted = data << {offset, 3'b000};
    strobe  = lane_strobe(size, offset);
    for (int unsigned lane = 0; lane < 4; lane++) begin
      if (!strobe[lane]) begin
        shifted[8*lane+:8] = 8'h00;
      end
    end
    return shifted;
  endfunction

  // Load data taken from its byte lanes and extended
  function automatic logic [31:0] load_extend(mem_size_e size, logic is_unsigned,
                                              logic [1:0] offset, logic [31:0] data);
    logic [31:0] shifted;
    shifted = data >> {offset, 3'b000};
    unique case (size)
      SIZE_BYTE: return {{24{shifted[7] && !is_unsigned}}, shifted[7:0]};
      SIZE_HALF: return {{16{shifted[15] && !is_unsigned}}, shifted[15:0]};
      default:   return shifted;
    endcase
  endfunction

endpackage
