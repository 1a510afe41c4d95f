# =============================================================================
# misalign_masked.S : misaligned unit-stride loads with no active element
# =============================================================================

#include "chv_test.h"

# The base 0xA001 is misaligned for e16 and every element is masked off, so
# the loads complete without a trap after the range check of their body

        .text
        .globl  main
main:
        li      a2, 0xa001
        vsetivli x0, 1, e32, m1, ta, ma
        vmv.s.x v0, x0
        li      a0, 16
        vsetvli t0, a0, e16, m2, ta, mu
        vle16.v v16, (a2), v0.t
        vle16ff.v v20, (a2), v0.t
        csrr    t1, vl
        ecall
