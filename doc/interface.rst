=========================================
Chimayo-VPU Interface Specification
=========================================

1. Block
========

Chimayo-VPU is a RISC-V vector unit that sits beside a small in-order RV32IMFC core with Zfh. It implements RVV 1.0
at VLEN 128 and ELEN 32 for the Zve32x integer and fixed-point instructions and the binary16 arithmetic, compare
and convert instructions of Zvfh. The core sends it vector instructions and vector CSR accesses, resolves them
once its own speculation is settled, and retires each one on the acknowledge that the block sends when the
instruction can no longer trap. The block reads and writes memory through a 32-bit tightly coupled memory port
and checks every access against the core's PMP through a same-cycle check port.

The block has one clock (``i_clk``) and one synchronous active-low reset (``i_rst_n``). Every input is sampled and
every output is driven on the rising edge of ``i_clk``, except the half-width request, which is asynchronous. One
parameter set ships, and the instances of a system differ only in the hart-ID strap.

2. Ports
========

2.1 Clock, reset and straps
---------------------------

The clock, reset and strap ports are listed in the table below.

=================  =====  =====  ==========================================================
Port               Dir    Width  Description
=================  =====  =====  ==========================================================
``i_clk``          in     1      Clock
``i_rst_n``        in     1      Synchronous reset, active low
``i_hart_id``      in     8      Hart-ID strap, visible only in the ``vimpl`` CSR
``i_half_req``     in     1      Half-width request from the power manager, asynchronous
``o_half_active``  out    1      Width in effect, 1 for half width
=================  =====  =====  ==========================================================

2.2 Issue, resolve and report
-----------------------------

The instruction channel from the core and the acknowledge channel back to it use the ports below.

=====================  =====  =====  ==========================================================
Port                   Dir    Width  Description
=====================  =====  =====  ==========================================================
``i_issue_valid``      in     1      An instruction is presented
``o_issue_ready``      out    1      The block accepts the presented instruction
``i_issue_tag``        in     5      Core tag of the instruction
``i_issue_instr``      in     32     Instruction word
``i_issue_rs1``        in     32     Value of x[rs1]
``i_issue_rs2``        in     32     Value of x[rs2]
``i_issue_frs1``       in     32     Value of f[rs1], NaN-boxed for binary16
``i_resolve_valid``    in     1      Resolve strobe
``i_resolve_tag``      in     5      Tag of the instruction resolved
``i_resolve_kill``     in     1      The instruction and every younger one are removed
``o_report_valid``     out    1      Acknowledge strobe
``o_report_tag``       out    5      Tag of the acknowledged instruction
``o_report_trap``      out    1      The instruction took a synchronous trap
``o_report_cause``     out    4      Exception code of the trap
``o_report_tval``      out    32     Trap value
``o_report_vstart``    out    7      Element at which the trap was taken
``o_report_result``    out    32     Scalar result, 0 when the instruction has none
=====================  =====  =====  ==========================================================

2.3 Stop and floating-point state
---------------------------------

The interrupt-stop handshake and the floating-point state shared with the core use the ports below.

=====================  =====  =====  ==========================================================
Port                   Dir    Width  Description
=====================  =====  =====  ==========================================================
``i_stop_req``         in     1      Interrupt-stop request, held until ``o_stop_done``
``o_stop_done``        out    1      Stop complete strobe
``o_stop_restart``     out    1      ``o_stop_tag`` names an instruction to reissue
``o_stop_tag``         out    5      Tag of the restart instruction
``o_stop_vstart``      out    7      vstart of the restart instruction
``o_frm``              out    3      Rounding mode for the core's scalar FPU
``i_fflags_valid``     in     1      The core accrues scalar floating-point flags
``i_fflags``           in     5      Flags to accrue (NV, DZ, OF, UF, NX in bits 4 to 0)
=====================  =====  =====  ==========================================================

2.4 Status
----------

