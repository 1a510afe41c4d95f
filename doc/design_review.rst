=============================
Chimayo-VPU Design Review
=============================

1. Findings
===========

The architecture was reviewed before design work by working concrete cases through it: operations meeting on the
same state, full queues, errors and resets in mid-operation, and the cycle budgets. A second review later worked
three more cases through the revised plan, and one more case was found when the interrupt stop first ran under random
traffic. The later rows are faults that the unit testbenches, the random regression and its larger run found, and
the review of a change to the work bound. Every fault that could be shown with a failing case is listed in the
table below, with the fix now in the design and the test or run that covers it. Tests named here are top-level
programs in ``dv/tests/cases`` unless stated otherwise.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 30 18

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A speculative ``vsetvli t0,a0,e8,m8`` is killed on a mispredicted loop exit. vl and vtype keep the killed
       values, so the correct-path ``vadd.vv`` runs with the wrong SEW and vl. A stop whose restart point is an
       unresolved vsetvl has no saved state either.
     - high
     - Every report-queue slot saves vl, vtype, vstart, vxrm and frm as they were before its instruction. A kill,
       trap or stop restores them from the oldest removed slot.
     - ``kill_config``, random kills in ``test-random``
   * - DR-2
     - ``vle8ff.v`` with vl 16 faults on element 9. A ``csrr t0,vl`` served at issue returns 16 and a keep-vl
       ``vsetvli x0,x0`` keeps 16, so later instructions process elements never loaded.
     - high
     - After a fault-only-first load, no instruction leaves decode until that load's final vl is known (see DR-12).
     - ``fof_trim`` (``csrr vl``, keep-vl ``vsetvli`` and a vector op after a trimmed load)
   * - DR-3
     - ``vsadd.vv`` at e8, m8 saturates on element 5 and is halted by a stop at element 40. vxsat is accrued only at
       completion, so it stays 0 and the resumed run never saturates. fflags of a halted FP16 op are lost the same
       way.
     - high
     - vxsat and fflags travel with each element group to its register write and accrue for exactly the groups
       written, at completion or at a halt.
     - ``stop_vxsat``, stops in ``test-random``
   * - DR-4
     - A half-to-full width request arrives one beat into an SEW 32 multiply element group. The synchronizer
       delivers it at cycle 2, but the next element-group boundary is at cycle 8.
     - high
     - Units switch at the next beat or pass boundary, and the SEW 32 partial sum is kept across the change.
     - ``test-unit-mul`` (width changes between beats), width toggling in ``test-random``
   * - DR-5
     - A committed ``vle32`` with 14 words left is followed by two independent ``vse32`` and a ``vle32``, each with a
       small own bound, so all commit. At a stop the load-store unit must move 34 words in sequence, reporting near
       cycle 37. A committed SEW 32 ``vmul.vv`` counted at 2 beats per element group actually takes 8 at half width.
     - high
     - The work bound is a finish time: own remaining work at half-width rates, plus the larger bound of the
       instruction ahead in the same unit, of its producers and of every older instruction overlapping its
       destination (DR-13), plus a port-loss allowance, from registered values.
     - Stop latency figure of ``test-random`` (one-cycle grants)
   * - DR-6
     - ``vse32.v v8,(a0)`` then ``lw t1,0(a0)``: the store is acknowledged before its first request is granted, the
       core retires it and its load reads the old word. The reverse happens for a long ``vle32`` and a younger
       ``sw``.
     - high
     - Status outputs for a pending vector store and a pending vector access, and ordering rules for the core in
       the interface specification.
     - ``mem_order``
   * - DR-7
     - ``fadd.h`` (inexact) followed by ``frflags`` returns flags without NX if the vector unit holds fflags, and
       ``fsrmi`` in one place leaves the other with a stale frm.
     - high
     - The vector unit is the only owner of fcsr. It drives frm to the core and the core accrues scalar flags
       through a strobe. The core accesses fcsr only after its older FP instructions retire.
     - ``fcsr_flags``
   * - DR-8
     - Instructions removed by a trap report still have resolves pending, and if the core sends them they land on
       the handler's first instructions.
     - medium
     - Issue, resolve and report carry the core's tag. The core sends no resolve for removed instructions, and a
       resolve that does not name the oldest unresolved instruction is ignored.
     - ``resolve_removed``, ``resolve_removed_kill``
   * - DR-9
     - A GEMM loop with one ``vfmacc.vf`` per ``vle16`` leaves the FP16 unit idle for 8 of every 24 cycles, 1.33 FMAs
       per cycle.
     - medium
     - The kernels use register blocking with at least four accumulator groups per streamed row and group the
       scalar loads after the next row's ``vle16``. The load-store unit checks the next access's range while the
       current one streams.
     - ``gemm_fwd``, ``gemm_bwd`` (FMAs per cycle)
   * - DR-10
     - With a response place reserved per request and two places, requests go out on cycles 0, 1 and 3, so a
       unit-stride stream moves 2/3 of a word per cycle.
     - low
     - A three-entry response buffer with at most two requests outstanding.
     - ``stream``
   * - DR-11
     - ``vwmacc.vv`` at SEW 16 reading vd one group ahead puts vs1, vs2 and vd on one bank every eighth wide group,
       three reads on two ports.
     - low
     - Widening multiply-adds read vs1 with the even wide group and vs2 with the odd one. The register file asserts
       that the oldest bundle always fits its banks.
     - ``test-unit-mul``, assertion ``chv_vrf_oldest_read_granted``
   * - DR-12
     - vl is 16. ``vle8ff.v`` is accepted, then ``csrwi vxrm`` behind a predicted branch. The CSR write does not use
       vl, so it does not wait, and its slot saves vl 16. The load faults at element 5 and completes with vl 5.
       The core then kills the ``csrwi``, and the restore sets vl back to 16, so 11 elements that were never loaded
       are processed. A stop that discards the ``csrwi`` does the same.
     - high
     - After a fault-only-first load, every instruction waits at decode until the final vl is known, not only those
       that read or write vl or vtype.
     - ``fof_trim``
   * - DR-13
     - ``vrgather.vv v16,v8,v4`` is committed with 16 cycles left and holds its source v8 until it completes. The next
       instruction, ``vlse8.v`` into v8, commits on its own bound, but cannot write v8 before cycle 16 and finishes
       its ten elements near cycle 25, so stop done comes at about cycle 26.
     - high
     - The work bound also takes the maximum over every older instruction whose source or destination range
       overlaps the instruction's destination.
     - Stop latency figure of ``test-random`` (one-cycle grants)
   * - DR-14
     - Both FMA pipes are full and stalled behind an uncommitted older instruction when a half-width request arrives.
       By cycle 4 only one pipe takes new work, but when the stall clears the elements held in both pipes advance
       together at full-width current. A pair entering at cycle 3 keeps the second pipe busy until about cycle 6.
     - medium
     - After a switch to half width, the two halves of full-width work already in a pipeline advance on alternate
       cycles, and the work bound counts it. The architecture specification states the rule for the FP16 unit.
     - ``test-unit-fpu`` with random width changes, assertion ``chv_fpu_half_one_pipe``
   * - DR-15
     - A ``vsetvli`` is resolved and waits to be acknowledged behind a vector instruction, and a younger ``vadd.vv``
       is already writing, because the sequencer sees no uncommitted vector instruction ahead of it. A stop taken
       in that cycle picks the ``vsetvli`` as the restart candidate and removes the ``vadd.vv``, whose written
       elements stay behind.
     - high
     - A resolved configuration or CSR instruction has done all its work, so it counts as committed. The stop
       acknowledges such instructions at the head of the report queue before it picks the restart candidate.
     - ``random-stop-36``, ``random-stop-53`` (``test-random``)
   * - DR-16
     - The integer unit runs a ``vsub.vv`` and then a ``vand.vv`` at half width. Slices 2 and 3 see constant
       operands, but their subtract and logic controls and the carry and equality chained from slice 1 change from
       step to step, so their outputs switch. When stage 1 empties after a step issued at full width, the register
       file's read data still reaches all four slices although the unit is at half width.
     - medium
     - Every input of slices 2 and 3 is held from the first step issued at half width, and whenever stage 1 is
       empty at half width.
     - ``test-unit-alu`` with random width changes, assertions ``chv_alu_half_upper_held``,
       ``chv_alu_half_upper_shift_held`` (shifters) and ``chv_alu_red_half_upper_held`` (reduction accumulator);
       for the multiplier ``chv_mul_half_upper_off`` and ``chv_mul_half_upper_held`` in ``test-unit-mul``
   * - DR-17
     - The GEMM kernels at LMUL 4 load each row with one ``vle16.v`` of 16 EGs behind a ``vfmacc.vf``. The multiply-add
       commits with two EGs left, the load writes its first EG five cycles later and commits only after seven
       writes, so the next multiply-add waits 14 cycles per row: 1.43 FMAs per cycle forward, 1.49 backward.
     - medium
     - A streaming unit-stride load counts left + 2, and an entry that could write through the two cycles of the
       bound's lag commits at a bound of 18 (architecture specification, sections 3.3 and 3.4). A third part, which
       ended the port allowance once every older entry was done, was built and taken back (DR-19). The kernels
       reached 1.6 only with the read-ahead of resolved loads (architecture specification, section 3.4).
     - ``gemm_fwd``, ``gemm_bwd`` (FMAs per cycle), ``test-unit-seq``
   * - DR-18
     - A halt reaches a ``vmadc.vvm`` at e8 with vl 9 after the integer unit has gathered mask bits 0 to 7 and before
       it loads the step of element 8. The extra step that writes the gathered bits takes the place of the last step
       and carries its completion flag. The unit reports the instruction done instead of halted, and mask bit 8
       keeps its old value. A narrowing instruction halted before an odd last step loses that step the same way.
     - high
     - The closing step of a halt never completes the instruction, so the unit reports the halt with element 8 as
       the resume point.
     - ``test-unit-alu`` with Verilator seed 2 (run ``unit-alu-2`` of ``make coverage``)
   * - DR-19
     - With the port allowance dropped for an entry that has started and has no unfinished older entry, a
       ``vmfgt`` at e16 with the unit at half width committed with a bound of 15 and finished 19 cycles later, so
       the progress assertion failed (random latency seeds 51, 81 and 82 of ``make regress``, one-cycle grants,
       width toggling).
     - high
     - The allowance is added for every entry again, as before DR-17. The cause was the FP16 unit's switch to half
       width. With full-width results still in pipe 1, no new step started until pipe 1 was empty, and pipe 1
       advanced only on alternate cycles and not at all while pipe 0 took the two beats of the step granted at the
       switch. Even with the allowance, a committed ``vfmacc.vv`` at m1 was done 21 cycles after its commit and a
       mask compare 19. Pipe 1 now drains alone while pipe 0 waits, so a switch costs at most the three cycles of
       its depth, which the allowance covers. The allowance therefore stays for the oldest entry.
     - ``test-unit-bound`` (every switch time, worst 16 cycles from commit to done), ``random-latency-51``,
       ``-81`` and ``-82`` in ``make test-random`` with the progress assertion
   * - DR-20
     - Random latency seed 63 with one-cycle memory, on an earlier design: a stop answered 25 cycles after the
       request. O was a ``vslidedown.vx`` into v0-v7, and the entry ahead a masked ``vle32`` (v0.t) into v20-v21,
       committed at the stop with a bound of 15 and not yet started. The slide had read its source for destination
       EGs 0 to 3, but their writes waited on the write limit (WAR on the load's v0 mask). The permutation unit
       completed the started EGs at the halt, so O's answer came after the load (14 cycles) and the four writes (8
       more). Revoking O's write permission in the sequencer cannot work, because units decide a write one cycle
       ahead with the permission they saw.
     - high
     - At a halt the integer, permutation, multiplier and FP16 units drop every element of O whose write request
       is not yet out, and report the first element after the last EG written. Writes already requested complete.
       The answer no longer waits on an older instruction (architecture specification, section 2.5).
     - Assertions ``chv_unit_halt_prompt`` and ``chv_unit_halt_age`` (answer within six cycles of the halt, not
       counting cycles in which a write of O is out) in ``test-unit-alu``, ``-perm``, ``-mul`` and ``-fpu``, the
       restart checks of those testbenches, ``random-latency-63`` in ``make test-random``, and ``stop_mask_war``
       and ``stop_load_raw`` (a gather whose first index needs the last EG of a committed load) with their
       half-width and switch variants
   * - DR-21
     - Review of the read-ahead proposal. A ``vdivu.vv`` is followed by a ``vsse32.v`` that faults at element 4 and a
       ``vle32.v`` that was resolved during the divide. The load presents its first read, the grant is two cycles
       late, and the store's trap flushes the load in between. The proposal dropped every dead request at the head
       of the queue, so ``o_mem_req`` fell without a grant. A stop that removes the load does the same.
     - high
     - A request on the port is never cut. It stays until its grant, its response place is reserved dead and the
       response is dropped (architecture specification, section 5.2). Only requests not yet presented are cut.
     - Assertion ``chv_lsu_req_stable`` and ``chv_tb_mem_hold``; the reviewer's ``ahead_trap`` and
       ``ahead_stop_slow``; ``ahead flush`` in ``test-unit-lsu``
   * - DR-22
     - A load is the restart candidate of a stop. Its next EG waits on a write limit that an older committed
       instruction holds closed, and the halt is answered only after that limit opens and the load's queued words
       are written, so the stop takes longer than 24 cycles (``random-latency-63``).
     - high
     - At a halt the load drops every EG whose write request is not out, takes the responses of its queued steps
       without writing, closes at once and restarts from the first element of the first dropped EG.
     - ``halt on a held write limit`` in ``test-unit-lsu`` (answer within eight cycles), the halted runs of
       ``test-unit-lsu``, ``random-latency-63``
   * - DR-23
     - Review of the built read-ahead. An older load faults while a younger load reads ahead. The flush mask of the
       younger load comes in the cycle after the trap report, and in that cycle the load still presents a new read,
       so a removed instruction starts a memory request after the core has seen its removal.
     - medium
     - A read not yet on the port is not presented in the cycle of its load's flush mask, and the interface
       specification (section 3.3) states that no read of a removed load starts after its removal.
     - The reviewer's ``ahead_trap`` and ``ahead_bus_err_removed`` with the request watch

