// Register stacking frame as the specification lays it out, for the frame
// proof and its simulator form
package ams_stack_frame_pkg;

  localparam int unsigned STACK_DWORDS = 10;
  localparam logic [31:0] STACK_FRAME_BYTES = 32'd80;

  // Mode values as mstatus holds them
  localparam logic [1:0] MODE_USER = 2'b00;

  // Status word fields
  localparam int unsigned STATUS_MPIE_BIT = 7;
  localparam int unsigned STATUS_MPP_LSB = 11;
  localparam int unsigned STATUS_LEVEL_LSB = 16;
  localparam int unsigned STATUS_SAVED_LSB = 20;
  localparam int unsigned STATUS_FRAME_BIT = 24;
  localparam int unsigned STATUS_PFRAME_BIT = 25;
  localparam int unsigned STATUS_PMPIE_BIT = 27;
  localparam int unsigned STATUS_PMPP_LSB = 28;

  // State the status word is built from: after the take, and before it
  typedef struct packed {
    logic       mpie;
    logic [1:0] mpp;
    logic [3:0] saved_level;
  } entry_after_t;

  typedef struct packed {
    logic       mpie;
    logic [1:0] mpp;
    logic [3:0] saved_level;
    logic       frame;
    logic       pframe;
  } entry_before_t;

  function automatic logic [31:0] status_word(entry_after_t after_take, entry_before_t before_take);
    logic [31:0] word;
    word                      = '0;
    word[STATUS_MPIE_BIT]     = after_take.mpie;
    word[STATUS_MPP_LSB+:2]   = after_take.mpp;
    word[STATUS_LEVEL_LSB+:4] = after_take.saved_level;
    word[STATUS_SAVED_LSB+:4] = before_take.saved_level;
    word[STATUS_FRAME_BIT]    = before_take.frame;
    word[STATUS_PFRAME_BIT]   = before_take.pframe;
    word[STATUS_PMPIE_BIT]    = before_take.mpie;
    word[STATUS_PMPP_LSB+:2]  = before_take.mpp;
    return word;
  endfunction

  // Registers of DW1..DW8, low word first
  function automatic logic [4:0] low_register(int unsigned dword);
    case (dword)
      1: return 5'd1;
      2: return 5'd6;
      3: return 5'd10;
      4: return 5'd12;
      5: return 5'd14;
      6: return 5'd16;
      7: return 5'd28;
      default: return 5'd30;
    endcase
  endfunction

  function automatic logic [4:0] high_register(int unsigned dword);
    case (dword)
      1: return 5'd5;
      2: return 5'd7;
      3: return 5'd11;
      4: return 5'd13;
      5: return 5'd15;
      6: return 5'd17;
      7: return 5'd29;
      default: return 5'd31;
    endcase
  endfunction

  // Whole frame [base, base + 80) inside DTCM, and base + 80 on 16 bytes
  function automatic logic base_good(logic [31:0] base, logic [31:0] dtcm_base,
                                     logic [31:0] dtcm_bytes);
    logic [32:0] top;
    top = {1'b0, base} + {1'b0, STACK_FRAME_BYTES};
    return (top[3:0] == 4'd0) && (base >= dtcm_base)
        && (top <= {1'b0, dtcm_base} + {1'b0, dtcm_bytes});
  endfunction

  // Machine-mode store of one word under PMP. The lowest-numbered entry that
  // matches decides, an unlocked one always allows, and no match allows.
  localparam int unsigned STACK_PMP_ENTRIES = 16;

  function automatic logic pmp_machine_write(logic [STACK_PMP_ENTRIES-1:0][7:0] cfg,
                                             logic [STACK_PMP_ENTRIES-1:0][31:0] addr,
                                             logic [31:0] byte_addr);
    logic [31:0] word;
    logic [31:0] lower;
    logic [31:0] ignore;
    logic        match;
    logic        allow;
    logic        decided;
    word    = {2'b00, byte_addr[31:2]};
    lower   = '0;
    allow   = 1'b1;
    decided = 1'b0;
    for (int unsigned entry = 0; entry < STACK_PMP_ENTRIES; entry++) begin
      ignore = addr[entry] ^ (addr[entry] + 32'd1);
      case (cfg[entry][4:3])
        2'd1: match = (word >= lower) && (word < addr[entry]);
        2'd2: match = word == addr[entry];
        2'd3: match = (word | ignore) == (addr[entry] | ignore);
        default: match = 1'b0;
      endcase
      if (match && !decided) begin
        decided = 1'b1;
        allow   = !cfg[entry][7] || cfg[entry][1];
      end
      lower = addr[entry];
    end
    return allow;
  endfunction

endpackage
