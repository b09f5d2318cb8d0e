/*
 * Linker script shared by every Ronda-LSU kernel.
 *
 * Everything (code, read-only data, the HTIF words, data, bss and the
 * stack) lives in one RAM region at 0x80000000, the address Spike's boot
 * ROM jumps to.  Spike is run with -m0x80000000:0x200000, so the whole
 * image including the stack must fit in 2 MiB (it uses a few tens of KiB).
 */
OUTPUT_ARCH(riscv)
ENTRY(_start)

KERNEL_STACK_SIZE = DEFINED(KERNEL_STACK_SIZE) ? KERNEL_STACK_SIZE : 0x2000;

MEMORY
{
  RAM (rwx) : ORIGIN = 0x80000000, LENGTH = 0x200000
}

PHDRS
{
  text PT_LOAD FLAGS(5);   /* R X */
  data PT_LOAD FLAGS(6);   /* R W */
}

SECTIONS
{
  .text : {
    KEEP(*(.text.init))
    *(.text .text.*)
  } > RAM :text

  .rodata : ALIGN(8) {
    *(.rodata .rodata.*)
    *(.srodata .srodata.*)
    . = ALIGN(8);
  } > RAM :text

  /* HTIF mailbox: Spike looks up the symbols tohost and fromhost. */
  .tohost : ALIGN(64) {
    KEEP(*(.tohost))
  } > RAM :data

  .data : ALIGN(8) {
    *(.data .data.*)
    . = ALIGN(8);
    PROVIDE(__global_pointer$ = . + 0x800);
    *(.sdata .sdata.*)
    . = ALIGN(8);
  } > RAM :data

  .bss (NOLOAD) : ALIGN(8) {
    __bss_start = .;
    *(.sbss .sbss.*)
    *(.bss .bss.*)
    *(COMMON)
    . = ALIGN(8);
    __bss_end = .;
  } > RAM :data

  /* The stack is part of the image's own RAM, just above .bss.  The trace
   * converter leaves [__stack_bottom, __stack_top) out of the mem records
   * because it starts out zero like any other unlisted memory. */
  .stack (NOLOAD) : ALIGN(16) {
    __stack_bottom = .;
    . += KERNEL_STACK_SIZE;
    __stack_top = .;
  } > RAM :data

  __image_end = .;

  /DISCARD/ : {
    *(.comment)
    *(.note .note.*)
    *(.eh_frame .eh_frame_hdr)
  }
}
