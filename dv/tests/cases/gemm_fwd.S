# =============================================================================
# gemm_fwd.S : FP16 forward pass of an autoencoder layer
# =============================================================================

#include "chv_test.h"
#include "gemm16.inc"

# Y[32][32] = X[32][24] W[24][32] + b, weight rows streamed, four batch rows
# per block held in the accumulators
        .set    gemm_stride, 48

.macro  forward_block last
  .rept 5
        gemm_group
  .endr
  .if \last
        gemm_group tail=1, next=0
  .else
        gemm_group rowstep=-1280, xoff=144, xstep=152, tail=1
  .endif
        gemm_store
  .if !\last
        vle16.v v16, (a5)
        vle16.v v20, (a5)
        vle16.v v24, (a5)
        vle16.v v28, (a5)
  .endif
.endm

        .text
        .globl  main
main:
        la_data a2, weights
        la_data a3, inputs
        la_data a5, bias
        la_data s4, outputs
        addi    s4, s4, -256
        addi    s5, s4, 64
        addi    s6, s4, 128
        addi    s7, s4, 192
        li      t0, 32
        vsetvli x0, t0, e16, m4, ta, ma
        csrwi   frm, 0
        csrwi   fflags, 0

        TB_SPAN_BEGIN
        vle16.v v16, (a5)
        vle16.v v20, (a5)
        vle16.v v24, (a5)
        vle16.v v28, (a5)
        gemm_start
  .rept 7
        forward_block 0
  .endr
        forward_block 1
        TB_SPAN_END

        csrr    a0, fflags
        la_data t1, status
        sw      a0, 0(t1)
        ecall

        .data
        .align  4
weights:
        fp16_data 24 * 32
inputs:
        fp16_data 32 * 24
bias:
        fp16_data 32
        .align  4
outputs:
        .space  2 * 32 * 32
status:
        .word   0
