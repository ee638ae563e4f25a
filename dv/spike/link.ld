/* ============================================================================
 * link.ld
 * Bare-metal layout for Spike kernels
 * ============================================================================
 */
OUTPUT_ARCH("riscv")
ENTRY(_start)

SECTIONS
{
  . = 0x80000000;
  .text.init : { *(.text.init) }
  .text      : { *(.text*) }
  . = ALIGN(0x1000);
  .tohost    : { *(.tohost) }
  . = ALIGN(0x1000);
  .data      : { *(.data*) *(.rodata*) }
  .bss       : { *(.bss*) }
  _end = .;
}
