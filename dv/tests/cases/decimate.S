# =============================================================================
# decimate.S : polyphase decimation by two on narrowing shifts
# =============================================================================

#include "chv_test.h"

#define PAIRS   4
#define OUTPUTS 40

        .text
        .globl  main
main:
        la_data a1, taps
        la_data a2, samples
        la_data a3, decimated
        li      a4, OUTPUTS
        csrwi   vxrm, 2

        # Even and odd phases of the filter
        lh      s2, 0(a1)
        lh      s3, 2(a1)
        lh      s4, 4(a1)
        lh      s5, 6(a1)
        lh      s6, 8(a1)
        lh      s7, 10(a1)
        lh      s8, 12(a1)
        lh      s9, 14(a1)

        # Sample pairs are loaded as words and split by narrowing shifts
strip:
        vsetvli t0, a4, e16, m2, ta, ma
        vsetvli x0, x0, e32, m4, ta, ma
        vle32.v v8, (a2)
        vsetvli x0, x0, e16, m2, ta, ma
        vnsra.wi v12, v8, 0
        vnsra.wi v14, v8, 16
        vwmul.vx v16, v12, s2
        vwmacc.vx v16, s3, v14

        addi    t1, a2, 4
        vsetvli x0, x0, e32, m4, ta, ma
        vle32.v v8, (t1)
        vsetvli x0, x0, e16, m2, ta, ma
        vnsra.wi v12, v8, 0
        vnsra.wi v14, v8, 16
        vwmacc.vx v16, s4, v12
        vwmacc.vx v16, s5, v14

        addi    t1, a2, 8
        vsetvli x0, x0, e32, m4, ta, ma
        vle32.v v8, (t1)
        vsetvli x0, x0, e16, m2, ta, ma
        vnsra.wi v12, v8, 0
        vnsra.wi v14, v8, 16
        vwmacc.vx v16, s6, v12
        vwmacc.vx v16, s7, v14

        addi    t1, a2, 12
        vsetvli x0, x0, e32, m4, ta, ma
        vle32.v v8, (t1)
        vsetvli x0, x0, e16, m2, ta, ma
        vnsra.wi v12, v8, 0
        vnsra.wi v14, v8, 16
        vwmacc.vx v16, s8, v12
        vwmacc.vx v16, s9, v14

        # Round and saturate, then store the strip
        vnclip.wi v4, v16, 15
        vse16.v v4, (a3)
        slli    t2, t0, 1
        add     a3, a3, t2
        slli    t2, t0, 2
        add     a2, a2, t2
        sub     a4, a4, t0
        bnez    a4, strip

        csrr    a0, vxsat
        la_data t1, status
        sw      a0, 0(t1)
        ecall

        .data
        .align  4
taps:
        .half   0x0400, 0x0c00, 0x1e00, 0x3000, 0x3000, 0x1e00, 0x0c00, 0x0400
samples:
        .set    value, 0x7531
        .rept   2 * (OUTPUTS + PAIRS)
        .half   value
        .set    value, (value * 20077 + 12345) & 0xffff
        .endr
        .align  4
decimated:
        .space  2 * OUTPUTS
        .align  4
status:
        .word   0
