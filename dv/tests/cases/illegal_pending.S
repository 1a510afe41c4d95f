# =============================================================================
# illegal_pending.S : pending outputs of illegal loads and stores
# =============================================================================

#include "chv_test.h"

# At e8 and m8, EEW 64 is outside the subset and EEW 32 gives EMUL 32. Each
# illegal access traps and the handler steps over it. An access runs right
# behind the vsetvli, alone with a scalar instruction behind it, behind a
# legal access, and with an add presented behind it. The assembler refuses
# EEW 64, so those accesses are given as words.

.macro  illegal_group access
        vsetvli t0, a0, e8, m8, ta, ma
        \access
        nop
        \access
        nop
        vse8.v  v16, (a1)
        \access
        nop
        vle8.v  v24, (a1)
        \access
        vadd.vv v16, v16, v24
        nop
.endm

        .text
        .globl  main
main:
        TRAP_SKIP_ON
        la_data a1, buffer
        li      a0, 128

        illegal_group ".word 0x0205f427"          # vse64.v v8, (a1)
        illegal_group "vse32.v v8, (a1)"
        illegal_group ".word 0x0205f407"          # vle64.v v8, (a1)
        illegal_group "vle32.v v8, (a1)"

        vse8.v  v16, (a1)
        ecall

        .data
        .align  4
buffer:
        .space  128
