OUTPUT_ARCH("riscv")
ENTRY(_start)

MEMORY
{
  ram (rwx) : ORIGIN = 0x80000000, LENGTH = 1M
}

SECTIONS
{
  .text : {
    *(.text.init)
    *(.text .text.*)
  } > ram

  .rodata : ALIGN(16) {
    *(.rodata .rodata.* .srodata .srodata.*)
  } > ram

  .data : ALIGN(16) {
    *(.data .data.* .sdata .sdata.*)
  } > ram

  .bss (NOLOAD) : ALIGN(16) {
    __bss_start = .;
    *(.bss .bss.* .sbss .sbss.* COMMON)
    __bss_end = .;
  } > ram

  .stack (NOLOAD) : ALIGN(16) {
    . += 16K;
    __stack_top = .;
  } > ram

  /* Page tables and the pages of the paging tests, at fixed physical addresses */
  .pagetables 0x80100000 : AT(0x80100000) { KEEP(*(.pagetables)) }
  .vpage0 0x40000000 : AT(0x80200000) { KEEP(*(.vpage0)) }
  .vpage1 0x40001000 : AT(0x80205000) { KEEP(*(.vpage1)) }
  .vpage2 0x40002000 : AT(0x80207000) { KEEP(*(.vpage2)) }
  .vmega 0x40200000 : AT(0x80400000) { KEEP(*(.vmega)) }

  /* Ends and starts of consecutive 2 MiB pages */
  .mega_end_a 0x403ffff0 : AT(0x805ffff0) { KEEP(*(.mega_end_a)) }
  .mega_start_b 0x40400000 : AT(0x80600000) { KEEP(*(.mega_start_b)) }
  .mega_end_b 0x405ffff0 : AT(0x807ffff0) { KEEP(*(.mega_end_b)) }
  .mega_start_c 0x40600000 : AT(0x80800000) { KEEP(*(.mega_start_c)) }
  .mega_end_c 0x407ffff0 : AT(0x809ffff0) { KEEP(*(.mega_end_c)) }

  /* Line in front of the one that the fetch-error test makes fault */
  .fetch_edge 0x8007ffc0 : AT(0x8007ffc0) { KEEP(*(.fetch_edge)) }

  /DISCARD/ : { *(.comment) *(.riscv.attributes) *(.note*) }
}
