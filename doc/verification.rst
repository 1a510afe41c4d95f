=========================================
Chimayo-VPU Top-Level Verification Plan
=========================================

1. Testbench
============

The top-level testbench (``chv_tb_top``) places the block (``chv_top``) between a model of the core, a memory
responder and a PMP model, all written from the interface specification. A scoreboard runs the transaction-level
reference model (``chv_ref_pkg``) on every acknowledge with the operands that the core model issued, and compares
the outcome with the report. The testbench is class-based SystemVerilog and runs under the simulator and under
Verilator, which measures line and branch coverage from the same sources.

The parts of the testbench are listed in the table below.

=======================  =========================  ==============================================================
Part                     Source                     Function
=======================  =========================  ==============================================================
Top                      ``chv_tb_top.sv``          Clock, reset, block instance, program load, port assertions
Signal bundle            ``chv_tb_if.sv``           Port signals and the same-cycle PMP answer
Settings                 ``chv_tb_cfg.svh``         Plusargs of a run
Core model               ``chv_tb_core.svh``        RV32IM interpreter, vector issue, resolves, traps, stops, end of test
Memory responder         ``chv_tb_mem.svh``         Grants, in-order responses, error region, bus-error check
PMP model                ``chv_tb_pmp.svh``         Deny regions
Scoreboard               ``chv_tb_scoreboard.svh``  Reference-model comparison, memory comparison
Meter                    ``chv_tb_meter.svh``       Figures and cover counters
Cover points             ``chv_tb_cov.svh``         Covergroups of the test plan
Environment              ``chv_tb_env.svh``         Cycle loop, resets in mid-traffic and their checks, watchdog
Request watch            ``chv_tb_request_watch``   Request and bus-error checks of section 3.4, bound into the top
Pending watch            ``chv_tb_pending_watch``   Pending-output checks of section 1.8, bound into the top
=======================  =========================  ==============================================================

1.1 Cycle loop
--------------

Every input is driven 1 ns after the rising clock edge, and every output is sampled at the falling edge. The PMP
answer is combinational in the signal bundle, so it follows ``o_pmp_valid`` in the same cycle. A grant decided at
the drive point can therefore arrive in the request cycle.

1.2 Core model
--------------

The core model executes the program from the shared 64 KiB memory. It presents vector instructions (OP-V,
LOAD-FP and STORE-FP with a vector width, and CSR instructions on the vector CSRs) with a tag and the values of
x[rs1], x[rs2] and f[rs1], back to back, up to a window of 12 unacknowledged instructions. A scalar instruction executes
only after every older vector instruction is acknowledged. A vector instruction that reads an x register written
by an unacknowledged vector instruction waits for that acknowledge. A scalar load is held while
``o_vstore_pending`` is high, and a scalar store while ``o_vaccess_pending`` is high. Every scalar load is compared
with the reference model's memory.

Each accepted instruction is resolved in order after a random delay of ``RESOLVE_MIN`` (0 by default) to
``RESOLVE_MAX`` cycles counted from the cycle after acceptance. With probability ``KILL_PCT`` the resolve is a kill, after which the core model fetches
again from the killed instruction. The core model presents nothing in a kill cycle or in a trap-report cycle. On a
trap report it drops every younger instruction, sets mepc, mcause and mtval, and runs the architectural-state check
of section 1.4 with the reported vstart, before any handler runs. It then jumps to mtvec, where a trap with mtvec at
0 is an error, or, in random programs with memory faults, runs its own handler (section 3.1).

The core model holds 32 F registers of 32 bits and executes ``flw``, ``flh``, ``fsw``, ``fsh``, ``fmv.w.x``,
``fmv.x.w``, ``fmv.h.x`` and ``fmv.x.h`` as scalar instructions. ``flh`` and ``fmv.h.x`` NaN-box the value, and
``vfmv.f.s`` writes f[rd] from its acknowledge. Every scalar FP instruction compares ``o_frm`` with the reference
model's frm, because the core's scalar FPU rounds with it. A scalar flag strobe is a retiring scalar FP instruction,
so it waits for the retire rule and is accrued into the reference model at the strobe.

At ``ecall`` the core model waits for every acknowledge and for ``o_idle``, then issues the end-of-test sequence:
CSR reads of vl, vtype, vstart, vxrm and vxsat, and ``vs8r.v`` of v0, v8, v16 and v24 to 0xF000, 0xF080, 0xF100
and 0xF180. The whole memory is then compared with the reference model's memory.

1.3 Testbench hints
-------------------

Directed programs control the core model with hint instructions (``slti x0, x0, N``), which it treats as its own
no-ops without a retire wait. The hints are listed in the table below.

===========  ===========================  =======================================================================
N            Name                         Effect
===========  ===========================  =======================================================================
1            ``TB_KILL_BEGIN``            The following vector instructions are a wrong path
2            ``TB_KILL_END``              The first wrong-path instruction is resolved with a kill, and fetch
                                          resumes here
3            ``TB_RESET``                 A reset is asserted 5 to 40 cycles later, once per run
4            ``TB_MARK``                  The acknowledge cycle of the next vector instruction is recorded
5            ``TB_SPAN_BEGIN``            The measured span begins in this cycle
6            ``TB_SPAN_END``              The span ends once every instruction is acknowledged and ``o_idle``
                                          is high
0x100 + d    ``TB_STOP(d)``               A stop is requested d cycles after the next vector instruction is
                                          accepted, once per hint, and after the previous stop
0x200 + f    ``TB_FFLAGS(f)``             A scalar FP instruction retires with flags f
0x240 + f    ``TB_FFLAGS_ON_ACK(f)``      Flags f are strobed in the acknowledge cycle of the next vector
                                          instruction
0x400 + d    ``TB_HALF(d)``               A width pattern starts d cycles after the next vector instruction is
                                          accepted, once the pattern of the previous hint has run
===========  ===========================  =======================================================================

A width pattern changes ``i_half_req`` once in its first cycle and once more after each gap of ``+HALF_GAPS``
(1,1 by default, so three changes in three consecutive cycles). ``+HALF_COUNT=n`` fails the run unless exactly n
patterns have run in full. ``+HALF=3`` adds bursts of 2 to 4 changes, 1 to 3 cycles apart and 20 to 300 cycles
after the previous burst, and a pattern that falls due during a burst starts after it.

Every change of ``o_half_active`` answers the oldest change of the request that it has not yet followed, and the
worst time between them is printed as a figure and must be at most 4 cycles. Once the request has been steady
for 4 cycles, and ``i_rst_n`` high for as long, the width in effect must equal the request in every cycle. A
request that the block never showed, such as a pulse of one cycle, then needs no answer.

1.4 Interrupt stops
-------------------

The core model raises ``i_stop_req`` after a random delay of 0 to ``STOP_DELAY`` cycles behind a ``STOP_PCT`` %
share of the accepted instructions, or at the cycle that a ``TB_STOP`` hint names, and holds it until
``o_stop_done``. While the request is high it fetches nothing new, keeps presenting the instruction it presents,
and sends resolves, and a kill only in the cycle in which the request rises (never with ``+STOP_KILL=0``). At the
stop done the core model checks the outcome in the order below.

1. From the cycle after the request, only the restart candidate (the oldest unacknowledged instruction) may be
   acknowledged, and only when it finished before it could be halted.
2. With ``o_stop_restart`` low, every instruction left unacknowledged must be younger than a candidate that was
   acknowledged during the stop. They are removed, and fetch resumes at the first of them.
3. With ``o_stop_restart`` high, no instruction may have been acknowledged during the stop, and ``o_stop_tag``
   must name the oldest unacknowledged instruction. Every older one has been executed by the reference model at
   its acknowledge.
4. A restart vstart above the instruction's issue vstart makes the reference model run ``execute_partial`` up to
   it, and an equal one discards the instruction. A restart vstart below the issue vstart fails, also for an
   instruction that has no element to run, and so does a reduction or mask scan halted at an element between 0 and
   vl.
5. The latency from the request to the stop done must be at most 24 cycles with one-cycle grants
   (``GNT_MAX=0``). The worst latency of a run is printed as a figure.

The core model then drops every unacknowledged instruction and checks the architectural state. It reads vl,
vtype, vstart, vxrm, vxsat and fcsr, clears vstart, stores v0 to v31 to the dump area with ``vs8r.v``, writes vstart
back with the restart value, waits for ``o_idle`` and compares the whole memory with the reference model's. Fetch
then resumes at the restart instruction, which is presented again with the vstart that the block left. A run with
stops must end with the same memory as a run of the same program without them.

The state check also enforces the restart element. Every element below it must be written (for a store, sent) or
masked off, and nothing at or above it may be written, so the registers and memory must equal the model's after
``execute_partial``. A wrongly written element shows only where its new value differs from the old one, and the
tests of section 3.5 therefore store data that differs from the memory it overwrites and load data that differs
from the destination.

``STOP_EVERY=n`` requests a stop n cycles after the core model runs the program again, which is at the stop done
or at the end of the state check that follows it, and n cycles after the start. Random stops and ``TB_STOP``
hints are off in such a run. An instruction that is halted before it is done restarts again at every stop, and if
the block never moves its restart element past the elements that it has stepped, the run ends on the watchdog.
The meter prints a ``FIGURE progress`` line with the stops, the partial restarts, the restarts that did not
advance the instruction's vstart and the longest run of them for one instruction. The watchdog message names that
instruction.

Two settings serve the stop sweeps of section 1.4.1. ``STOP_HALF=n`` toggles ``i_half_req`` n cycles after every
stop request rises, so every stop sees a width switch. ``STOP_COUNT=n`` fails the run unless exactly n stops were
taken and each was followed by its state check and, with ``STOP_HALF``, by its switch. The meter then prints a
second ``FIGURE stop`` line with the stops above 24 cycles, the state checks and the switches.

1.4.1 Stop sweeps
~~~~~~~~~~~~~~~~~

The stop sweeps aim stops at a restart candidate that has issued but must wait for an older instruction before
it can write or read. Each program is a series of blocks, and each block holds an older instruction, the
candidate, a younger instruction that the stop removes, a ``csrr`` of vxsat and a scalar instruction. The ``csrr``
leaves decode only with the sequencer empty and the scalar instruction waits for its acknowledge, so every block
starts from the same state. Each block carries one ``TB_STOP(d)`` hint, and d runs from 1 to 32 cycles after the
first instruction of the block is accepted. Offset 1 stops before the candidate is accepted, and the last offsets
stop after it has finished, except behind the e32 multiply, which still runs at offset 32. Every sweep covers the
window twice, the second time with an LMUL-2 multiply at e8 ahead of the older instruction, so that the older
instruction commits later. Every group is LMUL 2 unless the table below gives LMUL 4. The programs load v0 to v23
with fixed contents first, so that the masks that candidates leave in v0 and every other wait that depends on data
are the same on every seed (all ones in ``stop_mask_war``, which gave longer stops than a pseudo-random series).
The gather indices in v12 and the offsets of the indexed loads in v20 run from the last element down, so the first
element of a gather or indexed load needs the last element of its source.

The programs are listed in the table below.

=================  ============================  =================================================================
Program            Older instruction             Candidates
=================  ============================  =================================================================
``stop_mask_war``  Masked load (``v0.t``)        ``vslideup.vi``, ``vrgather.vv``, ``vadd.vv`` and ``vmul.vv`` at
                                                 e8, e16 and e32 and ``vfadd.vv`` at e16, all writing v0, and
                                                 ``vmul.vv`` at e8 and ``vfadd.vv`` at e16 with LMUL 4
