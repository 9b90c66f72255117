/* Instruction-level reference model of the Amidships-MCU hart */
#ifndef AMS_MODEL_H
#define AMS_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/* Load the program image; boot address and hart id. Returns 0 on success. */
int ams_model_init(const char *hex_path, unsigned boot_addr, unsigned hart_id);

/* One 32-bit word of the loaded image at a 4-byte aligned byte address.
   Returns 1 if the image holds any byte of it, else 0 (word = 0). */
int ams_model_image_word(unsigned addr, unsigned *word);

/* Mark the 8-byte TCM word holding addr as uncorrectable, or clear it. */
void ams_model_set_uncorrectable(unsigned addr, int on);

/* One bit of the raw TCM word holding addr was flipped before cycle 0: data
   bits 0 to 63, check bits 64 to 71. Call after init, once per bit. */
void ams_model_tcm_flip(unsigned addr, int bit);

/* The TCMs may have been read since the flips (the hart restarts after a
   core reset), so the captures, mhpmcounter5 and the flipped words are not
   known. Call after the flips. */
void ams_model_tcm_history_unknown(void);

/* The slave port carries traffic the model is not told of: the captures and
   mhpmcounter5 are not known while any word holds an error, and neither is
   mhpmcounter6 */
void ams_model_slave_traffic(void);

/* 1 when a read the model knows of corrected the flipped word at addr, or a
   write replaced it, so that it ends with corrected data and check bits */
int ams_model_tcm_word_fixed(unsigned addr);

/* Slot counter value in cycle 0, and whether slot mode is on from cycle 0
   (mtcmarb then reads 1). Call after init and before the first step. Without
   it, slot mode is not modelled and mslotcnt reads are unknown. */
void ams_model_set_slot_phase(unsigned count_at_cycle0, int slot_mode_from_reset);

/* The interrupt controller is built in: its CSRs exist and wfi waits. Call
   after init and before the first step. ams_model_irq_event implies it. */
void ams_model_irq_present(int on);

/* Synchronized interrupt line `source` holds `level` from cycle0 on, cycle0
   being the first cycle in which the controller's pending logic sees it.
   Call after init, before the model has passed that cycle. */
void ams_model_irq_event(unsigned cycle0, int source, int level);

/* The master port is built and answers like the testbench's responder: an
   address is accepted at once and answered `latency` cycles later (1 or
   more). Addresses in [slverr_base, slverr_last] answer SLVERR, then those in
   [decerr_base, decerr_last] DECERR, then those in [mem_base, mem_last] OKAY
   from a memory that starts at zero, and all others DECERR. A range with base
   above last is empty. Call after init and before the first step. Without
   it, peripheral accesses fault as they do while the port is not built. */
void ams_model_set_bus(int latency, unsigned mem_base, unsigned mem_last, unsigned slverr_base,
                       unsigned slverr_last, unsigned decerr_base, unsigned decerr_last);

/* Put a word into the peripheral memory (aligned address), for example what
   the responder holds when the model starts again after a core reset */
void ams_model_bus_write(unsigned addr, unsigned word);

/* A full-strobe slave-port write of one ITCM word (addr 8-byte aligned),
   pending from cycle `due` on, or from the cycle after the previous write's
   slot when after_previous is set. Writes are performed in call order, each
   in the first slot in which it is pending. Call after
   ams_model_set_slot_phase and before the first step. */
void ams_model_slave_write(unsigned due, unsigned addr, unsigned low, unsigned high,
                           int after_previous);

/* The same for a beat with strobes `strb`. A partial beat reads its word in
   the first slot in which it is pending, which freezes the hart and flushes
   nothing, and writes its bytes in the next slot. */
void ams_model_slave_write_partial(unsigned due, unsigned addr, unsigned low, unsigned high,
                                   int strb, int after_previous);

/* Cycle of the slot in which the model placed the write of slave beat
   `index` (call order), or -1 while it has not reached it */
int ams_model_slave_write_slot(int index);

