  .section .text.init
  .globl _start
_start:
  # a load first, so a core can present a request in its first cycle
  ld t1, 0(t0)
  la sp, stack_top
  call main
  la t0, tohost
  li t1, 1
  sd t1, 0(t0)
1:
  j 1b

  .section .tohost, "aw", @progbits
  .align 6
  .globl tohost
tohost:
  .dword 0
  .align 6
  .globl fromhost
fromhost:
  .dword 0