``stop_load_raw``  Unit-stride load into v4      ``vslidedown.vi``, ``vrgather.vv``, ``vadd.vv`` and ``vmul.vv``
                                                 at e8, e16 and e32 and ``vfmul.vv`` at e16, all reading v4
``stop_load_raw``  ``vlm.v`` into v0             ``vadd.vv`` masked by v0 at e8, e16 and e32
``stop_mul_wait``  ``vmul.vv`` of v8 and v12     ``vslideup.vi``, ``vadd.vv`` and ``vmacc.vv`` writing v8 and
                   into v4                       ``vrgather.vv`` reading v4 at e8, e16 and e32, ``vadd.vv``
                                                 reading v4 at e32, ``vfadd.vv`` writing v8 and reading v4 at e16
``stop_load_v0``   Masked store (``v0.t``)       ``vle`` into v0 at e8, e16 and e32, ``vluxei`` into v0 at the
                                                 same SEWs with SEW-wide offsets
``stop_load_v0``   Masked load (``v0.t``)        ``vle`` into v0 at e8, e16 and e32, ``vloxei`` into v0 at the
                                                 same SEWs
``stop_load_v0``   Masked ``vmul.vv``            ``vle`` into v0 at e8, e16 and e32
``stop_load_mul``  ``vmul.vv`` of v8 and v12     ``vle``, ``vluxei`` and ``vloxei`` into v8 at e8, e16 and e32
                   into v4
=================  ============================  =================================================================

Each program runs as three tests: at full width, at half width (``_half``, ``HALF=1``) and with a width switch one
cycle into every stop (``_switch``, ``STOP_HALF=1``). The tests use one-cycle memory and resolve every instruction
in the cycle after its acceptance (``RESOLVE_MAX=0``), so an offset always meets the same cycle of its block. Every
stop must end within 24 cycles, and its state check and the resumed instruction must match the reference model.
``make test-stop-sweep`` runs these fifteen tests and the six of section 1.4.2, which are also part of ``make
test-top``.

The results on the current design are listed in the table below. Both seeds give the same figures, and the
half-width and switch runs give the same worst latency as the full-width run of each program.

==========================  ======  ===============  =============  =============
Test                        Stops   Above 24 cycles  Worst latency  Outcome
==========================  ======  ===============  =============  =============
``stop_mask_war``           960     0                16             Pass
``stop_load_raw``           1024    0                15             Pass
``stop_mul_wait``           960     0                9              Pass
``stop_load_v0``            960     0                15             Pass
``stop_load_mul``           576     0                12             Pass
==========================  ======  ===============  =============  =============

Before a halted candidate was limited to the elements whose register write it had already requested (interface
specification, section 4), ``stop_mask_war`` took up to 30 cycles and ``stop_load_raw`` up to 26. Those stops rose
in the cycle in which the older load was acknowledged, or up to five cycles later, and the halt of the candidate
waited for the load to complete. Every state check and resume of these runs matches the reference model.

1.4.2 Indexed accesses under the work bound
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An indexed access counts one cycle per data element and 8 fixed cycles in the work bound, and the index reader
starts on the next indexed access once the last index EG of the current one is read. Two programs check the bound
with one-cycle memory, the progress check (``CHV_SEQ_PROGRESS``) and the PMP deny region 0xA040-0xA07F. Their
offsets run from the last element down in steps of four bytes, as 32-bit indices in v8 to v15, 16-bit indices in
v16 to v19 and 8-bit indices in v20 and v21, so the index EEW is above, equal to and below the SEW.

``indexed_bound`` runs loads and stores, ordered and unordered, masked and unmasked, at e8, e16 and e32 with every
index EEW. Each access runs once behind an LMUL-8 ``vadd.vv`` and once behind an e32 ``vmacc.vv`` on other
registers, so that these units take register-file ports without being linked to the access. The program also
holds accesses alone in the sequencer, accesses of 4, 5 and 8 elements that are checked in full before they may
write, behind an add, a gather and a multiply-add, back-to-back accesses in both orders, accesses whose indices
an indexed load or an add writes just ahead of them, a load and a store with a failing element followed by further
accesses, and accesses with every element masked off. It runs at full width and with the width toggling
(``indexed_bound_half``).

``stop_indexed_commit`` is a stop sweep (section 1.4.1) whose older instruction is an indexed access, so a stop
waits for that access whenever it has committed. ``stop_indexed_fault`` runs the same blocks with a candidate that
has an element that fails its check. The sweeps of both programs are listed in the table below.

=========================  =====  ========================  ============================================
Program                    SEW    Older instruction         Candidate
=========================  =====  ========================  ============================================
``stop_indexed_commit``    8      ``vluxei32.v`` into v4    ``vadd.vv`` reading v4
``stop_indexed_commit``    8      ``vsuxei32.v`` masked     ``vluxei32.v`` of the stored words
``stop_indexed_commit``    8      ``vluxei32.v`` masked     ``vsuxei32.v``
``stop_indexed_commit``    16     ``vsoxei32.v``            ``vloxei32.v`` masked
``stop_indexed_commit``    32     ``vluxei8.v``             ``vsuxei8.v``
``stop_indexed_commit``    8      ``vsuxei8.v``             ``vadd.vv`` reading the stored register
``stop_indexed_commit``    8      ``vluxei8.v`` masked      ``vsoxei8.v``
``stop_indexed_fault``     8      ``vsuxei32.v``            ``vluxei32.v`` failing at element 8
``stop_indexed_fault``     32     ``vluxei8.v``             ``vsuxei8.v`` failing at element 2
=========================  =====  ========================  ============================================

Each program runs as the three tests of section 1.4.1 (plain, ``_half`` and ``_switch``), which are part of
``make test-stop-sweep`` and ``make test-top``. The results on the current design are listed in the table below.
Both seeds give the same figures, and ``indexed_bound`` and ``indexed_bound_half`` pass on both seeds.

===============================  ======  ===============  =============  =============
Test                             Stops   Above 24 cycles  Worst latency  Outcome
===============================  ======  ===============  =============  =============
``stop_indexed_commit``          448     0                12             Pass
``stop_indexed_commit_half``     448     0                15             Pass
``stop_indexed_commit_switch``   448     0                14             Pass
``stop_indexed_fault``           128     0                12             Pass
``stop_indexed_fault_half``      128     0                12             Pass
``stop_indexed_fault_switch``    128     0                12             Pass
===============================  ======  ===============  =============  =============

In every run of ``stop_indexed_fault`` one stop rises in the cycle in which the candidate's trap is reported. The
block answers it two cycles later with no restart, and the state check that follows serves the trap and the stop
together, so the testbench counts it as both.

1.5 Memory and PMP
------------------

The memory responder grants a request after 0 to ``GNT_MAX`` cycles (0 with probability ``GNT_ZERO_PCT``) and
answers 1 (``LAT_MIN``) to ``LAT_MAX`` cycles after the grant, in request order. Words inside the error region
answer with ``i_mem_err``, leave memory unchanged, and must be followed by ``o_bus_err`` with the same word
address. The reads of a load that a trap or stop removes are the exception, because their responses are dropped
without a strobe. At the trap report or stop done the core model gives the responder every word that the removed
loads could touch (128 bytes from the base of a unit-stride load, 128 elements of a strided or indexed one), and
the newest reads inside these words, together with a read presented at that moment, need no strobe. A strobe for
one of them is still matched within 24 cycles, because a committed load that survives may strobe that late, and
the rerun of a removed load comes only after the state check. The responder
reports an error when more than two requests are outstanding. The PMP denies every range
that touches a deny region. The reference model is given the same regions.

Every PMP check is also matched against the checks that section 8 of the interface specification defines for the
access, which the reference model lists when it executes the instruction: one check from the lower to the higher end
of the body (vstart to the last element, masked-off elements included) for unit-stride, strided, whole-register and
mask accesses, and, when that check fails and for every indexed access, checks of EEW bytes for the active elements
in order up to the first one that fails, which checks of later active elements may follow within eight cycles. A
unit-stride access (fault-only-first loads included) whose base is not a multiple of EEW bytes makes no check at
all. Address, length and access type must be equal. The checks of one access must come in that order, but checks of
a younger access may come between them. An access whose first faulting element is misaligned may trap before any
check. The checks of a fault-only-first load are matched as they come, up to the element that trims vl. A check that
matches no access fails the test, except one that may belong to a load or store removed by a kill, trap or stop.
That is a check of the same type made after the acceptance of the removed access, or any check made within two
cycles after the removal.

1.6 Reset
---------

A reset in mid-traffic comes from the ``TB_RESET`` hint, once per run, or from ``+RESETS=n``, which asserts n resets
at random points of one run. A random reset is armed 20 to ``RESET_GAP`` cycles (400 by default) after the previous
one, aims at one of the traffic states in the table below that the settings of the run make possible, and is
asserted in the first cycle that shows that state. A reset that has not met its state within 10,000 cycles is
asserted in the next cycle with any traffic.

The traffic states and the way the testbench recognizes them are listed in the table below.

=========================  ==========================================================================================
State                      Recognized by
=========================  ==========================================================================================
Store outstanding          A granted write request not yet answered
Load outstanding           A granted read request not yet answered (counted, never aimed at)
Stop                       ``i_stop_req`` high and no ``o_stop_done`` yet
Width switch               ``i_half_req`` changed and ``o_half_active`` not yet following, with traffic
Fault-only-first trim      A fault-only-first load unacknowledged and a denied PMP check within the last 8 cycles
Any                        An unacknowledged instruction, ``o_idle`` low or a response outstanding
=========================  ==========================================================================================

A random reset holds ``i_rst_n`` low for 1 to ``RESET_LENGTH`` cycles (3 by default) and a hint reset for
``RESET_LENGTH`` cycles. From the second reset cycle on, every input of the block toggles at random, and the block
must ignore it (``+RESET_NOISE=0`` turns this off). The noise has a random stream of its own, so the rest of the
stimulus of a seed does not change with it. The memory responder drops its outstanding responses, the shared
memory and the reference model's memory return to the loaded image, the reference model takes its CSR reset values,
and the core model restarts the program at address 0.

After every reset in mid-traffic the core model runs a state check before the program. It presents ``vl8re32.v`` of
v0 to v7 from 0xE000 in the first cycle with ``i_rst_n`` high, reads vl, vtype, vstart, vxrm, vxsat, fcsr, vcsr and
vlenb, which the scoreboard compares with the reset values, stores all 32 registers to the dump area with
``vs8r.v`` and compares the whole memory. The register file is not reset, so v8 to v31 take the block's values in
the model at that point. vimpl is not read, because its width bit follows the synchronizer, which settles again
after the reset.

The testbench reads the reset section of the interface specification with a lag of one cycle at both ends, as the
port assertion ``chv_tb_reset_quiet`` does at the start. The ports are quiet from the second reset cycle, and the
instruction presented with the rise of ``i_rst_n`` must be accepted by the second cycle with ``i_rst_n`` high.
Until an instruction has been accepted after the reset no acknowledge may come, and until a vector load or store has
been accepted there may be no memory request, no PMP check and no pending access. The width in effect must follow
the request within 4 cycles of the end of the reset.

