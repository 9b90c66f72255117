Microarchitecture
=================

This page describes how the hart and the TCM subsystem are split into modules
and what passes between them. The externally visible behaviour is specified in
the interface specification and in the timing page. Shared types and constants
live in ``ams_pkg`` (``rtl/pkg/ams_pkg.sv``).

Hierarchy
---------

::

    ams_top
      ams_reset_ctrl           reset synchronizers, hart request blocking
      ams_itcm                 ITCM: two packet banks, arbiter, initializer,
                               scrubber, error capture
      ams_dtcm                 DTCM: one bank, arbiter, initializer, scrubber,
                               error capture
      ams_slot_counter         free-running 16-cycle slot counter
      ams_core                 the hart
        ams_fetch              IF1 to IF3, lookahead decoder, fetch queue,
                               aligner
        ams_backend            ID, EX, MEM and WB
          ams_issue            pairing, scoreboard, release rule
          ams_decoder (x2)     RV32IMC decode with RVC expansion
          ams_regfile          4 read, 2 write ports
          ams_alu (x2)
          ams_branch_cmp
          ams_mul              two-stage multiplier
          ams_div              radix-4 divider, 18 cycles
          ams_lsu              load-store unit
          ams_csr              CSR file, privilege, counters

Every pipeline register of the hart holds while ``freeze`` is high. The slot
counter raises ``freeze`` for the slave port's slot cycle in slot mode.

TCM side
--------

Each TCM word is 72 bits, 64 data and 8 check bits of a (72,64) Hsiao code.
Requesters encode and decode themselves with ``ams_secded_enc`` and
``ams_secded_dec``, so the TCM modules store and return raw words. A request
is granted in the cycle it is made (``gnt`` is combinational), and read data
appears on the shared read data outputs in the next cycle. A requester that
loses arbitration repeats its request.

==================  ======================================================
signal              meaning
==================  ======================================================
``tcm_req_t``       one-word request: ``req``, ``we``, word ``addr``,
                    72-bit ``wdata``. For ITCM ``addr[0]`` is the bank.
``itcm_fetch_req_t`` fetch read of the even bank, the odd bank, or both
``tcm_ecc_report_t`` a requester's corrected or uncorrectable error: word
                    address, syndrome and the corrected data
``snoop``           the write granted this cycle (``we``, ``addr``,
                    ``wdata``), so that a requester holding a word for a
                    read-modify-write can update its copy
==================  ======================================================

Arbiter priority, highest first: initializer, slave port in its slot, core
data, fetch (ITCM only), slave port outside its slot, scrubber. Requests
from the hart are ignored while ``hart_block`` is high.

Front end to back end
---------------------

``ams_fetch`` offers two ``fetch_instr_t`` slots, slot 0 the older, taken
from the head of the fetch queue by the aligner. Slot 1 is valid only when
slot 0 is. The back end answers in the same cycle with ``issue_cnt`` (0, 1 or
2), the number of instructions it took from the head. The fetch unit never
applies the release rule itself. The back end does, in ``ams_issue``.

A redirect (``fetch_redirect_t``) comes from a flop in the back end. In the
cycle it is valid the fetch unit flushes IF2, IF3, the queue and the aligner,
IF1 reads the target packet and the next one, and the back end issues
nothing. Lookahead redirects stay inside the fetch unit. The back end sees
them only as the ``pred_taken`` and ``btic_hit`` bits of the transfer.

Back end pipeline
-----------------

==========  ===============================================================
stage       work
==========  ===============================================================
ID          decode both slots, pairing, scoreboard, release rule, register
            read, issue
EX          bypass, ALUs, branch resolve in pipe 0, address add and TCM
            request in pipe 1, multiplier operands, divider start
MEM         TCM data, correction, load align and extend, store merge and
            write, multiplier stage 1
WB          multiplier stage 2, CSR access, commit, traps, register write
==========  ===============================================================

Results are written to the register file at the end of WB. EX takes its
operands from the MEM and WB stage registers and from a register holding the
last cycle's write-back values, which gives the use latencies of the timing
page without any stall below ID.

Leaf module ports
-----------------

The ports below are the contract between the back end and its leaf modules.

``ams_decoder``: ``instr_i[31:0]`` (16-bit forms in the low half), output
``decoded_o`` (``decoded_t``). An illegal or reserved encoding gives class
``CLASS_ILLEGAL``. CSR privilege and existence are checked by ``ams_csr`` in
WB.

``ams_regfile``: ``clk_i``, ``rst_ni``, ``raddr_i[4]``, ``rdata_o[4]``
(combinational, ``x0`` reads zero), ``we_i[2]``, ``waddr_i[2]``,
``wdata_i[2]``. Both write ports never name the same register in one cycle.

``ams_alu``: ``op_i`` (``alu_op_e``), ``a_i``, ``b_i``, ``result_o``.

``ams_branch_cmp``: ``op_i`` (``branch_op_e``), ``a_i``, ``b_i``,
``taken_o``.

``ams_mul``: ``clk_i``, ``rst_ni``, ``en_i`` (low holds every stage),
``valid_ex_i``, ``op_ex_i``, ``a_ex_i``, ``b_ex_i`` sampled at the end of EX;
``valid_wb_o`` and ``result_wb_o`` two cycles later, combinational in WB.

``ams_div``: ``clk_i``, ``rst_ni``, ``en_i``, ``start_i``, ``op_i``, ``a_i``,
``b_i`` in the divide's EX cycle ``s``; ``abort_i`` drops the divide;
``busy_o``; ``done_o`` and ``result_o`` in cycle ``s+17`` for every operand
value, divide by zero and overflow included.

``ams_lsu``: one memory op a cycle from pipe 1. In EX it takes the valid bit
(already cleared for a killed op), load or store, size, sign, the byte
address and the store data, and raises the TCM request. It reports
misalignment, an address outside the map and an ITCM access in EX, and the
aligned load data and an uncorrectable error at the end of MEM. ``kill_mem_i``
stops a store in MEM from writing. Peripheral addresses fault until the
master port is built.

``ams_csr``: CSR access in WB (``valid``, ``op``, ``addr``, ``operand``,
``write``) answered in the same cycle with ``rdata``, ``illegal`` and
``refetch``; trap entry (cause, interrupt bit, ``epc``, ``tval``) and
``mret``; outputs ``mtvec``, ``mepc``, the privilege and the data privilege
(``mstatus.MPRV``); counter inputs ``retire_cnt`` and ``perf_events_t``;
the arbiter mode, the slot counter and both error capture registers.
