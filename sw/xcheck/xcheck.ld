/* Cross-check program layout */

OUTPUT_ARCH(riscv)
ENTRY(_start)

MEMORY
{
  ram (rwx) : ORIGIN = 0x80000000, LENGTH = 1M
}

SECTIONS
{
  .text : {
    *(.text.start)
    *(.text .text.*)
  } > ram
  .rodata : {
    *(.rodata .rodata.* .srodata .srodata.*)
  } > ram
  .data : {
    *(.data .data.* .sdata .sdata.*)
  } > ram
  .bss (NOLOAD) : {
    . = ALIGN(8);
    xcheck_bss_start = .;
    *(.bss .bss.* .sbss .sbss.* COMMON)
    . = ALIGN(8);
    xcheck_bss_end = .;
  } > ram
  .stack (NOLOAD) : {
    . = ALIGN(16);
    . += 16K;
    xcheck_stack_top = .;
  } > ram
}