Each reset is counted under every state it hits, or as idle when it hits none. The meter prints a ``FIGURE reset``
line with the resets, those in traffic, the instructions accepted right after a reset and the completed state
checks, and a ``cover:`` line with the resets per state.

1.7 Port assertions
-------------------

The top carries the concurrent assertions listed in the table below.

==========================  ==================================================================================
Label                       Property
==========================  ==================================================================================
``chv_tb_mem_hold``         A request is held with its fields until granted
``chv_tb_store_is_access``  ``o_vstore_pending`` implies ``o_vaccess_pending``
``chv_tb_idle_no_access``   ``o_idle`` implies no vector access pending
``chv_tb_trap_not_ready``   ``o_issue_ready`` is low in a trap-report cycle
``chv_tb_stop_not_ready``   ``o_issue_ready`` is low in a stop-done cycle
``chv_tb_pmp_length``       A PMP check has a nonzero length
``chv_tb_outputs_known``    Control outputs are known outside reset
``chv_tb_reset_quiet``      From the second reset cycle, no ready, acknowledge, memory request or PMP check
==========================  ==================================================================================

1.8 Pending outputs
-------------------

The pending watch (``chv_tb_pending_watch``) checks ``o_vaccess_pending`` and ``o_vstore_pending`` against section 6
of the interface specification in every top-level run, and ``+PENDING_CHECK=0`` turns it off. It decodes every
accepted instruction from its word at the issue port, without the core model. LOAD-FP and STORE-FP instructions
with width 0, 5, 6 or 7 are vector loads and stores whatever their other fields, so illegal forms are counted as
well. A report or kill names its instruction by tag, and a stop done removes every instruction that is still
unacknowledged.

The checks are listed in the table below. Each applies to ``o_vaccess_pending`` for every load and store, and to
``o_vstore_pending`` for stores and write requests.

=====================  ==========================================================================================
Event                  Output high
=====================  ==========================================================================================
Acceptance             In the cycle after the acceptance
Request on the port    In every cycle from the one after the acceptance of the youngest load or store (of the
                       youngest store, for a write) accepted before the request, up to the request. The request
                       belongs to that access or an older one, which is unfinished all that time.
Unanswered request     In every cycle from the grant up to the response, also for reads of removed loads
Trap report            In every cycle from the one after the acceptance up to the trap-report cycle, for an
                       illegal or faulting load or store that no kill, older trap or stop removed first
=====================  ==========================================================================================

The watch does not check when an output falls.

2. Programs
===========

Programs are assembled from ``dv/tests/cases`` with the RISC-V GCC for ``rv32im_zve32x_zvfh`` (which implies F and
Zfhmin) and converted to
Verilog hex, which the testbench loads with ``+PROG=``. Code starts at 0, data at 0x8000, and the end-of-test dump
area is 0xF000 to 0xFFFF. The start-up code loads all 32 vector registers from 0xE000 to 0xE1FF, which the
testbench fills with a seed-dependent pattern, because the register file is not reset. It also provides
``trap_skip``, a handler that logs mcause, mtval, mepc and vstart and resumes after the trapping instruction.

Data is addressed with ``la_data`` (``lui`` and ``addi`` of the absolute address), never with ``la``, because the
reference simulator runs the same image with the code moved to 0x80000000 and ``la`` forms addresses relative to
the pc. For the same reason ``trap_skip`` logs mepc as an offset from the start of the program.

With ``+GEN_SEED=n`` the testbench builds a random program in place of ``+PROG=`` (``chv_rand_prog`` in
``dv/gen``). The program has a trap handler that steps over a trapping instruction and clears vstart, loads the
vector registers like the start-up code, and draws vsetvl changes, integer and fixed-point arithmetic,
unit-stride, whole-register and mask accesses, vstart writes and CSR accesses. ``+GEN_ILLEGAL=n`` makes n % of the arithmetic instructions
illegal in a way every RVV implementation rejects, and ``+GEN_LENGTH=n`` cuts the program after n instructions
with the same prefix, which narrows a failure down to one instruction. ``+GEN_VECTORS=n`` sets the length in vector
instructions instead, 1000 by default when memory faults or stops are on, and the same seed gives the same program
up to the cut at every length.

The generator also draws the instruction classes listed in the table below, but only those that the reference
model's ``supported()`` accepts, so a class appears in the programs once its unit is in the release. A drawn
instruction outside the release is replaced by an integer one.

=====================  =============  ==========================================================================
Class                  Share          Instructions
=====================  =============  ==========================================================================
Multiply and divide    ``GEN_MUL``    vmul, vmulh*, vmacc, vnmsac, vmadd, vnmsub, vdiv*, vrem*, vsmul and the
                                      widening multiplies and multiply-adds
FP16                   ``GEN_FP``     Arithmetic, multiply-adds, min and max, sign injection, compares,
                                      classify, same-width conversions and reductions, at SEW 16 (a vsetvli to
                                      SEW 16 is placed first), .vf forms with any f register
Permutation and scans  ``GEN_PERM``   vmv.v.*, vmerge, slides, vrgather, vcompress, vmv.x.s, vmv.s.x, vid,
                                      viota, vcpop, vfirst, vmsbf, vmsif, vmsof, vmv<nr>r.v and the FP16 moves
Access modes           ``GEN_MODES``  Strided (stride 0, one element, negative or wider), indexed with byte or
                                      SEW-wide indices masked to word offsets below 1 KiB, fault-only-first
=====================  =============  ==========================================================================

The shares are percentages of the arithmetic instructions (of the memory instructions for ``GEN_MODES``), by
default 15, 15, 10 and 30. With FP16 in the release the prologue sets f0 to f31 with ``fmv.h.x``, and CSR
accesses include frm writes of 0 to 4 and fflags and fcsr accesses.

``+GEN_SPARSE=n`` masks n % of the unit-stride, strided, indexed and fault-only-first accesses and loads v0 ahead
of each of them with no active element, one in 16 or one in 64, in equal shares. Four scalar stores write the
mask to 0xDFF0 and a ``vlm.v`` without a fault hint loads it, before any vstart write for the access. An index
group of such an access never includes v0. With the option off the generator draws nothing for it, so every
other run keeps its program. ``+GEN_SPIKE`` leaves FP16 out, because the
reference simulator runs without F.

3. Tests
========

The directed tests are listed in the table below. Each is self-checking through the scoreboard and the final
memory comparison.

==========================  ===========================================================================  ===================
Test                        Checks                                                                       Settings
==========================  ===========================================================================  ===================
``add_basic``               vle32, vadd.vv and vse32 end to end, and a partial vl at SEW 8               default
``chain``                   Element chaining from a LMUL-8 vle32 into vadd.vv and vse32 (figure)         one-cycle memory
``sew_chain``               vsetvli changing SEW between chained producers and consumers on LMUL-8       default
                            groups, in place and with a tail
``widen_overlap``           Widening destination over the highest part of a source, narrowing over       default
                            the lowest part, and the reserved lowest-part widening overlap
``masked_vstart``           Masked, tail- and mask-agnostic execution from vstart 3, 5 and 2, vstart     default
                            at vl, mask destination tail, vxsat of active elements
``kill_config``             Killed vsetvli, vxrm and vstart writes followed by dependent instructions,   default
                            one behind a store in progress
``mem_order``               Scalar loads after vector stores and scalar stores after vector loads of     long delays
                            the same words
``stream``                  Four back-to-back LMUL-8 vle32 with one-cycle grants (figure)                one-cycle memory
``int_sew8``                Every integer and fixed-point instruction at SEW 8                           default
``int_sew16``               The same at SEW 16                                                           width toggling
``int_sew32``               The same at SEW 32, widening and narrowing reserved                          half width
``fixp_vxrm``               Averaging, scaling shifts and clips in all four vxrm modes, vxsat and vcsr   default
``mul_div``                 Multiply, multiply-add, vsmul and divide at every SEW                        default
``illegal``                 Illegal-instruction traps with cause 2 and tval: misaligned groups,          default
                            overlaps, reserved CSR writes, vstart, EEW 64, segments, reserved vtype
``reset_traffic``           Reset in mid-traffic, instruction in the first cycle after reset, rerun      default
``fault_unit_stride``       PMP load and store faults at element j with vstart and the elements below    deny 0xA040-0xA07F,
                            written, masked-off elements, resume from vstart, misaligned base, error     error 0xA100-0xA10F
                            responses on loads and stores
``trap_younger``            In-place LMUL-8 instructions right behind illegal instructions leave no      one-cycle memory
                            trace of their removal and run once after the handler
``add_basic_random_state``  ``add_basic`` from a random start state of the block                         random state
``fcsr_flags``              frm written by ``csrwi``, ``csrw`` and ``csrrwi`` and seen on ``o_frm``,     default
                            scalar flag strobes read back through fflags and fcsr, strobes in the
                            acknowledge cycle of fflags and fcsr writes, a killed frm write, FP16
                            arithmetic under two rounding modes with its flags
``resolve_removed``         Resolves sent in trap-report cycles for younger instructions that the trap   removed resolves
                            removes, with vl, vtype and vxrm changes behind the trap
``resolve_removed_kill``    The same with the removed instruction resolved by a kill                     removed kills
``work_war``                A vle32 into the vs1 register of a long vredsum, then a vse32 of it          one-cycle memory
                            (figure)
``kill_store``              Kills of younger instructions while an LMUL-8 vse32 has requests             slow responses
                            outstanding, and a kill behind a masked store
``fof_trim``                Fault-only-first loads faulting on element 0 (trap) and on a later element   deny 0xA040-0xA07F
                            (vl trimmed), followed by csrr vl, a vl-keeping vsetvli and arithmetic, a
                            killed vxrm write after the trim, a masked trim at SEW 8
``stop_masked``             Stops during masked, tail-agnostic LMUL-8 arithmetic, from vstart 7, in      one-cycle memory
                            narrowing and widening instructions, resumed at nonzero vstart (figure)
``stop_reduce``             Stops during integer and widening reductions, which restart from element 0   one-cycle memory
``stop_indexed``            Stops during indexed stores and loads and strided accesses with requests     long delays
                            outstanding
``stop_vxsat``              Stops during saturating adds and a narrowing clip, with vxsat compared at    one-cycle memory,
                            the stop and after the restart                                               width toggling
``fir``                     Q15 FIR filter with vwmul, vwmacc and vnclip over strips with a tail         default
``decimate``                Polyphase decimation by two, splitting sample pairs with vnsra               default
``gemm_fwd``                FP16 forward GEMM of a 24 to 32 layer on a batch of 32, with bias (figure)   one-cycle memory
``gemm_bwd``                FP16 transposed backward GEMM of the same layer (figure)                     one-cycle memory
``gemm_fwd_stop``           ``gemm_fwd`` with stops after 4 % of the accepted instructions, some of      one-cycle memory
                            them while a committed row load streams
``gemm_bwd_half``           ``gemm_bwd`` with the width toggling under the progress check                one-cycle memory,
                                                                                                         width toggling
``indexed_stream``          Eight back-to-back LMUL-8 indexed loads and stores at SEW 32, ordered and    one-cycle memory
                            unordered, with word offsets spread over 1 KiB (figure)
``strided_stream``          Sixteen back-to-back LMUL-2 strided loads and stores at SEW 32, eight        one-cycle memory
                            elements each, strides 12, 20, -8 and 36 (figure)
