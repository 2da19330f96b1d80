// Cross-check start-up, trap entry and translated load

  .section .text.start
  .globl _start
_start:
  // Set the stack and the trap vector
  la sp, xcheck_stack_top
  la t0, trap_entry
  csrw mtvec, t0

  // Open every address to S-mode accesses, which a load under MPRV is
  li t0, -1
  csrw pmpaddr0, t0
  li t0, 0x1f
  csrw pmpcfg0, t0

  // Clear the bss
  la t0, xcheck_bss_start
  la t1, xcheck_bss_end
1:
  bgeu t0, t1, 2f
  sd zero, 0(t0)
  addi t0, t0, 8
  j 1b
2:
  call main
  li a0, 1
  call xcheck_exit

  .text
  .balign 4
trap_entry:
  csrr a0, mcause
  csrr a1, mepc
  csrr a2, mtval
  la sp, xcheck_stack_top
  call xcheck_trap

  // Load one doubleword as S-mode through the current satp
  // Only this load runs with MPRV set, because the stack is not mapped.
  .globl xcheck_load
xcheck_load:
  li t0, 1 << 17
  csrs mstatus, t0
  ld a0, 0(a0)
  csrc mstatus, t0
  ret

  // Select S-mode for MPRV accesses and switch satp, flushing old translations
  .globl xcheck_translate_on
xcheck_translate_on:
  li t0, 3 << 11
  csrc mstatus, t0
  li t0, 1 << 11
  csrs mstatus, t0
  csrw satp, a0
  sfence.vma
  ret

  .globl xcheck_translate_off
xcheck_translate_off:
  li t0, 1 << 17
  csrc mstatus, t0
  csrw satp, zero
  sfence.vma
  ret
