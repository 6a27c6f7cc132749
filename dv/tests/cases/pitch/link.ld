/* ============================================================================
 * link.ld : memory map of the pitch-loop programs
 * ============================================================================ */

OUTPUT_ARCH("riscv")
ENTRY(_start)

MEMORY
{
  RAM     (rwx) : ORIGIN = 0x80000000, LENGTH = 64K
  SENSORS (r)   : ORIGIN = 0x40000000, LENGTH = 64K
}

/* The sequence window gets its own segment, so no gap fill lands in the image */
PHDRS
{
  ram      PT_LOAD;
  sensors  PT_LOAD;
  sequence PT_LOAD;
}

SECTIONS
{
  .text : {
    *(.text.start)
    *(.text .text.*)
  } > RAM :ram

  .rodata : ALIGN(4) {
    *(.rodata .rodata.* .srodata .srodata.*)
  } > RAM

  .data : ALIGN(4) {
    *(.data .data.* .sdata .sdata.*)
  } > RAM

  /* Zeroed words are kept in the image so that no load reads undefined memory */
  .bss : ALIGN(4) {
    *(.bss .bss.* .sbss .sbss.* COMMON)
    . = ALIGN(4);
  } > RAM

  .sensors : ALIGN(4) {
    KEEP(*(.sensors))
  } > SENSORS :sensors

  .sequence ORIGIN(SENSORS) + 0x1000 : {
    KEEP(*(.sequence))
  } > SENSORS :sequence

  _stack_top = ORIGIN(RAM) + LENGTH(RAM) - 16;
  done_word  = ORIGIN(RAM) + LENGTH(RAM) - 4;

  /DISCARD/ : { *(.comment) *(.note*) *(.riscv.attributes) }
}
