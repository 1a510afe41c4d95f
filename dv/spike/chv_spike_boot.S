# =============================================================================
# chv_spike_boot.S : reference simulator entry, enables vectors
# =============================================================================

# Leaves every x register at zero, as the testbench core does, and enters the
# relocated program in machine mode with the vector unit switched on.

  .section .boot, "ax"
  .globl _start
_start:
  li    t0, 0x1e00
  csrs  mstatus, t0
  li    t0, 0x80000000
  csrw  mepc, t0
  li    t0, 0
  li    a0, 0
  li    a1, 0
  mret
