/* Kernel linker script */

OUTPUT_ARCH(riscv)
ENTRY(_start)

KERNEL_STACK_SIZE = DEFINED(KERNEL_STACK_SIZE) ? KERNEL_STACK_SIZE : 0x2000;

/* Keep RAM equal to the memory that kernels.mk gives Spike. */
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

  /* Place the tohost and fromhost words that Spike looks up */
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

  /* The trace converter leaves the stack out of the mem records, because
   * it starts out zero like any memory that is not listed. */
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
