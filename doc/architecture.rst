=================================
Chimayo-VPU Architecture
=================================

1. Organization
===============

The block is built around the element group (EG), one 32-bit word of a vector register. A register holds four EGs
and the register file holds 128, each named by a 7-bit EG address made of the register number and the word. Storage,
hazard tracking and datapath work all move in EGs. The datapath is 32 bits wide and made of four 8-bit slices.

The units of the block are listed in the table below. Every module carries the ``chv_`` prefix and the top level is
``chv_top``. Shared types, parameters and opcodes are in ``chv_pkg``.

==============================  ===================================  ==================================================
Unit                            Modules                              Job
==============================  ===================================  ==================================================
Issue and CSR                   ``chv_decode``, ``chv_issue``,       Issue handshake, decode and legality, vsetvl
                                ``chv_issue_accept``,                family, CSRs, snapshots, report queue
                                ``chv_issue_csr``, ``chv_issue_rq``
Sequencer                       ``chv_sequencer``,                   Four-entry window, EG hazards, dispatch, commit
                                ``chv_seq_work``, ``chv_seq_halt``,  inputs, work bound and halt answer
                                ``chv_seq_limits``
Register file                   ``chv_vrf``, ``chv_vrf_bank``,       Four banks of two reads and one write,
                                ``chv_ram_2r1w``                     oldest-first arbitration, v0 shadow
Integer and fixed point         ``chv_alu``, ``chv_alu_slice``       Integer, fixed-point, mask-logical and reduction
                                                                     instructions
Load-store                      ``chv_lsu``, ``chv_lsu_queue``       Memory instructions, PMP checks, two requests
                                                                     outstanding
Multiplier                      ``chv_mul``, ``chv_mul_slice``,      Four 8x8 slices, SEW 32 in four passes,
                                ``chv_div``                          multiply-adds, ``vsmul``, iterative divide
FP16                            ``chv_fpu``, ``chv_fma16``           Two FMA pipes, side path for compares and
                                                                     conversions, reductions, fflags
Permutation and trap control    ``chv_permute``, ``chv_trap_ctrl``   Slides, gathers, compress, merges and moves,
                                                                     mask scans, interrupt stop
==============================  ===================================  ==================================================

The asynchronous half-width request enters through the synchronizer wrapper ``chv_sync``. The register-file banks
sit behind the storage wrapper ``chv_ram_2r1w``.

2. Instruction life cycle
=========================

2.1 Issue
---------

An accepted instruction enters the decode register D, which always holds the youngest accepted instruction. It
leaves D (issues) when no hold applies and, for a vector instruction, when the sequencer has a free entry. Decode
checks legality against the vl, vtype, vstart, vxrm and frm in effect, and every vector instruction carries this
snapshot through execution, so a vsetvl never drains the block. The vsetvl family and the CSR writes of vxrm, frm and
vstart take effect at the edge at which they leave D, and the next instruction in D sees them without a bubble.
Configuration, CSR and illegal instructions take no sequencer entry.

Every accepted instruction takes a slot in the eight-entry report queue at acceptance. The queue is a circular
buffer with three pointers (oldest unreported, oldest unresolved, tail), and since resolves arrive in order no
per-slot resolved bit is needed. A slot holds the tag, the kind of instruction, the sequencer pointer at the time
the instruction left D, the values of vl, vtype, vstart, vxrm and frm from just before it, and its scalar result or
instruction word.

The holds at D are listed in the table below.

====================================  ==========================================================================
Hold                                  Released
====================================  ==========================================================================
A fault-only-first load has left D    When the final vl of that load is known, or when a kill, trap or stop
                                      removes the load. Every instruction waits, so no report slot can save a vl
                                      that the load later trims. A final vl that arrives after the removal is
                                      dropped, so the restored vl stands.
Access to vxsat, fflags, vcsr, fcsr   When the sequencer is empty, because in-flight instructions accrue flags
The same access has left D            When it has been acknowledged, since it reads and writes at its report
====================================  ==========================================================================

2.2 Resolve and kill
--------------------

Resolves arrive in order. A kill removes the named instruction and every younger one from the report queue, the
decode register and the sequencer, and restores the five saved values from the oldest removed slot. Because the
sequencer lets an instruction write only once it is resolved, removed instructions leave nothing behind.

2.3 Commit rule
---------------

The terms of the commit rule are defined in the table below.