The status outputs below let the core order its own memory accesses against vector ones.

======================  =====  =====  ==========================================================
Port                    Dir    Width  Description
======================  =====  =====  ==========================================================
``o_idle``              out    1      Nothing accepted and unfinished, no memory access outstanding
``o_vstore_pending``    out    1      A vector store is accepted and not finished
``o_vaccess_pending``   out    1      A vector load or store is accepted and not finished
``o_bus_err``           out    1      Imprecise bus-error strobe
``o_bus_err_addr``      out    32     Word-aligned byte address of the erroring request
======================  =====  =====  ==========================================================

2.5 Memory and PMP
------------------

The memory port and the PMP check port use the ports below.

=====================  =====  =====  ==========================================================
Port                   Dir    Width  Description
=====================  =====  =====  ==========================================================
``o_mem_req``          out    1      Request
``i_mem_gnt``          in     1      Grant
``o_mem_addr``         out    32     Word-aligned byte address
``o_mem_we``           out    1      Write
``o_mem_be``           out    4      Byte enables
``o_mem_wdata``        out    32     Write data
``i_mem_rvalid``       in     1      Response
``i_mem_rdata``        in     32     Read data
``i_mem_err``          in     1      Error response
``o_pmp_valid``        out    1      PMP check request
``o_pmp_addr``         out    32     Lowest byte address of the range
``o_pmp_len``          out    32     Length of the range in bytes
``o_pmp_write``        out    1      The range is checked for a store
``i_pmp_allow``        in     1      The whole range is allowed, in the same cycle
=====================  =====  =====  ==========================================================

2.6 Timing
----------

The port timing that sign-off rests on is listed in the table below, with T = 1876 ps and every time measured from
the rising edge of ``i_clk``.

==============================================  ===========================  =============
Ports                                           Maximum                      Minimum delay
==============================================  ===========================  =============
Every input except ``i_pmp_allow``              Arrives by 0.4T (750 ps)     50 ps
``i_pmp_allow``                                 Needed by 0.7T (1313 ps)     50 ps
Every output except the PMP request             Valid by 0.6T (1126 ps)      50 ps
``o_pmp_valid``, ``o_pmp_addr``, ``o_pmp_len``  Valid by 0.3T (563 ps)       50 ps
and ``o_pmp_write``
==============================================  ===========================  =============

The PMP request and answer leave the SoC 0.4T (750 ps) for wires and the range check. ``i_half_req`` is
asynchronous and is not timed.

3. Issue
========

3.1 Instructions sent to the block
----------------------------------

The core sends the block every instruction with major opcode OP-V, every LOAD-FP and STORE-FP instruction whose
width field is 0, 5, 6 or 7, and every CSR instruction (``csrrw``, ``csrrs``, ``csrrc`` and their immediate forms)
whose CSR is ``fflags``, ``frm``, ``fcsr``, ``vstart``, ``vxsat``, ``vxrm``, ``vcsr``, ``vl``, ``vtype``, ``vlenb`` or
``vimpl``. It sends x[rs1] and x[rs2] with every instruction and f[rs1] with every instruction that has an f
operand. Values on operand ports that an instruction does not use are ignored. The immediate of ``csrr*i`` is taken
from the instruction word.

3.2 Handshake
-------------

An instruction is accepted in a cycle in which ``i_issue_valid`` and ``o_issue_ready`` are both high. The presented
tag, instruction and operands must stay stable while ``i_issue_valid`` is high and ``o_issue_ready`` is low.
``o_issue_ready`` depends only on the block's own state, never on the presented instruction, and is driven from
flip-flops. It is low during reset, from the cycle after ``i_stop_req`` rises until the stop is over, in the cycle
after a resolve with the kill bit, in the cycle that reports a trap, and while the eight-entry report queue is full.
It may also be low from the cycle after the block finds a trap (an illegal instruction leaves decode, or an access
faults) until the trap is reported. After a slot is freed it rises in the next cycle.

