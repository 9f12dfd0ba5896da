# Cross-check start-up, trap entry and stubs

  .section .text.init, "ax"
  .globl _start
_start:
  la sp, stack_top
  la t0, trap_entry
  csrw mtvec, t0

  # Open all memory to S and U through PMP entry 0
  li t0, -1
  csrw pmpaddr0, t0
  li t0, 0x1f
  csrw pmpcfg0, t0

  call main
  call htif_exit
1:
  j 1b

# Enter S or U at a2 with a0 and a1 set; the trap entry returns from here
  .globl enter_lower
enter_lower:
  li t2, 0
  j enter_common

# Run the M-mode access at a2 with MPRV set, so that MPP and MPV translate it
  .globl enter_mprv
enter_mprv:
  li t2, 0x20000

enter_common:
  la t0, saved_state
  sd sp, 0(t0)
  sd ra, 8(t0)
  sd s0, 16(t0)
  sd s1, 24(t0)
  sd s2, 32(t0)
  sd s3, 40(t0)
  sd s4, 48(t0)
  sd s5, 56(t0)
  sd s6, 64(t0)
  sd s7, 72(t0)
  sd s8, 80(t0)
  sd s9, 88(t0)
  sd s10, 96(t0)
  sd s11, 104(t0)
  li t1, 0
  bnez t2, 1f
  csrw mepc, a2
  mret

# Set MPRV only after the last untranslated store. The trap sets MPP to M, which ends it.
1:
  csrs mstatus, t2
  jr a2

  .align 4
trap_entry:
  la t0, saved_state
  ld sp, 0(t0)
  ld ra, 8(t0)
  ld s0, 16(t0)
  ld s1, 24(t0)
  ld s2, 32(t0)
  ld s3, 40(t0)
  ld s4, 48(t0)
  ld s5, 56(t0)
  ld s6, 64(t0)
  ld s7, 72(t0)
  ld s8, 80(t0)
  ld s9, 88(t0)
  ld s10, 96(t0)
  ld s11, 104(t0)
  la t0, trap_record
  csrr t2, mcause
  sd t2, 0(t0)
  csrr t2, mtval
  sd t2, 8(t0)
  sd t1, 16(t0)
  csrr t2, 0x34b
  sd t2, 24(t0)
  csrr t2, 0x34a
  sd t2, 32(t0)
  ret

# Stubs run in S or U through the generated tables; each is two words
  .section .stub, "ax"
  .option push
  .option norvc
  .globl stub_base
stub_base:
  ld t1, 0(a0)
  ecall
  sd a1, 0(a0)
  ecall
  amoswap.d t1, a1, (a0)
  ecall
  jr a0
  ecall
  .option pop

# M-mode accesses under MPRV, in the order of the stubs
  .text
  .option push
  .option norvc
  .globl mprv_base
mprv_base:
  ld t1, 0(a0)
  ecall
  sd a1, 0(a0)
  ecall
  amoswap.d t1, a1, (a0)
  ecall
  .option pop

  .bss
  .align 3
saved_state:
  .skip 112
  .globl trap_record
trap_record:
  .skip 40