==============  ===================================================================================================
Term            Meaning
==============  ===================================================================================================
Trap-free       The instruction can no longer raise a synchronous exception
Work bound      An upper bound, in cycles from now, on when the instruction completes, at half-width rates and with
                every memory grant within one cycle
Committed       Resolved without kill, trap-free, work bound at most 16, and every older instruction committed
==============  ===================================================================================================

An instruction writes an element, to a register or to memory, only when every older instruction in flight is
committed. At most one uncommitted instruction, the oldest, can therefore be writing. The acknowledge to the core is
sent when an instruction commits, in program order, so the core can retire it. Arithmetic and configuration
instructions are trap-free once decoded legal. A unit-stride access is trap-free when one PMP check of its whole
range passes. When that check fails, it is trap-free once its last element has passed its own check or, for a
fault-only-first load, once a later element has trimmed vl (section 3.3).

2.4 Traps
---------

A trap at element j of instruction I leaves the elements below j written and those from j on untouched, and sets
vstart to j. I is the oldest uncommitted instruction, so no younger instruction has written anything. Every younger
instruction is removed without a report, and vl, vtype, vxrm and frm are restored from I's slot.

2.5 Interrupt stop
------------------

The stop is run by ``chv_trap_ctrl`` inside the issue unit, which holds the report queue and the saved CSR values.
The request is registered, and in the next cycle the issue unit closes. Resolved configuration and CSR
instructions at the head are acknowledged first, one a cycle, and resolves and kills act as usual meanwhile. Then
reports freeze, and every instruction younger than the oldest unacknowledged one (O) is removed, with the CSR
effects of the removed instructions undone at once. In that cycle only a resolve or kill of O itself is taken. O cannot have been overtaken by a writer, because it is the oldest uncommitted instruction. The sequencer
then halts O in its unit or answers for it itself, as listed in the table below.

===============================================  ==================================================================
O                                                Answer
===============================================  ==================================================================
Not a vector instruction, unresolved, or not     Discarded by the sequencer, restart from its own vstart
dispatched
In a unit                                        The unit starts no further element and drops every element
                                                 whose register write is not yet requested, whether it waits for
                                                 a read limit or grant, the pipeline or a write limit. A write
                                                 already requested completes. The unit reports whether it made
                                                 progress and the first element not done. Every element below it
                                                 is written, or is masked off and stepped by an access with its
                                                 write permission
Reduction or mask scan in a unit                 The unit drops its work and reports nothing written, restart
                                                 from zero. A result write already requested completes the
                                                 instruction instead
Finished before the halt                         Acknowledged during the stop, nothing to restart
Trapped before the halt                          Restart from the element of the trap
===============================================  ==================================================================

When O has been halted or removed and the committed instructions have finished, O's saved vl, vtype, vxrm and frm
are restored, the vstart CSR takes the restart element and stop done is sent. The latency budget is one cycle to
register the request, at most 16 cycles for committed instructions (their work bound), up to four cycles to free
finished entries one a cycle, and one cycle to report. The halt of O runs in parallel with the committed work,
because a unit never holds O's answer for a write limit that an older instruction sets. A unit answers within six
cycles of the halt, not counting cycles in which a write of O that was requested before the halt waits for its
grant. An instruction that RVV does not allow to resume at a nonzero vstart restarts from element zero, which is
safe because its destination may not overlap its sources.

3. Sequencer and chaining
=========================

3.1 Window
----------

The sequencer holds up to four vector instructions in program order. An entry is freed at the head once its
instruction has completed and been acknowledged. Each unit receives its instructions in program order and takes the
next one as soon as the previous one has issued its last read, so back-to-back instructions in one unit leave no
bubble.

3.2 Element-group hazards
-------------------------

Each entry carries, per operand (vs1, vs2, vs3 and the mask in v0) and for its destination, the EG address range
that the whole register group covers and a pointer to the next EG not yet passed, starting at the low end of the
range. Units walk groups in increasing EG order. A granted read bundle for an entry moves the read pointer of each
operand it read to one past the EG read, and a granted write moves the write pointer the same way. Slot 0 of a read
bundle is vs1, slot 1 vs2 and slot 2 vs3. Operands that are read out of order (gather and slide sources, the scalar
operand of reductions, mask sources of mask scans) and the v0 mask, whose bits come from the shadow register, keep
their pointer at the low end until the instruction completes.

