/* Memory layout of one RVV program; PROGRAM_BASE is given on the command line */
OUTPUT_ARCH(riscv)
ENTRY(_start)
SECTIONS {
  . = PROGRAM_BASE;
  .text.init : { *(.text.init) }
  .tohost : { *(.tohost) }
  .text : { *(.text*) }
  . = ALIGN(4096);
  data_start = .;
  .data : { *(.data*) *(.sdata*) *(.rodata*) *(.srodata*) }
  .bss : { *(.bss*) *(.sbss*) *(COMMON) }
  . = ALIGN(4096);
  data_end = .;
  .stack : { *(.stack) }
}
