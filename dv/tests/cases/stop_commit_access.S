# =============================================================================
# stop_commit_access.S : stop latency around element-checked accesses
# =============================================================================

#include "chv_test.h"
#include "commit_sweep.inc"

# Unit-stride, strided (stride 3 from a2) and indexed accesses (byte offsets
# equal to the element index in v16), loads and stores, at LMUL 2 and 8

.macro  access_sweeps vl, lmul, window
        commit_sweep \vl, \lmul, "vle8.v v8, (a1), v0.t", \window
        commit_sweep \vl, \lmul, "vse8.v v8, (a1), v0.t", \window
        commit_sweep \vl, \lmul, "vlse8.v v8, (a2), a3, v0.t", \window
        commit_sweep \vl, \lmul, "vsse8.v v8, (a2), a3, v0.t", \window
        commit_sweep \vl, \lmul, "vluxei8.v v8, (a1), v16, v0.t", \window
        commit_sweep \vl, \lmul, "vsuxei8.v v8, (a1), v16, v0.t", \window
.endm

        .text
        .globl  main
main:
        commit_setup
        access_sweeps 29, 2, 56
        access_sweeps 128, 8, 156
        commit_tail
        ecall