``reduce_empty_nan``        FP16 sum, min and max reductions with every element masked off and a NaN     width toggling
                            or signaling NaN in vs1[0] at LMUL 1, 2 and 8, sums with two active
                            elements, vl 0, then a mask compare into one result and a ``vs8r.v``
                            from an odd base. ``vfredmin`` and ``vfredmax`` at e16, m2 for vl 1 to
                            16 with no active element, then with one, over signaling and quiet NaNs
                            with payloads, infinities, zeros and ordinary values in vs1[0], each
                            read back with ``vfmv.f.s`` and fflags
``half_toggle_fma``         ``vfmacc.vf`` and a ``vfmul.vv`` that reads its result, at e16, m8 and vl    one-cycle memory,
                            64, with three changes of ``i_half_req`` on consecutive cycles (gaps 1,1)    width patterns
                            at every offset from 1 to 96 cycles after the ``vsetvli``, from both widths
``half_toggle_fma_21``      The same with gaps of 2 and 1 cycles                                         one-cycle memory,
                                                                                                         width patterns
``half_toggle_fma_12``      The same with gaps of 1 and 2 cycles                                         one-cycle memory,
                                                                                                         width patterns
``half_toggle_mix``         A load, ``vfmacc.vf``, ``vmacc.vv``, ``vadd.vv``, ``vfredosum``,             one-cycle memory,
                            ``vfredusum``, ``vfredmin``, ``vfredmax``, ``vredsum``, ``vrgather.vv`` and  width patterns
                            a store at e16, m2, with every reduction read back, under three changes on
                            consecutive cycles at every second offset from 1 to 219 cycles
``half_toggle_mix_21``      The same with gaps of 2 and 1 cycles                                         one-cycle memory,
                                                                                                         width patterns
``half_toggle_mix_12``      The same with gaps of 1 and 2 cycles                                         one-cycle memory,
                                                                                                         width patterns
``half_toggle_mix_random``  ``half_toggle_mix`` with random bursts of fast changes as well (``HALF=3``)  default, width
                                                                                                         patterns, bursts
``stop_ff_vl``              Stops at offsets 1 to 40 of the block vsetvli (vl 2), vrgatherei16.vv,       stop sweep
                            vsbc.vvm, vsmul.vv, vssra.vv, vsetivli (vl 31), vle32ff.v, at e16 m4, at
                            e32 m1, and with vxrm and frm written before the vsetivli. vl, vtype,
                            vstart, vxrm and frm are checked after every stop that removes the load
``stop_ff_trim``            The same with vl 28 at e8 m2, vredsum.vs or vadd.vv, and a vle8ff.v          stop sweep, deny
                            that the PMP trims to 5                                                      0xA040-0xA07F
``stop_ff_misalign``        Stops at offsets 1 to 40 of blocks whose e16 vle16ff.v is trimmed from 16    stop sweep, also
                            to 5 by a misaligned element, checked as ``stop_ff_trim``                    half width and
                                                                                                         switch
``ff_removed``              vle32ff.v removed by the trap of an older byte load at element 1 to 24,      one-cycle memory,
                            and vle8ff.v trimmed at element 1 to 24 ahead of a killed vsetvli, with      deny 0xA040-0xA07F
                            vl read after each
``stop_commit_ff``          Stops at offsets 1 to 56 (vl 29, m2) and 1 to 156 (vl 128, m8) after a       stop sweep, deny
                            masked vle8ff.v whose range check fails because masked-off elements 6 to 9   0xA040-0xA043
                            lie on the denied word, past its acknowledge, every stop within 24 cycles
``stop_commit_access``      The same for masked unit-stride, strided (stride 3) and indexed loads and    stop sweep, deny
                            stores                                                                       0xA040-0xA043
``illegal_pending``         vse64.v, vse32.v, vle64.v and vle32.v at e8 m8, alone and behind legal       resolve after 6
                            stores and loads, with the pending outputs high up to each trap report       cycles
``misaligned_masked``       ``vle16.v``, ``vle16ff.v``, ``vse16.v``, ``vle32.v`` and ``vse32.v`` from    default, no kills
                            an odd base with every element masked off, and e16 ones from vstart 3 with
                            only elements 0 to 2 active, none with a check. Aligned ``vle16.v`` and
                            ``vse16.v`` and odd-base ``vlse16.v`` and ``vsse16.v``, every element
                            masked off, each with its one range check
==========================  ===========================================================================  ===================

The default settings are a resolve delay of 0 to 4 cycles, 10 % kills, 5 % issue bubbles, a grant delay of 0 to 3
cycles (half of them 0) and a latency of 1 to 4 cycles. One-cycle memory grants every request in its request cycle,
answers one cycle later, and has no kills. Long delays are grants of 0 to 6 cycles and latencies of 1 to 8 cycles,
and slow responses are grants of 0 to 2 cycles and latencies of 4 to 8 cycles, both without random kills. Removed
resolves and kills use a resolve delay of up to 12 cycles, so that younger instructions are still unresolved at a
trap. Width patterns are the ``TB_HALF`` patterns of section 1.3, one per block, with every resolve in the cycle
after acceptance. Each block of the ``half_toggle`` programs ends with a ``csrr`` of fflags and a scalar
instruction, as in the stop sweeps, so an offset always meets the same cycle of its block. Every offset is used
twice, so that a pattern of three changes starts once from each width. A stop sweep has the settings of section
1.4.1 (one-cycle memory, every resolve in the cycle after acceptance) and one ``TB_STOP`` hint per block, and every
hint must give a stop and a state check. The ``ff_removed`` test also resolves in the cycle after acceptance.
``illegal_pending`` resolves every instruction six cycles after its acceptance, with no kills or issue bubbles.

The GEMM kernels hold four LMUL-4 accumulators (v16 to v28, four output rows) and stream rows of the other
operand through v0 and v4 in turn, each row multiplied into all four accumulators with ``vfmacc.vf``. Every access
is a whole LMUL-4 row at e16, and vtype does not change inside the kernel. The next row is loaded with one
``vle16.v`` placed after the first multiply-add of the current row, and each block ends with one ``vse16.v`` per
accumulator. Every scalar instruction waits for the acknowledge of all older vector instructions, so the 32
``flh`` of eight rows and the 8 row pointers of the next eight rows form one group. The forward kernel streams the
weight rows with the inputs as scalars and starts every block from the bias, and the backward kernel streams the
feature-major output gradient with the weights as scalars and starts every block with ``vfmul.vf``.

3.1 Random regression
---------------------

``make test-random`` runs random programs with the default settings and random toggling of ``i_half_req``. The
run groups are listed in the table below.

=======================  ===============================  =====================================================
Run                      Seeds                            Program and settings
=======================  ===============================  =====================================================
``random-N``             1 to 40, 130 (``GEN_SEEDS``)     Legal programs of the drawn length
``random-illegal-N``     21 to 40                         10 % illegal arithmetic, stepped over by the
                         (``GEN_ILLEGAL_SEEDS``)          program's own trap handler
``random-trap-N``        1001 to 1060                     20 % illegal arithmetic and memory faults on 60 % of
                         (``GEN_TRAP_SEEDS``)             the accesses (``GEN_FAULTS=60``), 400 vector
                                                          instructions
``random-long-N``        1 to 8, 12, 36, 53, 130          Legal programs of 1000 vector instructions
                         (``GEN_STOP_SEEDS``)
``random-stop-N``        ``GEN_STOP_SEEDS``               The same programs with stops (``STOP_PCT=4``), whose
                                                          final memory must equal that of ``random-long-N``
``random-latency-N``     41 to 46                         Stops after 25 % of the accepted instructions with
                         (``GEN_LATENCY_SEEDS``)          one-cycle memory, latency at most 24 cycles
``random-nofault-N``     ``GEN_FAULT_SEEDS`` and          Programs with memory faults on 10 % of the accesses
                         ``GEN_RESET_SEEDS``              (``GEN_FAULTS=10``) and 5 % illegal arithmetic, with
                                                          the fault hints off (``FAULTS_OFF``)
``random-fault-N``       401 to 410                       The same programs with the fault hints on, whose
                         (``GEN_FAULT_SEEDS``)            final memory must equal that of ``random-nofault-N``
``random-trim-N``        501 to 506                       Every fault-only-first load trimmed
                         (``GEN_TRIM_SEEDS``)             (``GEN_TRIMS=100``), 5 % of the accesses with an error
                                                          response, 5 % illegal arithmetic
``random-reset-N``       201 to 224                       The fault programs with six random resets and stops
                         (``GEN_RESET_SEEDS``)            (``RESETS=6``, ``STOP_PCT=4``), whose final memory
                                                          must equal that of ``random-nofault-N``
``random-reset-trim-N``  ``GEN_RESET_SEEDS``              The trim programs with six random resets and stops
``random-fp-nofault-N``  6001 and 6002                    The ``random-nofault-N`` settings with FP16 on 50 %
                         (``GEN_FP_NOFAULT_SEEDS``)       of the arithmetic (``GEN_FP=50``)
``random-sparse-N``      701 to 704                       Sparse masks on half of the accesses
                         (``GEN_PROGRESS_SEEDS``)         (``GEN_SPARSE=50``, ``GEN_MODES=60``) in programs of
                                                          300 vector instructions without multiplies, divides,
                                                          FP16 and permutations
``random-progress-N``    ``GEN_PROGRESS_SEEDS``           The same programs with a stop 40 cycles after every
                                                          resume (``STOP_EVERY=40``), whose final memory must
                                                          equal that of ``random-sparse-N``
``random-all-N``         801 to 804                       Multiplies and divides, FP16 and permutations on
                         (``GEN_RESTART_SEEDS``)          25 % of the arithmetic each (``GEN_MUL=25``,
                                                          ``GEN_FP=25``, ``GEN_PERM=25``) in programs of 300
                                                          vector instructions
``random-restart-N``     ``GEN_RESTART_SEEDS``            The same programs with a stop 220 cycles after every
                                                          resume (``STOP_EVERY=220``), whose final memory must
                                                          equal that of ``random-all-N``
=======================  ===============================  =====================================================

Every run uses the default settings of section 3, so kills, resolve delays, issue bubbles, grant delays, response
latencies and width toggling are on together with the stops, faults and resets of its group, except in the
latency runs.

The progress group leaves out divides, FP16 and permutations because a divide group, an FP16 reduction and
``vcompress`` start again from the beginning after a stop (interface specification, section 4), and at the
larger LMULs they take longer than 40 cycles, so they can never finish under ``STOP_EVERY=40``. With permutations in, 3
of 40 seeds ended on a ``vcompress.vm`` that restarted at every stop. Before the load-store unit counted stepped
masked-off elements, 18 of the 40 progress runs of seeds 701 to 740 (the group in ``make regress``) ended on a
masked strided or indexed store that restarted from its own vstart at every stop. On the current design seed 701
passes, and the 40 progress runs and 40 sparse runs of that range passed on the load-store unit's branch before
the merge.

The restart group keeps every instruction class and stops at the interval of the directed tests of section 3.6,
which is above the longest stop-free interval that any restart from element zero was measured to need. Over seeds
801 to 840 (the group in ``make regress``) every run passes, with 20 to 67 stops per run.

Memory faults are placed by the generator as hints (``slti x0, x0, 0x300 + 32 k + s``, no-ops on any core) in
front of a share of the loads and stores. A hint waits until nothing is in flight and ``o_idle`` is high, so the
block and the reference model see the same regions for every access, then takes the footprint of the access
behind it from the reference model (body elements, addresses and mask) and sets the fault of kind k, with s
choosing the element. The kinds are listed in the table below.

