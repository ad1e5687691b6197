/* Trace workloads with code far from .text: link.ld plus two code segments,
   one in the next 2 MB region up and one 8 MB up */
OUTPUT_ARCH(riscv)
ENTRY(_start)

PHDRS
{
  code PT_LOAD FLAGS(5);
  data PT_LOAD FLAGS(6);
  mid PT_LOAD FLAGS(5);
  far PT_LOAD FLAGS(5);
}

SECTIONS
{
  . = 0x10000;
  .text : {
    *(.text.start)
    *(.text .text.*)
  } :code

  . = ALIGN(0x1000);
  .rodata : { *(.srodata .srodata.*) *(.rodata .rodata.*) } :data
  .data : { *(.sdata .sdata.*) *(.data .data.*) LONG(0) } :data
  __global_pointer$ = . + 0x800;
  .bss : { *(.sbss .sbss.*) *(.bss .bss.*) *(COMMON) } :data

  .mid 0x210000 : { *(.mid .mid.*) } :mid
  .far 0x810000 : { *(.far .far.*) } :far

  /DISCARD/ : { *(.comment) *(.riscv.attributes) *(.note.*) *(.eh_frame*) }
}
