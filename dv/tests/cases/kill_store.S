# =============================================================================
# kill_store.S : kills while an older store has requests outstanding
# =============================================================================

#include "chv_test.h"

        .text
        .globl  main
main:
        la_data a1, first
        la_data a2, second
        li      s0, 4
        li      a0, 32
        vsetvli t0, a0, e32, m8, ta, ma

        # The older store completes, the killed store and add leave no trace
repeat:
        vse32.v v8, (a1)
        TB_KILL_BEGIN
        vadd.vi v16, v16, 3
        vse32.v v16, (a2)
        vsetvli t1, a0, e8, m1, ta, ma
        TB_KILL_END
        vadd.vi v8, v8, 1
        addi    s0, s0, -1
        bnez    s0, repeat

        # Store of masked elements with a kill of a younger load behind it
        la_data t2, mask
        vlm.v   v0, (t2)
        vse32.v v24, (a2), v0.t
        TB_KILL_BEGIN
        vle32.v v24, (a1)
        TB_KILL_END
        vs8r.v  v24, (a1)
        ecall

        .data
        .align  4
mask:
        .word   0x9c3a5f17
first:
        .space  128
second:
        .space  128