The sequencer derives the registered limits below for every entry e, where o runs over the older entries that are
live and not done and the minimum of an empty set is 128. A unit may read EG a of an operand only if a is below that
operand's read limit, and may write EG a only if a is below the write limit and the entry may write.

===================  ============================================================================================
Limit                Value
===================  ============================================================================================
Read limit (RAW)     Minimum write pointer of the entries o whose destination overlaps the operand
Write limit          Minimum of the write pointer of every o whose destination overlaps e's destination (WAW) and
                     of the read pointer of every source of o that overlaps e's destination (WAR)
May write            e is resolved and every older live entry is committed
===================  ============================================================================================

Because ranges are EG addresses, a change of SEW or LMUL between a producer and a consumer needs no special case. A
limit is computed from registered pointers and is itself registered, so a consumer reads an EG at the earliest two
cycles after its producer wrote it. Limits are 0 for an entry in the cycle after its allocation, until they have been
computed from its registered state. A widening destination that legally overlaps its source is safe, because a unit
reads a source EG before it writes the destination EG that overlaps it.

3.3 Work bound
--------------

The work bound of an entry is computed in ``chv_seq_work`` and kept in two registers. The own work is computed from
the registered pointers, and the bound from the registered own work and the registered bounds of older entries, so
the bound trails the pointers by two cycles. Values saturate at 255.

.. code-block:: text

   left  = max over the valid ranges r of {dst, vs1, vs2, vs3} of (hi_r + 1 - ptr_r)
   own   = 0 when done, 255 for a divide, left + 1 for a streaming unit-stride load,
           else min(255, left x beats + fixed)
   ports = 3 for every entry (the port allowance)
   bound = 0 when done, else min(255, own + max(bound of linked entries) + ports)

An older entry is linked when it is live and not done and it runs in the same unit, or its destination overlaps a
source or the destination of the entry, or one of its sources overlaps the destination of the entry. The last case
covers an instruction that must wait for an older reader before it can write. The rates are at half width, so that a
later switch to half width cannot stretch a committed instruction past the stop budget, and are listed in the table
below.

=======================  ====================================  ==========================================
Unit                     Beats per EG                          Fixed cycles
=======================  ====================================  ==========================================
Integer and fixed point  2                                     5, and 10 for reductions (three folds)
Multiplier               2, 4 and 8 at SEW 8, 16 and 32        7
FP16                     2, or 6 for the ordered reduction     5, and 21 for the other reductions (tree)
Load-store               1, 4 for strided, and for indexed     4 (memory latency and write path), and 8
                         4, 2 and 1 at SEW 8, 16 and 32        for indexed
Permutation              2, or 7 for gathers                   5
=======================  ====================================  ==========================================

A divide has no per-EG rate that fits the bound, so it commits only once it is done.

An indexed access moves one element per cycle, so its rate is the number of elements in an EG of its data (SEW). It
is checked element by element and becomes trap-free only once every element has passed, so when it can commit its
remaining elements are already checked and wait in the queue of the check pipeline. A load has at most left x
(elements per EG) elements unwritten and writes its last one within six cycles of stepping it. A store reads its
data at most one EG ahead of its steps and may hold three steps in the request queue, so it needs at most
left x (elements per EG) + 4 + 3 requests and two cycles after the last one. Counted term by term, with the first
request as a cycle of its own, this is one cycle more than the fixed term of 8. The bound still holds, because a
store commits only once it is trap-free, and its unrequested elements are then only those of the check queue and the
request queue. The worst time from commit to done measured by ``indexed_bound`` and ``stop_indexed_commit`` is 12
cycles.

The three port cycles are the allowance for register-file ports and other cycles that the rates do not count. It
is added for every entry, the oldest included, because it also covers a switch of the FP16 unit to half width. A
switch with full-width work in pipe 1 stops the unit until pipe 1 has drained, for at most three cycles (section 6).
The rates do not count these cycles, and a version of the bound that dropped the allowance once every older entry was
done let a committed FP16 mask compare finish 19 cycles after its commit (DR-19). The sweep of every switch time in
``test-unit-bound``, run once on that version with the drain as now built, still found FP16 instructions done 17
cycles after their commit, so the allowance stays for the oldest entry. The integer unit and the multiplier were done
within 14 cycles in that run and in the test as it stands.

