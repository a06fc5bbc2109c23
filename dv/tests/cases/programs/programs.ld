/* Memory map of the test programs */

ENTRY(_start)

SECTIONS
{
  . = 0x80000000;
  .text : { *(.text.start) *(.text .text.*) }
  __text_end = .;

  /* HTIF words for Spike, outside the traced region */
  .tohost : ALIGN(64) { *(.tohost) }

  /* Data and stack sit in cacheable memory, one region that the trace covers */
  . = 0x80100000;
  __data_start = .;
  .rodata : { *(.rodata .rodata.* .srodata .srodata.*) }
  .data : { *(.data .data.* .sdata .sdata.*) }
  .bss : { *(.bss .bss.* .sbss .sbss.* COMMON) }
  .stack (NOLOAD) : ALIGN(64) { . += 0x8000; __stack_top = .; }
  . = ALIGN(64);
  __data_end = .;

  /DISCARD/ : { *(.comment) *(.eh_frame*) *(.note*) }
}
