/* ============================================================================
 * link.ld  Controller program layout in ITCM and DTCM
 * ============================================================================
 */

OUTPUT_ARCH(riscv)
ENTRY(_start)

/* The second link for the ISA reference moves the code by LINK_OFFSET */
LINK_OFFSET = DEFINED(LINK_OFFSET) ? LINK_OFFSET : 0;

MEMORY
{
  ITCM (rx)  : ORIGIN = 0x00000000 + LINK_OFFSET, LENGTH = 64K
  DTCM (rw)  : ORIGIN = 0x00010000, LENGTH = 8K
}

STACK_SIZE = DEFINED(STACK_SIZE) ? STACK_SIZE : 1K;

SECTIONS
{
  /* The reset vector is the first word of ITCM */
  .text : {
    KEEP(*(.text.start))
    *(.text .text.*)
  } > ITCM

  /* Exit code and words of the second link, after all code so nothing moves */
  .host : ALIGN(8) {
    *(.host_exit)
    *(.tohost)
  } > ITCM

  /* The controller cannot load from ITCM, so constants live in DTCM */
  .rodata : {
    *(.rodata .rodata.* .srodata .srodata.*)
  } > DTCM

  .data : {
    *(.data .data.*)
    __global_pointer$ = . + 0x800;
    *(.sdata .sdata.*)
  } > DTCM

  .bss (NOLOAD) : ALIGN(4) {
    __bss_start = .;
    *(.sbss .sbss.* .bss .bss.* COMMON)
    . = ALIGN(4);
    __bss_end = .;
  } > DTCM

  /* The stack fills DTCM to its top, so the whole of DTCM is mapped in the ELF */
  .stack (NOLOAD) : ALIGN(16) {
    __stack_limit = .;
    . = ORIGIN(DTCM) + LENGTH(DTCM);
    __stack_top = .;
  } > DTCM

  ASSERT(__stack_top - __stack_limit >= STACK_SIZE, "DTCM leaves less than STACK_SIZE for the stack")

  /DISCARD/ : {
    *(.comment .note .note.* .eh_frame)
  }
}
