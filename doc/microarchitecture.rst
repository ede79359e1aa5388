Raglan-VPU microarchitecture
============================

The datapath is 128 bits wide, split into four 32-bit lanes. One 128-bit slice of a vector register is an element group (EG). EG e of register r holds bits 128e to 128e+127, and its address in the register file is 4r+e (7 bits). Lane l holds bits 32l to 32l+31 of every EG. An LMUL 8 register group holds 32 EGs. Every unit moves at most one EG per cycle.

Shared constants live in ``rtl/rgv_defines.vh``, which every module includes inside its body.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Modules
     - Job
   * - issue and configuration
     - ``rgv_issue``
     - 8-entry queue with predecode, decode and dispatch, vector CSRs, vset, illegal instructions, RAW/WAR/WAW checks
   * - register file
     - ``rgv_vrf``, ``rgv_vrf_lane``, ``rgv_vrf_arb``, ``rgv_secded_enc``, ``rgv_secded_dec``
     - 4 lane slices of 128 words of 39 bits, 3 operand read ports and 2 read-modify-write ports, RD stage, chain registers, port arbiter, post-reset clear
   * - scoreboard
     - ``rgv_sb``, ``rgv_sb_copy``
     - writer tag and per-EG ready bits per register, three voted copies with parity
   * - ALU
     - ``rgv_alu`` (two instances)
     - integer and fixed-point operations, compares, widening and narrowing
   * - multiply
     - ``rgv_mul``
     - multiply, multiply-high, widening multiply, multiply-accumulate, vsmul
   * - reduction and permute
     - ``rgv_rdp``
     - reductions, slides, ``vmv.x.s``, ``vmv.s.x``
   * - load-store
     - ``rgv_lsu``
     - AXI4 manager, all addressing modes
   * - commit
     - ``rgv_cmt``
     - reorder buffer, in-order commit, responses, vxsat, traps

Each execution unit (ALU 0, ALU 1, multiply, reduction and permute, load-store) holds one instruction at a time in its own sequencer and emits one micro-op per cycle at most. Unit indices are 0 to 4 in that order.

Pipeline
--------

Cycle 0 is the cycle in which the issue handshake completes.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
     - Work
   * - 0
     - IQ
     - handshake, predecode into the queue entry (or straight into the dispatch register when the queue is empty)
   * - 1
     - DS + GR
     - decode, vtype/vl, hazard checks, ROB allocation, dispatch; the unit's sequencer may win its first grant in the same cycle
   * - 2
     - RD
     - register-file read from registered selects, SECDED syndrome and correction beside the raw path, operand select, operand registers loaded
   * - 3
     - EX / EX1
     - ALU execute / multiply stage 1; old-destination read by the write port
   * - 4
     - WB / EX2
     - ALU write-back (merge, encode, write, scoreboard update, chain register load) / multiply stage 2
   * - 5
     - EX3
     - multiply stage 3
   * - 6
     - WB
     - multiply write-back

A micro-op granted in cycle t reads in t+1 and writes back in t+L, where L is its unit's write latency: 3 for the ALU, 5 for multiply, 3 for reduction and permute and 3 for load-store.

Dispatch
~~~~~~~~

Dispatch sends one instruction per cycle at most to one unit. It needs a free ROB entry, an idle target unit and no hazard:

- WAR: no older in-flight instruction reads a register of the new instruction's destination group.
- WAW: no older in-flight instruction of another unit writes a register of the destination group. An older writer in the same unit is allowed, and an ALU instruction is steered to the ALU that holds such a writer.
- Vector CSR reads and writes of vstart, vxrm, vxsat and vcsr wait until the ROB is empty.

"In flight" means dispatched and not yet completed. An ALU instruction with no WAW constraint goes to an idle ALU, ALU 0 first.

Dispatch bus
~~~~~~~~~~~~

