# =============================================================================
# ahead_trap.S : older faults while a younger load may read ahead
# =============================================================================

#include "chv_test.h"

# The testbench denies 0xa040-0xa07f and the byte at 0xa143, and allows no
# request to 0xa144-0xa147
#define AREA  0xa000

        .text
        .globl  main
main:
        TRAP_SKIP_ON

        # Pattern in the whole area
        li      t0, AREA
        li      t1, AREA + 0x180
        li      t2, 0x0badf00d
fill:
        sw      t2, 0(t0)
        add     t2, t2, t2
        addi    t2, t2, 0x3d
        addi    t0, t0, 4
        bltu    t0, t1, fill

        la_data a1, source
        li      a2, AREA + 0x40
        li      a3, AREA + 0x20
        li      a4, AREA + 0x82
        li      a6, AREA + 0x138
        la_data a5, result
        li      a0, 16
        li      a7, 16
        li      s1, 8
        la_data t0, offsets
        vsetvli x0, a0, e32, m4, ta, ma
        vle32.v v28, (t0)

        # Older load faulting on its first element
        vsetivli x0, 4, e32, m1, ta, ma
        vdivu.vv v1, v2, v3
        vsetvli x0, a0, e32, m4, ta, ma
        vle32.v v4, (a2)
        vle32.v v8, (a1)
        vse32.v v8, (a5)

        # Older misaligned load
        vsetivli x0, 4, e32, m1, ta, ma
        vdivu.vv v2, v3, v1
        vsetvli x0, a0, e32, m4, ta, ma
        vle32.v v4, (a4)
        vle32.v v12, (a1)

        # Older strided store faulting at element 4 after storing elements 0 to 3
        vsetivli x0, 4, e32, m1, ta, ma
        vdivu.vv v3, v1, v2
        vsetvli x0, a0, e32, m4, ta, ma
        vsse32.v v16, (a3), s1
        vle32.v v20, (a1)

        # Older indexed load faulting at element 3 after writing elements 0 to 2
        vsetivli x0, 4, e32, m1, ta, ma
        vdivu.vv v1, v2, v3
        vsetvli x0, a0, e32, m4, ta, ma
        vluxei32.v v4, (a3), v28
        vle32.v v8, (a1)

        # Older illegal instruction, which takes no sequencer entry
        vsetivli x0, 4, e32, m1, ta, ma
        vdivu.vv v3, v1, v2
        vsetvli x0, a0, e32, m2, ta, ma
        vadd.vv v3, v4, v6
        vsetvli x0, a0, e32, m4, ta, ma
        vle32.v v12, (a1)

        # The load behind the divide fails its range check and faults at
        # element 8, with a further load behind it
        vsetivli x0, 4, e32, m1, ta, ma
        vdivu.vv v2, v3, v1
        vsetvli x0, a0, e32, m4, ta, ma
        vle32.v v12, (a3)
        vle32.v v16, (a1)

        # The same with a store of the elements already loaded behind it
        vsetivli x0, 4, e32, m1, ta, ma
        vdivu.vv v3, v1, v2
        vsetvli x0, a0, e32, m4, ta, ma
        vle32.v v20, (a3)
        vse32.v v20, (a5)

        # Byte load faulting at element 11, with the two elements behind it
        # allowed, so their checks pass and are ignored
        vsetivli x0, 4, e32, m1, ta, ma
        vdivu.vv v1, v2, v3
        vsetvli x0, a7, e8, m1, ta, ma
        vle8.v  v24, (a6)

        addi    t0, a5, 64
        vs4r.v  v4, (t0)
        addi    t0, a5, 128
        vs8r.v  v8, (t0)
        addi    t0, a5, 256
        vs8r.v  v16, (t0)
        ecall

        .data
        .align  4
offsets:
        .word   0x00, 0x04, 0x08, 0x20, 0x0c, 0x10, 0x14, 0x18
        .word   0x1c, 0x00, 0x04, 0x08, 0x0c, 0x10, 0x14, 0x18
source:
        .set    value, 0x13572468
        .rept   16
        .word   value
        .set    value, (value * 3 + 0x11) & 0xffffffff
        .endr
result:
        .space  512