2. Review of the work bound change
==================================

The change of DR-17 was reviewed before it was built, by working four cases through the proposal: a stop in the
middle of a row load, a width switch in the middle of a row load, a kill while the load streams, and a fault found
by the element checks after the range check failed. No fault could be shown with a failing case. The conditions that
the build must meet are listed in the table below, with the test that shows each.

.. list-table::
   :header-rows: 1
   :widths: 6 50 44

   * - ID
     - Condition
     - Shown by
   * - WB-1
     - The credit of two cycles applies exactly when the entry could write in the two cycles between the sampled
       pointers and the commit check, and a committed entry is done within 16 cycles of its commit.
     - Progress assertion ``chv_seq_progress`` in every one-cycle-memory test, among them ``gemm_fwd``,
       ``gemm_bwd``, ``stop_vxsat`` (width toggling) and the ``random-latency-N`` runs of ``test-random``, and the
       bounded proof ``formal-progress``. ``test-unit-seq`` checks the credit against its own model.
   * - WB-2
     - The streaming rate of a unit-stride load holds on the load-store unit as merged, and the stop latency stays
       within 24 cycles with one-cycle grants.
     - The same progress assertion and the stop latency figure of ``test-random``, rerun after the load-store unit's
       element checker and strided range check were merged.
   * - WB-3
     - A stop that arrives while a committed row load streams is taken within 24 cycles.
     - ``gemm_fwd_stop`` (the forward kernel with stops after 4 % of the accepted instructions, one-cycle memory,
       outputs compared with the SoftFloat reference)
   * - WB-4
     - The credit does not depend on the width, and the kernels stay bit-exact with the width toggling.
     - ``gemm_bwd_half`` (the backward kernel with random width changes, progress assertion on, outputs compared
       with the SoftFloat reference)
   * - WB-5
     - A load that holds its write permission is resolved, so a kill cannot reach it while it streams.
     - ``kill_store``, random kills in ``test-random``
   * - WB-6
     - A load whose range check failed is not trap-free before its last element is checked, so the streaming rate
       never applies to it and nothing younger writes before it.
     - ``fault_unit_stride``, ``pmp_vstart``, the ``random-trap-N`` runs of ``test-random``

