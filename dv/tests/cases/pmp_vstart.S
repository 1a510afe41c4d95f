# =============================================================================
# pmp_vstart.S : access checks of unit-stride accesses resumed at vstart
# =============================================================================

#include "chv_test.h"

# The testbench denies 0xa040-0xa07f
#define AREA      0xa000

        .text
        .globl  main
main:
        TRAP_SKIP_ON

        # Pattern below the denied bytes
        li      t0, AREA
        li      t1, AREA + 0x40
        li      t2, 0x11223344
fill:
        sw      t2, 0(t0)
        addi    t2, t2, 0x101
        addi    t0, t0, 4
        bltu    t0, t1, fill

        # Elements 2 and 3 end at the last allowed byte
        li      a0, 4
        vsetvli t0, a0, e32, m1, ta, ma
        li      a1, AREA + 0x30
        csrwi   vstart, 2
        vle32.v v4, (a1)
        csrr    t3, vstart

        # Same range stored back at vstart
        li      a1, AREA + 0x30
        csrwi   vstart, 2
        vse32.v v4, (a1)
        csrr    t4, vstart
        lw      t5, 8(a1)
        lw      t6, 12(a1)
        ecall
