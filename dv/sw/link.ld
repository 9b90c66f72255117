/* Test programs: code in ITCM, data and stack in DTCM */
OUTPUT_ARCH("riscv")
ENTRY(_start)

MEMORY
{
  itcm (rx)  : ORIGIN = 0x80000000, LENGTH = 64K
  dtcm (rw)  : ORIGIN = 0x80100000, LENGTH = 32K
}

SECTIONS
{
  .text : {
    *(.text.init)
    *(.text .text.*)
  } > itcm

  .rodata : {
    . = ALIGN(8);
    *(.rodata .rodata.* .srodata .srodata.*)
    . = ALIGN(8);
  } > itcm

  .data : {
    *(.data .data.* .sdata .sdata.*)
    . = ALIGN(8);
  } > dtcm

  .bss (NOLOAD) : {
    __bss_start = .;
    *(.sbss .sbss.* .bss .bss.* COMMON)
    . = ALIGN(8);
    __bss_end = .;
  } > dtcm

  /DISCARD/ : { *(.comment) *(.riscv.attributes) *(.note*) *(.eh_frame*) }
}

__stack_top = 0x80107FF0;
tohost = 0x80107FF8;

ASSERT(__bss_end <= 0x80107000, "data and bss run into the stack area")
