// Stage register types of the back end
package ams_backend_pkg;

  import ams_pkg::*;

  localparam int unsigned NUM_PIPES = 2;

  // mcause code of the external interrupt (with the interrupt bit set)
  localparam logic [4:0] IRQ_CAUSE_EXTERNAL = 5'd11;

  // Cycles from an interrupt take to its handler's issue: the redirect, the
  // vector read in IF1 to IF3, and the handler's own fetch
  localparam int unsigned IRQ_ENTRY_CYCLES = 7;

  // dcsr.cause codes of a debug entry
  localparam logic [2:0] DEBUG_CAUSE_EBREAK = 3'd1;
  localparam logic [2:0] DEBUG_CAUSE_TRIGGER = 3'd2;
  localparam logic [2:0] DEBUG_CAUSE_HALTREQ = 3'd3;
  localparam logic [2:0] DEBUG_CAUSE_STEP = 3'd4;

  // Exception carried down the pipe, taken in WB. With debug set it enters
  // debug mode instead, and cause holds the dcsr.cause code.
  typedef struct packed {
    logic        valid;
    logic [4:0]  cause;
    logic [31:0] tval;
    logic        ecc;    // uncorrectable TCM error behind it
    logic        debug;
  } exc_t;

  // Instruction in EX
  typedef struct packed {
    logic        valid;
    logic        slot_b;      // younger of its group
    logic [31:0] pc;
    logic [31:0] instr;
    logic        pred_taken;
    decoded_t    dec;
    logic [31:0] rs1_value;   // register file value read in ID
    logic [31:0] rs2_value;
    exc_t        exc;
  } ex_entry_t;

  // Instruction in MEM or WB
  typedef struct packed {
    logic        valid;
    logic        slot_b;
    logic [31:0] pc;
    logic [31:0] instr;
    logic        pred_taken;
    logic        ex_redirect;  // mispredict or jalr
    decoded_t    dec;
    logic [31:0] result;       // ALU result or link, load data from WB on
    logic [31:0] operand;      // CSR operand
    logic [31:0] mem_addr;
    logic [31:0] store_data;
    logic        periph;       // aligned load or store to peripheral space
    logic        priv_m;       // data privilege of the access is M
    exc_t        exc;
  } pipe_entry_t;

  // Register write of one port, kept a cycle for the bypass
  typedef struct packed {
    logic              valid;
    logic [REG_AW-1:0] rd;
    logic [31:0]       data;
  } write_t;

  // Instruction length
  function automatic logic [31:0] instr_length(logic compressed);
    return compressed ? 32'd2 : 32'd4;
  endfunction

  function automatic logic is_mem(instr_class_e cls);
    return (cls == CLASS_LOAD) || (cls == CLASS_STORE);
  endfunction

  function automatic logic is_muldiv(instr_class_e cls);
    return (cls == CLASS_MUL) || (cls == CLASS_DIV);
  endfunction

  // Float ops, pipelined or iterative
  function automatic logic is_float(instr_class_e cls);
    return (cls == CLASS_FPU) || (cls == CLASS_FPU_ITER);
  endfunction

  // Divides and fdiv.s or fsqrt.s: they run past WB and block issue
  function automatic logic is_iterative(instr_class_e cls);
    return (cls == CLASS_DIV) || (cls == CLASS_FPU_ITER);
  endfunction

  // A CSR instruction that writes frm, directly or through fcsr
  function automatic logic writes_frm(instr_class_e cls, logic csr_write, logic [11:0] csr_addr);
    return (cls == CLASS_CSR) && csr_write && ((csr_addr == CSR_FRM) || (csr_addr == CSR_FCSR));
  endfunction

  function automatic logic is_transfer(instr_class_e cls);
    return (cls == CLASS_BRANCH) || (cls == CLASS_JAL) || (cls == CLASS_JALR);
  endfunction

  // CSR, fence, fence.i, system and illegal instructions issue alone
  function automatic logic issues_alone(instr_class_e cls);
    return (cls == CLASS_CSR) || (cls == CLASS_FENCE) || (cls == CLASS_FENCE_I) ||
        (cls == CLASS_SYSTEM) || (cls == CLASS_ILLEGAL);
  endfunction

  // Only M and U exist. The select keeps the privilege that the PMP sees to
  // those two even before the privilege flops are first reset.
  function automatic priv_e pmp_priv(priv_e priv);
    return (priv == PRIV_M) ? PRIV_M : PRIV_U;
  endfunction

endpackage