/* Oldest bus access the model predicts and the testbench has not taken yet,
   accesses that lost to an interrupt included. Returns 0 when there is none.
   size is AxSIZE, prot AxPROT, strb and wdata the lanes of the aligned word
   (0 for a read), resp the response, cycle the WB cycle in which it goes out
   and response the cycle in which its response is taken. */
int ams_model_bus_next(int *write, unsigned *addr, int *size, int *prot, int *strb,
                       unsigned *wdata, int *resp, unsigned *cycle, unsigned *response);

/* Oldest pulse of ecc_uncorrectable_o the model predicts and the testbench
   has not taken yet: the cycle after a trap caused by an uncorrectable TCM
   word, or w+4 of a take in w whose vector entry is uncorrectable. Returns 0
   when there is none. */
int ams_model_ecc_pulse_next(unsigned *cycle);

/* Oldest frame doubleword that a stacked take wrote or a stacked mret read
   and the testbench has not taken yet. Returns 0 when there is none. low
   and high are the words at addr and addr + 4 (the data written, or the
   corrected data read), cycle the cycle of the DTCM request. */
int ams_model_frame_next(int *write, unsigned *addr, unsigned *low, unsigned *high,
                         unsigned *cycle);

/* Next instruction in program order that retires or traps. Returns 0
   normally, 1 for the store to tohost, negative on a model error. cycle is
   the predicted WB cycle. For an instruction access fault, instr is 0 when
   the fetch lies outside ITCM or at an odd address. */
int ams_model_step(unsigned *cycle, unsigned *pc, unsigned *instr,
                   int *rd_we, int *rd, unsigned *rd_wdata,
                   int *mem_we, unsigned *mem_addr, int *mem_strb, unsigned *mem_wdata,
                   int *trap, unsigned *cause, unsigned *tval);

/* Extras for the last step. rd_unknown: the rd value cannot be predicted by
   the model (slot counter without its phase, error captures and event
   counters where reads the model does not see may have changed them), so it
   must not be compared. iss_taint: the rd value
   depends on state that is specific to this implementation (counters, misa,
   mstatus and the like), so an ISA simulator is not expected to agree.
   iss_diverge: the instruction steered control flow on such a value. */
void ams_model_last_flags(int *rd_unknown, int *iss_taint, int *iss_diverge);

/* Also callable from the testbench: 1 when the rd value of the last step
   cannot be predicted. */
int ams_model_rd_unknown(void);

/* Architectural register, for debug prints */
unsigned ams_model_reg(int index);

/* ams_model_step returns this when the hart enters debug mode instead of
   committing: cycle is the cycle the entry is taken in (the hart is halted
   from the next one), pc is dpc and cause is dcsr.cause. */
#define AMS_MODEL_HALTED 2

/* The debug module raises dbg_halt_req_i in `cycle` and holds it until the
   hart is halted. Call before the model has decided cycle + 1. */
void ams_model_debug_halt_request(unsigned cycle);

/* dbg_halt_req_i is high through the release of the hart's reset and held
   until the hart is halted. Call after init and before the first step. */
void ams_model_debug_halt_from_reset(void);

/* The debug module raises dbg_resume_req_i in `cycle` while the hart is
   halted. Returns the cycle the resume is taken in, or -1. */
int ams_model_debug_resume(unsigned cycle);

/* The request block of a core reset begins in `cycle`, and the hart is in
   reset from the cycle after it. From that cycle on the hart holds no slot
   and mtcmarb counts as strict, so slots owed to the slave port are taken
   there and a count of 15 is a slot only for a waiting ITCM write. Call
   after init and before the first step. */
void ams_model_core_reset_block(unsigned cycle);

/* 1 when the hart is frozen by a slave slot in `cycle`, as far as the model
   knows the slot counter's phase and the mode */
int ams_model_slot_cycle(unsigned cycle);

/* A register access through the debug port, made in `cycle` while the hart
   is halted. regno numbers as the debug specification does. Returns 1 when
   the access fails (nothing changes and rdata is 0). unknown is set when the
   value read cannot be predicted. */
int ams_model_debug_access(unsigned cycle, int write, unsigned regno, unsigned wdata,
                           unsigned *rdata, int *unknown);

#ifdef __cplusplus
}
#endif

#endif
