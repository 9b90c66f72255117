Microarchitecture
=================

This page describes how the hart and the TCM subsystem are split into modules
and what passes between them. The externally visible behaviour is specified in
the interface specification and in the timing page. Shared types and constants
live in ``ams_pkg`` (``rtl/pkg/ams_pkg.sv``), and each unit keeps its own
types in a package beside it (``ams_fetch_pkg``, ``ams_backend_pkg``,
``ams_irq_pkg``, ``ams_axi_slave_pkg``, ``ams_master_pkg``,
``ams_secded_pkg``).

Hierarchy
---------

::

    ams_top
      ams_reset_ctrl           reset synchronizers, hart request blocking
      ams_slot_counter         free-running 16-cycle slot counter, slot hold
      ams_itcm                 ITCM: two packet banks (ams_ram72), arbiter,
                               initializer, scrubber, error capture
      ams_dtcm                 DTCM: one bank, arbiter, initializer, scrubber,
                               error capture
      ams_axi_slave            AXI4 slave: read and write channels, beat
                               scheduler, ITCM write slots
      ams_axi_master           AXI4 master: one single-beat peripheral
                               access at a time
      ams_sync                 interrupt synchronizers, on the hart reset
      ams_core                 the hart
        ams_irq                interrupt controller: two-stage priority tree
                               (ams_irq_tree), CSRs
        ams_pmp (x4)           execute check of the packets in IF2
        ams_pmp (x6)           execute check of the packets of a BTIC hit
        ams_fetch              IF1 to IF3, vector read, fetch queue, aligner
          ams_fetch_predecode  lookahead decoder, static rule
          ams_btic             16 entries, four pending fills
          ams_fetch_queue
          ams_fetch_aligner
        ams_fpu                single-precision FPU on the integer registers
        ams_backend            ID, EX, MEM and WB, redirects
          ams_id_stage         decode and exceptions in ID
            ams_decoder (x2)   RV32IMC decode with RVC expansion
          ams_issue            pairing, scoreboard, frozen cycles, release rule
          ams_regfile          5 read, 2 write ports
          ams_ex_stage         EX and its stage registers
            ams_ex_bypass (x5) operand select, two per pipe and rs3
            ams_alu (x2)
            ams_branch_cmp
            ams_lsu            load-store unit
            ams_pmp            data check in MEM
            ams_mul            two-stage multiplier
            ams_div            radix-4 divider, 18 cycles
          ams_mem_wb           MEM, WB registers, peripheral wait
          ams_wb_ctrl          WB control
            ams_wb_commit      commit, traps, interrupt take and chain, wfi,
                               debug entry and resume
            ams_irq_entry      vector fault and slot hold of an entry
            ams_csr            CSR file, privilege, traps
              ams_csr_counters mcycle, minstret, mhpmcounter3 to 6
              ams_csr_pmp_regs pmpcfg and pmpaddr with their locks
              ams_csr_float    fflags and frm
            ams_debug          halt and step state, dcsr, dpc, dscratch0,
                               have-reset, register access port
              ams_debug_breakpoint  four comparators, mbpaddr and mbpctrl
      ams_lockstep             delay lines, compare and self-test (with
                               LOCKSTEP, in gen_lockstep)
      ams_core                 checker hart (with LOCKSTEP, in gen_lockstep)

Every pipeline register of the hart holds while its freeze is high. The slot
counter's ``slot_o`` drives ``freeze_i`` of ``ams_core``, and ``ams_core``
adds the back end's ``periph_stall_o``, so the hart is frozen in every slot
cycle and while WB waits for a peripheral response.
The back end in turn raises ``slot_hold_o`` from the take of an interrupt
entry or tail chain until the handler issues, and the slot counter moves a
slot due in that window to the first cycle after it.

TCM side
--------

Each TCM word is 72 bits, 64 data and 8 check bits of a (72,64) Hsiao code.
Requesters encode and decode themselves with ``ams_secded_enc`` and
``ams_secded_dec`` (fetch uses the syndrome and correction halves,
``ams_secded_syndrome`` and ``ams_secded_correct``, in IF2 and IF3), so the
TCM modules store and return raw words. A request is granted in the cycle it
is made (``gnt`` is combinational), and read data appears on the shared read
data outputs in the next cycle. A requester that loses arbitration repeats
its request.

======================  ======================================================
signal                  meaning
======================  ======================================================
``tcm_req_t``           one-word request: ``req``, ``we``, word ``addr``,
                        72-bit ``wdata``. For ITCM ``addr[0]`` is the bank.
``itcm_fetch_req_t``    fetch read of the even bank, the odd bank, or both
``tcm_ecc_report_t``    a requester's corrected or uncorrectable error: word
                        address, syndrome and the corrected data
