# =============================================================================
# ahead_kill.S : kills around loads that stream or wait to write
# =============================================================================

#include "chv_test.h"

# Only killed instructions access these words, so no request may touch them
#define QUIET_BASE  0xa200

        .text
        .globl  main
main:
        la_data a1, source
        li      a4, QUIET_BASE
        la_data a5, result
        li      a0, 32
        li      s0, 4

repeat:
        # Killed loads and an add behind a load held by an unfinished divide
        vsetivli x0, 4, e32, m1, ta, ma
        vdivu.vv v1, v2, v3
        vsetvli x0, a0, e32, m8, ta, ma
        vle32.v v8, (a1)
        TB_KILL_BEGIN
        vle32.v v16, (a4)
        vadd.vi v8, v8, 1
        vle32.v v24, (a4)
        TB_KILL_END

        # Killed load and store behind a load that streams
        vle32.v v16, (a1)
        TB_KILL_BEGIN
        vle32.v v24, (a4)
        vse32.v v16, (a4)
        TB_KILL_END

        # The load behind the divide is itself on the wrong path
        vsetivli x0, 4, e32, m1, ta, ma
        vdivu.vv v2, v3, v1
        TB_KILL_BEGIN
        vsetvli x0, a0, e32, m8, ta, ma
        vle32.v v24, (a4)
        TB_KILL_END

        # Kill right behind the load, with the divide ahead of both
        vdivu.vv v3, v1, v2
        vsetvli x0, a0, e32, m8, ta, ma
        vle32.v v24, (a1)
        TB_KILL_BEGIN
        vle32.v v8, (a4)
        TB_KILL_END

        vadd.vv v8, v8, v16
        vadd.vv v16, v16, v24
        vse32.v v8, (a5)
        addi    a1, a1, 128
        addi    s0, s0, -1
        bnez    s0, repeat

        vs8r.v  v24, (a5)
        ecall

        .data
        .align  4
source:
        .set    value, 0x7c1d3e5f
        .rept   128
        .word   value
        .set    value, (value * 5 + 0x3b) & 0xffffffff
        .endr
result:
        .space  128