A unit-stride load that is trap-free and has written its first EG streams one word per cycle with its memory latency
already paid, so its own work is left + 1, the last cycle being the done report. The extra word of a base that is
not word-aligned costs nothing here, because it is the first word of the access, which only fills the realignment
window and is always taken before the first EG is written.

A unit-stride access whose range check failed has its elements checked one per cycle, which the rates do not count,
so it becomes trap-free only once the checks are over and only its word steps are left. A fault-only-first load
waits for this as well, although it can no longer trap once element 0 has passed, because at e8 its remaining checks
take four cycles per EG. The streaming rate applies to such a load only from then on.

The commit check is registered. An entry is ready to commit when its bound is at most 16. Because the bound trails
the pointers by two cycles, an entry that was allowed to write in both of those cycles has been running since the
pointers were sampled, and it is ready with a bound of at most 18. Its remaining work is still at most 16 cycles, so
the commit rule and the stop budget of section 2.5 hold unchanged.

3.4 Row loads behind multiply-adds
----------------------------------

The GEMM kernels stream LMUL-4 rows of binary16 values, alternately into v0 and v4, each with one ``vle16.v`` of 16
EGs. Each streamed row feeds four ``vfmacc.vf``, one for each of the four batch rows whose results are held in v16,
v20, v24 and v28, and the next row is loaded after the first of them. At the start of each block of results the
forward kernel loads the bias into each result register ahead of its first ``vfmacc.vf``, and the backward kernel
uses a ``vfmul.vf`` in place of that first ``vfmacc.vf``. The multiply-add after the load may write only once the
load is committed. With the bound as first built, the multiply-add ahead of the load committed with about two EGs
left, the load wrote its first EG five cycles after its write permission and committed only after seven writes, and
the FP16 unit idled 14 cycles per row.

The streaming rate of a unit-stride load and the credit for the bound's two cycles of lag let the multiply-add ahead
commit earlier and the load commit sooner after its first write. The load now also reads ahead of its write
permission (section 5.2), so its first three words are buffered when the permission comes and its first EG is
written in the next cycle. It commits five cycles after the permission, once three EGs are written and the bound
has caught up, and the FP16 unit idles three to four cycles per row. The FMA rates measured with one-cycle memory are
listed in the table below.

==========  ======================  ======================  ===========================
Kernel      Bound as first built    Streaming rate only     Read-ahead, left + 1 stream
==========  ======================  ======================  ===========================
gemm_fwd    1.429 (17198 cycles)    1.517 (16197 cycles)    1.612 (15241 cycles)
gemm_bwd    1.493 (16460 cycles)    1.589 (15462 cycles)    1.694 (14511 cycles)
==========  ======================  ======================  ===========================

Both kernels meet the target of 1.6 FMAs per cycle (``make test-top-gemm_fwd``, ``make test-top-gemm_bwd``, seeds 1
and 2). Read-ahead alone, with a streaming load counted as left + 2, gave 1.593 and 1.672.

4. Register file
================

Thirty-two 128-bit registers are stored as 128 EGs in four banks, and EG w of every register lies in bank w. Each
bank has two 32-bit read ports and one 32-bit write port with bit enables, built from flip-flops. Every unit presents
at most one read bundle (up to three EG reads of one instruction) and one write per cycle. Bundles are granted whole,
oldest instruction first, while each bank has ports left, and a bundle that does not fit does not block a younger
one that does. Writes are granted oldest first, one per bank. Grants are given in the request cycle and read data
returns in the next cycle. A read granted in the cycle of a write to the same EG returns the old contents. v0 is
mirrored in a 128-bit shadow register so that mask bits need no bank port. The flags carried by granted writes
(vxsat, fflags) are accrued into the CSRs in the same cycle.

5. Execution units
==================

Every stage must close at 533 MHz at the slow ASAP7 corner, about 1.87 ns, which holds one 32-bit add and a little
muxing.

5.1 Integer and fixed-point unit
--------------------------------