Every accepted instruction is acknowledged exactly once on the report channel, in program order, unless it is
removed by a kill, by a trap of an older instruction, or by an interrupt stop.

3.3 Resolve and kill
--------------------

The core may issue speculatively. It must resolve every accepted instruction exactly once, in acceptance order,
with ``i_resolve_valid``, the instruction's tag and ``i_resolve_kill``. The earliest resolve of an instruction is
in the cycle after its acceptance. The block registers the resolve channel, so a resolve and a kill take effect in
the cycle after the core sends them. A resolve with the kill bit removes the named instruction and every younger
accepted instruction, and the core must not resolve those again. A removed instruction writes no register, no
memory and no CSR. The block sends the memory requests of an instruction only once it is resolved without kill, so
a killed instruction sends none. A load that is resolved may read memory before it is acknowledged. If it is then
removed by a trap of an older instruction or by a stop, no further read of it starts, a read already on the port is
completed, the responses to its reads are discarded, an error response among them raises no bus-error strobe, and
nothing of it is written. The vl, vtype, vstart, vxrm and frm CSRs are
restored to their values before the oldest removed instruction. A store of an older instruction that is in
progress when a younger instruction is killed completes normally.

A resolve whose tag does not name the oldest unresolved instruction in the block is ignored. This covers a resolve
sent in the cycle of a trap report or of ``o_stop_done`` for an instruction that it removed. A kill sent in the
cycle before ``o_stop_done`` that names the restart candidate is honoured, and ``o_stop_done`` then comes with
``o_stop_restart`` low. The core sends no resolve for an
instruction after it has been removed by a trap report or stop done.

The core must not present an instruction in the cycle in which it sends a kill, and the block does not accept one
in the cycle after it.

3.4 Acknowledge
---------------

The block acknowledges an instruction with ``o_report_valid`` when the instruction is resolved without kill, every
older instruction has been acknowledged, and the instruction can no longer trap and will finish within a bounded
number of cycles (the commit rule of the architecture specification). The acknowledge carries the scalar result of
the instruction, if it has one, in ``o_report_result``. At most one acknowledge is sent per cycle, and the earliest
acknowledge of an instruction comes three cycles after its acceptance. The core retires a vector instruction on its
acknowledge and never retires a younger instruction of its own before it.

The scalar results are listed in the table below.

======================================  ===================================================
Instruction                             ``o_report_result``
======================================  ===================================================
``vsetvli``, ``vsetivli``, ``vsetvl``   The new vl
CSR instruction                         The CSR value before the instruction
``vmv.x.s``                             Element 0 of vs2, sign-extended to 32 bits
``vfmv.f.s``                            Element 0 of vs2, NaN-boxed to 32 bits
``vcpop.m``                             Number of active set mask bits
``vfirst.m``                            Index of the first active set mask bit, or -1
Any other                               0
======================================  ===================================================

A trap is reported in place of the acknowledge, with ``o_report_trap`` high, the cause, the trap value and the
element at which the trap was taken. Every instruction younger than the trapping one is removed without a report,
and vl, vtype, vxrm and frm are restored to their values before the trapping instruction. The vstart CSR takes the
reported element. The core must not present an instruction in the cycle of a trap report, and it redirects to its
trap handler after it. The trap causes are listed in the table below.

=====  ==========================  ===============================================
Code   Cause                       ``o_report_tval``
=====  ==========================  ===============================================
2      Illegal instruction         The instruction word
4      Load address misaligned     Address of the faulting element
5      Load access fault           Address of the faulting element
6      Store address misaligned    Address of the faulting element
7      Store access fault          Address of the faulting element
=====  ==========================  ===============================================

4. Interrupt stop
=================

