# =============================================================================
# stop_indexed.S : stops during indexed and strided accesses
# =============================================================================

#include "chv_test.h"

        .text
        .globl  main
main:
        TRAP_SKIP_ON
        la_data a1, offsets
        la_data a2, buffer
        la_data a5, result

        # Offsets are a permutation of word offsets in the buffer
        li      a0, 32
        vsetvli t0, a0, e32, m8, ta, ma
        vle32.v v8, (a1)
        TB_STOP(10)
        vsuxei32.v v16, (a2), v8
        TB_STOP(14)
        vsoxei32.v v24, (a2), v8
        TB_STOP(9)
        vluxei32.v v16, (a2), v8

        # Strided store with a stop in the middle
        li      t1, 12
        addi    t2, a2, 256
        TB_STOP(11)
        vsse32.v v24, (t2), t1
        TB_STOP(7)
        vlse32.v v24, (t2), t1

        vs8r.v  v16, (a5)
        addi    a5, a5, 128
        vs8r.v  v24, (a5)
        ecall

        .data
        .align  4
offsets:
        .set    index, 0
        .rept   32
        .word   ((index * 13) % 32) * 4
        .set    index, index + 1
        .endr
buffer:
        .space  640
result:
        .space  256
