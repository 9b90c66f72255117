// Testbench helpers of the AXI4 slave port: random numbers, SECDED and bursts
package tb_axi_slave_pkg;

  // Reproducible random numbers, the same in every simulator
  class tb_random;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'd1;
      if (state == 0) begin
        state = 64'd1;
      end
    endfunction

    function longint unsigned next64();
      state = state ^ (state >> 12);
      state = state ^ (state << 25);
      state = state ^ (state >> 27);
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    function int unsigned below(int unsigned limit);
      longint unsigned value;
      if (limit == 0) begin
        return 0;
      end
      value = next64() >> 32;
      return int'(value % longint'(limit));
    endfunction

    function int unsigned range(int unsigned low, int unsigned high);
      return low + below(high - low + 1);
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction

    function logic [63:0] word64();
      return next64();
    endfunction
  endclass

  // SECDED from the column rule: data bits 0 to 55 take the weight-3 bytes in
  // ascending order, bits 56 to 63 the first eight weight-5 bytes.
  logic [7:0] secded_column[64];

  function automatic void secded_init();
    int n = 0;
    for (int v = 0; v < 256; v++) begin
      if ($countones(8'(v)) == 3) begin
        secded_column[n] = 8'(v);
        n++;
      end
    end
    for (int v = 0; v < 256 && n < 64; v++) begin
      if ($countones(8'(v)) == 5) begin
        secded_column[n] = 8'(v);
        n++;
      end
    end
  endfunction

  function automatic logic [7:0] secded_check(logic [63:0] data);
    logic [7:0] check = '0;
    for (int i = 0; i < 64; i++) begin
      if (data[i]) begin
        check ^= secded_column[i];
      end
    end
    return check;
  endfunction

  function automatic logic [71:0] secded_encode(logic [63:0] data);
    return {secded_check(data), data};
  endfunction

  typedef enum int {
    ECC_CLEAN         = 0,
    ECC_CORRECTED     = 1,
    ECC_UNCORRECTABLE = 2
  } ecc_kind_e;

  function automatic logic [7:0] secded_syndrome(logic [71:0] word);
    return secded_check(word[63:0]) ^ word[71:64];
  endfunction

  function automatic ecc_kind_e secded_kind(logic [71:0] word);
    logic [7:0] syndrome = secded_syndrome(word);
    if (syndrome == '0) begin
      return ECC_CLEAN;
    end
    if ($countones(syndrome) == 1) begin
      return ECC_CORRECTED;
    end
    for (int i = 0; i < 64; i++) begin
      if (secded_column[i] == syndrome) begin
        return ECC_CORRECTED;
      end
    end
    return ECC_UNCORRECTABLE;
  endfunction

  // AXI burst encodings and responses
  localparam logic [1:0] BURST_FIXED = 2'b00;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [1:0] BURST_WRAP = 2'b10;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // A WRAP burst of another length runs as INCR
  function automatic bit wrap_length_legal(int len);
    return len == 1 || len == 3 || len == 7 || len == 15;
  endfunction

  // Beat address and byte lanes, written out as in the AXI specification.
  // Later beats of an unaligned WRAP burst step from the aligned address, so
  // they reach the words of the burst from the address aligned down.
  function automatic longint unsigned beat_address(longint unsigned start, int len, int size,
                                                   logic [1:0] burst, int beat);
    longint unsigned bytes = longint'(1) << size;
    longint unsigned aligned = (start / bytes) * bytes;
    longint unsigned total = bytes * longint'(len) + bytes;
    longint unsigned lower_wrap = (aligned / total) * total;
    longint unsigned address;
    if (burst == BURST_FIXED || beat == 0) begin
      return start;
    end
    address = aligned + longint'(beat) * bytes;
    if (burst == BURST_WRAP && wrap_length_legal(len) && address >= lower_wrap + total) begin
      address -= total;
    end
    return address;
  endfunction

  function automatic logic [7:0] beat_lanes(longint unsigned address, int size);
    longint unsigned bytes = longint'(1) << size;
    longint unsigned aligned = (address / bytes) * bytes;
    longint unsigned word_base = (address / 8) * 8;
    int lower = int'(address - word_base);
    int upper = int'(aligned + bytes - 1 - word_base);
    logic [7:0] lanes = '0;
    for (int b = lower; b <= upper; b++) begin
      lanes[b] = 1'b1;
    end
    return lanes;
  endfunction

  // Map decode: 0 outside, 1 ITCM, 2 DTCM
  localparam int TCM_NONE = 0;
  localparam int TCM_ITCM = 1;
  localparam int TCM_DTCM = 2;

  function automatic int tcm_of(longint unsigned address);
    if (address >= 64'h8000_0000 && address < 64'h8001_0000) begin
      return TCM_ITCM;
    end
    if (address >= 64'h8010_0000 && address < 64'h8010_8000) begin
      return TCM_DTCM;
    end
    return TCM_NONE;
  endfunction

  function automatic int word_of(longint unsigned address);
    if (tcm_of(address) == TCM_DTCM) begin
      return int'((address - 64'h8010_0000) / 8);
    end
    return int'((address - 64'h8000_0000) / 8);
  endfunction

  function automatic logic [63:0] merge(logic [63:0] old_data, logic [63:0] new_data,
                                        logic [7:0] strb);
    logic [63:0] merged = old_data;
    for (int b = 0; b < 8; b++) begin
      if (strb[b]) begin
        merged[8*b+:8] = new_data[8*b+:8];
      end
    end
    return merged;
  endfunction

endpackage