====  ====================  ====================================================================================
k     Share                 Fault
====  ====================  ====================================================================================
0     ``GEN_FAULTS``        PMP deny region over every active element, so the first one faults
1     ``GEN_FAULTS``        PMP deny region over one later active element, found by the element checks
2     ``GEN_FAULTS``        x[rs1] presented 1 to EEW-1 bytes off, so the first active element is misaligned
                            (EEW 16 and 32, a deny region at EEW 8)
3     ``GEN_TRIMS``         Fault-only-first load: deny region over a later active element, or a misaligned
                            base when element 0 is not active, so vl is trimmed
4     ``GEN_BUS_ERR``       Error-response region over the words of one active element
====  ====================  ====================================================================================

The shares are percentages of the loads and stores (``GEN_TRIMS`` of the fault-only-first loads). Kind 2 is half
of the ``GEN_FAULTS`` faults of accesses with wider elements, and kinds 0 and 1 share the rest. Kinds 0 to 2
fault a fault-only-first load only on element 0, because a later fault trims vl, which no handler can undo. Every
access mode is drawn: unit-stride, strided, indexed (ordered and unordered), fault-only-first, masked,
whole-register and mask accesses.

With any share above 0 the core model runs its own trap handler. After the state check at the trap it steps over
an illegal instruction, and for a memory fault it lifts the deny region or presents x[rs1] unchanged again, then
fetches the faulting instruction, which resumes from the vstart of the trap. A fault that no hint set is an error. A
run with ``GEN_FAULTS`` only must end with the memory of the same seed and plusargs run with ``+FAULTS_OFF``, which
makes the hints no-ops. Trims and error responses change the result, so those runs are checked against the
reference model alone.

Every run prints one ``TALLY traps:`` line with the traps by cause (``illegal``, ``load-misaligned``,
``load-fault``, ``store-misaligned``, ``store-fault``), ``bus-error`` strobes, ``fof-trim`` loads, the
instructions ``compared``, the ``trap-checks`` done, the faults ``repaired`` and the fault ``hints``, as name and
number pairs for the regression totals.

The runs go through make in parallel (``GEN_JOBS``, by default the number of processors), and the runner prints a
``PASS``, ``FAIL`` or ``KNOWN`` line per run in the order of the table. It then adds up the totals listed in the
table below over the logs of every run, prints each as a ``FIGURE`` line and gives each a verdict line of its own,
so a total below its target fails like a run does.

====================  ===================================================  ===========================================
Verdict               Total                                                Target
====================  ===================================================  ===========================================
``random-traps``      Trap reports by cause, from the ``TALLY`` lines      2,000, and at least 100 for each of the
                                                                           causes 2, 4, 5, 6 and 7
``random-stops``      Stops with one-cycle grants, and the worst latency   1,000 stops, latency at most 24 cycles
                      among them
``random-resets``     Resets in traffic, by state                          200, each aimed state hit at least once
``random-compared``   Acknowledges and trap reports of program             50,000
                      instructions compared with the reference model,
                      state-check instructions not counted
``random-errors``     Error responses of the memory responder              100
====================  ===================================================  ===========================================

A last ``FIGURE`` line gives the number of runs and the wall-clock time. The share of CI planned for the runner is
about 8 minutes.

``make regress`` runs the same groups with ten times the seeds (``GEN_SCALE=10``) into ``build/regress``. It is not
part of CI. Its last run was made on the current RTL, with the progress groups and the restart groups of sections
3.5 and 3.6. The figures are listed in the table below.

====================  ========================================================================================
Total                 ``make regress``, 2,558 runs, current RTL
====================  ========================================================================================
Traps                 67,620: illegal 38,352, load-misaligned 5,949, load-fault 13,489, store-misaligned 2,441,
                      store-fault 7,389
Stops                 29,226 with one-cycle grants, worst latency 17 cycles
Resets                2,880 in traffic: store outstanding 707, load outstanding 655, stop 649, width switch 740,
                      fof trim 241
Compared              1,634,772 program instructions
Error responses       4,519
Width switches        485,247 under random traffic, worst 3 cycles to take effect
Runs                  2,558, every one passing (2,563 verdicts with the totals), in 1,677 s of wall-clock time on
                      8 jobs
====================  ========================================================================================

An earlier run, on the RTL with the fixes DR-18 and DR-19 and before the load read-ahead, is listed in the table
below. Its trim groups drew no error response because of a generator fault that has since been fixed.

====================  ========================================================================================
Total                 ``make regress``, 2,378 runs, RTL with the fixes DR-18 and DR-19
====================  ========================================================================================
Traps                 67,237: illegal 37,861, load-misaligned 5,950, load-fault 13,568, store-misaligned 2,438,
                      store-fault 7,420
Stops                 27,615 with one-cycle grants, worst latency 24 cycles
Resets                2,880 in traffic: store outstanding 751, load outstanding 610, stop 666, width switch 714,
                      fof trim 245
Compared              1,566,312 program instructions
Runs                  2,378, every one passing, in 4,481 s of wall-clock time on 3 jobs with other work running
====================  ========================================================================================

An earlier, partial run on an older RTL ended ``random-nofault-334`` with two data bytes wrong (0xFF in place of 0x0F
at 0x82A3 and of 0x7E at 0x82A4). They are element 0 of v27, written by a ``vfredusum.vs`` at e16 with vl 18, every
element masked off and the NaN 0xFFFC in vs1[0]. The block wrote vs1[0] unchanged, whereas the reference model of
that time wrote the canonical NaN 0x7E00, because the rule for a sum without an active element (architecture
specification, section 5.4) was not yet stated. A ``vmsgtu.vx`` then set mask bits 0 to 3 of v27, and a
``vs8r.v`` stored it. With the present reference model the same RTL passes that seed, so the block was right. The
directed test ``reduce_empty_nan`` and the ``random-fp-nofault-N`` group cover such reductions.

``make random-report`` prints the verdicts and totals of the runs already in ``GEN_BUILD`` again, with
the known-failure list as it is now, and counts a run without an outcome as failed.

The totals measured on the current design by ``make test-random`` in the last CI run are listed in the table below.

====================  ========================================================================================
Total                 ``make test-random``
====================  ========================================================================================
Traps                 7,062: illegal 3,837, load-misaligned 672, load-fault 1,503, store-misaligned 262,
                      store-fault 788
Stops                 4,598 with one-cycle grants, worst latency 16 cycles
Resets in traffic     288: store outstanding 67, load outstanding 67, stop 65, width switch 82, fault-only-first
                      trim 26
Compared              193,399 program instructions
Error responses       504
Runs                  287, every one passing, in 153 s of wall-clock time on 8 jobs
====================  ========================================================================================

3.2 Reference-simulator comparison
----------------------------------

``make test-spike`` checks the reference model against Spike commit by commit. The testbench writes a commit log
from the reference model at every acknowledge and every scalar instruction (``+COMMIT_LOG=file``), together with
the start image of the run. ``dv/spike/chv_spike.py`` runs the image on Spike (``--log-commits``, ISA
``rv32im_zicsr_zve32x_zvl128b``) with the code moved to 0x80000000 and compares pc, instruction, x registers,
vector registers, memory bytes and vector CSRs of every commit. Testbench hints are dropped from the Spike log,
and an x value that is a code address is compared after the move.

The directed programs that run unchanged on Spike are compared, which leaves out programs with kills, resets, PMP
or error regions, arithmetic from a nonzero vstart (which Spike refuses), FP16 (Spike runs without F) and
segment accesses, which Spike executes and this release traps. The compared programs are ``add_basic``,
``chain``, ``sew_chain``, ``widen_overlap``, ``mem_order``, ``stream``, ``int_sew8``, ``int_sew16``,
``int_sew32``, ``fixp_vxrm``, ``mul_div``, ``fir`` and ``decimate`` (``DV_PROGRAMS``). Random programs are
compared for seeds 101 to 105 (``GEN_SPIKE_SEEDS``), generated with ``+GEN_SPIKE``, which keeps nonzero vstart to
loads and stores, leaves out FP16 and doubles the share of multiply, divide and ``vsmul`` instructions (30 % of
the arithmetic unless ``+GEN_MUL`` sets it). The check passes only if the testbench run itself passes as well.

3.3 FP16 GEMM reference
-----------------------

The outputs of ``gemm_fwd`` and ``gemm_bwd`` are also checked against SoftFloat directly, outside the reference
model. ``dv/model/fp16/gemm_ref.py`` reads the operands from the program image, finds them by the kernel's data
symbols and computes every output as one accumulator in the kernel's order, with one rounding per fused
multiply-add (``softfloatpy``, round to nearest even). The operations of each layer are listed in the table below.

==========  ==================================  ===============================================================
Layer       Output                              Accumulation of each output, k in increasing order
==========  ==================================  ===============================================================
Forward     Y[32][32] = X[32][24] W[24][32]     Starts from the bias b[j], then fma(X[n][k], W[k][j], acc) for
            + b                                 k = 0 to 23
Backward    dX^T[24][32] = W[24][32] dY^T       Starts from the product dY^T[0][n] W[i][0], then
            [32][32]                            fma(W[i][k], dY^T[k][n], acc) for k = 1 to 31
==========  ==================================  ===============================================================

The test target runs the testbench with ``+IMAGE_OUT=`` and compares every output half and the fflags word that
the kernel stores after it with the final image, bit for bit. A mismatch, a missing image or a missing symbol
fails the test. Accumulating in reverse order changes 782 of the 1024 forward outputs, so the check does
depend on the order.

3.4 Read-ahead tests
--------------------

The tests of this section hold a load back from its write permission, so that a load-store unit that reads ahead
sends its reads while the load may still be removed. Most of them place an unsigned divide at SEW 32 ahead of the
load, because a divide commits only once it is done and so keeps every younger instruction uncommitted for about 150
cycles. Expected values come from the reference model as in every other test. The request watch
(``chv_tb_request_watch``), which is bound into the testbench top, adds the checks listed in the table below when
their plusargs are given.

================================  ================================================================================
Plusarg                           Check
================================  ================================================================================
``+QUIET_LO=h``, ``+QUIET_HI=h``  No granted request touches a word of the region. Tests place there only words of
                                  killed accesses, of masked-off elements and of elements past a fault.
``+CHECK_DENIED``                 No granted request enables a byte that a PMP deny region covers
``+BUS_ERR_EXPECT=n``             Exactly n bus-error strobes in the run, one for every error word of a load that
                                  completes and none for a load that is removed
``+TRAP_QUIET=n``                 No request starts in the n cycles after a trap report or stop done, when only a
                                  load that they removed could send one. Tests use it only where no older store
                                  streams at a trap.
``+REQUEST_TRACE``                Prints every granted request with its cycle
================================  ================================================================================

The tests are listed in the table below. Long grants are grants of 0 to 3 cycles (30 % of them 0) and latencies
of 1 to 6 cycles, without random kills.

=========================  ===============================================================  =======================
Test                       Checks                                                           Settings
=========================  ===============================================================  =======================
``ahead_stop``             Stops while an LMUL-8 load streams, while a load waits behind    one-cycle memory, 2
                           a divide that the stop halts, around the end of the divide,      quiet cycles
                           where the load becomes the restart candidate, and around the
                           end of a gather that holds a byte load from vstart 5 on its
                           write limit
