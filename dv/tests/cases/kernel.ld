/* Kernel images are placed at the bottom of the global window */
ENTRY(_start)
SECTIONS
{
  . = 0x10000000;
  .text : { *(.text.start) *(.text*) }
  .rodata : { *(.rodata*) }
  .data : { *(.data*) *(.sdata*) }
  .bss : { *(.bss*) *(.sbss*) }
}
