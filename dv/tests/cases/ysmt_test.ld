/* Test program layout in one thread region */

OUTPUT_ARCH(riscv)
ENTRY(_start)

SECTIONS
{
  /* Code at the region base */
  . = REGION_BASE;
  .text : { *(.text.init) *(.text .text.*) }
  ASSERT(. <= REGION_BASE + 0x80000, "code overlaps the data")

  /* Data at a fixed offset */
  . = REGION_BASE + 0x80000;
  .data : { *(.data .data.*) *(.sdata .sdata.*) *(.rodata .rodata.*) *(.srodata .srodata.*) *(.bss .bss.*) *(.sbss .sbss.*) }
  ASSERT(. <= REGION_BASE + 0xff000, "data overlaps the host words")

  /* Host words */
  . = REGION_BASE + 0xff000;
  .tohost : { *(.tohost) }
  ASSERT(. <= REGION_BASE + 0x100000, "region overflow")
  /DISCARD/ : { *(.riscv.attributes) *(.comment) *(.note*) }
}
