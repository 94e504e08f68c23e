/* Bare-metal test program layout */
OUTPUT_ARCH(riscv)
ENTRY(_start)

MEMORY
{
  ram (rwx) : ORIGIN = 0x80000000, LENGTH = 4M
}

PHDRS
{
  text PT_LOAD;
  data PT_LOAD;
}

SECTIONS
{
  .text : {
    KEEP(*(.text.init))
    *(.text .text.*)
  } > ram :text

  .rodata : ALIGN(8) {
    *(.rodata .rodata.*)
    *(.srodata .srodata.*)
  } > ram :text

  .data : ALIGN(64) {
    *(.data .data.*)
    __global_pointer$ = . + 0x800;
    *(.sdata .sdata.*)
  } > ram :data

  /* Spike polls these two doublewords for the exit code */
  .tohost : ALIGN(64) {
    KEEP(*(.tohost))
  } > ram :data

  .bss (NOLOAD) : ALIGN(16) {
    __bss_start = .;
    *(.sbss .sbss.*)
    *(.bss .bss.*)
    *(COMMON)
    . = ALIGN(16);
    __bss_end = .;
  } > ram :data

  .stack (NOLOAD) : ALIGN(16) {
    . += 0x10000;
    __stack_top = .;
  } > ram :data

  /DISCARD/ : {
    *(.comment)
    *(.note .note.*)
    *(.eh_frame .eh_frame_hdr)
  }
}
