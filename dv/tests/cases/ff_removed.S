# =============================================================================
# ff_removed.S : fault-only-first loads removed by traps and kills
# =============================================================================

#include "chv_test.h"

# The PMP denies 0xA040 to 0xA07F. In the first series an older byte load
# traps at element j, found by the element checks, while a younger
# fault-only-first load of 31 words has issued, so its final vl may be on its
# way at the trap. In the second series a trimmed load is followed by a
# killed vsetvli, so the kill meets the load's final vl at j.

        .text
        .globl  main
main:
        TRAP_SKIP_ON
        la_data a1, source
        la_data a5, result
        li      s3, 28
        li      s4, 32

        .set    element, 1
        .rept   24
        vsetvli t0, s4, e8, m2, ta, ma
        li      a3, 0xa040 - element
        vle8.v  v4, (a3)
        vsetivli t0, 31, e16, m4, tu, ma
        vle32ff.v v24, (a1)
        csrr    t1, vl
        sw      t1, 0(a5)
        addi    a5, a5, 4
        .set    element, element + 1
        .endr

        .set    element, 1
        .rept   24
        vsetvli t0, s4, e8, m2, ta, ma
        li      a3, 0xa040 - element
        vle8ff.v v4, (a3)
        TB_KILL_BEGIN
        vsetvli t0, s3, e16, m4, ta, ma
        vadd.vv v8, v8, v8
        TB_KILL_END
        csrr    t1, vl
        csrr    t2, vtype
        sw      t1, 0(a5)
        sw      t2, 4(a5)
        addi    a5, a5, 8
        .set    element, element + 1
        .endr

        vse8.v  v4, (a5)
        ecall

        .data
        .align  4
source:
        .set    fill, 0x9e3779b9
        .rept   32
        .word   fill
        .set    fill, (fill * 1664525 + 1013904223) & 0xffffffff
        .endr
result:
        .space  320