``rgv_issue`` drives one bus to all units, with a one-hot valid.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``ds_valid``
     - 5
     - one-hot: the unit takes the instruction at this edge
   * - ``ex_busy``
     - 5 (in)
     - the unit cannot take an instruction this cycle
   * - ``ds_op``
     - 6
     - unit operation (``RGV_ALU_*``, ``RGV_MUL_*``, ``RGV_RDP_*``, ``RGV_LSU_*``)
   * - ``ds_masked``
     - 1
     - vm = 0: v0 masks the operation (for ``vmerge``, v0 selects the source instead)
   * - ``ds_opnd``
     - 2
     - operand form: ``RGV_OPND_VV``, ``_VX``, ``_VI``
   * - ``ds_wide_vs2``
     - 1
     - vs2 has EEW 2*SEW (``.wv`` and ``.wx`` forms; narrowing operations imply it)
   * - ``ds_vd``, ``ds_vs1``, ``ds_vs2``
     - 5 each
     - register numbers (for loads and stores ``ds_vd`` is the data register and ``ds_vs2`` the index register)
   * - ``ds_scalar``
     - 32
     - the scalar operand: rs1 for ``.vx``, the immediate for ``.vi``, sign-extended or zero-extended as RVV 1.0 defines for the operation
   * - ``ds_rs2``
     - 32
     - rs2 (stride)
   * - ``ds_sew``, ``ds_lmul``
     - 2, 2
     - SEW and LMUL codes (``RGV_SEW_*``, ``RGV_LMUL_*``)
   * - ``ds_vl``
     - 10
     - vl
   * - ``ds_vstart``
     - 9
     - vstart captured at dispatch
   * - ``ds_vxrm``
     - 2
     - rounding mode
   * - ``ds_rob``
     - 3
     - ROB index, which is also the scoreboard writer tag
   * - ``ds_chk``
     - 4
     - per operand group {v0, vd, vs1, vs2}: reads of it wait for the scoreboard ready bit. Clear for a group that overlaps the instruction's own destination group
   * - ``ds_prod``
     - 5
     - units holding an in-flight writer of one of the instruction's sources
   * - ``ds_mop``, ``ds_eew``
     - 2, 2
     - load-store addressing mode and EEW code

A unit whose instruction writes nothing (vl is 0, vstart is not below vl) still signals completion, in the cycle after dispatch or later.

Micro-op requests and grants
----------------------------

Each unit requests a grant in the GR stage. The arbiter (``rgv_vrf_arb``) grants whole micro-ops: every operand read the micro-op needs in the next cycle plus one write slot at the unit's latency, or nothing.

.. list-table::
   :header-rows: 1

   * - Signal (per unit)
     - Width
     - Meaning
   * - ``gr_req``
     - 1
     - the unit requests a grant for its next micro-op
   * - ``gr_rd_en``
     - 3
     - operand slots read (0 vs2, 1 vs1, 2 vd or accumulator); a mask-buffer load is a read of v0 in slot 0
   * - ``gr_rd_addr``
     - 3 x 7
     - EG address of each slot
   * - ``gr_rd_chk``
     - 3
     - the slot's read waits for the scoreboard ready bit
   * - ``gr_wr_en``
     - 1
     - the micro-op writes back
   * - ``gr_wr_addr``
     - 7
     - EG address it writes
   * - ``gr_rob``
     - 3
     - ROB index of the unit's instruction
   * - ``gr_prod``
     - 5
     - ``ds_prod`` of the unit's instruction
   * - ``gr_gnt``
     - 1 (in)
     - granted; the sequencer advances

A read of EG x by a requested micro-op is ready when:

- no granted write to x is still ahead in the pipeline (a reservation for a later cycle), and
- either a write port writes x in this cycle, in which case the operand comes from that port's chain register and uses no read port, or the slot has no check, or the scoreboard ready bit of x is set.

A micro-op is granted when all its reads are ready, the array reads fit in the read ports left over by higher-priority micro-ops, and a write port is free at its write cycle. Priority, in order:

1. a micro-op that reads a chain register, since the chain register holds that value for one cycle only;
2. a unit ahead of any requesting unit named in its ``gr_prod``, so a consumer catches up with its producer;
3. otherwise the older instruction first, by ROB index relative to the ROB head.

Write slots are held in a reservation shift register per write port. An entry holds the unit, the EG address and the ROB index of the write. One cycle before the write, the port reads the word it will overwrite (the old-destination read, not arbitrated), checks and corrects it, and registers it. If the other port or the same port writes that EG in that cycle, the written value is taken instead. In the write cycle the port merges the unit's data into the old word under the unit's bit mask, encodes the check bits, writes all four lanes, loads its chain register with the merged value, and reports the write to the scoreboard.

Operands and write-back
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal (per unit)
     - Width
     - Meaning
   * - ``ex_opd``
     - 3 x 128 (in)
     - operand slots, registered at the end of RD, valid in the cycle two after the grant
   * - ``wb_data``
     - 128
     - result EG, valid in the unit's write-back cycle (grant plus L)
   * - ``wb_bmask``
     - 128
     - bits of ``wb_data`` that are written; the other bits keep the old value
   * - ``sat_valid``, ``sat_rob``
     - 1, 3
     - in the write-back cycle: an active element of this EG saturated
   * - ``cpl_valid``, ``cpl_rob``, ``cpl_data``
     - 1, 3, 32
     - the instruction has finished all its writes (in or after its last write-back cycle); ``cpl_data`` is the scalar result (``vmv.x.s``)

