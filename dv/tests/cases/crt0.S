# =============================================================================
# crt0.S : start-up code of the top-level test programs
# =============================================================================

#include "chv_test.h"

        .section .text.init
        .globl  _start
_start:
        # A vector instruction comes first, so that one is presented in the
        # first cycle after every reset
        vsetivli x0, 0, e32, m1, ta, ma

        # Vector registers from the init area
        li      t0, INIT_BASE
        vl8re32.v v0, (t0)
        addi    t0, t0, 128
        vl8re32.v v8, (t0)
        addi    t0, t0, 128
        vl8re32.v v16, (t0)
        addi    t0, t0, 128
        vl8re32.v v24, (t0)

        li      sp, STACK_TOP
        j       main

# =============================================================================
# Trap handler that logs and skips
# =============================================================================

        .text
        .globl  trap_skip
        .align  2
trap_skip:
        sw      t0, -4(sp)
        sw      t1, -8(sp)
        sw      t2, -12(sp)

        # Log entry: mcause, mtval, mepc, vstart
        la_data t0, trap_count
        lw      t1, 0(t0)
        slli    t2, t1, 4
        addi    t1, t1, 1
        sw      t1, 0(t0)
        la_data t0, trap_log
        add     t0, t0, t2
        csrr    t1, mcause
        sw      t1, 0(t0)
        csrr    t1, mtval
        sw      t1, 4(t0)
        # mepc is logged from the program start, so that the log does not
        # depend on where the code is placed
        csrr    t1, mepc
        la      t2, _start
        sub     t1, t1, t2
        sw      t1, 8(t0)
        csrr    t1, vstart
        sw      t1, 12(t0)

        # Resume after the trapping instruction with vstart cleared
        csrwi   vstart, 0
        csrr    t1, mepc
        addi    t1, t1, 4
        csrw    mepc, t1
        lw      t0, -4(sp)
        lw      t1, -8(sp)
        lw      t2, -12(sp)
        mret

        .data
        .align  4
        .globl  trap_count
trap_count:
        .word   0
        .align  4
        .globl  trap_log
trap_log:
        .space  16 * TRAP_LOG_ENTRIES
