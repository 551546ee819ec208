OUTPUT_ARCH(riscv)
ENTRY(_start)

MEMORY
{
  ram (rwx) : ORIGIN = 0x80000000, LENGTH = 16M
}

SECTIONS
{
  .text.init 0x80000000 : { *(.text.init) } > ram

  /* HTIF words, one line each; the mailbox sits in its own line as well, and
     measurement programs keep their figures after fromhost */
  .tohost 0x80001000 : ALIGN(64) {
    tohost = .;
    QUAD(0)
    . = 0x40;
    fromhost = .;
    QUAD(0)
    ooe_perf = .;
    . = 0x80;
    ooe_mailbox = .;
    QUAD(0)
    QUAD(0)
    . = 0xc0;
  } > ram

  .text : ALIGN(64) { *(.text .text.*) } > ram
  .rodata : ALIGN(64) { *(.rodata .rodata.*) } > ram
  .data : ALIGN(64) { *(.data .data.*) *(.sdata .sdata.*) } > ram
  .bss : ALIGN(64) { *(.bss .bss.*) *(.sbss .sbss.*) *(COMMON) } > ram

  . = ALIGN(4096);
  ooe_stack_bottom = .;
  . += 16K;
  ooe_stack_top = .;
  ooe_end = .;
}
