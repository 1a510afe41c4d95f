# =============================================================================
# fof_trim.S : fault-only-first loads, trimmed vl and its users
# =============================================================================

#include "chv_test.h"

        .text
        .globl  main
main:
        TRAP_SKIP_ON
        la_data a5, result
        li      s1, 0xa040

        # Fault on element zero traps, and vl stays as set
        li      a0, 16
        vsetvli t0, a0, e32, m4, ta, ma
        mv      a1, s1
        vle32ff.v v4, (a1)
        csrr    s2, vl
        vsetvli x0, x0, e32, m4, ta, ma
        vadd.vi v8, v4, 1
        vse32.v v8, (a5)
        sw      s2, 64(a5)
        addi    a5, a5, 80

        # Fault on element 5 trims vl to 5 without a trap
        addi    a1, s1, -20
        vle32ff.v v12, (a1)
        csrr    s3, vl
        vsetvli x0, x0, e32, m4, ta, ma
        vadd.vv v16, v12, v8
        vsetvli x0, x0, e16, m2, ta, ma
        vsub.vv v20, v12, v16
        vsetvli t0, a0, e32, m4, ta, ma
        vse32.v v16, (a5)
        addi    t1, a5, 64
        vse32.v v20, (t1)
        sw      s3, 128(a5)
        addi    a5, a5, 144

        # A killed vxrm write after the trim restores the trimmed vl
        addi    a1, s1, -8
        vle32ff.v v24, (a1)
        TB_KILL_BEGIN
        csrwi   vxrm, 3
        TB_KILL_END
        csrr    s4, vl
        csrr    s5, vxrm
        vaadd.vv v28, v24, v8
        vsetvli t0, a0, e32, m4, ta, ma
        vse32.v v28, (a5)
        sw      s4, 64(a5)
        sw      s5, 68(a5)

        # Masked trim at SEW 8
        addi    a5, a5, 80
        li      a0, 64
        vsetvli t0, a0, e8, m4, ta, ma
        la_data t2, mask
        vlm.v   v0, (t2)
        addi    a1, s1, -33
        vle8ff.v v4, (a1), v0.t
        csrr    s6, vl
        vse8.v  v4, (a5)
        sw      s6, 64(a5)
        ecall

        .data
        .align  4
mask:
        .word   0xfffffffe, 0xffffffff
result:
        .space  384