The core requests a stop by raising ``i_stop_req`` and holding it until ``o_stop_done``. The request is registered,
and from the next cycle the block accepts no instruction. Resolved configuration and CSR instructions at the head of
the report queue are committed, because they did all their work at issue, so they are acknowledged first, one a
cycle. From then on the block sends no acknowledge, and acknowledged instructions finish.
Every instruction younger than the oldest unacknowledged one (the restart candidate) is removed at once, and vl,
vtype, vxrm and frm return to their values before the first removed instruction. The restart candidate is then
handled as listed in the table below.

=====================================================  ============================================================
Restart candidate                                      Outcome
=====================================================  ============================================================
None                                                   ``o_stop_done`` with ``o_stop_restart`` low
Not a vector instruction, unresolved, or not started   Removed, restart from its own vstart
A vector instruction that has written elements, or     Halted at an element boundary, restart from the first
a committed access that has stepped elements           element not done
A reduction, ``vcompress``, ``viota``, ``vmsbf``,      Removed, restart from element zero
``vmsif``, ``vmsof``, ``vcpop`` or ``vfirst``
Finished before it could be halted                     Acknowledged during the stop, ``o_stop_restart`` low
Trapped before the stop                                Restart from the element of the trap, which traps again
Killed during the stop                                 Removed as by any kill, ``o_stop_restart`` low
=====================================================  ============================================================

At the halt the candidate starts no further element. An element whose register write is already requested
completes and is written. Every other element of an arithmetic instruction or a load is dropped, whether it waits
for an operand, the pipeline, a memory response or a write limit, and a load takes the responses of its dropped
words without writing them. An error response to a dropped word is still reported on the bus-error strobe. A store
completes the words it has requested. The restart element is the first element not done. Every element below it is
written (for a store, sent) or masked off, and the vxsat and fflags of exactly the written elements are accrued.
An access that has its write permission counts the masked-off elements it has stepped as done, so a strided or
indexed access whose mask is mostly clear still advances under frequent stops. A load may restart at the first
element of a register write it dropped, even when that element was masked off.
A reduction, ``vcompress``, ``viota``, ``vmsbf``, ``vmsif`` or ``vmsof`` that restarts from element zero may leave
part of its destination written, because it writes as it goes. The reissued instruction writes the destination
completely, and its sources cannot overlap its destination, so the result is unchanged. A divide group in progress
is abandoned whole. An instruction that restarts from element zero, and a divide group, complete under repeated
stops only if the core leaves each a stop-free interval as long as its own run after the reissue. With one-cycle
memory the longest is 198 cycles, for ``vfredosum.vs`` over 64 elements (``make restart-sweep``).

When the restart candidate has been halted or removed and every acknowledged instruction has finished, vl, vtype, vxrm
and frm return to their values before the candidate, the vstart CSR takes the restart element, and ``o_stop_done``
pulses for one cycle with ``o_stop_restart`` high, the candidate's tag on ``o_stop_tag`` and the restart element on
``o_stop_vstart``. The core must reissue that instruction after the interrupt. With ``o_stop_restart`` low the core
resumes after the last acknowledged instruction. After ``o_stop_done`` nothing is in flight except reads of loads
that the stop removed, whose responses are discarded (section 7), and the block accepts instructions again once
``i_stop_req`` has been low for a cycle. A resolve naming an instruction that the stop removed is ignored, also in the
cycle of ``o_stop_done``.

Resolves and kills keep working during a stop, each taking effect in the cycle after the core sends it. A kill sent
in the cycle in which ``i_stop_req`` rises, or later, is therefore seen no earlier than the registered request. While
done configuration and CSR instructions are acknowledged ahead of the stop, a kill removes its instructions as at any
other time, and a restart candidate killed at any point before ``o_stop_done`` gives ``o_stop_restart`` low.

The latency from ``i_stop_req`` to ``o_stop_done`` is at most 24 cycles when memory grants every request in the
cycle in which it is made and answers it in the next cycle.

5. Floating-point state
=======================

