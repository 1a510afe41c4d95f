# =============================================================================
# work_war.S : work bound of a load held behind an older reader
# =============================================================================

#include "chv_test.h"

        .text
        .globl  main
main:
        la_data a1, source
        la_data a2, result

        # The reduction reads v2 as its vs1 group until it ends, so the load
        # into v2 waits for it and is acknowledged only close to its end
        li      a0, 128
        vsetvli t0, a0, e8, m8, ta, ma
        vredsum.vs v1, v8, v2
        vsetivli x0, 4, e32, m1, ta, ma
        TB_MARK
        vle32.v v2, (a1)
        vse32.v v2, (a2)
        addi    a3, a2, 16
        vs1r.v  v1, (a3)
        ecall

        .data
        .align  4
source:
        .word   0x01234567, 0x89abcdef, 0x0f1e2d3c, 0x4b5a6978
result:
        .space  32
