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
Issue and CSR                   ``chv_decode``, ``chv_issue``        Issue handshake, decode and legality, vsetvl
                                                                     family, CSRs, snapshots, report queue
Sequencer                       ``chv_sequencer``                    Four-entry window, EG hazards, dispatch, commit
                                                                     inputs and work bound
Register file                   ``chv_vrf``, ``chv_vrf_bank``,       Four banks of two reads and one write,
                                ``chv_ram_2r1w``                     oldest-first arbitration, v0 shadow
Integer and fixed point         ``chv_alu``, ``chv_alu_slice``       Integer, fixed-point, mask-logical and reduction
                                                                     instructions
Load-store                      ``chv_lsu``, ``chv_fifo``            Memory instructions, PMP checks, two requests
                                                                     outstanding
Multiplier                      ``chv_mul``, ``chv_mul_slice``,      Not built in this release
                                ``chv_div``
FP16                            ``chv_fpu``, ``chv_fma16``           Not built in this release
Permutation and trap control    ``chv_permute``, ``chv_trap_ctrl``   Not built in this release
==============================  ===================================  ==================================================

The asynchronous half-width request enters through the synchronizer wrapper ``chv_sync``. The register-file banks
sit behind the storage wrapper ``chv_ram_2r1w``.

2. Instruction life cycle
=========================

2.1 Issue
---------

An accepted instruction enters the decode register. It leaves it (issues) when its checks are done and, for a vector
instruction, when the sequencer has a free entry. Decode checks legality against the vl, vtype, vstart, vxrm and frm
in effect, and every vector instruction carries this snapshot through execution, so a vsetvl never drains the block.
The vsetvl family and the CSR writes of vxrm, frm and vstart take effect as they issue. Configuration and CSR
instructions take no sequencer entry. Every accepted instruction takes a slot in the eight-entry report queue, which
keeps program order for acknowledges and saves the values of vl, vtype, vstart, vxrm and frm from before the
instruction.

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
range passes.

2.4 Traps
---------

A trap at element j of instruction I leaves the elements below j written and those from j on untouched, and sets
vstart to j. I is the oldest uncommitted instruction, so no younger instruction has written anything. Every younger
instruction is removed without a report, and vl, vtype, vxrm and frm are restored from I's slot.

2.5 Interrupt stop
------------------

The stop is not built in this release. Its rules are fixed by the interface specification and the budget below.
The stop latency must stay within 24 cycles with one-cycle grants: one cycle to register the request, at most 16 for
committed instructions, the drain of the halted instruction in parallel, and one to report. Instructions that RVV
does not allow to resume at a nonzero vstart (reductions, ``vcompress``, ``viota``, ``vmsbf``, ``vmsif``,
``vmsof``, ``vcpop`` and ``vfirst``) restart from element zero.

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

Each entry carries, per operand (vs1, vs2, vs3 and the mask in v0) and for its destination, the EG address range it
can touch and a pointer to the next EG not yet passed. Units walk groups in increasing EG order. The sequencer
advances read pointers from the register-file read grants and write pointers from the write grants, and derives two
registered limits per entry:

* The read limit of an operand is the smallest write pointer among older unfinished instructions whose destination
  range overlaps the operand's range. An EG below the limit can be read (RAW).
* The write limit is the smallest pointer among older unfinished instructions that read (WAR) or write (WAW) a range
  overlapping the destination. An EG below the limit can be written.

Because ranges are EG addresses, a change of SEW or LMUL between a producer and a consumer needs no special case.
Operands that are read out of order (gather and slide sources, the scalar operand of reductions, mask sources of mask
scans) count as not passed until their instruction completes. A limit is computed from registered pointers and is
itself registered, so a consumer reads an EG at the earliest two cycles after its producer wrote it.

3.3 Work bound
--------------

The bound of an entry is its own remaining work at half-width rates plus the largest bound among the instruction
ahead of it in the same unit, the producers of its operands and every older instruction whose ranges overlap its
destination, plus an allowance of three cycles for register-file ports that older instructions can take from it.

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

The integer unit has two stages over four 8-bit slices with carry and compare chaining between slices. Fixed-point
rounding follows the instruction's vxrm, and saturation sets vxsat. Reductions keep partial results and combine them
at the end, writing element 0 of the destination.

5.2 Load-store unit
-------------------

The load-store unit executes one instruction's requests at a time, in program order, with at most two requests
outstanding and a three-entry response buffer that takes every response, so the port sustains one word per cycle.
Unit-stride accesses move one aligned word per request with byte enables and realign bytes between memory words and
EGs. The address and PMP stage works one instruction ahead. It sends no request for an instruction that may not yet
write.

6. Width switch
===============

The half-width request is synchronized in two cycles and registered once more for distribution, and each unit
switches at its next beat boundary, within 4 cycles of the request reaching the input and without a drain. At half
width the integer unit uses its lower two slices and takes two beats per EG. Results are identical at both widths
because every operation's order of evaluation is fixed. When the FP16 unit is built, work already inside an FMA pipe
at the switch to half width must advance one half at a time on alternate cycles, so that both pipes are never active
together after the switch, and the work bound must count these cycles.

7. Reset
========

Reset is synchronous and active low and applies to the whole block. Every control register is reset, and the
register file and the v0 shadow are not. During reset no port accepts a transfer and no request is issued.