``ahead_stop_half``        The same with the width toggling                                 one-cycle memory,
                                                                                            width toggling, 2 quiet
                                                                                            cycles
``ahead_stop_slow``        The same with late grants, so that a stop can remove a load      long grants, 2 quiet
                           whose read waits for its grant                                   cycles
``ahead_trap``             Older faults while a younger load waits: first element,          slow responses, deny
                           misaligned base, strided store at element 4, indexed load at     0xA040-0xA07F and
                           element 3, illegal instruction. A load that fails its range      0xA143, quiet
                           check and faults at element 8, and a byte load that faults at    0xA144-0xA147, 2
                           element 11 while the two elements behind it pass their checks    quiet cycles
``ahead_bus_err``          Error responses on loads that wait behind a divide: whole        one-cycle memory, error
                           words, bytes from an odd base, masked-off elements over the      0xA100-0xA10F, 7
                           error words                                                      strobes
``ahead_bus_err_removed``  A load over the error words removed by an older misaligned       one-cycle memory, error
                           load and by a stop, each run once more afterwards                0xA100-0xA10F, 8
                                                                                            strobes, 2 quiet cycles
``ahead_order``            Vector stores before and after a load of the same words, with    default, quiet
                           the older store ahead of and behind the divide, stores of parts  0xA0C0-0xA0C3
                           of words, and a mask that a masked load reads, written behind
                           the divide
``ahead_kill``             Kills of loads and stores behind a load that waits and behind a  one-cycle memory,
                           load that streams, and of the load behind the divide itself      resolve delay up to 8,
                                                                                            quiet 0xA200-0xA2FF
``ahead_bound``            Streaming byte, halfword and whole-register loads from bases 1   one-cycle memory,
                           to 3 bytes off, from vstart 5, masked and with a tail, each      width toggling
                           behind older work that holds its write limit, under the
                           progress check of the work bound
``ahead_halt``             Byte loads from vstart 5 behind gathers that hold their write    one-cycle memory, stops
                           limit, with stops after 35 % of the accepted instructions, so    after 35 % (delay up
                           that some halt a load with words read ahead and none written     to 24), 2 quiet cycles
=========================  ===============================================================  =======================

The results on the design without read-ahead, where a load sends no request before its write permission, and on
the load-store branch that reads ahead, merged with these tests, are listed in the table below. Both were run with
``make test-top`` on seeds 1 and 2, and the tests that depend most on timing (``ahead_trap``,
``ahead_bus_err_removed`` and ``ahead_stop_slow``) also on seeds 3 to 12 on the branch that reads ahead.

========================  ===========================================================================================
Design                    Result
========================  ===========================================================================================
Without read-ahead        Every read-ahead test passes, also on the Verilator build (``make test-top-vl``)
With read-ahead           Every read-ahead test passes. Before the fix of the removal cycle, ``ahead_trap`` and
                          ``ahead_bus_err_removed`` failed on the quiet check, because a removed load started a read in
                          the cycle after the trap report.
========================  ===========================================================================================

3.5 Forward progress under frequent stops
-----------------------------------------

A halted access that has its write permission counts the masked-off elements that it has stepped as done
(interface specification, section 4), so an access whose mask is mostly clear still finishes when stops come
faster than it can complete. The tests of this section run 128-element accesses at e8 with LMUL 8 under
``STOP_EVERY``, with one-cycle memory and the progress check of the work bound. Each program loads v0 with no
active element, then with one in 16 (elements 12, 28 and so on) and then with one in 64 (elements 42 and 106),
and under each mask runs a load and then a store and dumps the loaded register. Every test must finish within the
watchdog of 200,000 cycles and match the reference model at every state check and at the end.

The programs are listed in the table below.

====================  =====================================================================================
Program               Accesses
====================  =====================================================================================
``progress_strided``  ``vlse8.v`` with a stride of -7 bytes and ``vsse8.v`` with a stride of 5 bytes
``progress_indexed``  ``vluxei8.v`` and ``vsuxei8.v``, ``vloxei8.v`` and ``vsoxei8.v``, ``vloxei8.v`` and
                      ``vsuxei8.v``, with distinct even byte offsets below 256 in scattered order
``progress_unit``     ``vle8.v`` and ``vse8.v``, from aligned bases, then from odd bases
====================  =====================================================================================

Each program runs with a stop every 40 cycles (``_40``) and every 30 cycles (``_30``), and ``progress_strided``
also at half width with a stop every 40 cycles (``progress_strided_half``). ``make test-progress`` runs these seven
tests, which are also part of ``make test-top``. Every test passes on the current design with both seeds. The
figures of seed 1, measured by ``make test-progress``, are listed in the table below. A restart without progress
is one whose restart element equals the instruction's own vstart, and no instruction restarted that way twice in a
row.

=========================  ======  ===================  ============================
Test                       Stops   Partial restarts     Restarts without progress
=========================  ======  ===================  ============================
``progress_strided_40``    45      37                   4
``progress_strided_30``    74      65                   6
``progress_strided_half``  45      37                   4
``progress_indexed_40``    43      40                   2
``progress_indexed_30``    67      58                   8
``progress_unit_40``       17      10                   6
``progress_unit_30``       25      18                   6
=========================  ======  ===================  ============================

Before the load-store unit counted stepped masked-off elements, every store with v0 zero in these programs
restarted from element 0 at every stop until the watchdog, except in ``progress_unit_40``. Random programs with
sparse masks under frequent stops are the ``random-progress-N`` group of section 3.1.

3.6 Restarts from element zero under periodic stops
---------------------------------------------------

A reduction, ``vcompress``, ``viota``, ``vmsbf``, ``vmsif``, ``vmsof``, ``vcpop`` or ``vfirst`` that is the restart
candidate of a stop is removed and starts again from element zero, and a divide group in progress is abandoned
whole (interface specification, section 4). Such an instruction completes only when the stops leave it a long enough
stop-free interval. The tests of this section measure that interval for every class, and run every class under
stops at a fixed interval above the worst of them.

Each program runs its class at LMUL 8 with the most elements (128 at e8, 64 at e16 and 32 at e32). An instruction that
takes a mask runs unmasked, masked by the v0 that the start-up code loads, and masked with every element active. The
body is repeated, so that the stops land inside the class several times, and no program contains a vector store. The
programs are listed in the table below.

=============================  ======================================================================================
Program                        Instructions
=============================  ======================================================================================
``progress_restart_redint``    ``vredsum``, ``vredmaxu``, ``vredmax``, ``vredminu``, ``vredmin``, ``vredand``,
                               ``vredor`` and ``vredxor`` at e8, e16 and e32, ``vwredsumu`` and ``vwredsum`` at e8
                               and e16, four passes
``progress_restart_fusum``     ``vfredusum.vs`` at e16, three passes
``progress_restart_fosum``     ``vfredosum.vs`` at e16, three passes
``progress_restart_fminmax``   ``vfredmin.vs`` and ``vfredmax.vs`` at e16, three passes
``progress_restart_compress``  ``vcompress.vm`` at e8, e16 and e32 with loaded selectors, every element selected
                               and none selected, six passes
``progress_restart_iota``      ``viota.m`` at e8, e16 and e32, also with every source bit set, six passes
``progress_restart_scan``      ``vmsbf.m``, ``vmsif.m``, ``vmsof.m``, ``vcpop.m`` and ``vfirst.m`` over 128 mask
                               bits, with loaded sources and with sources without a set bit, 16 passes
``progress_restart_div8``      ``vdivu.vv``, ``vdiv.vv``, ``vremu.vv`` and ``vrem.vv`` at e8, one pass
``progress_restart_div16``     The same at e16
``progress_restart_div32``     The same at e32
=============================  ======================================================================================

``make restart-sweep`` finds the smallest ``STOP_EVERY`` at which a program still finishes within the watchdog of
200,000 cycles. Every program runs at full width and at half width (``HALF=1``, tests named with ``_half``), with
one-cycle memory, on seeds 1 and 2. The sweep bisects between 2000 cycles, which must finish, and zero, prints a
``FIGURE restart-interval`` line for every test and seed and then the worst of them, and fails if a run ends on
anything but the watchdog. The interval counts from the cycle in which the core model runs the program again
(section 1.4), so it covers the reissue of the restart candidate. The bisection assumes that a longer interval
never hurts. On seed 1, each interval from the figure up to 30 cycles above it was also run, and every one
finished.

The figures measured on the current design are listed in the table below. Both seeds give the same figure except
for ``vcompress``, which needs one cycle more on seed 2. The instruction named is the one that restarts at every
stop one cycle below the figure.

==================  ===========  ===========  ==================================================================
Class               Full width   Half width   Longest case
==================  ===========  ===========  ==================================================================
Integer reductions  71           136          ``vwredsumu.vs`` of 128 elements at e8 (full width), of 64
                                              elements at e16 (half width)
FP16 unordered sum  116          116          ``vfredusum.vs`` of 64 elements, unmasked
FP16 ordered sum    198          198          ``vfredosum.vs`` of 64 elements, unmasked
FP16 min and max    100          100          ``vfredmin.vs`` of 64 elements, unmasked
``vcompress``       57           57           ``vcompress.vm`` of 128 elements at e8 with none selected
``viota``           35           35           ``viota.m`` of 128 elements at e8, unmasked
Mask scans          11 or less   11 or less   Below 11 cycles the start-up ``vl8re32.v`` makes no progress, so
                                              the scans were never reached
Divides at e8       46           46           ``vdivu.vv`` of 128 elements, unmasked
Divides at e16      42           42           ``vdivu.vv`` of 64 elements, unmasked
Divides at e32      40           40           ``vdivu.vv`` of 32 elements, unmasked
==================  ===========  ===========  ==================================================================

The worst figure is 198 cycles, for ``vfredosum.vs``. A divide keeps the elements of its finished groups at a halt,
so it advances whenever the interval covers one group, which takes about 40 cycles at every SEW. Note that the
integer reductions need about twice the interval at half width, while the FP16 reductions run in lane 0 at both
widths and need the same.

The tests ``progress_restart_CLASS`` and ``progress_restart_CLASS_half`` run every program under
``STOP_EVERY=220``, which is the worst figure plus a margin of 22 cycles (about 10 %), with one-cycle memory. Every
test must finish within the watchdog and match the reference model at every state check and at the end.
``make test-progress-restart`` runs these 20 tests, which are also part of ``make test-top``. On the current design
every one passes on both seeds, with 6 to 40 stops per run. Random programs with every class under the same
interval are the ``random-restart-N`` group of section 3.1.

4. Figures
==========

The figures are printed by ``make test-top`` as ``FIGURE`` lines. The chain figure is measured at the
register-file grant events inside ``chv_top`` (``rd_evt`` and ``wr_evt``, one per unit, valid when the grant is
given), because the commit rule holds the consumer's acknowledge until the older producer is committed. Every
other figure is measured at the ports by the meter, and only traffic in the data area (0x8000 to 0xDFFF) is
counted, which leaves out the start-up loads and the end-of-test stores.

The figures and their pass conditions are listed in the table below.

==========  ==============================================================================  ==========================
Figure      Measurement                                                                     Pass condition
==========  ==============================================================================  ==========================
Chain       First cycle in which the integer unit (``UNIT_ALU``) is granted a read of an    Lead above 0 cycles
            EG of v8 to v15 (EG 32 to 63) after the marked vadd.vv is accepted, and last
            cycle in which the load-store unit (``UNIT_LSU``) is granted a write into that
            range. The lead is the second minus the first.
