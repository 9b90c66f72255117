// PMP test helpers: entry setup, the map U-mode runs in, and U-mode entry
#include "ams_test.h"

#define PMP_R 0x01
#define PMP_W 0x02
#define PMP_X 0x04
#define PMP_TOR 0x08
#define PMP_NA4 0x10
#define PMP_NAPOT 0x18
#define PMP_L 0x80

// pmpaddr of a naturally aligned NAPOT region of at least 8 bytes
#define PMP_NAPOT_ADDR(base, size) (((base) >> 2) | (((size) >> 3) - 1))

// Upper half of DTCM, which the U-mode map leaves out
#define PMP_PROBE 0x80104000

// Set pmpaddr of an entry to a value
.macro PMP_ADDR index, value
  li t0, \value
  csrw (0x3B0 + \index), t0
.endm

// Set pmpaddr of an entry to a label's address, with the NAPOT ones below
.macro PMP_ADDR_AT index, label, ones
  la t0, \label
  srli t0, t0, 2
  ori t0, t0, \ones
  csrw (0x3B0 + \index), t0
.endm

// Set the configuration byte of an entry, leaving the other three alone
.macro PMP_CFG index, cfg
  li t0, 0xFF << (8 * (\index % 4))
  csrc (0x3A0 + \index / 4), t0
  li t0, (\cfg) << (8 * (\index % 4))
  csrs (0x3A0 + \index / 4), t0
.endm

// Map for U-mode in the three last entries, below every entry a test sets:
// ITCM to execute only, the low 16 KiB of DTCM (data, bss and the trap log)
// to read and write, and tohost to write
.macro PMP_USER_MAP
  PMP_ADDR 13, PMP_NAPOT_ADDR(0x80000000, 0x10000)
  PMP_CFG 13, PMP_NAPOT | PMP_X
  PMP_ADDR 14, PMP_NAPOT_ADDR(0x80100000, 0x4000)
  PMP_CFG 14, PMP_NAPOT | PMP_R | PMP_W
  PMP_ADDR 15, PMP_NAPOT_ADDR(0x80107FF8, 8)
  PMP_CFG 15, PMP_NAPOT | PMP_R | PMP_W
.endm

// mret into U-mode at a label
.macro ENTER_USER label
  li t0, AMS_MSTATUS_MPP
  csrc mstatus, t0
  la t0, \label
  csrw mepc, t0
  mret
.endm
