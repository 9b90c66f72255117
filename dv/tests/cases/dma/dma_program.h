// Work loop for the DMA programs. DMA traffic runs in DTCM from 0x8010_4000
// and in ITCM from 0x8000_8000, which the program never touches, and a
// program cut by a reset reads nothing it has not written in the same run.
#ifndef DMA_PROGRAM_H
#define DMA_PROGRAM_H

#include "ams_test.h"

#define DMA_WORDS 64
#define CSR_MTCMARB 0x7C8

// Sums over the buffers, worked out on the host from 5i + 3 and the table
#define DMA_SUM_WORDS 10272
#define DMA_SUM_BYTES 6944
#define DMA_SUM_PRODUCTS 6399552

// Store 5i + 3 into a DTCM word buffer, a DTCM byte buffer and an ITCM word
// buffer, then load everything back with an ITCM table, \rounds times
.macro DMA_WORK rounds, code
  li s4, \rounds
1:
  la s2, dma_dtcm_buffer
  la s3, dma_itcm_buffer
  la s5, dma_byte_buffer
  li t0, 0
  li t1, 3
2:
  sw t1, 0(s2)
  sb t1, 0(s5)
  sw t1, 0(s3)
  addi t1, t1, 5
  addi s2, s2, 4
  addi s3, s3, 4
  addi s5, s5, 1
  addi t0, t0, 1
  li t2, DMA_WORDS
  bltu t0, t2, 2b

  la s2, dma_dtcm_buffer
  la s3, dma_itcm_buffer
  la s5, dma_byte_buffer
  la s6, dma_table
  li t0, 0
  li a0, 0
  li a1, 0
  li a2, 0
  li a3, 0
3:
  lw t1, 0(s2)
  lw t2, 0(s3)
  lbu t3, 0(s5)
  andi t4, t0, 15
  slli t4, t4, 2
  add t4, t4, s6
  lw t4, 0(t4)
  add a0, a0, t1
  add a1, a1, t2
  add a2, a2, t3
  mul t4, t4, t1
  add a3, a3, t4
  addi s2, s2, 4
  addi s3, s3, 4
  addi s5, s5, 1
  addi t0, t0, 1
  li t5, DMA_WORDS
  bltu t0, t5, 3b
  CHECK_EQ a0, DMA_SUM_WORDS, \code
  CHECK_EQ a1, DMA_SUM_WORDS, \code + 1
  CHECK_EQ a2, DMA_SUM_BYTES, \code + 2
  CHECK_EQ a3, DMA_SUM_PRODUCTS, \code + 3
  addi s4, s4, -1
  bnez s4, 1b
.endm

.macro SLOT_MODE_ON
  li t0, 1
  csrw CSR_MTCMARB, t0
.endm

.macro SLOT_MODE_OFF
  csrw CSR_MTCMARB, zero
.endm

.macro DMA_BUFFERS
  .section .rodata
  .balign 8
dma_table:
  .set k, 0
  .rept 16
  .word 7 * k * k + 11
  .set k, k + 1
  .endr
  .section .text
  .balign 8
dma_itcm_buffer:
  .space DMA_WORDS * 4
  .section .bss
  .balign 8
  .globl dma_dtcm_buffer
dma_dtcm_buffer:
  .space DMA_WORDS * 4
dma_byte_buffer:
  .space DMA_WORDS
.endm

#endif
