/* Test programs: reset vector at 0x80000000, M-mode harness first */
OUTPUT_ARCH(riscv)
ENTRY(_start)

SECTIONS
{
  . = 0x80000000;
  .text.init : { *(.text.init) }
  . = ALIGN(0x1000);
  .text : { *(.text .text.*) }
  . = ALIGN(0x1000);
  .tohost : { *(.tohost) }
  .data : { *(.data .data.* .sdata .sdata.* .rodata .rodata.*) }
  . = ALIGN(0x1000);
  .bss (NOLOAD) : {
    *(.bss .bss.* .sbss .sbss.*)
    . = ALIGN(0x1000);
    page_pool = .;
    . += 0x10000;
    page_pool_end = .;
    . += 0x1000;
    stack_top = .;
  }
  _end = .;
}