The block is the only owner of ``fcsr``. It drives the frm field on ``o_frm`` at all times. After a write of ``frm``
or ``fcsr``, ``o_frm`` shows the new value at the latest in the cycle after the acknowledge of the writing
instruction, and it may show it earlier. The core accrues the flags of each retired scalar floating-point
instruction with ``i_fflags_valid`` and ``i_fflags``. The core presents an access to ``fcsr``, ``frm`` or ``fflags``
only after its own older scalar floating-point instructions have retired. A flag strobe in the same cycle as a write
of ``fflags`` or ``fcsr`` takes effect after the write, so the result is the written value with the strobed flags
set.

6. Memory ordering
==================

The block performs its own memory accesses in program order. Because a memory instruction can be acknowledged
before its last request, the core orders its own accesses with the status outputs and must follow these rules:

* It holds a scalar load while ``o_vstore_pending`` is high.
* It holds a scalar store while ``o_vaccess_pending`` is high.
* It drains its own stores before presenting a vector load or store.

``o_vstore_pending`` is high from the cycle after a vector store is accepted, and it is still high in the cycle
after the last response of the store. ``o_vaccess_pending`` does the same for any vector load or store. Both also
count an illegal vector load or store until its trap is reported. ``o_idle`` is high when no accepted instruction is
unfinished and no memory access is outstanding.

When memory grants every request in the cycle in which it is made and answers it in the next cycle, every access
that a pending output counts sets a bound, which is cycle L + n after its last response, or cycle 18 after its end
if that is later. The output falls at the latest in the last of these cycles. An access ends with its acknowledge or
its trap report, or with the kill, the trap report of an older instruction or the ``o_stop_done`` that removes it.
Here n is the number of masked-off words (unit-stride, whole-register and mask accesses) or elements (strided and
indexed accesses) that the access steps after its last request, and L is listed in the table below. For an access
that sends no request only its end counts.

========================================  ===
Access                                    L
========================================  ===
Store                                     4
Unit-stride, whole-register or mask load  5
Strided or indexed load                   6
========================================  ===

With slower memory the outputs can fall later, which is safe for the core's ordering.

7. Memory port
==============

A request is transferred in a cycle in which ``o_mem_req`` and ``i_mem_gnt`` are both high. The address, write
enable, byte enables and write data are held stable from the first cycle of the request until it is granted. The
grant may come in the request cycle. Every request moves one aligned 32-bit word. At most two requests are
outstanding (granted and not yet answered). A read enables the bytes of the active elements of its access in that
word, and never a byte outside the range that its PMP check covered. A load that is halted after a read may have
enabled bytes of elements at or above its restart element.

The block sends its requests in program order, one access at a time. A store sends its writes only when every
older instruction is committed. A load sends its reads once it is resolved without kill and every older access has
sent all of its requests, which can be before the load may write its registers. A read of a load that is later
removed is answered as usual, and the response is discarded. ``o_vaccess_pending`` and ``o_idle`` count such reads
until they are answered, also after the trap report or ``o_stop_done`` that removed the load.

Memory answers every request, read or write, with one ``i_mem_rvalid`` pulse, in request order, at the earliest in
the cycle after the grant. The block never refuses a response. ``i_mem_rdata`` carries the read data of a read.
``i_mem_err`` with the response marks an error response. An error cannot be a precise trap, because the instruction
may already be acknowledged. The block pulses ``o_bus_err`` with the word-aligned byte address of the request in
``o_bus_err_addr``, leaves the register bytes that the erroring read would have written unchanged, and completes the
instruction. A word that a halted load drops is read again by the reissued load, so it can get a strobe each time. A
store that gets an error response is not retried.

The memory system must be reset with the block, and no response may arrive for a request granted before a reset.

8. PMP port
===========