A unit registers its result at the end of its last execute stage, so ``wb_data`` and ``wb_bmask`` come from flops. Units that build one destination EG over several micro-ops (compares into a mask, narrowing, element-wise loads) collect it and request the write slot only with the micro-op that completes it. A mask-buffer load reads one EG of v0 into the unit's 128-bit mask buffer, at the start of a masked instruction and before the first micro-op of each further 128 elements.

Scoreboard and chaining
-----------------------

For each register the scoreboard holds a valid bit and writer tag (the ROB index of its latest dispatched writer) and one ready bit per EG, with one parity bit over the nine bits. There are three copies, each in its own module instance. Each cycle every copy is written with the bitwise majority of the three copies, with that cycle's updates applied and parity recomputed, so a single upset is outvoted on the read and repaired at the next edge.

- Dispatch of a writer sets valid and the tag of every register of its destination group, and clears the ready bits of the EGs that it will write (the EGs that hold a body element, from vstart to vl-1).
- A write-back sets the ready bit of its EG when the register's tag names the writer.
- Completion of an instruction sets every ready bit and clears valid for each register whose tag names it.
- With nothing in flight every entry is invalid and ready.

A WAR dispatch rule and the scoreboard together mean that any source read either belongs to an older producer or is ready. Reads of the instruction's own destination group skip the ready check and rely on the in-pipeline rule, which holds because the only older writer still in flight is in the same unit and was granted first.

Commit
------

``rgv_cmt`` keeps an 8-entry ROB in program order. Dispatch allocates the entry at the tail; configuration, CSR and illegal instructions are complete at dispatch and carry their response data. An entry completes when its unit signals completion. The oldest completed entry commits, one per cycle, and offers its response. vxsat accumulates the saturation reports of an entry and is updated in the issue unit at commit, so only committed elements set it.

An illegal instruction is allocated like any other, with its trap, and dispatch stops behind it. When it is the oldest, its trap response is sent, the queue and dispatch stage are flushed, and dispatch resumes with the next accepted instruction.

Register file
-------------

Each lane slice holds 128 words of 39 bits in flip-flops, one register per word so that synthesis infers no memory. Reads use registered one-hot selects. The RD stage carries the raw word to the operand registers and computes the syndrome and corrected word beside it, registering both. After reset both write ports clear the file in 64 cycles.

Radiation handling
------------------

The RD stage reports a single-bit error, a double-bit error and a failed guard vote with the EG address and lane, and the scoreboard reports two copies failing parity in one cycle. The rules below are the design. Replay, the uncorrectable-error traps and the undo log are not built yet, so today the reports are raised and not acted on (see the known-issues list in the README).

Scoreboard copies
~~~~~~~~~~~~~~~~~

The three copies are registers with the same inputs, clock and reset value, so a synthesis tool that merges equivalent registers would keep one copy and turn the voter into a wire. Every function of the design would be unchanged, and every simulation and equivalence check would still pass. Each copy is therefore a separate module instance whose hierarchy and registers are kept through synthesis and layout, and the synthesized netlist is checked to hold all 864 scoreboard flops (three copies of 32 entries of 9 bits).

Single-bit error (replay)
~~~~~~~~~~~~~~~~~~~~~~~~~

RD finds a correctable error in a word read in cycle c. In c+1 the faulting micro-op is killed in EX, every micro-op in RD is squashed, and every grant is cancelled. Each sequencer rewinds to its oldest killed or squashed micro-op. A sequencer that lost no micro-op does not rewind, and micro-ops further along finish normally, so no EG is written twice and an accumulating instruction (``vmacc``) never adds a product twice. The corrected EG is written back at the first free write slot, and grants then resume.

Units that collect one destination EG over several micro-ops (compares, narrowing, reductions) keep what they have collected across a replay. They update it only from micro-ops that were not killed and resume at the faulting source EG, so the cost does not grow with the position of the upset. The budget of 14 cycles holds for every instruction.

Uncorrectable error (trap)
~~~~~~~~~~~~~~~~~~~~~~~~~~

An uncorrectable operand word (cause 24) or two scoreboard copies failing parity in one cycle (cause 25) is latched, all grants stop, and the trap is taken at the oldest uncommitted instruction. That instruction stops at its first unwritten element, which becomes vstart. If the oldest instruction has already finished all its writes, it commits normally and the trap is taken at the next instruction. If no instruction is in flight, the error is held for the next one accepted. This avoids restarting a reduction or an in-place update that has already written its whole result. Younger work is flushed, vtype, vl and vstart are restored, and the undo log is written back newest first after the trap response has gone out.

Memory faults
~~~~~~~~~~~~~

An element of a strided or indexed access whose address is not a multiple of its width raises cause 4 (load) or 6 (store) at the first such active element, before any transaction for it is issued. An AXI error on a unit-stride beat is resolved to the element by retrying the beat's active elements one transaction each.