``tcm_ecc_capture_t``   the capture register's fields, read by ``ams_csr``
``snoop``               the write granted this cycle (``we``, ``addr``,
                        ``wdata``), so that a requester holding a word for a
                        read-modify-write can update its copy
======================  ======================================================

Arbiter priority, highest first: initializer, slave port in its slot, core
data, fetch (ITCM only), slave port outside its slot, scrubber. Requests
from the hart are ignored while ``hart_block`` is high.

A slot is a cycle in which the slot counter reads 15 and either slot mode is
on (``mtcmarb``) or the slave port holds an ITCM write
(``itcm_write_pending_o``). The slave port requests ITCM writes only in slots.
``itcm_write_done_o`` marks the cycle such a write is granted, and ``ams_top``
passes it to the hart as ``itcm_slave_write_i``, which flushes the BTIC and
makes the back end refetch. ``ams_top`` also forms ``slot_used_i`` for
``mhpmcounter6``, a slot cycle in which the slave port was granted either
TCM.

Hart ports
----------

``ams_core`` has these ports besides the clock and its reset (the hart reset
from ``ams_reset_ctrl``). The TCM request, grant, read data, snoop and error
report ports follow the types above and are left out of the table.

==========================  =====  ================================================
port                        dir    meaning
==========================  =====  ================================================
``tcm_ready_i``             in     both initializers have finished and the hart is
                                   not blocked, which starts the hart
``freeze_i``                in     slot cycle, every pipeline register holds
``boot_addr_i``             in     first fetch address
``hart_id_i``               in     ``mhartid``
``irq_i``                   in     interrupt lines from the synchronizers in
                                   ``ams_top``, to ``ams_irq``
``arb_slot_mode_o``         out    ``mtcmarb`` bit 0
``slot_count_i``            in     slot counter, read as ``mslotcnt``
``itcm_capture_i``,         in     error capture registers
``dtcm_capture_i``
``itcm_capture_clear_o``,   out    a write to ``mitcmerr`` or ``mdtcmerr`` commits
``dtcm_capture_clear_o``
``ecc_corrected_i``         in     corrected errors this cycle, 0 to 2, for
                                   ``mhpmcounter5``
``slot_used_i``             in     for ``mhpmcounter6``
``itcm_slave_write_i``      in     a slave write into ITCM is granted this cycle
``slot_hold_o``             out    hold off slots: interrupt entry or tail chain
``dbg_*``                   both   the debug ports of ``ams_top`` except
                                   ``dbg_running_o``, which ``ams_top`` forms from
                                   ``dbg_halted_o``, the hart reset and the block
``periph_req_o``            out    the peripheral access in WB (``periph_req_t``:
                                   direction, address, size, data in its lanes,
                                   strobes, M-mode data privilege)
``periph_rsp_i``            in     its response (``periph_rsp_t``: valid, error,
                                   read data), valid until the hart takes it
``periph_ack_o``            out    WB commits or traps the access this cycle
``sleep_o``                 out    a ``wfi`` waits in WB
``ecc_uncorrectable_o``     out    pulse in the cycle of a trap caused by an
                                   uncorrectable error, registered by
                                   ``ams_top`` onto its port
``commit_trace_o``          out    commit trace for the testbench
``regfile_we_o``,           out    the two write ports of the register file
``regfile_waddr_o``,               (index 0 for pipe 0), a write of ``x0``
``regfile_wdata_o``                included
==========================  =====  ================================================

Inside ``ams_core`` the back end drives the privilege and the PMP settings
(``priv_o``, ``pmp_cfg_o``, ``pmp_addr_o``) to the ten copies of ``ams_pmp``
that check fetch, and it connects ``ams_irq`` to the back end's interrupt
ports.

Checker hart
------------

``ams_top`` gathers every input of the main hart ``u_core`` into one
``ams_lockstep_pkg::core_in_t`` (``main_in``) and drives each input port of
``u_core`` from a field of it. An input added later therefore cannot reach the
main hart without passing the lockstep unit as well. Interrupt lines above
``NUM_IRQ`` are zero in ``main_in``. The compared outputs of ``u_core`` are
gathered into a ``core_out_t`` (``main_out``) beside their usual connections.

With ``LOCKSTEP`` at 1, ``gen_lockstep`` holds ``u_lockstep`` and the checker
hart ``u_checker_core``. The lockstep unit delays ``main_in`` by two flops into
``checker_in``, which drives every input of the checker hart, and delays the
hart reset by the same two flops into the checker hart's reset. The checker
hart's compared outputs form ``checker_out`` and go nowhere but the compare.
Its commit trace is left open. With ``LOCKSTEP`` at 0, ``gen_no_lockstep``
ties the error and the groups low and passes ``lockstep_test_i`` through one
flop on the system reset to ``lockstep_test_fail_o``.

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

