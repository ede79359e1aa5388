OUTPUT_ARCH(riscv)
ENTRY(_start)

SECTIONS
{
  . = 0x80000000;
  .text : { *(.text.start) *(.text .text.*) }
  .rodata : { *(.rodata .rodata.*) *(.srodata .srodata.*) }

  . = ALIGN(0x1000);
  __data_start = .;
  .data : { *(.data .data.*) *(.sdata .sdata.*) }
  .bss : { *(.bss .bss.*) *(.sbss .sbss.*) *(COMMON) }
  __data_end = .;

  /* results that depend on timing, left out of the comparisons */
  . = ALIGN(16);
  __timing_start = .;
  .timing : { *(.timing) }
  __timing_end = .;

  .stack (NOLOAD) : { . = ALIGN(16); . += 4096; __stack_top = .; }
}