Chain port  Acknowledge of the marked vadd.vv against the last load response of its         Information only
            producer, and the first store request after that response
Stream      Longest run of read grants in consecutive cycles, and read grants per cycle     Run of at least 24 words
            from the first to the last read grant
Work        First store request of the vse32 after the acknowledge of the marked vle32      At most 20 cycles (work
            in ``work_war``                                                                 bound 16, store read and
                                                                                            request 4)
Stop        Latency from ``i_stop_req`` to ``o_stop_done``, worst of a run                  At most 24 cycles with
                                                                                            one-cycle grants
FMA         FP16 multiply-adds and multiplies (elements from vstart to vl) acknowledged     At least 1.6 per cycle
            between the span hints, divided by the cycles of the span                       (peak 2)
Elements    Data-area requests between the span hints, divided by the cycles from the       At least 0.9 per cycle
            first to the last of them. Every SEW-32 element of the stream tests is one
            word request.
==========  ==============================================================================  ==========================

In the stream tests a scalar store stands before ``TB_SPAN_BEGIN``. It waits until the index load is done, so the
span holds the measured accesses alone. The element figure of the same programs with unit-stride accesses in place
of the indexed and strided ones is 0.985 and 0.941 per cycle, which shows that the port and the switch between
accesses allow the pass condition.

The figures measured on the current design by ``make test-top`` and ``make test-random`` are listed in the table
below.

==========  ====================================================================================================
Figure      Result (seed 1)
==========  ====================================================================================================
Chain       First consumer read at cycle 191, last producer write at 219, lead 28 cycles
Chain port  Acknowledge 28 cycles after the last load response, first store request 32 cycles after it
Stream      128 read grants in 128 cycles, longest run 128 words
Work        5 cycles
Stop        12 cycles in ``stop_masked``, 17 cycles over the 4699 stops with one-cycle grants of ``make
            test-random`` (26 cycles in ``stop_indexed`` with long delays)
FMA         1.612 per cycle in ``gemm_fwd`` (24576 in 15241 cycles), 1.694 in ``gemm_bwd`` (24576 in 14511 cycles)
Elements    0.905 per cycle in ``indexed_stream`` (256 in 283 cycles), 0.643 in ``strided_stream`` (128 in 199
            cycles)
==========  ====================================================================================================

5. Cover points
===============

5.1 Functional cover points
---------------------------

The functional cover points are the covergroups of ``chv_tb_cov`` (``dv/tb/chv_tb_cov.svh``). The environment
samples them every cycle at the falling edge, before the core model takes the outputs, from the ports, the core
model's window of unacknowledged instructions and the reference model. Nothing inside the block is probed. At an
acknowledge or a trap report the reference model has executed every older instruction, so its vtype and vstart
are those in effect for the reported instruction. Verilator counts the bins with ``--coverage-user``, and every
bin must be hit in the merged data of ``make coverage`` (section 9).

The class of an instruction is decoded from its word after the unit that executes it, as listed in the table
below.

===========  =======================================================================================
Class        Instructions
===========  =======================================================================================
``alu``      Integer and fixed-point arithmetic, compares, reductions, mask logic, extensions
``mul``      Multiplies, multiply-adds, divides and remainders, widening multiplies, ``vsmul``
``fp``       FP16 arithmetic, compares, conversions and reductions
``perm``     Slides, gathers, ``vcompress``, merges and moves, ``vmv<nr>r.v``, mask scans, ``vid``,
             and the FP16 moves and slides
``load``     LOAD-FP with a vector width, by access mode
``store``    STORE-FP with a vector width, by access mode
===========  =======================================================================================

A unit is busy when an unacknowledged instruction of its class is in the core model's window, and the load-store
unit is also busy while ``o_vaccess_pending`` is high. An acknowledged arithmetic instruction that is still
running is not counted. The element of a trap is the first when ``o_report_vstart`` equals the vstart at issue,
and a later one when it is above it.

The covergroups are listed in the table below.

==================  ==================================  ==========================================================
Covergroup          Sampled at                          Bins
==================  ==================================  ==========================================================
``cg_shape``        Acknowledge of an ``alu``,          Class crossed with the SEW and LMUL in effect: e8 at mf4
                    ``mul``, ``perm``, ``load`` or      to m8, e16 at mf2 to m8, e32 at m1 to m8 (75 bins)
                    ``store`` instruction
``cg_fp_shape``     Acknowledge of an ``fp``            LMUL mf2, m1, m2, m4 and m8 (5 bins)
                    instruction at SEW 16
``cg_exec``         Acknowledge of an instruction of    Class crossed with masked (vm = 0) or unmasked, and class
                    the six classes                     crossed with vstart zero or nonzero (24 bins)
``cg_illegal``      Trap report with cause 2            Arithmetic, load, store and CSR instruction (4 bins)
``cg_access_trap``  Trap report with cause 4 to 7       Cause, access mode and element, as listed below (33 bins)
``cg_stop``         Rise of ``i_stop_req``              Every busy unit (alu, mul, fp, perm, lsu), or none
                                                        (6 bins)
``cg_width``        Change of ``o_half_active``         Every busy unit, or none (6 bins)
``cg_kill``         Kill outside the trap-report and    No store pending, store pending without a request
                    stop-done cycles                    outstanding, store with a request outstanding (3 bins)
``cg_reset``        First cycle of a reset in traffic   State of the cycle before: idle, arithmetic in flight,
                                                        load pending, store pending, memory request outstanding
                                                        (5 bins)
``cg_meter``        Cycle in which a meter counter      One bin per counter of section 5.2 that no other group
                    moves                               covers (19 bins)
==================  ==================================  ==========================================================

The bins of ``cg_access_trap`` are listed in the table below. A misaligned unit-stride or whole-register access
traps at its first element, because every element has the alignment of the base. Mask accesses and whole-register
stores move bytes (EEW 8) and are never misaligned. A fault-only-first load traps only at element 0.

==================  ====================================================  ====================================
Cause               First element                                         Later element
==================  ====================================================  ====================================
Load misaligned     unit-stride, strided, indexed, whole register,        strided, indexed
                    fault-only-first
Load fault          unit-stride, strided, indexed, whole register,        unit-stride, strided, indexed, whole
                    mask, fault-only-first                                register, mask
Store misaligned    unit-stride, strided, indexed                         strided, indexed
Store fault         unit-stride, strided, indexed, whole register, mask   unit-stride, strided, indexed, whole
                                                                          register, mask
==================  ====================================================  ====================================

5.2 Meter counters
------------------

The meter counts the events listed in the table below and prints them at the end of every run (``cover:`` lines).
Kills, resets, width changes and traps are bins of their own covergroups, and every other counter is a bin of
``cg_meter``.

=================================  ================================================================
Counter                            Event
=================================  ================================================================
zero-delay resolves                Resolve in the cycle after acceptance
resolve-and-ack                    Resolve of one instruction in the cycle of another's acknowledge
kills, kills-with-store            Kills, and kills while a vector store is pending
first-cycle issues                 Instruction presented in the first cycle after a reset
resets                             Resets in mid-traffic
reset-store-outstanding,           Resets that hit a granted write or read not yet answered
reset-load-outstanding
reset-stop, reset-width-switch,    Resets that hit a stop request, a width switch or a
reset-fof-trim                     fault-only-first trim (section 1.6)
zero-delay grants                  Grant in the request cycle
two-outstanding                    Grant that makes two requests outstanding
error responses                    Error responses sent
PMP checks, denied                 PMP checks, and checks answered with a deny
scalar loads held, stores held     Scalar accesses held by the status outputs
width changes                      Changes of ``o_half_active``
traps by cause                     Trap reports with cause 2, 4, 5, 6 and 7
stops                              Stops, with no restart, with the candidate finished during the
                                   stop, discarded and partial restart
restart-vstart-nonzero             Stops with a restart vstart above 0
state checks                       Architectural-state checks completed after a stop
resolves-of-removed                Resolves in a trap-report or stop-done cycle for a removed
                                   instruction
flag strobes, strobe-on-write      Scalar flag strobes, and strobes in the acknowledge cycle of an
                                   fflags or fcsr write
kills-with-request                 Kills while a vector store has a memory request outstanding
masked-progress                    Restarts of a masked unit-stride, strided or indexed load or store
                                   whose restart element lies above its issue vstart with every
                                   element in between masked off, by load or store and mode
=================================  ================================================================

The masked-progress counts are printed for every run and are not cover bins. On the current design every one of
them is above zero in ``make test-progress`` (seed 1), stores included, but no coverage run has yet shown each of
them hit, so they stay printed counts.

6. Known failures
=================

A test that fails on a fault of the block stays in the suite and is listed in ``dv/tests/known_failures.txt``,
one line per test with its name as the runner prints it and the reason. The runners print ``KNOWN name`` for a
listed test that fails and ``PASS name`` with a remark for a listed test that passes, which must then be taken
off the list. CI counts only ``FAIL`` lines, so listed failures do not fail CI, and they stay visible in every
run. The list is empty on the current design.

7. Running
==========

``make test-top`` builds every program, runs every test on seeds 1 and 2 (``TOP_SEEDS``), prints ``PASS name``,
``KNOWN name`` or ``FAIL name`` per test and a final count. ``make test-top-NAME`` runs one test, ``make
test-random`` and ``make test-spike`` run the regressions of sections 3.1 and 3.2, and ``make test-top-vl`` runs
the directed tests once on the Verilator build (``--binary --timing --assert``), where every test except
``add_basic_random_state`` runs and gives the same verdicts as the simulator. The random programs build and run
there too, but differ from the simulator's for the same seed because the random number streams differ. Logs are
kept in ``build/dv``, ``build/gen``, ``build/regress`` and ``build/spike``. One random run is repeated by deleting
``build/gen/NAME.verdict`` and making that file. The simulator command lines are in ``tools/``.

The plusargs of a run are listed in the table below.

=====================================  ==================================================================
Plusarg                                Meaning
=====================================  ==================================================================
``+PROG=file``                         Program image in Verilog hex
``+GEN_SEED=n``                        Random program of seed n in place of ``+PROG``
``+GEN_ILLEGAL=n``, ``+GEN_SPIKE``     Illegal arithmetic in percent, program fit for Spike
``+GEN_LENGTH=n``                      Random program cut after n instructions
``+GEN_VECTORS=n``                     Random program of n vector instructions
``+GEN_FAULTS=n``, ``+GEN_TRIMS=n``    Shares of loads and stores with repaired faults, of fault-only-first
                                       loads with a trim
``+GEN_BUS_ERR=n``, ``+FAULTS_OFF``    Share of loads and stores with an error region, fault hints as no-ops
``+TB_HANDLER``                        The core model handles every trap (on with any fault share)
``+STOP_KILL=0``                       No kill in the cycle in which a stop request rises
``+PMP_TRACE``                         Print every PMP check
``+CORE_TRACE``                        Print every accept, acknowledge and kill of the core model
``+COMMIT_LOG=file``                   Commit log and start image for the Spike comparison
``+VRF_TRACE``                         Print every register-file grant of every unit
``+MAX_CYCLES=n``                      Watchdog limit, 200000 by default
``+STOP_PCT=n``, ``+STOP_DELAY=n``     Stop after n % of the accepted instructions, delay limit (8)
``+STOP_CHECK=0``                      No architectural-state check after a stop
``+STOP_EVERY=n``                      Stop n cycles after every resume (section 1.4)
``+RESOLVE_REMOVED=n``                 Resolve (1) or kill (2) of a removed instruction in trap cycles
``+CHECK_WORK=n``, ``+CHECK_FMA=n``    Work figure limit in cycles, FMA figure minimum in hundredths
``+IMAGE_OUT=file``                    Final memory, one word per line
``+GEN_MUL=n``, ``+GEN_FP=n``          Shares of multiply and FP16 instructions in random programs
``+GEN_PERM=n``, ``+GEN_MODES=n``      Shares of permutation instructions and of strided, indexed and
                                       fault-only-first accesses