The integer unit (``chv_alu``) executes one instruction at a time in element-group steps. A step reads at most one
vs1 EG and one vs2 EG and is issued only when the whole read bundle is granted. Stage 1 forms the operands (scalar
replication, widening and extension, the operand swap of ``vrsub``) and passes them through four 8-bit slices
(``chv_alu_slice``) with carry and equality chained from slice to slice, and through the shifters
(``chv_alu_shift``), one set for the lower and one for the upper 16 bits of the result. Stage 2 forms the element
results (compare bits, min and max, saturation, averaging, rounding increments under the instruction's vxrm,
narrowing clips) and places them in a 32-bit word with bit enables. Results wait in a four-entry write-back queue
(``chv_write_queue``, also used by the permutation unit) for their register-file write. The write request of the
next head is registered. Each place that can become the head is checked against the write limits before the grant
is known, and the grant only selects one of these answers. The halt answer with the event bundle to the sequencer
(``chv_unit_halt``) and the record of the written prefix (``chv_unit_prefix``) are shared by the integer,
multiplier, permutation and FP16 units. The checks of every register-file access (``chv_unit_events``) are shared by
the first three. The steps of each kind of instruction are listed in the table below.

===============================================  ======================================  =========================
Kind                                             One step reads                          Write
===============================================  ======================================  =========================
Single-width, ``vzext``, ``vsext``               vs2 EG and vs1 EG of one index          One destination EG a step
Widening (``.vv``, ``.vx``, ``.wv``, ``.wx``)    vs2 EG d/2 or d, vs1 EG d/2             One destination EG a step
Narrowing (``vnsrl``, ``vnsra``, ``vnclip[u]``)  Wide vs2 EG s, vs1 EG s/2               Every second step
Compares, ``vmadc``, ``vmsbc``                   vs2 EG, vs1 EG                          Once per mask EG
Mask-logical                                     vs2 and vs1 mask EGs                    One EG a step
Reductions                                       vs2 EG, and vs1 EG 0 on the first step  Once, after three folds
===============================================  ======================================  =========================

A narrowing or mask destination EG collects its bits over several steps and is written once, and the vxsat of the
EG rides on that write. Reductions keep one partial result per element lane of a 32-bit accumulator (four lanes at
SEW 8, two at SEW 16, one at SEW 32, and lanes of 2 x SEW for ``vwredsum[u]``). Lane j accumulates elements j, j+L,
j+2L and so on. After the last step three fold steps combine lane 0 with lane 2 and lane 1 with lane 3 (8-bit lanes
only), then lane 0 with lane 1 (8-bit and 16-bit lanes), and finally vs1[0] with lane 0, which is written to element
0 of vd. The order depends only on SEW, never on the width.

At half width a step takes two beats in stage 1. Slices 0 and 1 take bits 15:0 on the first beat and bits 31:16 on
the second, with the carry and equality out of slice 1 registered between the beats, and the inputs of slices 2 and
3 are held constant. The lower shifters work the same way. The result of a 32-bit shift is formed by a shifter with
a 16-bit output that gives bits 15:0 on the first beat and bits 31:16 on the second, from the whole word, and the
rounding increment is taken on the first beat. The inputs of the upper shifters are held. The width is sampled when
a step is issued.

The reduction accumulator has four slices of its own in stage 2 and is halved in the same way. A step issued at half
width reaches it on both beats, on bytes 1:0 and then on bytes 3:2 through slices 0 and 1, and a lane of 8 or 16 bits
is updated in the beat that holds it. A 32-bit lane carries between the beats and is updated on the second, which
also selects the minimum or maximum. The fold steps need only bytes 1:0, except the last fold into a 32-bit lane,
which therefore also takes two beats. The latencies are listed in the table below, counted from the read grant of a
step with every write granted at once.

==========================================  ===========  ===========
Event                                       Full width   Half width
==========================================  ===========  ===========
Write request of the step's EG              3            4
Done after the last write grant             1            1
Reduction write after the last vs2 grant    6            7
The same into a 32-bit lane                 6            8
==========================================  ===========  ===========

At a halt the unit loads no further step and drops the halted instruction's steps from the request register and
both stages, and its results from the write-back queue, except a head whose write request is already registered.
A narrowing or mask destination EG that holds only part of its steps is therefore not written, and the restart
point is its first element at or above vstart. ``chv_unit_prefix`` records, for every window entry, the last
destination EG written, and the restart point is the first element of the EG after it. The same queue rule and
record serve the permutation unit and the multiplier.

5.2 Load-store unit
-------------------

