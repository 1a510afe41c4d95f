# =============================================================================
# stop_commit_ff.S : stop latency around an element-checked ff load
# =============================================================================

#include "chv_test.h"
#include "commit_sweep.inc"

# The load is acknowledged about 13 cycles after its acceptance at LMUL 2 and
# 104 at LMUL 8

        .text
        .globl  main
main:
        commit_setup
        commit_sweep 29, 2, "vle8ff.v v8, (a1), v0.t", 56
        commit_sweep 128, 8, "vle8ff.v v8, (a1), v0.t", 156
        commit_tail
        ecall
