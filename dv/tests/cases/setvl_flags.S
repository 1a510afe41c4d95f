# =============================================================================
# setvl_flags.S : vsetvli with x0 operands and floating-point flag CSRs
# =============================================================================

#include "chv_test.h"

        .text
        .globl  main
main:
        # New length with x0 as destination
        li      a0, 8
        vsetvli t0, a0, e32, m2, ta, ma
        li      a0, 3
        vsetvli x0, a0, e16, m1, ta, ma
        csrr    t1, vl

        # Length kept at the same VLMAX
        vsetvli x0, x0, e8, mf2, ta, ma
        csrr    t2, vl
        csrr    t3, vtype

        # Flags held across vector work
        csrwi   fflags, 0x15
        vadd.vi v1, v2, 1
        csrr    t4, fflags
        csrr    t5, fcsr
        csrwi   fcsr, 0x0a
        csrr    t6, fflags
        ecall