The load-store unit (``chv_lsu``) holds two accesses. The next access sits in the address stage (``chv_lsu_addr``),
which computes its byte range and checks it with the PMP, while the current access streams words through the memory
port (``chv_lsu_data``). Accesses use the port one at a time in program order, with at most two requests
outstanding and a three-entry response buffer that takes every response. Unit-stride, whole-register and mask
accesses move one aligned word per request with byte enables, and bytes are realigned between memory words and EGs
in the unit, so the port carries one word per cycle. When the base is not a multiple of four an access of n EGs takes
n + 1 words. A word without an enabled byte is not requested. The unit writes no EG for an entry that may not yet
write. A store also sends no request before it may write, and a load sends none before it is resolved without kill
(read-ahead, described below).

The address stage checks each access, except a unit-stride one at a misaligned base, once over the bytes from its
first element at or above vstart to its last element, masked-off elements included. A strided access needs stride x
vstart and stride x (vl - 1) for its range. Each product is formed as two partial products of the stride, by the low
four and the high three bits of the element index. The partial products are registered and summed in the next cycle,
and the base is added in the cycle after, because a sum of the base and both partial products does not fit in one
cycle. The answer of the range check is registered, so a passing access is trap-free two cycles after its request.

If the check fails, or the range crosses the top of the address space, each active element is checked on its own, in
order, by the element checker of the address stage (``chv_lsu_word_check``). One check is issued per cycle and its answer is registered two cycles later, so two more elements can be in
flight behind the one being answered. Words are requested only for bytes that have passed, and the two elements in
flight behind a failing one are discarded. A misaligned base traps at the first active element. A trap is raised
only once every active element below the faulting one has been written (loads) or sent (stores). An error response
is reported on the bus-error strobe at the earliest two cycles after the response, and the load bytes of that word
are not written.

Strided and indexed accesses move one element per request through the element walker (``chv_lsu_elem``). Their
elements are prepared in order by a check pipeline (``chv_lsu_check``) of three stages. The first stage forms the
address of one element per cycle, from the running strided address or from the base plus the index, and issues its
PMP check when the access is checked element by element. The second stage holds the element while the PMP answers,
and the third joins the registered answer to it and places it in a four-entry queue. For an indexed access the index
EGs are read in order into a three-entry buffer, so the next EG is on hand when the last index of the present one is
used. Once the last index EG of the streaming access is read, the reader moves on to the next access in the address
stage if that is indexed, so its first indices wait in the buffer behind the last ones of the streaming access. The walker takes one element per cycle from the queue, and a store reads its data EG for the next element in
the cycle before it is needed. Masked-off elements pass through the pipeline without a check. The first stage stops
at an active element that is misaligned or whose check fails, so at most the two elements behind it have been
checked when the walker traps.

An access that is checked element by element is trap-free once every active element has passed its check and no
answer is outstanding, which is a few cycles before the walker steps its last elements. Once the last element of the
streaming access is issued, the check pipeline starts on the next access if that is a strided or indexed access
waiting in the address stage, while the walker drains the queue. A failing answer of either access is kept with that
access. The elements of the next access follow in the queue, and the access is handed to the walker, without an idle
cycle, when the current one releases the streaming slot. A read of the next access's index EGs is held in a cycle in
which the walker reads store data, because a read bundle carries one entry. If the next access leaves the address
stage in any other way, what the pipeline has prepared for it, index EGs included, is discarded when the current
access releases the slot, and no other next access starts before that.

A load reads ahead of its write permission. Once it is resolved without kill, which the sequencer signals per entry
(``o_may_read``), its word or element steps advance and its read requests are sent as soon as every older access of
the unit has sent its own. Only bytes below the checked bound are stepped (a passed range check, or the elements
that passed their own checks), and the read limit of the mask still applies. The responses wait unrealigned in the
response places, and a load step leaves the step queue for the writer only once its entry may write, so nothing is
written, realigned or strobed before the permission, and the first EG is written in the cycle after it. At most three
words are read ahead, because a request is sent only with a response place free. Closing steps (end, trap and
halt) also wait for the permission, so traps and done reports keep program order.

A resolved load can still be removed by a trap of an older instruction or by a stop. In the cycle of its flush mask
its steps and unsent requests are cut from the step and request queues, and the response places it holds are
marked dead. Accesses queue in program order, so the work of removed entries is always a tail of each queue. A dead
response is dropped at the head of the buffer when it arrives, without a write or a bus-error strobe, and the unit
stays busy until then. A request already presented on the port stays until its grant, because the port may not
withdraw it, and its response is dropped. Entry numbers are reused after a flush, so nothing is matched by entry
number after the flush cycle.

