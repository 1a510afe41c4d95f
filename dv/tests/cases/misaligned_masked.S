# =============================================================================
# misaligned_masked.S : misaligned unit-stride accesses with every element off
# =============================================================================

#include "chv_test.h"

        .text
        .globl  main
main:
        TRAP_SKIP_ON
        la_data a5, result
        addi    a1, a5, 1
        li      a3, 4

        vsetivli x0, 4, e32, m1, ta, ma
        vmv.v.i v0, 0

        # Odd base, no check
        li      a0, 8
        vsetvli t0, a0, e16, m1, ta, mu
        vle16.v v8, (a1), v0.t
        vle16ff.v v10, (a1), v0.t
        vse16.v v8, (a1), v0.t
        vsetvli t0, a0, e32, m2, ta, mu
        vle32.v v8, (a1), v0.t
        vse32.v v8, (a1), v0.t
        csrr    t1, vstart

        # Active elements below vstart only, no check
        vsetivli x0, 4, e32, m1, tu, mu
        li      t2, 0x07
        vmv.s.x v0, t2
        vsetvli t0, a0, e16, m1, ta, mu
        csrwi   vstart, 3
        vle16.v v8, (a1), v0.t
        csrwi   vstart, 3
        vle16ff.v v10, (a1), v0.t
        csrwi   vstart, 3
        vse16.v v8, (a1), v0.t

        # Aligned base and strided access, one range check each
        vsetivli x0, 4, e32, m1, ta, ma
        vmv.v.i v0, 0
        vsetvli t0, a0, e16, m1, ta, mu
        vle16.v v8, (a5), v0.t
        vse16.v v8, (a5), v0.t
        vlse16.v v8, (a1), a3, v0.t
        vsse16.v v8, (a1), a3, v0.t
        csrr    t2, vstart
        ecall

        .data
        .align  4
result:
        .space  64
