OUTPUT_ARCH(riscv)
ENTRY(_start)

SECTIONS
{
  . = DEFINED(eb_base) ? eb_base : 0x80000000;
  eb_dev = . + 0xff0000;
  .text : { *(.text.init) *(.text*) }
  . = ALIGN(0x1000);
  .tohost : { *(.tohost) }
  . = ALIGN(0x1000);
  .data : { *(.rodata*) *(.srodata*) *(.sdata*) *(.data*) }
  .bss : { *(.sbss*) *(.bss*) *(COMMON) }
  . = ALIGN(64);
  . += 0x2000;
  stack_top = .;
}