A load halted as the restart candidate does not wait for its writes. It may write, but its write limit can still be
held closed by an older committed instruction. At the halt the writer drops the held EG whose write request is not
yet out, the EG being assembled by an element load, and each queued step of the load as it reaches the head,
taking its response if it has one. The load then closes at once and reports as restart point the first element of
the first dropped EG, or the walker's halt element when nothing was dropped, and every element below it has been
written or is masked off. An error response on a dropped word is still strobed, and the restarted load reads that
word again. Stores are not dropped, because they have no write limit.

Each walker keeps a progress flag for the halt answer. The flag is set by a step that requests memory, and by any
other element or word step, such as a masked-off element or a word without an enabled byte, once the access has its
write permission. Steps that a load took ahead of its permission are counted from the cycle the permission arrives.
A halted access reports progress when its flag is set or a load step was dropped, and it then restarts from the
walker's halt element or the first dropped EG. A load therefore restarts at the first element of a register write
it dropped, even when that element was masked off. An access without progress restarts from its own vstart, and
only such an access may close at the halt without its write permission. A strided or indexed access whose mask is
mostly clear still advances under frequent stops, because the masked-off elements it has stepped are counted.

Back-to-back element accesses are also limited by the commit rule, because a store sends no request before it may
write, and an access may not close before it may write. The timing of the checks, the read-ahead and the element
rates are listed in the table below, with every grant in the request cycle and one-cycle memory. The last two rows
are the rates of the strided and indexed stream tests, whose accesses are described in the verification document.

==============================================================  =================
Event                                                           Cycles
==============================================================  =================
Range check on the PMP port after dispatch, unit-stride         3
Range check on the PMP port after dispatch, strided             6
Element checks of one access, checked element by element        1 per element
Memory requests of one indexed or strided access                1 per element
Words read ahead of the write permission                        3
First EG write of a load that read ahead, after the permission  1
Halt answer of a load with no write out, after the halt          8 at most
Strided stream, 16 accesses of eight elements back to back      1.55 per element
Indexed stream, eight accesses of 32 elements, load and store   1.11 per element
==============================================================  =================

The indexed stream gives 0.905 element requests per cycle (``make test-top-indexed_stream``, 256 requests in 283
cycles), which meets the 0.9 of the requirement with little margin. About three port cycles are still lost at every
switch between its accesses. A store that follows a load takes the walker only after the load's last element and
needs its first data EG read before its first request. A load that follows a store cannot read its index EGs while
the store reads its data every cycle, so its first element leaves the check pipeline several cycles after the
store's last one.

5.3 Multiplier and divider
--------------------------

The multiplier (``chv_mul``) works in source EG steps over four 8x8 slices (``chv_mul_slice``) that take 9-bit
operands, so one slice serves signed and unsigned bytes. A pass is four 8x8 products: at SEW 8 the four elements of
an EG, at SEW 16 the 16x16 product of one element, and at SEW 32 one quarter of an element, so an element takes four
passes accumulated with shifts into a 64-bit accumulator split into lanes of 2 x SEW bits. The pipeline has stages
for partial products, combine, accumulate, and round and place, followed by a write-back queue. ``vsmul`` rounds
under the instruction's vxrm and saturates with vxsat. Multiply-adds read the accumulator EG one step ahead of vs1
and vs2, and widening multiply-adds read vs1 with the even wide destination EG and vs2 with the odd one, so no read
bundle needs three reads of one bank. At half width only two slices work and a pass takes two beats. The width is
sampled at every beat, and a change to full width in the middle of a pass finishes the pass at half width with the
partial sum kept. Divide and remainder run in ``chv_div``, a radix-2 restoring loop of SEW + 2 cycles per active
element that gives the RVV results for division by zero and overflow. At a halt the halted instruction's steps are
flushed from every stage and from the divider, so a divide group in progress is abandoned whole. Its results in
the write-back queue are dropped, except a head whose write request was already out in the cycle before.

5.4 FP16 unit
-------------

