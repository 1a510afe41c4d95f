# =============================================================================
# whole_move_vstart.S : whole-register moves from a nonzero vstart
# =============================================================================

#include "chv_test.h"

        .text
        .globl  main
main:
        la_data a2, source
        la_data a5, result

        # Sources in v8 to v15, old destinations in v16 to v23
        li      a0, 32
        vsetvli t0, a0, e32, m8, ta, ma
        vle32.v v8, (a2)
        addi    t1, a2, 128
        vle32.v v16, (t1)

        # SEW 32, so vstart counts words
        li      a0, 4
        vsetvli t0, a0, e32, m1, ta, ma
        csrwi   vstart, 2
        vmv1r.v v16, v8

        # SEW 16 over two registers
        vsetvli t0, a0, e16, m1, ta, ma
        csrwi   vstart, 5
        vmv2r.v v18, v10

        # SEW 32 over four registers, starting in the second one
        vsetvli t0, a0, e32, m2, ta, ma
        csrwi   vstart, 6
        vmv4r.v v20, v12

        # SEW 8
        vsetvli t0, a0, e8, m1, ta, ma
        csrwi   vstart, 3
        vmv1r.v v17, v9

        # Illegal vtype moves bytes
        li      t2, 0x80000000
        vsetvl  t0, a0, t2
        csrwi   vstart, 7
        vmv1r.v v24, v15

        li      a0, 32
        vsetvli t0, a0, e32, m8, ta, ma
        vs8r.v  v16, (a5)
        addi    a5, a5, 128
        vs1r.v  v24, (a5)
        ecall

        .data
        .align  4
source:
        .set    value, 0x3c5a7e19
        .rept   64
        .word   value
        .set    value, (value * 13 + 0x2468) & 0xffffffff
        .endr
result:
        .space  144