The block presents a byte range on ``o_pmp_addr`` and ``o_pmp_len`` with ``o_pmp_valid`` and the access type on
``o_pmp_write``. The PMP answers in the same cycle with ``i_pmp_allow`` high when every byte of the range is
allowed. The block drives these outputs straight from flip-flops, ``o_pmp_valid`` included, and captures the answer
in a flip-flop. A new range can be presented in every cycle.

A unit-stride or strided access is checked once over the bytes from its first to its last body element (masked-off
elements included), from the lower of the two addresses. When that check fails, or the range crosses the top of the
address space, and for every indexed access, the block checks the active elements in element order with a length of
EEW, at most one per cycle, and the first one that fails traps with an access fault. Up to two active elements
that follow a failing one may be checked as well, and their answers are ignored. Masked-off elements are never
checked and never fault.

A unit-stride access at a misaligned base makes no check. Its first active element traps or trims vl as a
misaligned element (section 11.2), and with every element masked off the access completes.

9. Width sideband
=================

``i_half_req`` is synchronized inside the block. The width in effect, reported on ``o_half_active``, follows the
request within 4 cycles of its change at the input, without draining the block. At half width the integer unit,
the multiplier and the FP16 unit use half of their datapath. Results are bit-identical at both widths.

10. Control and status registers
================================

The CSRs that the block holds are listed in the table below. Reset values apply after every reset.

==========  ========  ======  ===========  ==============================================================
Address     Name      Access  Reset value  Content
==========  ========  ======  ===========  ==============================================================
0x001       fflags    RW      0            Accrued floating-point flags
0x002       frm       RW      0            Floating-point rounding mode
0x003       fcsr      RW      0            frm in bits 7:5, fflags in bits 4:0
0x008       vstart    RW      0            First element to execute, 7 bits
0x009       vxsat     RW      0            Fixed-point saturation flag
0x00A       vxrm      RW      0            Fixed-point rounding mode
0x00F       vcsr      RW      0            vxrm in bits 2:1, vxsat in bit 0
0xC20       vl        RO      0            Vector length
0xC21       vtype     RO      0x80000000   Vector type (vill set after reset)
0xC22       vlenb     RO      16           VLEN in bytes
0xFC0       vimpl     RO      see below    Implementation register
==========  ========  ======  ===========  ==============================================================

The fields of ``vimpl`` are listed in the table below. Every other bit reads as 0.

=====  ===========================================================
Bits   Content
=====  ===========================================================
7:0    Hart-ID strap
15:8   VLEN in bytes (16)
16     1, Zve32x implemented
17     1, binary16 subset of Zvfh implemented
24     Half width in effect
=====  ===========================================================

A read of ``vl``, ``vtype``, ``vlenb``, ``vxrm``, ``frm`` or ``vstart`` returns the value seen by instructions in
program order. Bit 24 of ``vimpl`` gives the width in effect in some cycle between the acceptance of the read and
its acknowledge. Writes of ``vxrm``, ``frm`` and ``vstart`` take effect for every younger instruction and are undone
if the writing instruction is removed. Accesses to ``vxsat``, ``fflags``, ``vcsr`` and ``fcsr`` wait until every
older instruction has finished, because in-flight instructions accrue into them, and no younger instruction is
accepted into execution until they are acknowledged. An access writes ``vxsat``, ``fflags``, ``vcsr`` or ``fcsr``
only when it is resolved without kill. A CSR instruction that writes ``vl``, ``vtype``, ``vlenb`` or ``vimpl``, or
names any other CSR, is an illegal instruction. ``csrrs`` and ``csrrc`` with rs1 = x0, and their immediate forms
with a zero immediate, do not write.

11. Execution rules
===================

11.1 Configuration
------------------

``vsetvli``, ``vsetivli`` and ``vsetvl`` take effect at once for every younger instruction, so the block never drains
for a configuration change. The new vl is min(AVL, VLMAX). With rs1 = x0 and rd not x0, AVL is VLMAX. With rs1 = x0
and rd = x0 the current vl is kept, and vill is set if the new VLMAX differs from the current one or vill is
already set. vill is set, with vtype = 0x80000000 and vl = 0, when SEW is above 32, LMUL is reserved, LMUL is below
SEW/ELEN (mf8 always, mf4 unless SEW is 8, mf2 at SEW 32), or any of bits 31:8 of the vsetvl operand is set.

