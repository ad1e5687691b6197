/* Trace workloads: code from 0x10000, data after it */
OUTPUT_ARCH(riscv)
ENTRY(_start)

PHDRS
{
  code PT_LOAD FLAGS(5);
  data PT_LOAD FLAGS(6);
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
  /* One word keeps the data segment from being empty, because the linker
     places an empty segment at address zero and QEMU refuses to map it */
  .data : { *(.sdata .sdata.*) *(.data .data.*) LONG(0) } :data
  __global_pointer$ = . + 0x800;
  .bss : { *(.sbss .sbss.*) *(.bss .bss.*) *(COMMON) } :data

  /DISCARD/ : { *(.comment) *(.riscv.attributes) *(.note.*) *(.eh_frame*) }
}
