# =============================================================================
# gemm_bwd.S : FP16 transposed backward pass of an autoencoder layer
# =============================================================================

#include "chv_test.h"
#include "gemm16.inc"

# dX^T[24][32] = W[24][32] dY^T[32][32], gradient rows streamed, four weight
# rows per block, results in the feature-major layout of the gradient
        .set    gemm_stride, 64

.macro  backward_block last
        gemm_group first=1
  .rept 6
        gemm_group
  .endr
  .if \last
        gemm_group tail=1, next=0
  .else
        gemm_group rowstep=-1792, xoff=192, xstep=200, tail=1
  .endif
        gemm_store
.endm

        .text
        .globl  main
main:
        la_data a2, gradients
        la_data a3, weights
        la_data s4, results
        addi    s4, s4, -256
        addi    s5, s4, 64
        addi    s6, s4, 128
        addi    s7, s4, 192
        li      t0, 32
        vsetvli x0, t0, e16, m4, ta, ma
        csrwi   frm, 0
        csrwi   fflags, 0

        TB_SPAN_BEGIN
        gemm_start
  .rept 5
        backward_block 0
  .endr
        backward_block 1
        TB_SPAN_END

        csrr    a0, fflags
        la_data t1, status
        sw      a0, 0(t1)
        ecall

        .data
        .align  4
weights:
        fp16_data 24 * 32
gradients:
        fp16_data 32 * 32
        .align  4
results:
        .space  2 * 24 * 32
status:
        .word   0
