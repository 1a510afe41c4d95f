# =============================================================================
# fault_unit_stride.S : PMP faults and error responses on unit-stride accesses
# =============================================================================

#include "chv_test.h"

# The testbench denies 0xa040-0xa07f and answers 0xa100-0xa10f with errors
#define AREA      0xa000

        .text
        .globl  main
main:
        TRAP_SKIP_ON

        # Pattern in the whole area
        li      t0, AREA
        li      t1, AREA + 0x200
        li      t2, 0x01020304
fill:
        sw      t2, 0(t0)
        add     t2, t2, t2
        addi    t2, t2, 0x55
        addi    t0, t0, 4
        bltu    t0, t1, fill

        # Load faulting at element 8
        li      a0, 16
        vsetvli t0, a0, e32, m4, ta, ma
        li      a1, AREA + 0x20
        vle32.v v4, (a1)
        vs4r.v  v4, (sp)
        csrr    t3, vstart

        # Store faulting at element 4, elements below written
        li      a1, AREA + 0x30
        vle32.v v8, (sp)
        vse32.v v8, (a1)

        # Byte elements, fault inside the range at element 2
        li      a0, 16
        vsetvli t0, a0, e8, m1, ta, ma
        li      a1, AREA + 0x3e
        vle8.v  v12, (a1)

        # Masked-off elements over the denied bytes never fault
        li      a0, 16
        vsetvli t0, a0, e32, m4, ta, ma
        la_data t0, mask
        vlm.v   v0, (t0)
        li      a1, AREA + 0x20
        vle32.v v16, (a1), v0.t

        # First active element inside the denied bytes faults
        addi    t0, t0, 4
        vlm.v   v0, (t0)
        vle32.v v20, (a1), v0.t

        # Resume from vstart after the handler
        li      a1, AREA + 0x80
        vle32.v v24, (a1)
        csrwi   vstart, 5
        vle32.v v24, (a1)

        # Misaligned base
        li      a1, AREA + 0x82
        vle32.v v4, (a1)
        vse32.v v4, (a1)

        # Error responses: loads keep the old bytes, stores do not write
        li      a1, AREA + 0xf0
        vle32.v v8, (a1)
        vse32.v v24, (a1)
        li      a0, 13
        vsetvli t0, a0, e8, m1, ta, ma
        li      a1, AREA + 0x104
        vle8.v  v1, (a1)
        vse8.v  v2, (a1)

        # Scalar read-back of the error and fault areas
        li      a1, AREA + 0x100
        lw      t1, 0(a1)
        lw      t2, 12(a1)
        ecall

        .data
        .align  4
mask:
        .word   0x000000ff
        .word   0x0000f0ff
