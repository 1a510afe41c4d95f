# =============================================================================
# illegal.S : illegal-instruction traps with cause and tval
# =============================================================================

#include "chv_test.h"

        .text
        .globl  main
main:
        TRAP_SKIP_ON
        li      a0, 8
        vsetvli t0, a0, e32, m2, ta, ma

        # Misaligned register groups
        vadd.vv v3, v4, v8
        vadd.vv v4, v5, v8
        vle32.v v7, (a0)

        # Destination overlaps and v0 under a mask
        vadd.vv v0, v2, v4, v0.t
        vwadd.vv v8, v8, v12

        # Reserved CSR writes
        csrw    vl, a0
        csrw    vtype, a0
        csrw    vlenb, a0

        # Nonzero vstart where it is reserved
        csrwi   vstart, 1
        vredsum.vs v2, v4, v6

        # EEW 64 and segment accesses
        .word   0x02057107              # vle64.v v2, (a0)
        vlseg2e8.v v2, (a0)

        # Reserved vtype: SEW 64, LMUL 1/8, reserved vsetvl bits
        vsetvli t0, a0, e64, m1, ta, ma
        csrr    t1, vtype
        vadd.vv v2, v4, v6
        vsetvli t0, a0, e8, mf8, ta, ma
        vadd.vv v2, v4, v6
        li      t2, 0x100
        vsetvl  t0, a0, t2
        vadd.vv v2, v4, v6
        vsetvli t0, a0, e32, mf2, ta, ma
        vadd.vv v2, v4, v6

        # Legal again after a good vtype
        vsetvli t0, a0, e16, m1, ta, ma
        vadd.vv v2, v4, v6
        csrr    t1, vl
        ecall