The FP16 unit (``chv_fpu``) has two lanes. Each holds a three-stage FMA pipe (``chv_fma16``) with one rounding per
fused multiply-add and a two-stage side path for compares, min and max, sign injection, classify and conversions
(``chv_fpu_cmp``, ``chv_fpu_cvt``). At full width the two elements of an EG go to the two lanes, and at half width lane
0 takes both in two beats. All five rounding modes come from the instruction's frm, subnormals are kept, a NaN result
is the canonical NaN 0x7E00, and tininess is detected after rounding. The flags of each EG ride on its register
write. Multiply-adds read the accumulator EG one step ahead, and a multiply-add with a scalar operand reads its first
accumulator EG together with its first step. The reductions run in lane 0 at both widths, in the
fixed orders of the table below, so that their results do not depend on the width. A sum reduction without an
active element performs no addition, so it writes vs1[0] unchanged, a NaN included, and sets no flag, as RVV 1.0
defines for ``vfredosum`` and ``vfredusum``. ``vfredmin`` and ``vfredmax`` without an active element likewise write
vs1[0] unchanged, a NaN included, and set no flag.

=================  ================================================================================================
Reduction          Order
=================  ================================================================================================
``vfredosum``      acc = vs1[0], then acc = acc + v[i] for every active element in index order
``vfredusum``      Eight partial sums P0 to P7. The active element with index i is added into P[i mod 8], and a
                   partial sum that has received no element takes the first one exactly. Then
                   ((P0+P1)+(P2+P3))+((P4+P5)+(P6+P7)) with empty partial sums skipped, and finally vs1[0] plus the
                   tree, or vs1[0] alone when every partial sum is empty
``vfredmin/max``   Exact in any order (minimumNumber and maximumNumber, -0 below +0)
=================  ================================================================================================

Every addition in these orders is one binary16 addition rounded under the instruction's frm.

At a halt the halted instruction's steps are flushed from the request register, the operand stage and both lanes,
and a reduction clears its partial sums. Its write-back slots are dropped, an open narrowing or mask group
included, except the head slot whose write request is already registered. The write-back queue records the last
destination EG written by every window entry, and the restart point is the first element of the EG after it.

5.5 Permutation unit
--------------------

The permutation unit (``chv_permute``) walks destination EGs in order and reads one source EG per cycle. Moves,
merges, ``vid`` and ``viota`` take one step per EG. Slides read each source EG once and keep it for the next step.
``vrgather.vv`` and ``vrgatherei16.vv`` read the index EG, wait a cycle for the indices and then read the source EG
of each active element, E + 2 cycles per destination EG with E elements per EG. ``vcompress`` reads the mask and one
source EG a step and writes each destination EG once it is full. Mask scans read one mask EG a step. Scalar results
(``vmv.x.s``, ``vfmv.f.s``, ``vcpop.m``, ``vfirst.m``) go to the sequencer with the done event. Sources read out of
order are whole-group reads in the hazard scheme.

At a halt the walk stops at once, also in the middle of a gather's destination EG, and the halted instruction's
steps are dropped from the request register, the result stage and the write-back queue as in the integer unit. The
lanes gathered for a destination EG that is not yet written are lost, and the restart point is its first element.

6. Width switch
===============

The half-width request is synchronized in two cycles (``chv_sync``) and registered once more for distribution, and
``o_half_active`` shows the registered value. Each unit takes the width at its next beat boundary, within 4 cycles of
the request reaching the input and without a drain. At half width the integer unit and the multiplier use their
lower two slices and the FP16 unit one pipe, and the inputs of the idle slices are held. In the integer unit every
input of slices 2 and 3 is held, the carry and equality chained from slice 1 and the function controls included,
from the first step issued at half width and whenever stage 1 is empty at half width. The upper shifters are held
with them, and the upper slices of the reduction accumulator from the first step that reaches it at half width and
whenever it holds no step at half width. The multiplier enables no
upper slice from the first beat after the switch. A multi-pass SEW 32 multiply
keeps its partial sum across a change. When the FP16 unit switches to half width with full-width work still inside
its pipes, the second pipe advances alone until it is empty while the first pipe and the operand stage wait, so that
both are never active together after the switch. No new step starts before that, so the switch costs at most three
cycles, the depth of the second pipe. The additions of a reduction keep the first pipe. The load-store unit, the
permutation unit and the register file are not affected. Results are bit-identical at both widths, because every
operation's order of evaluation is fixed.

7. Reset
========

Reset is synchronous and active low and applies to the whole block. Every control register is reset, and the
register file and the v0 shadow are not. During reset no port accepts a transfer, and the memory request and the
acknowledge are forced low. The PMP request leaves its flip-flop ungated, so it can still show a check in the first
cycle of reset, whose answer is ignored.
