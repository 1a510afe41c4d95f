# =============================================================================
# gemm_bwd.S : FP16 transposed backward pass of an autoencoder layer
# =============================================================================

#include "chv_test.h"
#include "gemm16.inc"

# dX^T[24][32] = W[24][32] dY^T[32][32], gradient rows streamed, four weight
# rows per block, results in the feature-major layout of the gradient
        .set    gemm_steps, 32
        .set    gemm_blocks, 6
        .set    gemm_stride, 64
        .set    gemm_bias, 0

        .text
        .globl  main
main:
        la_data a2, gradients
        la_data a3, weights
        addi    a3, a3, 768
        la_data s4, results
        li      t0, 32
        vsetvli x0, t0, e16, m4, ta, ma
        csrwi   frm, 0
        csrwi   fflags, 0

        TB_SPAN_BEGIN
        gemm_kernel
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
