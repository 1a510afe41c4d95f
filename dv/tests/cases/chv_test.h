/* =============================================================================
 * chv_test.h : memory map and testbench hints of the test programs
 * ============================================================================= */

#define DATA_BASE         0x8000
#define INIT_BASE         0xe000
#define STACK_TOP         0xe800
#define TRAP_LOG_ENTRIES  64

/* Testbench hints, executed by the core model as no-ops of its own */
#define TB_KILL_BEGIN           slti x0, x0, 1
#define TB_KILL_END             slti x0, x0, 2
#define TB_RESET                slti x0, x0, 3
#define TB_MARK                 slti x0, x0, 4
#define TB_SPAN_BEGIN           slti x0, x0, 5
#define TB_SPAN_END             slti x0, x0, 6

/* Stop request a number of cycles after the next vector instruction is
 * accepted, and scalar FP flag strobes, now or with the next acknowledge */
#define TB_STOP(cycles)         slti x0, x0, 0x100 + (cycles)
#define TB_FFLAGS(flags)        slti x0, x0, 0x200 + (flags)
#define TB_FFLAGS_ON_ACK(flags) slti x0, x0, 0x240 + (flags)

/* Width pattern on i_half_req a number of cycles after the next vector
 * instruction is accepted, with the gaps of +HALF_GAPS between its changes */
#define TB_HALF(cycles)         slti x0, x0, 0x400 + (cycles)

/* Data addresses are absolute because the reference simulator runs the code
 * at another base, where la would form them relative to the pc. */
.macro la_data register, symbol
        lui     \register, %hi(\symbol)
        addi    \register, \register, %lo(\symbol)
.endm

/* Install the logging trap handler */
#define TRAP_SKIP_ON      la t0, trap_skip; csrw mtvec, t0
