# =============================================================================
# fcsr_flags.S : frm output, scalar flag strobes and fcsr access
# =============================================================================

#include "chv_test.h"

        .text
        .globl  main
main:
        TRAP_SKIP_ON
        la_data a5, result

        # frm by immediate and by register, seen by the scalar FPU
        csrwi   frm, 3
        fmv.w.x f1, zero
        li      t0, 2
        csrw    frm, t0
        fmv.w.x f2, t0
        csrwi   frm, 7
        fmv.x.w t1, f2
        csrrwi  a0, frm, 4
        fmv.h.x f3, t0
        sw      a0, 0(a5)

        # Scalar flags accrue into fflags and fcsr
        csrwi   fflags, 0
        TB_FFLAGS(0x01)
        csrr    a0, fflags
        TB_FFLAGS(0x04)
        TB_FFLAGS(0x10)
        csrr    a1, fcsr
        sw      a0, 4(a5)
        sw      a1, 8(a5)

        # Strobe in the acknowledge cycle of a flag write lands after it
        TB_FFLAGS_ON_ACK(0x02)
        csrwi   fflags, 0x08
        csrr    a0, fflags
        li      t0, 0x24
        TB_FFLAGS_ON_ACK(0x11)
        csrw    fcsr, t0
        csrr    a1, fcsr
        fmv.w.x f4, a1
        TB_FFLAGS_ON_ACK(0x04)
        csrrci  a2, fflags, 0x01
        csrr    a3, fcsr
        sw      a0, 12(a5)
        sw      a1, 16(a5)
        sw      a2, 20(a5)
        sw      a3, 24(a5)

        # A killed frm write leaves the output as it was
        TB_KILL_BEGIN
        csrwi   frm, 1
        TB_KILL_END
        fmv.w.x f5, zero
        csrr    a0, frm
        sw      a0, 28(a5)

        # Vector FP16 arithmetic under two rounding modes, with its flags
        li      a0, 8
        vsetvli t0, a0, e16, m1, ta, ma
        la_data a1, operands
        vle16.v v1, (a1)
        addi    t1, a1, 16
        vle16.v v2, (t1)
        flh     f6, 32(a1)
        csrwi   fflags, 0
        csrwi   frm, 1
        vfadd.vv v3, v1, v2
        csrwi   frm, 3
        vfadd.vf v4, v1, f6
        vfmul.vv v5, v1, v2
        csrr    a0, fflags
        TB_FFLAGS(0x08)
        csrr    a1, fcsr
        sw      a0, 32(a5)
        sw      a1, 36(a5)
        addi    t1, a5, 48
        vse16.v v3, (t1)
        addi    t1, a5, 64
        vse16.v v4, (t1)
        addi    t1, a5, 80
        vse16.v v5, (t1)
        ecall

        .data
        .align  4
operands:
        .half   0x3c01, 0x7bff, 0xfbff, 0x0001, 0x3555, 0xc000, 0x7c00, 0x8400
        .half   0x3c00, 0x7bff, 0x7bff, 0x8001, 0x1234, 0x4000, 0xfc00, 0x0400
        .half   0x3e01
        .align  4
result:
        .space  96
