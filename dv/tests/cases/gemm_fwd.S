# =============================================================================
# gemm_fwd.S : FP16 forward pass of an autoencoder layer
# =============================================================================

#include "chv_test.h"
#include "gemm16.inc"

# Y[32][32] = X[32][24] W[24][32] + b, weight rows streamed, four batch rows
# per block, each started from the bias
        .set    gemm_steps, 24
        .set    gemm_blocks, 8
        .set    gemm_stride, 48
        .set    gemm_bias, 1

        .text
        .globl  main
main:
        la_data a2, weights
        la_data a3, inputs
        addi    a3, a3, 768
        la_data s4, outputs
        la_data ra, bias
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
inputs:
        fp16_data 32 * 24
bias:
        fp16_data 32
        .align  4
outputs:
        .space  2 * 32 * 32
status:
        .word   0
