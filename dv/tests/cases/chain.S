# =============================================================================
# chain.S : element chaining from a LMUL-8 load into vadd and vse32
# =============================================================================

#include "chv_test.h"

        .text
        .globl  main
main:
        li      a0, 32
        la_data a1, source
        la_data a3, result
        vsetvli t0, a0, e32, m8, ta, ma
        vle32.v v8, (a1)
        TB_MARK
        vadd.vv v16, v8, v8
        vse32.v v16, (a3)
        ecall

        .data
        .align  4
source:
        .set    value, 0x01020304
        .rept   32
        .word   value
        .set    value, (value * 3 + 0x1111) & 0xffffffff
        .endr
result:
        .space  128