The fetch unit's other ports, by group:

===========================================  =====  ===============================================
port                                         dir    meaning
===========================================  =====  ===============================================
``btic_notice_i``                            in     ``commit``, ``discard`` and ``flush`` from WB
``slave_flush_i``                            in     slave write into ITCM, flushes in its own cycle
``btic_csr_index_i``, ``btic_csr_we_i``,     in     ``mbticsel``, and a committed ``mbtictag``
``btic_csr_wdata_i``                                write with its value
``btic_csr_rdata_o``                         out    ``mbtictag`` read value of the selected entry
``pmp_if2_addr_o``                           out    packet addresses in IF2
``pmp_if2_deny_i``                           in     refusal per word, same cycle
``btic_check_valid_o``,                      out    packets a hit supplied, in the cycle after the
``btic_check_addr_o``                               lookup
``btic_check_word_fault_i``                  in     refusal per word of those packets, same cycle
``btic_check_fault_i``                       in     refusal of whole packets (unit testbench only,
                                                    0 in the hart)
``redirect_vector_i``                        in     the redirect names a vector table entry
``trap_vector_i``                            in     ``mtvec``, the target for a bad entry
``vector_done_o``, ``vector_fault_o``,       out    the entry was read in IF3: outside ITCM or
``vector_ecc_o``, ``vector_target_o``               uncorrectable, and the address IF1 goes to
===========================================  =====  ===============================================

Back end pipeline
-----------------

==========  ===============================================================
stage       work
==========  ===============================================================
ID          decode both slots, pairing, scoreboard, release rule, register
            read, issue
EX          bypass, ALUs, branch resolve in pipe 0, address add and TCM
            request in pipe 1, multiplier operands, divider start
MEM         TCM data, correction, PMP check of the data access, load align
            and extend, store merge and write, multiplier stage 1
WB          multiplier stage 2, CSR access, commit, traps, interrupt take
            and chain, ``wfi``, register write
==========  ===============================================================

Results are written to the register file at the end of WB. EX takes its
operands from the MEM and WB stage registers and from a register holding the
last cycle's write-back values, which gives the use latencies of the timing
page without any stall below ID.

Besides the fetch, TCM and status ports that ``ams_core`` passes through,
``ams_backend`` has these groups:

==================================  =====  ====================================================
ports                               dir    meaning
==================================  =====  ====================================================
``start_i``                         in     ``tcm_ready_i``, starts the boot redirect
``btic_commit_o``,                  out    the BTIC notices
``btic_discard_o``,
``btic_flush_o``
``btic_csr_*``                      both   ``mbticsel`` and ``mbtictag`` to and from fetch
``slave_write_i``                   in     slave write into ITCM, refetch from the next commit
                                           point
``irq_csr_valid_o``,                out    a committed access to 0xBC0 to 0xBDF, its number,
``irq_csr_addr_o``,                        whether it writes and the new value
``irq_csr_write_o``,
``irq_csr_wdata_o``
``irq_csr_rdata_i``,                in     the controller's read value, and whether the
``irq_csr_hit_i``                          number is one of its CSRs
``irq_req_i``, ``irq_chain_i``,     in     request, chain candidate, vector entry address of
``irq_vector_i``, ``irq_wake_i``           both (they carry the same source) and wake
``irq_take_o``, ``irq_mret_o``,     out    take, ``mret``, chain and exception entry, to the
``irq_chain_take_o``,                      controller
``irq_exception_o``
``slot_hold_o``                     out    hold off slots during an entry or chain
``fetch_vector_o``,                 out    the redirect reads a vector entry, and ``mtvec``
``fetch_trap_vector_o``
``vector_done_i``,                  in     outcome of the vector read
``vector_fault_i``,
``vector_ecc_i``,
``vector_target_i``
``priv_o``, ``pmp_cfg_o``,          out    privilege and PMP settings for the fetch checks
``pmp_addr_o``
``dbg_*``                           both   debug ports, to ``ams_debug``
``periph_req_o``,                   both   peripheral access, to and from
``periph_rsp_i``, ``periph_ack_o``         ``ams_axi_master``
``periph_stall_o``                  out    WB waits for the response, freeze the hart
==================================  =====  ====================================================

Leaf module ports
-----------------

The ports below are the contract between the back end and its leaf modules.

``ams_decoder``: ``instr_i[31:0]`` (16-bit forms in the low half), output
``decoded_o`` (``decoded_t``). An illegal or reserved encoding gives class
``CLASS_ILLEGAL``. CSR privilege and existence are checked by ``ams_csr`` in
WB.