11.2 Elements
-------------

Tail-agnostic and mask-agnostic settings are treated as undisturbed. Masked-off elements, elements below vstart and
tail elements keep their values, including the tail bits of mask destinations. If vstart is not below vl, no element
is written. ``vmv.s.x`` and ``vfmv.s.f`` write element 0 whenever vstart is below vl, as RVV defines them. vstart
is reset to 0 after every vector instruction, including the vsetvl family. A CSR instruction is
not a vector instruction and leaves vstart as it is, unless it writes vstart itself.

A strided access uses x[rs2] as a signed byte stride, zero and negative strides included. An indexed access adds the
zero-extended index element to x[rs1], and its ordered and unordered forms both run in element order. A misaligned
element (address not a multiple of its EEW) traps with the misaligned cause. A fault-only-first load traps only when
element 0 faults or is misaligned. When a later element j faults or is misaligned, vl becomes j, the elements below j
are written and the load completes without a trap, so a fault-only-first load with vstart above 0 never traps.

Whole-register loads and stores ignore vl and vtype, and vstart applies to them. A ``vmv<nr>r.v`` issued while vill
is set counts vstart in bytes. ``vlm.v`` and ``vsm.v`` use EEW 8 and ceil(vl/8) elements.

11.3 Implemented subset
-----------------------

This release executes the vsetvl family, the CSR instructions above, every integer, fixed-point, multiply and divide
instruction of Zve32x, the binary16 instructions of the Zvfh subset, the permutation and mask-scan instructions, and
unit-stride, strided, indexed (ordered and unordered), fault-only-first, whole-register and mask loads and stores.
The binary16 instructions include the conversions between binary16 and binary32 (``vfwcvt.f.f.v``, ``vfncvt.f.f.w``
and ``vfncvt.rod.f.f.w``), which execute at SEW 16. Segment accesses are outside the subset and trap by rule 1 of
section 11.4.

11.4 Legality
-------------

A vector instruction raises an illegal-instruction trap when any of the rules below holds for the vtype, vl, vstart
and frm in effect when it issues.

1. The encoding is outside the subset. This includes an operand form that funct6 does not define, a nonzero vs2
   field in ``vmv.v.*``, ``vfmv.v.f``, ``vmv.s.x``, ``vfmv.s.f`` and ``vid.v``, and a ``vmv<nr>r.v`` whose simm5
   field is not 0, 1, 3 or 7. For loads and stores it includes mew = 1, a width code other than 000, 101, 110 or
   111, a unit-stride lumop or sumop other than 00000, 01000, 01011 or 10000 (10000 for loads only), nf other than
   0 (other than 0, 1, 3 or 7 for whole-register accesses), and a width code other than 000 for ``vs<n>r.v``,
   ``vlm.v`` and ``vsm.v``. Floating-point divide, square root, reciprocal estimates, widening floating-point
   arithmetic and reductions, ``vzext.vf8``, ``vsext.vf8``, segment accesses and EEW 64 are outside the subset.
2. vtype is unusable: vill is set, SEW is above 32, vlmul is 100, or LMUL is below SEW/32. Whole-register moves,
   loads and stores are exempt.
3. An operand's EEW is outside 8 to 32 or its EMUL (EEW / SEW x LMUL) is outside 1/8 to 8.
4. A register-group operand with EMUL above 1 has a register number that is not a multiple of EMUL, or a
   whole-register operand has a register number that is not a multiple of its register count.