3. Review of the indexed work bound
===================================

The rate of one cycle per element with a fixed term of 8 for indexed accesses, and the early index reads of the next
indexed access, were reviewed after they were built, by working ten cases through the architecture specification
and the change without reading the RTL. The cases were a load and a store at the oldest entry, index EEW above,
equal to and below SEW, the half width and a width switch, register-file ports taken by older units, the next
access's early index reads with a register hazard on the index group, a failing element, the halt of an indexed
candidate, and the stop budget. No fault could be shown with a failing case. Two statements of section 3.3 did not
match the design (the port allowance and the store's count at its commit) and were corrected. The conditions are
listed in the table below, with the test that shows each.

.. list-table::
   :header-rows: 1
   :widths: 6 50 44

   * - ID
     - Condition
     - Shown by
   * - IB-1
     - A committed indexed load or store, masked or unmasked, at every pairing of SEW and index EEW, is done within
       16 cycles of its commit, also behind older units that take register-file ports and with the width toggling.
     - ``indexed_bound`` and ``indexed_bound_half`` with the progress assertion and one-cycle memory
   * - IB-2
     - A stop behind a committed indexed access ends within 24 cycles with one-cycle grants, at full and half width
       and with a switch in every stop.
     - ``stop_indexed_commit``, ``_half`` and ``_switch`` (448 stops each, worst 15 cycles)
   * - IB-3
     - A candidate with an element that fails its check is halted or trapped precisely, and a stop that meets its
       trap report is answered within the budget.
     - ``stop_indexed_fault``, ``_half`` and ``_switch`` (128 stops each, worst 12 cycles)

4. Review of forward progress at a halt
=======================================

The rule that a halted access counts the masked-off elements it has stepped with its write permission as done
(interface specification, section 4) was reviewed against the RTL on main as it stood when the rule was written,
before the fix was built. The top of the load-store unit (``chv_lsu``), its element walker, check pipeline, word
walker, writer and queues, the stop sequence (``chv_trap_ctrl``) and the halt answer of the sequencer
(``chv_seq_halt``) were read in full. Of the address stage only the halt and the element checks of word accesses
were read, and of ``chv_sequencer`` only the dispatch hold, the write permission and the halt answer. The cases were
worked by hand through them. DR-24 and DR-25 were then run once in the top-level testbench with a short program that
is not part of the suite (section 4.1). The cases covered strided, indexed and unit-stride accesses, masked and
unmasked, loads and stores, with and without the write permission, with read-ahead, with a failing element later in
the access, with element checks in flight, an access still in the address stage, and the half width.

4.1 Faults on main
------------------

The cases in which main does not meet the rule are listed in the table below. DR-24 is the known failure of
``unit-lsu-1``. DR-26 and DR-27 were found by hand and have not been shown in simulation.

DR-24 and DR-25 were shown in the top-level testbench (simulator, seed 1, one-cycle grants) with a program that
sets vl to 128 at e8 and m8, loads a zero mask into v0, waits in a scalar loop until the mask load is acknowledged,
and then runs ``vse8.v v8,(a5),v0.t`` and ``vsse8.v v8,(a5),a2,v0.t`` with a stride of 4, each with a
``TB_STOP`` hint. With the stop requested 12, 20 and 28 cycles after the unit-stride store was accepted, stop done
named the store with restart vstart 0 each time, and with 36 cycles the store had finished. The strided store
restarted from 0 in all four runs. The runs pass, because a restart from the own vstart is correct, but the store
advances only when no stop comes before it ends.

.. list-table::
   :header-rows: 1
   :widths: 6 46 8 40

   * - ID
     - Case
     - Severity
     - Fix or condition
   * - DR-24
     - ``vsse8.v v8,(a0),a1,v0.t`` with vl 128 and v0 zero is halted after its walker has stepped elements 0 to 39
       with the write permission. The restart element must be 40. The element walker sets its progress flag only
       for a step that requests memory, so the halt reports nothing written, and the stop restarts the store from
       its own vstart. Under halts that come more often than the store takes, it never finishes. An indexed store
       behaves the same, and so does a store whose only active elements lie below the vstart of its reissue. If an
       active element near the end fails its check, the walker never reaches it and the trap is never taken.
     - high
     - Fixed. The element walker sets its progress flag on every step taken with the write permission. Shown by
       ``masked halt progress`` in ``test-unit-lsu``, which fails on main for the strided and indexed stores.
   * - DR-25
     - ``vse8.v v8,(a0),v0.t`` with vl 128 and v0 zero is halted after 20 word steps. The restart element must be
       80. The word walker sets its progress flag only for a step with an enabled byte, so the halt reports nothing
       written and the store restarts from its own vstart. The access needs 32 word steps after its range check,
       so halts at a shorter period stop its progress. This path is not named in the known issues.
     - high
     - Fixed. The word walker sets its progress flag on every word step taken with the write permission. Shown by
       ``masked halt progress`` in ``test-unit-lsu``, which fails on main for the unit-stride store.
   * - DR-26
     - ``vle8.v v8,(a0),v0.t`` with v0 zero has stepped 8 words, and their EG writes, which enable no byte, are
       done. The walker then waits for the read limit of v0, which an older committed mask compare still writes, and
       the writer is empty when the halt comes. Nothing is dropped, the word walker's flag is clear, and the load
       restarts from its own vstart instead of element 32. The reissued load runs without the older instruction, so
       it advances, but the restart is below what is done.
     - low
     - Fixed by the change of DR-25. A load that stepped the words ahead of its permission counts them from the
       cycle the permission arrives. No test shows either case.
   * - DR-27
     - ``vlse8.v v8,(a0),a1,v0.t`` with v0 zero is halted after stepping elements 0 to 41 with the write
       permission, when the writer has taken elements 40 and 41 into the EG it assembles. The writer drops that EG,
       so the restart element is 40, although both elements are masked off and therefore done. A word load whose
       held write is dropped restarts at the first element of that EG in the same way. The restart is at most
       three elements below the first element not done, and every earlier EG counts, so the access still advances.
     - low
     - Kept. The interface specification (section 4) now allows a load to restart at the first element of a
       register write it dropped.

4.2 Conditions for the fix
--------------------------

The cases in which main meets the rule are listed in the table below. The fix must keep each of them.

.. list-table::
   :header-rows: 1
   :widths: 6 60 34

   * - ID
     - Condition
     - Case worked
   * - HP-1
     - A halted store closes only after the response of every word it has requested, so every element below the
       walker's halt element is sent or masked off.
     - Strided store with active elements 0 to 9 requested and element 10 masked off, halted at element 11
   * - HP-2
     - Only elements taken from the head of the check queue count. Elements still in the check pipeline, those
       behind a failing element, and a failing element itself never count, and the halt takes priority over the
       trap step. A store whose elements below a failing one are masked off restarts at the failing element and
       traps there when reissued.
     - Strided store with a failed range check, elements 0 to 9 masked off, element 10 failing, halted while the
       check of element 10 is in flight and again with the trap step ready
   * - HP-3
     - For a load, the first element of the first dropped EG or step replaces the walker's halt element whenever
       anything was dropped, whether the walker's flag is set or not, so an active element whose write is not out
       is never passed.
     - Strided load with element 0 active and its response late, elements 1 to 7 masked off and stepped
   * - HP-4
     - A store steps only with its write permission. A load can step ahead of it, and masked-off elements stepped
       that way do not count by themselves. Only an access with nothing counted closes its halt without the
       permission. At the top level the halted instruction is resolved and every older instruction is committed, so
       it always holds the permission (assertion ``chv_lsu_halt_may_write``).
     - Strided load that read ahead over masked-off elements, halted before and after its permission
   * - HP-5
     - A walker that has stepped every element completes instead of halting, so the restart element is below vl and
       fits the vstart CSR.
     - Strided store with v0 zero, halted in the cycle after its last element
   * - HP-6
     - An access halted in the address stage, including one whose elements the check pipeline has prepared as the
       next access, reports nothing done and restarts from its own vstart.
     - Indexed store halted behind an older committed strided load that is still streaming
   * - HP-7
     - The stop takes the unit's restart element only when progress is reported, and that element is never below
       the instruction's own vstart (assertions ``chv_stop_vstart_monotonic`` and ``chv_seq_halted_vstart``).
     - Every case above
   * - HP-8
     - The load-store unit accrues neither vxsat nor fflags and does not depend on the width, and the halt answers
       of the other units are not changed by the rule. No flag or half-width case applies to it.
     - Read of the halt answers of the integer, multiplier, FP16 and permutation units

4.3 Review of the fix
---------------------

The fix was reviewed as committed in the six commits listed in the table below. The RTL hunks of
``chv_lsu_elem.sv`` and ``chv_lsu_data.sv``, the unit testbench hunk, the specification hunks, the removed known
failure and the two moved mutant rows were read in full, and every case of sections 4.1 and 4.2 was worked again
through the changed walkers. The stop sequence, the halt answer of the sequencer and the writer's drop logic are
unchanged.

======================  ==========================================================================================
Commit                  Subject
======================  ==========================================================================================
``e7803c9``             Load-store walkers: count steps taken under the write permission as progress at a halt
``b7c3c10``             Load-store walkers: count steps a load took ahead of its write permission once it may write
``be65529``             Load-store unit testbench: masked accesses halted periodically must finish
``fd69717``             Specification: progress flag of the load-store walkers, and the restart of a load at a
                        dropped write
``dd2641c``             Known failures: the load-store unit testbench under Verilator, seed 1, passes
``e5bbc39``             Mutants: two load-store rows follow their lines, moved by the walkers' new flags
======================  ==========================================================================================

Each walker now sets its progress flag on a requested step, on any step taken with the write permission, and in
any cycle with the permission once it has stepped at all. The flag is still cleared when the walker releases the
access, so a next access handed over without an idle cycle starts with it clear. Only steps popped from the check
queue set it, a store steps only with the permission, and the halting tail still closes without the permission
only while the flag is clear, so HP-2, HP-4 and HP-5 hold. The writer's dropped element still replaces the walker's
element for a load (HP-3), and the address stage and ``chv_trap_ctrl`` are untouched (HP-6, HP-7). No fault was
found, and no case was sent back to the designer.

The runs made for this review are listed in the table below. Each simulation was run once, with seed 1.

==============================================  ==============================================================
Run                                             Outcome
==============================================  ==============================================================
Load-store unit testbench at ``e5bbc39``        Passes, 12814 checks. ``masked halt progress``: strided store
                                                9 halts in 325 cycles, indexed store 8 in 279, unit-stride store
                                                2 in 75, and the three loads 15, 11 and 3 halts
The same testbench with the RTL of main         3 errors. The strided, indexed and unit-stride stores reach the
                                                4000-cycle limit after 125, 125 and 160 halts. The loads pass
                                                as on the fix
The top-level program of section 4.1 at         With stops 12, 20 and 28 cycles after acceptance the
``e5bbc39``                                     unit-stride store restarts at 24, 56 and 88, and the strided
                                                store at 17 in every run. Every run passes its state checks
Top-level forward-progress tests, testbench     All seven pass with one-cycle memory and the progress
at ``ed69cfe`` with the RTL of ``e5bbc39``      assertion. ``progress_strided`` takes 45 stops at 40 cycles
                                                (also at half width) and 74 at 30, ``progress_indexed`` 43
                                                and 67, and ``progress_unit`` 17 and 25, the worst stop
                                                latency being 15 cycles
Lint of the RTL at ``e5bbc39``                  Verilator lint clean, and both changed files meet the format
==============================================  ==============================================================

The tests that hold the findings and conditions are listed in the table below. They must stay in the suite.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Holds
     - Test or assertion
   * - DR-24, DR-25
     - ``masked halt progress`` in ``test-unit-lsu`` (the three store cases fail without the fix), the Verilator
       run of the same testbench with seed 1 (``unit-lsu-1`` of ``make coverage``), and the top-level
       ``progress_strided``, ``progress_indexed`` and ``progress_unit`` runs with periodic stops
   * - HP-1, HP-3
     - The final state comparison of ``masked halt progress`` (element 5 is active), the halted random programs of
       ``test-unit-lsu``, and ``halt on a held write limit`` in the same testbench
   * - HP-2
     - ``stop_indexed_fault`` and its half-width and switch variants
   * - HP-4
     - Assertions ``chv_lsu_halt_may_write``, ``chv_lsu_elem_close_may_write`` and
       ``chv_lsu_word_close_may_write``, and ``ahead_halt`` and ``ahead_stop``
   * - HP-7
     - Assertions ``chv_stop_vstart_monotonic`` and ``chv_seq_halted_vstart``

The following were not reviewed. The timing of the new flag logic was not checked, and synthesis was not run on the
fix. No test shows the change of ``b7c3c10``, because the load cases of ``masked halt progress`` pass on main as
well, so a load that steps masked-off elements ahead of its permission and is then halted with nothing left to drop
is covered by reading only. HP-5 and HP-6 have no dedicated test. The forward-progress tests were run with seed 1
only, and the mutants, the formal proofs and ``make test-random`` were not run on the fix. The address stage split
that followed the fix, and the halt answers of the other units beyond the point of HP-8, were not reviewed.

5. Faults found after the release
=================================

The faults listed in the table below were shown at the ports of ``chv_top`` with legal input after release 1.0, or
found in the timing constraints and the layout check. Each fix was made at the cause. Where the fault shows in
simulation, the first test that a row names fails without the fix. The tests were written from the specification
without reading the RTL. The merged fixes were then worked through once more with kills, traps, stops, resets and
width changes around each one, and no further fault was found in them.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 28 18

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-28
     - ``vsetvli`` to vl 2 at e16, m4, four arithmetic instructions, ``vsetivli`` to vl 31 and ``vle32ff.v``, with
       every resolve one cycle after acceptance. A stop about 20 cycles in removes the last three. vl is restored
       to 2, but the final-vl report of the removed load arrives in the next cycle, before the flush, and sets vl
       to 31. A load trimmed to 5 behind ``vredsum.vs`` leaves vl 5 in the same way.
     - high
     - The stop trim that removes issued slots ends the fault-only-first wait like a kill or trap, so the final
       vl of a removed load is dropped.
     - ``stop_ff_vl``, ``stop_ff_trim``, ``ff_removed``, assertion ``chv_issue_ff_vl_of_live_slot``
   * - DR-29
     - ``vfmacc.vf`` and ``vfmul.vv`` at e16, m8, vl 64, with ``i_half_req`` changing on three consecutive cycles
       (or with gaps of 2 and 1). A request loaded at full width is granted at half width into an operand stage
       whose two-beat step still waits for pipe 1 to drain, and the waiting step is lost. The block hangs.
     - high
     - A two-beat step in the operand stage counts as leaving in the next cycle only when pipe 1 is empty, so a
       request never meets an occupied stage, whatever the width does in between.
     - ``half_toggle_fma``, ``half_toggle_mix`` and their gap variants, the width bursts of ``test-unit-fpu``
   * - DR-30
     - ``vle8ff.v`` with vl 29 at e8, m2, whose range check fails on a masked-off element, is acknowledged after
       element 0 passes its check while its other elements still wait for their checks at one per cycle. A stop
       in the acknowledge cycle takes 35 cycles, and 42 at m8.
     - medium
     - A fault-only-first load is reported trap-free only once its element checks are over or a later element
       has trimmed vl, as every other unit-stride access is.
     - ``stop_commit_ff``, ``stop_commit_access``, ``commit work`` in ``test-unit-lsu``, assertion
       ``chv_seq_progress``
   * - DR-31
     - ``vfredmin.vs`` or ``vfredmax.vs`` with no active element and a signaling or payload NaN in vs1[0] writes
       0x7E00, and NV for the signaling NaN. RVV 1.0 copies vs1[0] unchanged with no flag.
     - medium
     - The canonical NaN and the NV of a signaling vs1[0] apply only once an active element has been taken.
     - ``reduce_empty_nan``, the directed reductions of ``test-unit-fpu``
   * - DR-32
     - An illegal vector store (EEW 64, or EMUL 32 at e8, m8) resolved six cycles after acceptance lowers
       ``o_vstore_pending`` two cycles after acceptance, six cycles before its trap report. Loads and
       ``o_vaccess_pending`` behave the same.
     - medium
     - An illegal access that leaves decode is counted in its own flip-flops until its trap report or removal.
     - ``illegal_pending``, the pending-output watch of every top-level test, assertions
       ``chv_issue_illegal_access_counted`` and ``chv_issue_illegal_store_counted``
   * - DR-33
     - The false path from ``i_rst_n`` to the three gated request outputs hid a path to ``o_pmp_valid`` that
       arrives at 0.4T and is required by 0.3T, so it fails by construction.
     - medium
     - ``o_pmp_valid`` leaves its flip-flop ungated and is low from the first edge of reset. The false path is
       removed, so the reset paths to ``o_mem_req`` and ``o_report_valid`` are timed.
     - ``make pnr``, assertion ``chv_no_pmp_check_in_reset``, ``reset_traffic``
   * - DR-34
     - The layout check printed the max-slew and max-capacitance violation counts but passed with either above
       zero.
     - low
     - Either count above zero fails the check.
     - ``make pnr`` (``pnr-check``)