``ams_issue``: ``hold_i`` (the freeze), ``run_i`` (the hart has started),
both fetch slots and their decodes, ``redirect_valid_i``, ``div_busy_i``
(a divide or a ``wfi`` below ID), ``ex_itcm_load_i`` and ``ex_itcm_store_i``
(an ITCM access in EX, which freezes the next one or two cycles),
``ex_redirect_i``, ``wb_redirect_i``, ``wb_anchor_early_i`` (the WB redirect
of a slave write, anchored at the slot before it) and ``irq_entry_i`` (the WB
redirect enters a handler, release count 6), ``debug_hold_i`` (halted, or
a step whose instruction has issued) and ``single_i`` (a step, slot A
alone). Outputs are ``issue_o`` per slot, ``slot_a_pipe1_o`` (slot A goes to pipe 1), ``frozen_o`` and
``released_o``.

``ams_regfile``: ``clk_i``, ``rst_ni``, ``raddr_i[4]``, ``rdata_o[4]``
(combinational, ``x0`` reads zero), ``we_i[2]``, ``waddr_i[2]``,
``wdata_i[2]``. Both write ports never name the same register in one cycle.

``ams_ex_bypass``: ``rs_i``, the value read in ID, both pipes' MEM and WB
entries and last cycle's two write-back values, output ``value_o``.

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
address, the store data and the data privilege (``ex_priv_i``), and raises
the TCM request. It reports misalignment, an address outside the TCMs and peripheral
space, an aligned peripheral address (``ex_periph_o``, no TCM request) and an
ITCM access in EX. In MEM it shows the word address, the privilege and the
direction on ``mem_check_*`` and takes the PMP answer on
``mem_check_allow_i`` in the same cycle. At the end of MEM it gives the
aligned load data, an uncorrectable error (``mem_ecc_fault_o``) and a PMP
refusal (``mem_pmp_fault_o``). ``mem_kill_i`` stops a store in MEM from
writing, and neither fault lets it write. A peripheral access makes no TCM
request. The back end marks it in the stage registers and presents it to the
master port from WB.

``ams_pmp``: the sixteen configuration bytes and address registers, the
privilege, the byte address, the size and one of fetch, load or store, and
``allow_o``, all combinational. *PMP check* gives the ports in full.

``ams_wb_commit``: the two WB entries, the divide waiting for its result,
the multiplier result and the controller's request, chain, vector and wake.
It drives the CSR access, trap entry and ``mret``, the register writes, the
WB redirect (``redirect_irq_o`` when the target is a vector entry), the BTIC
notices, the counter events, the take, chain and exception pulses for
``ams_irq``, ``irq_slot_hold_o`` and ``wfi_wait_o``, and the commit trace.
It also takes debug entry (``debug_enter_o`` with its cause, from the halt
request that ``ams_debug`` holds pending, the end of a step, an ``ebreak`` or
a comparator) and the resume (``debug_resume_o``).

``ams_csr``: CSR access in WB (``valid``, ``op``, ``addr``, ``operand``,
``write``) answered in the same cycle with ``rdata``, ``illegal`` and
``refetch``; trap entry (cause, interrupt bit, ``epc``, ``tval``), ``mret``,
``chain_i`` (the ``mret`` chains, so ``mepc`` stays and ``mcause`` and
``mtval`` are written) and ``vector_fault_i`` (a bad vector entry, which
writes ``mcause`` 1 and ``mtval``); outputs ``mtvec``, ``mepc``, the
privilege and the data privilege, ``mstatus_mie_o``, ``irq_enabled_o``
(``mie.MEIE`` and either ``mstatus.MIE`` or U-mode) and
``mret_irq_enabled_o`` (an ``mret`` now would return with interrupts
enabled), and the PMP settings; counter inputs ``retire_cnt`` and
``perf_events_t``; the arbiter mode, the slot counter and both error capture
registers; the BTIC index, tag write and tag read; and the controller's CSR
access (``irq_csr_valid_o``, ``irq_csr_wdata_o``, ``irq_csr_rdata_i``,
``irq_csr_hit_i``) with ``irq_pending_i``, which ``mip.MEIP`` reads; and
debug: ``debug_enter_i`` and ``debug_resume_i`` with the privilege to resume
in, and the access to the debug CSRs and comparators (``debug_csr_hit_i``,
``debug_csr_rdata_i``, ``debug_csr_we_o``, ``debug_csr_wdata_o``), which live
in ``ams_debug``.

``ams_debug``: the debug ports; entry and resume with WB (``halt_pending_o``
and its cause, ``resume_ready_o``, ``enter_i`` with its cause and pc,
``resume_i``, ``dpc_o``, the ``ebreak`` enables and ``irq_block_o``); issue
control (``issue_hold_o``, ``issue_single_o``); the CSR access of an
instruction; the register port's own access through the CSR file and the
register file's first read and write ports; and the comparator match per
ID slot (``bp_match_o``, ``bp_debug_o``).

``ams_irq``: the ports are listed in *Interrupt controller*.
