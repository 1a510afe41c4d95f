# =============================================================================
# strided_stream.S : back-to-back strided loads and stores
# =============================================================================

#include "chv_test.h"

        .text
        .globl  main
main:
        la_data a2, source
        la_data a3, output
        la_data s1, scratch
        li      t1, 12
        li      t2, 20
        li      t3, -8
        li      t4, 36

        # Eight elements of SEW 32 per access, so the range check of every
        # access has to keep up with eight words on the port
        li      a0, 8
        vsetvli t0, a0, e32, m2, ta, ma
        addi    a4, a2, 512
        addi    a5, a3, 512
        sw      zero, 0(s1)
        TB_SPAN_BEGIN
        vlse32.v v16, (a2), t1
        vsse32.v v24, (a3), t2
        vlse32.v v18, (a4), t3
        vsse32.v v26, (a5), t4
        vlse32.v v20, (a2), t2
        vsse32.v v16, (a3), t1
        vlse32.v v22, (a4), t4
        vsse32.v v18, (a5), t3
        vlse32.v v0, (a2), t4
        vsse32.v v20, (a5), t3
        vlse32.v v2, (a4), t1
        vsse32.v v22, (a5), t2
        vlse32.v v4, (a4), t3
        vsse32.v v0, (a3), t4
        vlse32.v v6, (a4), t2
        vsse32.v v2, (a5), t1
        TB_SPAN_END
        ecall

        .data
        .align  4
source:
        .set    value, 0x0badcafe
        .rept   512
        .word   value
        .set    value, (value * 69069 + 1) & 0xffffffff
        .endr
output:
        .space  2048
scratch:
        .word   0