``+GEN_SPARSE=n``                      Share of accesses masked by a sparse v0 (section 2)
``+RESOLVE_MAX=n``, ``+KILL_PCT=n``    Resolve delay limit and kill probability
``+RESOLVE_MIN=n``                     Lowest resolve delay (0)
``+PENDING_CHECK=0``                   No pending-output checks (section 1.8)
``+BUBBLE_PCT=n``, ``+WINDOW=n``       Issue bubble probability and window of unacknowledged instructions
``+HALF=n``                            0 full width, 1 half width, 2 random toggling of ``i_half_req``, 3
                                       random bursts of fast changes (section 1.3)
``+HALF_GAPS=a,b``, ``+HALF_COUNT=n``  Gaps of a ``TB_HALF`` pattern, number of patterns that must run
``+GNT_MAX=n``, ``+GNT_ZERO_PCT=n``    Grant delay limit and probability of a grant in the request cycle
``+LAT_MIN=n``, ``+LAT_MAX=n``         Response latency range
``+ERR_LO=h``, ``+ERR_HI=h``           Error region
``+PMP_DENY0_LO=h`` and ``_HI``        First PMP deny region (``PMP_DENY1`` for the second)
``+RESET_DELAY=n``                     Cycles from ``TB_RESET`` to the reset
``+RESET_LENGTH=n``                    Reset length, at most n cycles for random resets (3)
``+RESETS=n``, ``+RESET_GAP=n``        Random resets per run, and the longest arming gap (400)
``+RESET_NOISE=0``                     Quiet inputs during reset
``+CHECK_ELEMENTS=n``                  Element figure minimum in hundredths
``+CHECK_CHAIN``, ``+CHECK_STREAM=n``  Figure checks
=====================================  ==================================================================

8. Unit testbenches
===================

The hardest units also have testbenches of their own in ``dv/unit``, each with an independent model written from
the specification, a fake register file and a fake sequencer with random grant refusals, limits and halts. They are
listed in the table below and run by ``make test-unit``.

===========================  ========================  ===========================================================
Testbench                    Target                    Checks
===========================  ========================  ===========================================================
``chv_vrf_tb``               ``test-unit-vrf``         Oldest-first bundle grants against a model, read data and
                                                       bit-enable writes, v0 shadow
``chv_sequencer_tb``         ``test-unit-seq``         Limits, may-write, commit, work bound, dispatch order,
                                                       flush, halts and stops against a window model
``chv_alu_tb``               ``test-unit-alu``         Every integer and fixed-point operation, widths, halts
``chv_lsu_tb``               ``test-unit-lsu``         Every access mode, PMP faults, error responses, halts,
                                                       progress of sparse masked accesses under periodic halts,
                                                       one word per cycle
``chv_mul_tb``               ``test-unit-mul``         Every multiply and divide, width changes between beats
``chv_fpu_tb``               ``test-unit-fpu``         Every FP16 operation and rounding mode bit-exact against
                                                       softfloatpy vectors, reduction orders, width changes
``chv_permute_tb``           ``test-unit-perm``        Every permutation and mask-scan operation, halts
``chv_fp16_check``           ``test-model-fp16``       The reference model's binary16 arithmetic against
                                                       softfloatpy vectors
``chv_bound_tb``             ``test-unit-bound``       Commit-to-done time of FP16, integer and multiply
                                                       instructions at the oldest entry, under the progress
                                                       assertion, for every width-switch time
===========================  ========================  ===========================================================

The integer, multiply and permutation testbenches share the window, the register-file ports, the halts and the
retire checks, which are kept in ``dv/unit/chv_unit_harness.svh`` and included inside each testbench module. Each
testbench supplies its own model, stimulus and the few rules that differ between units, such as the operations that
start again after a halt.

``chv_bound_tb`` runs the real sequencer, decoder and units with a register file that grants every request in its
own cycle. Each case allocates one instruction, or an FP16 mask compare behind an older FP16 instruction, commits it
as soon as the sequencer allows, and flips the width a chosen number of cycles after the allocation. The switch time
is swept from the allocation to past the last step, on both parities of the cycle count, for LMUL 1 to 8, full and
short vl, masked and unmasked. A case fails when an instruction is done more than 16 cycles after the cycle of its
commit, one cycle stricter than ``chv_seq_progress``, which also runs. The test prints the worst time as a
``FIGURE`` line.

9. Coverage
===========

``make coverage`` builds the top-level testbench and the unit testbenches under Verilator with line coverage and
the cover bins (``--coverage-line --coverage-user``) and runs them with ``make -j 8``. The runs are listed in the
table below.

=======================  ==================  =================================================================
Runs                     Seeds               Settings
=======================  ==================  =================================================================
Directed tests           1 and 2             As in ``make test-top``, and ``decode_forms``
Random programs          1 to 40             Default settings, random toggling of ``i_half_req``
Random trap programs     41 to 60            The same with ``+GEN_ILLEGAL=10``
Random stop programs     61 to 68            The same with ``+STOP_PCT=4``
Random PMP programs      69 to 84            The same with PMP deny regions 0x8040 to 0x80BF and 0x8300 to
                                             0x83FF, where most random accesses fall, and ``+GEN_MODES=60``
Random fault programs    85 to 108           The same with ``+GEN_FAULTS=20 +GEN_TRIMS=10 +GEN_MODES=60``
Random reset programs    109 to 116          The same with ``+RESETS=6 +STOP_PCT=4``
Random mode programs     200 to 215          The same with ``+GEN_FAULTS=50 +GEN_MODES=90``, for a misaligned
                                             indexed store whose leading elements are masked off
Unit testbenches         1 to 4              Their own random stimulus
=======================  ==================  =================================================================

Every build names the sources by their absolute paths, so the runs of all testbenches merge into one set of
points. The data is merged with ``verilator_coverage --write``, written in lcov's format with
``verilator_coverage --write-info`` and cut to the files of ``rtl/`` with ``lcov --extract``. ``lcov --list``
prints the lines and branches of every file, and ``lcov --summary`` gives the totals. A branch is every if,
else and case arm and both arms of every ``?:``, counted once for every instance of the module in the top-level
and unit testbenches. The cover bins are read from ``verilator_coverage --report
hier`` over the covergroup points. ``dv/coverage_verdict.py`` only reads these two reports.

Regions that are left out of line and branch coverage are bracketed in the RTL by ``// verilator coverage_off`` and
``// verilator coverage_on``, with the reason in a comment above, so Verilator places no points in them. Every
assertion section (``ifndef SYNTHESIS``) is bracketed this way.

The target fails below 90 % of lines or of branches, when a report is missing or cannot be read, and when a cover
bin of section 5 was never hit. A run that does not pass still gives its coverage up to its failure and is named
in the report. ``coverage-unit-runs`` fails when a unit testbench run under Verilator does not pass and is not
listed in the known failures, because their seeds differ from the simulator's (seed 2 of the integer unit found
DR-18). The missed bins are written to ``build/coverage/missed-bins.txt``. Verilator 5.052 places the counter of an
arm that ends in ``return`` after the return, so such arms count as missed although they run.

The figures measured on the current design by ``make coverage`` in the last CI run are listed in the table below.
Of the 1,183 missed branches, 803 are in seven files (``chv_fpu_red``, ``chv_decode_rows``, ``chv_fpu_cvt``,
``chv_decode_table``, ``chv_alu_exec``, ``chv_div`` and ``chv_seq_halt``). In ``chv_fpu_red`` and
``chv_decode_rows``, which were read line by line against the report, they are arms of functions (the reduction's
tree tables and the decoder's row builder) that Verilator counts at every call, where each call takes only some of
them. The other files were not analysed.

=================  ==========================================================================================
Figure             Result
=================  ==========================================================================================
Lines              99.0 % (5088 of 5138)
Branches           92.3 % (14242 of 15429)
Cover bins         210 of 210 hit
Runs               Every run passes, and no unit testbench run is listed in the known failures
=================  ==========================================================================================

10. Mutation testing
====================

``make mutants`` applies the deliberate one-line faults of ``mutants/mutants.tsv``, each to a copy of ``rtl/`` and
never to the design, and runs the test named in the row against the copy. A row passes when the test fails on the
fault. A build error or a wall-clock time-out is no kill, and the testbench's cycle watchdog is one. The rows were
drawn by ``mutants/draw.py`` with ``shuf`` over the units, half in control logic, from a fixed list of operators.
Survivors are proved equivalent (``eqy``) or waived with a reason in the table, at most two.

11. Formal proofs
=================

``make formal`` runs the SymbiYosys proofs of ``formal/chv_seq.sby`` on the sequencer, each with the smtbmc engine
and bitwuzla. The harness (``formal/chv_seq_formal.sv``) keeps all four window entries behind a modelled issue unit
and two fake units (integer and multiplier), with every operand range inside EGs 0 to 7 and the work bound left free
in the unbounded proofs, so that commit may be granted or refused at any bound. The properties are written twice: as
immediate assertions for the proofs and as concurrent assertions in ``formal/chv_seq_props.sv``, which is bound into
the sequencer in the unit and top-level simulations. The proofs are listed in the table below.

============  ============================================================================  ========================
Proof         Properties                                                                    Kind
============  ============================================================================  ========================
``raw``       A read of EG a waits until every older live writer of a has written it        Unbounded, k-induction
``war``       A write of EG a waits for every older reader (WAR) and writer (WAW) of a      Unbounded, k-induction
``commit``    May-write only for resolved entries with every older entry committed,         Unbounded, k-induction
              commits in program order, committed never drops
``window``    Allocation only when not full, frees only at the head when done and           Unbounded, k-induction
              committed, exact flush mask, one dispatch per entry to its own unit
``stop``      No younger entry lives while O is halted, halt and answer only for O, and     Unbounded, k-induction
              once answered O writes nothing more while the halt is requested
``progress``  A committed entry is done within 16 cycles of its commit (fair units)         Bounded, depth 24
``reach``     A committed entry finishes behind an older one                                Cover, depth 14
============  ============================================================================  ========================

The unbounded proofs pass by k-induction at depth 4. The harness sends no resolve while the halt is requested,
because the issue unit holds every resolve from the cycle after the core raises its stop request until the cycle
after the core drops it. The stop proof depends on this rule, because the sequencer answers at once for an
unresolved target, which could otherwise be resolved and written after the answer. The simulations check the rule at
the sequencer's ports with ``chv_seq_resolve_held``. The stop proof also asserts one lemma of the harness (a trapped
entry is stopped in its unit), which makes it inductive and has no simulation form.

The progress property holds only when memory grants within one cycle, so the simulations check it only in the
tests with one-cycle memory. The load-store, FP16 and permutation units are not in the harness.
