# =============================================================================
# add_basic.S : unit-stride load, vadd.vv and unit-stride store
# =============================================================================

#include "chv_test.h"

        .text
        .globl  main
main:
        li      a0, 8
        vsetvli t0, a0, e32, m2, ta, ma
        la_data a1, source_a
        la_data a2, source_b
        la_data a3, result
        vle32.v v2, (a1)
        vle32.v v4, (a2)
        vadd.vv v6, v2, v4
        vse32.v v6, (a3)

        # Partial vl at SEW 8
        li      a0, 13
        vsetvli t0, a0, e8, m1, ta, ma
        vle8.v  v10, (a1)
        vadd.vv v11, v10, v10
        addi    a3, a3, 32
        vse8.v  v11, (a3)
        ecall

        .data
        .align  4
source_a:
        .word   0x00000001, 0x7fffffff, 0x80000000, 0xffffffff
        .word   0x12345678, 0x9abcdef0, 0x0000ffff, 0xdeadbeef
source_b:
        .word   0x00000002, 0x00000001, 0x80000000, 0x00000001
        .word   0x87654321, 0x11111111, 0x00000001, 0x21524111
result:
        .space  64
