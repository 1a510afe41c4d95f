# =============================================================================
# decode_forms.S : strided and indexed stores, converts, gathers, moves
# =============================================================================

#include "chv_test.h"

        .text
        .globl  main
main:
        TRAP_SKIP_ON
        la_data a0, source
        la_data a1, target
        la_data a2, offsets
        li      a3, 12

        # Strided and indexed stores
        vsetvli t0, zero, e32, m1, ta, ma
        vle32.v v1, (a0)
        vle32.v v2, (a2)
        vsse32.v v1, (a1), a3
        addi    a4, a1, 64
        vsuxei32.v v1, (a4), v2
        addi    a4, a1, 128
        vsoxei32.v v1, (a4), v2
        vluxei32.v v3, (a0), v2
        vloxei32.v v4, (a0), v2
        .word   0x030560a7              # vse32.v v1, (a0) with the fault-first sumop

        # Indexed access whose data overlaps its index group
        vluxei32.v v2, (a0), v2

        # Gather with 16-bit indices
        vsetvli t0, zero, e16, m1, ta, ma
        vle16.v v5, (a2)
        vrgatherei16.vv v6, v1, v5

        # Widening and narrowing converts, legal and overlapping
        vfwcvt.f.f.v v8, v1
        vfwcvt.f.f.v v10, v10
        vfncvt.f.f.w v12, v8
        vfncvt.f.f.w v9, v8
        vsext.vf2 v14, v1

        # Whole-register moves, one with a reserved register count
        vmv2r.v v16, v18
        .word   0x9f2130d7              # vmv<nr>r.v v1, v18 with simm5 2

        # Whole-register move under an illegal vtype
        li      t2, 0x100
        vsetvl  t0, a3, t2
        vmv1r.v v20, v21
        vsetvli t0, zero, e32, m1, ta, ma
        vse32.v v20, (a1)
        ecall

        .data
        .balign 64
source:
        .word   0x3c003c00, 0x40004000, 0xbc00c000, 0x7bff0001
        .word   0x00010002, 0x00030004, 0x7c00fc00, 0x7e000000
offsets:
        .word   0x00000004, 0x0000000c, 0x00000000, 0x00000008
        .word   0x00010002, 0x00000003, 0x00020001, 0x00030000
target:
        .space  256