5. The destination group shares a register with the vs1 or vs2 group, the instruction is not a reduction, and
   none of the cases below allows it. Mask operands count as EEW 1.

   * Equal EEW allows any overlap.
   * A destination EEW below the source EEW is allowed when the destination starts at the first register of the
     source group.
   * A destination EEW above the source EEW is allowed when the source EMUL is at least 1 and the source group
     ends at the last register of the destination group.

   ``vslideup``, ``vslide1up``, ``vfslide1up``, ``vrgather``, ``vrgatherei16``, ``vcompress``, ``viota``,
   ``vmsbf``, ``vmsif`` and ``vmsof`` allow no overlap at all.
6. vm = 0 (a mask, carry-in or merge selector in v0) and the destination group contains v0. Reductions and
   mask-destination instructions are exempt, except ``vmsbf``, ``vmsif`` and ``vmsof``. ``vadc``, ``vsbc``,
   ``vmerge``, ``vfmerge`` and masked loads into v0 are therefore illegal, and ``vmadc`` and ``vmsbc`` into v0 are
   legal. Stores write no register and are not affected.
7. vm = 0 for the mask-logical instructions, ``vcompress``, ``vmv.x.s``, ``vmv.s.x``, ``vfmv.f.s``,
   ``vfmv.s.f``, ``vmv<nr>r.v``, whole-register loads and stores, ``vlm.v`` and ``vsm.v``, or vm = 1 for ``vadc``
   and ``vsbc``.
8. vstart is not 0 for a reduction (integer, widening or floating-point), ``vcompress``, ``vcpop.m``,
   ``vfirst.m``, ``vmsbf``, ``vmsif``, ``vmsof`` or ``viota``.
9. A floating-point instruction (OPFVV or OPFVF) issues at a SEW other than 16, or other than 8 for
   ``vfwcvt.f.xu.v``, ``vfwcvt.f.x.v``, ``vfncvt.xu.f.w``, ``vfncvt.x.f.w``, ``vfncvt.rtz.xu.f.w`` and
   ``vfncvt.rtz.x.f.w``.
10. A floating-point instruction other than ``vfmv.f.s`` and ``vfmv.s.f`` issues with frm = 5, 6 or 7.

The legality of CSR instructions is given in section 10. The vsetvl family is never illegal.

12. Reset
=========

While ``i_rst_n`` is low the block accepts no instruction, sends no acknowledge, makes no memory request, and
ignores resolves, stop requests, flag strobes, memory responses and PMP answers. ``o_issue_ready``, ``o_mem_req``
and ``o_report_valid`` are low in every cycle in which ``i_rst_n`` is low. ``o_pmp_valid`` is low from the first
rising edge of ``i_clk`` at which ``i_rst_n`` is low until the block makes a new check after the reset. In the first
cycle in which ``i_rst_n`` is low it can still show a check begun before the reset, and the block ignores the
answer. The PMP check holds no state, so the core and the PMP need nothing for it.

Every CSR takes its reset value. The vector register contents are not reset and are unspecified after a reset. In
the first cycle after ``i_rst_n`` rises the block can accept an instruction.

A reset removes every instruction that the block has accepted, acknowledged or not, without a report, and an
acknowledged store sends none of its remaining requests. The core must therefore be reset together with the block.

13. Requests that meet
======================

The outcome of requests that can meet on one resource is listed in the table below.

=============================================================  ==============================================
Case                                                           Outcome
=============================================================  ==============================================
Resolve and acknowledge of different instructions, same cycle  Both take effect
Kill and acknowledge of an older instruction, same cycle       Both take effect
Resolve of an instruction removed by a trap report that cycle  Ignored
Flag strobe and write of fflags or fcsr, same cycle            Written value with the strobed flags set
Vector store and a later scalar load of the same word          Ordered by the core with ``o_vstore_pending``
Vector load and a later scalar store of the same word          Ordered by the core with ``o_vaccess_pending``
Two vector accesses to the same word                           Program order
Register-file port contention between instructions             The older instruction wins, results unchanged
=============================================================  ==============================================
