# =============================================================================
# indexed_stream.S : back-to-back indexed loads and stores
# =============================================================================

#include "chv_test.h"

        .text
        .globl  main
main:
        la_data a1, offsets
        la_data a2, source0
        la_data a3, output0
        la_data a4, source1
        la_data a5, output1
        la_data a6, output2
        la_data a7, output3
        la_data s1, scratch

        li      a0, 32
        vsetvli t0, a0, e32, m8, ta, ma
        vle32.v v8, (a1)

        # The scalar store waits until the index load is done, so the span
        # holds the indexed accesses alone
        sw      zero, 0(s1)
        TB_SPAN_BEGIN
        vluxei32.v v16, (a2), v8
        vsuxei32.v v24, (a3), v8
        vloxei32.v v0, (a4), v8
        vsoxei32.v v16, (a5), v8
        vluxei32.v v24, (a2), v8
        vsuxei32.v v0, (a6), v8
        vluxei32.v v16, (a4), v8
        vsoxei32.v v24, (a7), v8
        TB_SPAN_END
        ecall

        .data
        .align  4
# Word offsets spread over 1 KiB in a scrambled order
offsets:
        .set    index, 0
        .rept   32
        .word   ((index * 37) % 256) * 4
        .set    index, index + 1
        .endr
source0:
        .set    value, 0x1f2e3d4c
        .rept   256
        .word   value
        .set    value, (value * 69069 + 1) & 0xffffffff
        .endr
source1:
        .set    value, 0x5b6a7988
        .rept   256
        .word   value
        .set    value, (value * 69069 + 1) & 0xffffffff
        .endr
output0:
        .space  1024
output1:
        .space  1024
output2:
        .space  1024
output3:
        .space  1024
scratch:
        .word   0
