Raglan-VPU microarchitecture
============================

The datapath is 128 bits wide, split into four 32-bit lanes. One 128-bit slice of a vector register is an element group (EG). EG e of register r holds bits 128e to 128e+127, and its address in the register file is 4r+e (7 bits). Lane l holds bits 32l to 32l+31 of every EG. An LMUL 8 register group holds 32 EGs. Every unit moves at most one EG per cycle.

Shared constants live in ``rtl/rgv_defines.vh``, which every module includes inside its body. Ports are declared in the module header (ANSI style), so the widths they need are macros in ``rtl/rgv_widths.vh``, which every module includes ahead of its header and from which ``rgv_defines.vh`` takes the same values.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Modules
     - Job
   * - issue and configuration
     - ``rgv_issue``, ``rgv_iq``, ``rgv_issue_pre``, ``rgv_issue_dec``, ``rgv_issue_clr``, ``rgv_issue_hazard``, ``rgv_issue_csr``
     - 8-entry queue with predecode, decode and dispatch, vector CSRs, vset, illegal instructions, RAW/WAR/WAW checks, in-flight table and generation table
   * - register file
     - ``rgv_vrf``, ``rgv_vrf_lane``, ``rgv_vrf_wport``, ``rgv_vrf_arb``, ``rgv_secded_enc``, ``rgv_secded_dec``
     - 4 lane slices of 128 words of 39 bits, 3 operand read ports and 2 read-modify-write ports, RD stage, chain registers, port arbiter, post-reset clear
   * - scoreboard
     - ``rgv_sb``, ``rgv_sb_copy``
     - pending-write count per EG, three voted copies with parity
   * - ALU
     - ``rgv_alu`` (two instances), ``rgv_alu_stage``, ``rgv_alu_seq``, ``rgv_alu_req``, ``rgv_alu_uop``, ``rgv_alu_pipe``, ``rgv_alu_dp``, ``rgv_alu_add``, ``rgv_context``, ``rgv_stop``, ``rgv_war``
     - integer and fixed-point operations, compares, widening and narrowing
   * - multiply
     - ``rgv_mul``, ``rgv_mul_stage``, ``rgv_mul_seq``, ``rgv_mul_req``, ``rgv_mul_pipe``, ``rgv_mul_dp``, ``rgv_context``, ``rgv_stop``, ``rgv_war``
     - multiply, multiply-high, widening multiply, multiply-accumulate, vsmul
   * - reduction and permute
     - ``rgv_rdp``, ``rgv_rdp_pipe``, ``rgv_rdp_dp``
     - reductions, slides, ``vmv.x.s``, ``vmv.s.x``
   * - load-store
     - ``rgv_lsu``, ``rgv_lsu_ctl``, ``rgv_lsu_overlap``, ``rgv_lsu_seq``, ``rgv_lsu_agen``, ``rgv_lsu_axi``, ``rgv_lsu_ld``, ``rgv_lsu_st``, ``rgv_lsu_tail``
     - AXI4 manager, all addressing modes
   * - commit
     - ``rgv_cmt``, ``rgv_undo``
     - reorder buffer, in-order commit, responses, vxsat, traps, undo log

Each execution unit (ALU 0, ALU 1, multiply, reduction and permute, load-store) sequences one instruction at a time and emits one micro-op per cycle at most. The two ALUs, the multiply unit and, for loads, the load-store unit take their next instruction as soon as the previous one has been granted its last micro-op, so they hold up to two instructions (see Back-to-back instructions). The load-store unit can also hold an older store in its write tail. In the reduction unit the top module holds the sequencer, and in the ALU and multiply units a ``_seq`` module holds it. A ``_pipe`` module holds the read, execute and write-back stages, and in the ALU and multiply units a ``_stage`` module holds the staged first micro-op and a ``_req`` module builds the request fields. Unit indices are 0 to 4 in that order. The ALUs and the multiply unit share the control of their two contexts in one module, ``rgv_context``: the contexts and the older one, the sequenced context and whether it has micro-ops left, the request and grant of the first micro-op, the rewind, the completion, the published position, the WAR records and the stop point. The unit keeps only its own position within the instruction (element group, half and mask-buffer state) and the request fields that follow from it. Inside ``rgv_context`` the stop point comes from ``rgv_stop``, one instance per context, and the WAR records, held in three voted copies, and the gate they form from ``rgv_war``. The reduction unit uses ``rgv_stop`` directly.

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
     - handshake and predecode into the queue, or, when the queue is empty and the dispatch stage is free, predecode and decode straight into the dispatch stage, with the first micro-op staged in the units that can take it
   * - 1
     - DS + GR
     - hazard checks against registered tables, ROB allocation, dispatch; the target unit's staged first micro-op may win a grant at the lowest rank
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

Dispatch stage
~~~~~~~~~~~~~~

The dispatch stage holds the oldest undispatched instruction, already decoded. An instruction is decoded in the cycle it enters the stage, from the head of the queue or from the issue port when the queue is empty, and everything the dispatch cycle needs that does not depend on in-flight state is registered with it:

- unit class, operation, operand form, mask, register numbers, scalar operands and ``vxrm``;
- the vtype, vl and vstart it was decoded with, and its legality against them;
- the registers it reads and the registers it writes (one bit per register), the EGs it clears in the scoreboard, and ``ds_chk``.

In the same cycle the staging bus carries the decoded instruction to the units. The ALUs and the multiply unit register from it their first micro-op's request fields (read enables, EG addresses and check bits, write enable and EG address, mask-load flag) beside the instruction's own fields. Both ALUs stage an ALU instruction, because which one takes it is decided only in the dispatch cycle. The reduction and permute unit and the load-store unit stage nothing: they take the instruction at dispatch and request their first micro-op from the next cycle, because their latency is not on a target path.

The decode takes vtype, vl and vstart as they will be when the instruction can first dispatch. Because an instruction enters the dispatch stage only in the cycle its predecessor dispatches (or when the stage is empty), the predecessor's effect is known:

- when the dispatch stage holds a vset, the next instruction is decoded with the vtype and vl that the vset sets. The vset computes them in its own decode cycle and registers them in the dispatch stage;
- when the dispatch stage holds a legal vector instruction, the next instruction is decoded with vstart 0, since that dispatch returns vstart to zero. An illegal instruction leaves vstart unchanged;
- otherwise the next instruction is decoded with the registered vtype, vl and vstart.

The choice among these uses registered state alone (a valid, current, legal instruction in the dispatch stage and no latched error). When the instruction in the stage does not dispatch, nothing enters, so the forwarded values are never used for an instruction that dispatches later.

"The dispatch stage is free" means that it is empty or that its instruction dispatches in this cycle. Two events can still make the decode in the dispatch stage stale: a CSR write to vstart, vxrm or vcsr, and a trap, which restores vtype, vl and vstart. A stale instruction does not dispatch. In the next cycle it is decoded and staged again from the current state, and it can dispatch in the cycle after. Both events are rare: a CSR write waits for an empty ROB anyway, and a trap flushes the queue. A vset followed at once by a vector instruction costs no cycle.

Dispatch
~~~~~~~~

Dispatch sends one instruction per cycle at most to one unit. It needs a current decode, a free ROB entry, a target unit that can take an instruction (``ex_busy`` low), no flush, no ``trap_hold`` and no hazard. While an internal error is latched, no instruction goes to a unit, and the next instruction is allocated without a unit into an empty ROB to carry the trap (see Uncorrectable error and memory fault). ``flush``, ``trap_hold`` and the latched error are registered. Because ``trap_hold`` includes the latched error, the allocation that carries a held error is the one allocation made under ``trap_hold``. The hazards are:

- WAR: an older in-flight instruction in another unit reads a register of the new instruction's destination group, and the pair is not per-EG (see Hazards per element group). An older reader in the same unit is never a hazard.
- WAW: an older in-flight instruction writes a register of the destination group, and the new instruction may not become its second writer (see Hazards per element group).
- Vector CSR reads and writes of vstart, vxrm, vxsat and vcsr wait until the ROB is empty.

"In flight" means dispatched and not yet completed. A per-EG WAR or WAW pair dispatches at once, and the order of its writes and reads is kept per EG by the scoreboard counts and the write gates under Micro-op requests and grants.

For an ALU instruction the hazards are evaluated with each ALU as the target, because an older reader or writer in the same ALU is a different pair from one in the other ALU. Among the ALUs that can take the instruction and give no hazard, an idle one (``ex_idle``) goes first, ALU 0 first, and then one that holds an instruction. We no longer send an ALU writer after an older writer of its destination into the same ALU. That would serialize ``vadd.vv v8, v8, v16`` and ``vadd.vv v8, v8, v24`` at LMUL 8, whose second instruction must follow the first by a few cycles and therefore needs the other ALU.

The hazard checks compare the registered register sets and shapes of the dispatch stage with the in-flight table, which holds for each ROB entry its unit, the registered sets of registers it reads and writes, and the fields of the table below. The table is written at dispatch and cleared at completion and flush, so a check sees every instruction dispatched up to the previous cycle, and a completion in the dispatch cycle is seen one cycle later. The producer units of an instruction (``ds_prod``) are the units of the in-flight entries whose written registers meet its read registers, without the unit that receives the instruction. This can name an older writer whose result was already overwritten, which only moves the instruction ahead of that unit in the grant order.

.. list-table:: In-flight table, per ROB entry
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``fly_valid``, ``fly_unit``
     - 1, 3
     - dispatched and not completed, and its unit
   * - ``fly_dst``, ``fly_src``
     - 32, 32
     - registers written and registers read (mask source v0 included)
   * - ``fly_aligned``
     - 1
     - the instruction is in the aligned class
   * - ``fly_emul``
     - 2
     - EMUL code of its destination group (LMUL for the aligned class)
   * - ``fly_mask``
     - 1
     - it reads v0 as a mask, carry or merge select
   * - ``fly_first_eg``, ``fly_last_eg``
     - 5, 5
     - first and last destination EG it writes, counted within its destination group (the EGs that hold a body element, vstart to vl-1)
   * - check bits
     - 1, 1, 1
     - a second copy of ``fly_valid``, the parity of ``fly_unit`` and the parity of the other fields (see Dependency state under Radiation handling)

Besides the table, the issue unit keeps ``iss_last_rob`` (3 bits and a parity bit per unit), the ROB index of the last instruction dispatched to each unit, for the WAR records below.

Hazards per element group
~~~~~~~~~~~~~~~~~~~~~~~~~

The aligned class holds the single-width element-wise instructions in which micro-op k reads EG k of every vector source group and writes EG k of the destination group, all groups having the instruction's LMUL:

- ALU: ``RGV_ALU_ADD``, ``_SUB``, ``_RSUB``, ``_AND``, ``_OR``, ``_XOR``, ``_SLL``, ``_SRL``, ``_SRA``, ``_MINU``, ``_MIN``, ``_MAXU``, ``_MAX``, ``_MERGE`` (``vmerge`` and ``vmv.v.*``), ``_SADDU``, ``_SADD``, ``_SSUBU``, ``_SSUB``, ``_AADDU``, ``_AADD``, ``_ASUBU``, ``_ASUB``;
- multiply: ``RGV_MUL_MUL``, ``_MULH``, ``_MULHU``, ``_MULHSU``, ``_MACC``, ``_NMSAC``, ``_SMUL``.

Every other instruction is outside it: widening and narrowing operations (``.w*`` forms included), compares, reductions, slides, ``vmv.x.s``, ``vmv.s.x``, loads and stores of every addressing mode. Register groups are aligned to their EMUL, so two groups of the same EMUL are either the same group or disjoint.

A pair is an older in-flight instruction O and the instruction N in the dispatch stage. O reads or writes a register of N's destination group D.

.. list-table::
   :header-rows: 1

   * - Pair
     - Per-EG when
     - Otherwise
   * - WAR, O in the same unit as N
     - always (a unit sequences its instructions in order)
     - (no hold)
   * - WAR, O in another unit
     - O and N are in the aligned class, O's EMUL equals N's, and O is not masked or D does not hold v0
     - N waits at dispatch until O completes
   * - WAW (O writes a register of D)
     - O's destination group equals D (same base and EMUL), O's ``fly_first_eg`` and ``fly_last_eg`` equal N's, O is the only in-flight writer of each register of D, and either O and N are both in the aligned class or N goes to O's unit
     - N waits at dispatch until O completes

So the pairs that keep the whole-instruction hold are exactly these:

- an older reader in another unit that is outside the aligned class (a widening or narrowing operation, a compare, a reduction, a slide, ``vmv.x.s``, a store of any addressing mode, an indexed load reading its index group) or a younger writer outside it;
- an older aligned reader in another unit whose EMUL differs from the writer's, whatever the bases (this includes every pair with different group bases);
- an older masked reader in another unit (mask, carry or ``vmerge`` select in v0) and a younger writer of v0;
- a younger writer whose destination differs from the older writer's in base, EMUL, first EG or last EG (a different vstart or a vl in another EG, widening against single-width, a mask destination against a vector one);
- a younger writer of a register that already has two in-flight writers;
- a second writer outside the aligned class in another unit than the first (loads, reductions, slides and ``vmv.s.x`` have one unit each, so this concerns a widening or narrowing ALU pair sent to different ALUs, which steering avoids, and a multiply against an ALU writer).

At most two writers of a register are in flight, and both write the same EGs of it. The scoreboard counts and the generation table rely on this.

A per-EG WAR pair with O in another unit gives N a WAR record for that unit: O's ROB index, which N's unit keeps with the instruction until O completes. Of two older readers of D in one unit the younger is recorded. It is ``iss_last_rob`` of that unit when that entry is in flight and reads D, and otherwise the other in-flight entry of the unit that reads D (a unit holds at most two instructions and completes them in order). Only the ALUs and the multiply unit can hold an aligned reader, so N has at most three records. The record gate is under Micro-op requests and grants.

Dispatch bus
~~~~~~~~~~~~

``rgv_issue`` drives one bus to all units, with a one-hot valid. Every field except ``ds_rob``, ``ds_prod`` and the WAR records comes from the dispatch-stage register. ``ds_prod`` and the records are formed in the dispatch cycle from the in-flight table and the registered read and write sets, and drop the unit chosen for the instruction. Only ``ds_valid`` and that last step depend on the dispatch decision.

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
     - the unit cannot take an instruction this cycle (registered in the unit): it has micro-ops of an instruction left to grant, or it holds two instructions, or (reduction and permute, and load-store for anything but a load after a load) it holds one
   * - ``ex_idle``
     - 5 (in)
     - the unit holds no instruction (registered in the unit); used only for the ALU choice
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
     - vstart the instruction was decoded with
   * - ``ds_vxrm``
     - 2
     - rounding mode
   * - ``ds_rob``
     - 3
     - ROB index
   * - ``ds_chk``
     - 4
     - per operand group {v0, vd, vs1, vs2}: the instruction reads the group, and each read of it is checked as Micro-op requests and grants says
   * - ``ds_prod``
     - 5
     - units holding an in-flight writer of one of the instruction's sources
   * - ``ds_mop``, ``ds_eew``
     - 2, 2
     - load-store addressing mode and EEW code
   * - ``ds_war_valid``, ``ds_war_rob``
     - 3, 3 x 3
     - WAR records, one per aligned unit (ALU 0, ALU 1, multiply): the ROB index of the youngest older per-EG reader of the destination in that unit. Formed in the dispatch cycle from the in-flight table and ``iss_last_rob``
   * - ``ds_first_hold``
     - 1
     - some WAR record does not yet pass for the first micro-op's EG (see The WAR gate): the staged first micro-op may not be granted in the dispatch cycle

The staging bus (``st_*``) carries the same fields, except ``ds_rob``, ``ds_prod``, ``ds_war_valid``, ``ds_war_rob`` and ``ds_first_hold``, for the instruction entering the dispatch stage, with ``st_valid`` in the cycle it is decoded. ``st_valid`` is raised for every instruction that enters the stage, and again when a stale instruction is decoded anew, so a unit stages what the bus carries without looking at the unit class. A unit that stages an instruction keeps it until the next ``st_valid`` or a flush. ``ds_rob`` is the ROB tail register, which does not change while an instruction waits in the dispatch stage, so a first request takes its ``gr_rob`` from it.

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
   * - ``gr_first``
     - 1
     - the request is the staged first micro-op of the instruction in the dispatch stage
   * - ``gr_rd_en``
     - 3
     - operand slots read (0 vs2, 1 vs1, 2 vd or accumulator); a mask-buffer load is a read of v0 in slot 0
   * - ``gr_rd_addr``
     - 3 x 7
     - EG address of each slot
   * - ``gr_rd_chk``
     - 3
     - the slot's read is subject to the read rule
   * - ``gr_wr_en``
     - 1
     - the micro-op writes back
   * - ``gr_wr_addr``
     - 7
     - EG address it writes
   * - ``gr_rob``
     - 3
     - ROB index of the instruction the micro-op belongs to
   * - ``gr_wr_ok``
     - 1
     - the micro-op's write passes the unit's WAR records (see The WAR gate); always set for a request without a write
   * - ``gr_gnt``
     - 1 (in)
     - granted; the sequencer advances

Every request field comes from a register in the unit. While a unit runs an instruction, it computes during the cycle the request of the micro-op after the present one, from registered state alone, and the grant only selects whether the request register holds or advances. A rewind selects the request of the micro-op it rewinds to. A unit with no micro-op of its own left to request and ``ex_busy`` low presents its staged first micro-op with ``gr_first`` set (the ALUs and the multiply unit). In the cycle the unit receives ``ds_valid``, the instruction's fields move into a free context of the unit, and the request register takes the staged first micro-op if it was not granted, or the micro-op after it if it was.

Pending writes and generations
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The read and write rules use two counts, both at most 2 in a correct state:

- ``sb_pend[x]``, from the scoreboard: the in-flight writers that have not yet written EG x;
- ``own[e][r]``, from the generation table: the in-flight writers of register r that are instruction e itself or younger than e. It is 0 when e neither writes r nor has a younger writer of it.

Writers of one EG write it in program order (the write gate below), and every in-flight writer of a register writes the same EGs of it (Hazards per element group). So the writers still owing x are always the youngest ``sb_pend[x]`` writers of x's register, and "every writer of r older than e has written x" is exactly ``sb_pend[x] <= own[e][r]``. When an older writer still owes x, at most one other writer of r is in flight and no younger writer of r has completed (it would have written x after the older one), so ``own`` never needs a value above 2 for the test and saturates at 3.

The generation table (``iss_own``, 8 entries x 32 registers x 2 bits) sits in ``rgv_issue_hazard`` beside the in-flight table and is ordinary state:

- dispatch of instruction w writing register set S sets ``own[w][r]`` to 1 for r in S and 0 otherwise, and adds 1, saturating at 3, to ``own[e][r]`` for r in S in every other valid entry e;
- completion and flush free the entry; its values are not read again;
- completion of a younger writer does not decrement anything, which is harmless by the argument above.

Each 2-bit field of ``iss_own`` carries a parity bit, written with the field. Every field's parity is checked in every cycle, and any failure is registered as ``iss_fault``, which raises the cause 25 trap through the same path as ``sb_fault``: the error is latched in the next cycle and every unit's micro-ops in RD and EX are killed in the cycle after. A read or write granted on the upset value is therefore killed before its write lands, as under a two-copy scoreboard upset. The in-flight table and the WAR records are protected as well (see Dependency state under Radiation handling).

The arbiter takes ``iss_own`` as a flat vector and, per unit, selects the row of ``gr_rob`` (an 8:1 select of 64 bits) and then, per slot and for the write, the register's 2 bits (a 32:1 select). Both selects come from registers and run beside the ``sb_pend`` lookup of the slot. The parity bits stay in the issue unit, which checks every field, so the arbiter takes the counts alone.

The read rule
~~~~~~~~~~~~~

A read of EG x (register r) by a requested micro-op of instruction e is ready when no granted write to x is still ahead in the pipeline (a reservation for a later cycle), and either the slot has no check or one of these holds:

- ``sb_pend[x] <= own[e][r]``: every older writer of r has written x;
- ``sb_pend[x] == own[e][r] + 1`` and a made write falls due at x in this cycle (``due_made``). The due write is then the one older writer still owing x, because a younger writer of x is granted its write only after e has read x (the WAR rules), and it lands first: the read takes it from the chain register;
- ``sb_pend[x] == own[e][r] + 1`` and an instruction write to x is reserved for the next cycle (the entry after the due one, ``early_hit``). This is an early chain: the read takes in RD the word that the port writes in that same cycle (the merged write word that the chain register captures at the end of the cycle), and needs no read port. Whether that write will be suppressed for an uncorrectable old word is not known at the grant. If it is, the error is latched in the cycle after RD and the reader's micro-op, then in EX, is killed with every other, so the wrong operand never reaches a write. The early chain is what lets ``vmacc.vv v8, v3, v4`` follow ``vmacc.vv v8, v1, v2`` at LMUL 1 with one cycle between the first's last write-back and the second's first.

For the early chain the reservation rule is taken from the entry after next: a read is ready when no write to x is reserved two or more cycles ahead. Every other read of x waits while a write to x is reserved for the next cycle (an unchecked read, or a checked one whose count is not exactly one above ``own``), and takes that write from the chain register a cycle later. An early-chain read has no place in priority rule 1 under Grant, because it can wait a cycle for the chain register.

A due write is made when it is an instruction write whose old word is correctable in every lane (``due_bad`` clear, registered from the old-word read in the cycle before, as today). The write port may suppress a write with a bad old word, and the write mask that decides this arrives too late for the grant. A scrub write is not an instruction write and makes nothing ready.

A first micro-op in its dispatch cycle has no ``own`` entry yet and its own dispatch has not been counted. It uses 0 for ``own``: a checked read is ready when ``sb_pend[x] == 0``, or ``sb_pend[x] == 1`` and a made write falls due at x. Because its own pending writes are not yet counted, ``sb_pend`` then counts only older writers.

There is no self-tag rule, due-tag result (``due_ok``) or ``sb_retag`` any more. A read of e's own destination needs no special case: ``own[e][r]`` counts e itself, so once every older writer has written x the read is ready, and e's own pending write of x (counted in ``sb_pend``) does not hold it.

Every source read waits as above, also when the source group overlaps the destination group.

The arbiter passes every checked read served from the array or by the early chain to the read stage (``rd_chk``, one bit per operand slot), with ``rd_own``, the ``own`` value used at the grant (0 for a first micro-op), ``rd_inc``, set when this cycle's dispatch adds a pending write at x (``ds_valid`` of any unit and x in ``sb_inc``), and ``rd_early``, set for an early-chain read. The guard vote in RD fails when the voted ``sb_pend[x]`` of the RD cycle is above ``rd_own + rd_inc + rd_early``, because the early chain's write is still counted in the RD cycle. Between grant and RD, ``sb_pend[x]`` falls by the due write the grant relied on and rises only by that dispatch, so a read that was granted fails the vote only after a scoreboard upset. The register file registers this cycle's ``sb_inc`` with ``ds_valid`` for ``rd_inc``, and looks up an early-chain read's count at the address of the port's due write in the RD cycle. A read from a chain register is not voted, as before.

When a write port writes x in this cycle, the operand comes from that port's chain register and uses no read port. This is only a source of data: a checked read of x still needs the read rule above.

The write gate
~~~~~~~~~~~~~~

A micro-op of instruction e writing EG x (register r) is granted only when every older writer of x has written it or writes it now:

- ``sb_pend[x] <= own[e][r]``, or
- ``sb_pend[x] == own[e][r] + 1`` and a made write falls due at x in this cycle, or an instruction write to x is reserved for the next cycle.

Its write lands at grant + L, at least three cycles later (two after a write reserved for the next cycle), so the write port's old-word read, one cycle before the write, sees the older writer's data, and two instruction writes of one EG never fall in one cycle. A first micro-op in its dispatch cycle uses 0 for ``own`` as in the read rule. The write gate uses the same ``sb_pend`` lookup as the reads, on the write address.

The WAR gate
~~~~~~~~~~~~

A younger writer W writes EG x of its destination only after every older reader has read x. Readers in W's own unit have read it because the unit sequences in order. For readers in other units, W's unit keeps the records it received on ``ds_war_valid`` and ``ds_war_rob``, and each aligned unit publishes its position from registers:

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - From, to
     - Meaning
   * - ``ex_pub_valid``
     - 3
     - ALU 0, ALU 1, multiply, to the other two and to the issue unit's checker
     - the unit holds an instruction
   * - ``ex_pub_rob``
     - 3 x 3
     - same
     - ROB index of the instruction the unit sequences, or of its last instruction once that has been granted its last micro-op and no next one has been taken
   * - ``ex_pub_pos``
     - 3 x 6
     - same
     - EG index, within the destination group, of that instruction's next data micro-op. Every data micro-op below it has been granted. 32 once its last micro-op has been granted
   * - ``ex_pub_done_valid``, ``ex_pub_done_rob``
     - 3, 3 x 3
     - same
     - the unit's older context holds an instruction that has been granted all its micro-ops while the unit sequences the younger one, and its ROB index

Every aligned unit takes the ``ex_pub_*`` vectors of all three (unit u in bits 3u to 3u+2 of the ROB indices and 6u to 6u+5 of the positions) and ignores its own slice, so the three are wired alike. It also takes the completions of all five units (``cpl_valid`` and ``cpl_rob``, the vectors that the commit unit takes) to clear its records. ``ex_pub_valid`` is the sequenced context's valid bit, ``ex_pub_rob`` its ROB index, and ``ex_pub_done_valid`` is set while both contexts are held and the sequenced one is the younger. All five are a few gates on registers.

A record for unit u with ROB index q passes a write micro-op of relative EG index k when ``ex_pub_rob[u] == q`` and ``ex_pub_pos[u] > k``, or when ``ex_pub_done_valid[u]`` is set and ``ex_pub_done_rob[u] == q``. A record is cleared when unit u reports completion of q, and a cleared record passes. A completion of q in the dispatch cycle itself clears the record as the unit takes it, because the in-flight table shows that completion only from the next cycle. While u shows another ROB index, the record does not pass, even after a rewind of u into an older instruction: completion is final, and a published index is not. ``gr_wr_ok`` is the AND over the valid records, formed in the unit from registers (``ex_pub_*``, the records and the request register's EG index), so it reaches the arbiter as early as the other request fields. Aligned-class micro-op k writes relative EG k, so no index translation is needed.

The published position is registered, so a write is granted at least one cycle after the reader's micro-op that reads x. A killed micro-op is killed two cycles after its grant, and a squashed one one cycle after, and no grant is made in the kill cycle. The writer's micro-op, granted in between, is then in RD and squashed with it, and the rewound reader publishes the lower position from the next cycle. A reader that read x from a chain register has also finished with x at its grant + 1, before the writer's write lands at its grant + L.

A first micro-op is not granted in its dispatch cycle when one of its WAR records does not already pass for its own EG (``ds_first_hold``). The issue unit forms this in the dispatch cycle from registers: the record's ROB index against ``ex_pub_rob``, ``ex_pub_pos`` and ``ex_pub_done_rob`` of the record's unit, and the first EG of the instruction. The unit applies it through ``gr_wr_ok``: while it offers its staged first micro-op, ``gr_wr_ok`` is low when that micro-op writes and ``ds_first_hold`` is set, so the arbiter needs no input of its own for it. A first micro-op without a write (a mask-buffer load) is not held. Such a first micro-op is requested from the unit's sequencer from the next cycle, gated like any other micro-op. A writer whose reader has already read the first EG (``vadd.vv v16, v8, v9`` then ``vadd.vv v8, v1, v2`` with the queue empty) is therefore granted in its dispatch cycle and keeps the 4-cycle issue to write-back.

Grant
~~~~~

A micro-op is granted when all its reads are ready, its write passes the write gate and ``gr_wr_ok``, the array reads fit in the read ports left over by higher-priority micro-ops, a write port is free at its write cycle, and, for a write of an instruction other than the oldest, an undo-log credit is left. Priority, in order:

1. a micro-op of an urgent unit, in the order the units became urgent (see Grant order);
2. then a micro-op that reads a chain register, since the chain register holds that value for one cycle only;
3. otherwise the registered grant order of the units;
4. a request with ``gr_first`` set comes last, below every other request, and is granted only in the cycle its unit receives ``ds_valid``.

Grant order
~~~~~~~~~~~

The arbiter keeps the order of the five units as a registered matrix, one bit per pair. Reset orders the units by index, ALU 0 highest, and the matrix changes only at dispatch. The unit receiving an instruction is placed directly above the highest-placed unit named in ``ds_prod`` (which never names the receiving unit), or at the bottom when ``ds_prod`` is empty. Every other pair keeps its order. A consumer therefore stands above each of its producers, so it catches up with them, and otherwise the unit that received its instruction earlier stands higher, which is the older-first rule. The place of an idle unit does not matter, because an idle unit requests only with ``gr_first``, at the lowest rank. A unit that takes its next instruction while the previous one drains is placed for the new one. If a rewind then brings it back into the previous instruction, those micro-ops are requested at the new place, which can only raise them, and they are few (at most the two that were killed or squashed, plus the ones after them). No ROB index is compared in the grant cycle.

A consumer above its producer cannot starve it: the consumer is granted only while its reads are ready, and it reaches the first EG its producer has not written within the producer's own progress, after which every grant goes past it to the producer.

The order alone does not bound the wait of a unit placed below a chain. Each instruction that is dispatched while its producer is in flight goes above that producer, so a stream of chained instructions in the other units stays above a unit that was placed at the bottom, and only a full ROB ends the stream. Two chained adds alone can take all three read ports in every cycle (the producer reads two EGs, and the consumer one beside its chain read). An age rule therefore comes before the order and before the chain-reader priority:

- A unit's age counts the cycles in which its ranked micro-op is ready and not granted. It restarts at each grant of the unit and when the unit drops its ranked request.
- At an age of 8 the unit becomes urgent, and it stays urgent until it is granted or drops the request.
- Urgent units are served before every other unit, chain readers included, in the order in which they became urgent. Units that become urgent in the same cycle keep the registered order among themselves.
- The age, the urgent set and the urgent order are registers. They meet the chain bits in the same AND-OR as the registered order, so the grant decision gains no logic level.

A chain reader that an urgent unit passes loses its chain register and reads the EG from the array in a later cycle, once the ready bit is set.

A ranked micro-op is ready in a cycle when its request is present, every read is ready in the sense of Micro-op requests and grants, grants are not held, and, for a write of an instruction other than the oldest, an undo-log credit is left at the start of the cycle. Port fit is not part of readiness, because a micro-op served first always fits. Its reads need at most the three read ports. Of the two write ports, a write at latency 3 can find only one reserved by an earlier grant (a multiply write granted two cycles before), and nothing is reserved five cycles ahead when a multiply write is granted.

The bound is the following. A ready ranked micro-op is refused in at most 12 cycles in which it is ready: 8 before it becomes urgent, then at most one for each of the other four units that became urgent before it. In every such cycle a micro-op of another unit is granted ahead of it, and a unit that passes it while urgent stands behind it if it becomes urgent again. A ranked micro-op therefore waits at most 12 + H + C + R cycles for its grant, counted from the first cycle its request is presented, where

- H counts the cycles in which grants are held: replay squash, scrub write, trap hold and undo-log restore, flush, and the clear after reset;
- C counts the cycles in which its write needs an undo-log credit and none is left;
- R counts the cycles in which one of its reads is not ready.

Credits return only at commit and the oldest instruction needs none, so C depends on the progress of the oldest instruction, not on the grant order. A first micro-op is outside the bound: it is granted only in its dispatch cycle, and from the next cycle on it is a ranked request.

The first micro-op
~~~~~~~~~~~~~~~~~~

A first request is granted from the resources left after every other request has been served, so no other unit's grant depends on the late dispatch decision, and the dispatch decision gates only its own grant. It can neither block nor starve its producer or any older micro-op, because it takes nothing that a higher request wanted in the same cycle, and from the next cycle on it stands in the grant order like any other unit. A first request whose dispatch fails is not granted: it makes no reservation, takes no read port, write slot or undo-log credit, and reads no chain register. Its staged fields stay in the unit for the next attempt.

When the grant is held (replay, scrub, trap), the first request is not granted and the unit presents the same micro-op again from its request register in the next cycle.

Dispatch and grant timing
~~~~~~~~~~~~~~~~~~~~~~~~~

The dispatch cycle carries, from registers: the hazard checks and producer units against the in-flight table, the ROB and unit-busy checks, the unit choice, and ``ds_valid``. The grant cycle carries, from registers: the slot lookups (reservations, ``sb_pend`` of each read and of the write, the ``iss_own`` row and register selects, ``due_made``), the chain test against the reservations falling due, ``gr_wr_ok``, the service order from the urgent order, the chain bits and the registered order, the grant decision, and the read selects. The 2-bit compares of ``sb_pend`` with ``own`` and ``own + 1`` are small, and each slot's result still enters the grant at the final AND. Nothing is precomputed a cycle ahead any more: ``due_made`` is the registered ``due_bad`` and the due entry's valid bit, and the other inputs are registers. If synthesis shows the 128:1 select of 2-bit counts and the 8:1 row select too slow, the per-unit ``iss_own`` row can be registered at the cycle the unit's ``gr_rob`` changes (dispatch and rewind), one cycle ahead, and the first micro-op uses 0 anyway. ``ds_valid`` enters only in the grant of the dispatching unit and in the read selects of its ports. The decode of an instruction that finds the queue empty runs in cycle 0 behind the issue port's input delay.

The request fields reach ``gr_gnt`` in the same cycle, so the grant decision avoids a ripple through the five units in priority order. We form it in ``rgv_vrf_grant`` from sets of units:

- For each of the 32 sets of units, the arbiter checks that the set fits as a whole: its array reads in the three read ports, its writes at each latency in the ports free at that latency, and its writes for instructions other than the oldest in the undo-log credits. The counts are thermometers summed over the lower and upper units of the set.
- A set is the granted one when it fits, its members are ready, and every other ready unit fails to fit beside the members served before it. Taken along the service order, only the greedy result passes this test, so exactly one set passes. A set that fits also fits without any of its members, so the members need no test of their own.
- The ready results of the slots and the write gate arrive last and meet the fits in the final AND. A unit's grant is the OR of the sets that hold it.
- A read finds a write reserved for a later cycle by comparing its EG with the reservation entries past the due one, beside the ready-bit lookup.
- The read port of each array slot and the write port of each unit are worked out for every set and selected by the granted set. A first micro-op is checked against the granted set together with itself.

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

For each EG the scoreboard holds ``sb_pend``, the number of in-flight writers that have not yet written it (0, 1 or 2, two bits), with one parity bit over the four counts of a register (nine bits per register, as before). There are three copies, each in its own module instance. Each cycle every copy is written with the bitwise majority of the three copies, with that cycle's updates applied and parity recomputed, so a single upset is outvoted on the read and repaired at the next edge.

- Dispatch of a writer adds 1 to every EG it will write (``sb_inc``: the EGs that hold a body element, from vstart to vl-1, and for ``vslideup`` from the larger of vstart and its offset, because the elements below the offset are not written).
- Every write reported on ``wp_valid`` subtracts 1 from its EG. This includes a write suppressed for an uncorrectable old word and a due write dropped after one, because grants stop at the next cycle until the flush.
- A dispatch and a write-back of the same EG in one cycle apply both. Two instruction writes of one EG never fall in one cycle (the write gate), and a scrub write is not reported.
- Completion changes nothing. Flush returns every count to 0, and so does reset.

The writer tag and valid bit are gone: no rule reads them. ``sb_pend`` replaces ``ready_o``, ``tag_o`` and ``busy_o``, and the scoreboard no longer takes the ROB indices of the writes or the completions.

An instruction's writes must match its ``sb_inc`` set exactly when it completes without a trap, or a count stays up and its readers wait until the next flush. Every unit writes each EG of that set exactly once (the write-once rule), so the sets agree. The old ready bits hid a mismatch, because a completion set them all, and a count does not. An instruction that completes with a memory fault leaves counts up, and the fault's trap flushes them when that instruction becomes the oldest. Dispatch stops while the ROB holds an entry that completed with a fault (``cmt_fault_held``, registered in the commit unit), because everything younger is flushed by its trap anyway and a further writer of the same EGs would raise a count to 3.

A voted count of 3 can only follow an undetected multi-bit upset. The scoreboard checker flags it. The update saturates at 0 and at 3, so an upset that sends a count below 0 or above 3 leaves it at the limit instead of wrapping.

Synthesis must keep all three copies, as before: ``make synth`` checks 864 scoreboard flops (three copies of 32 entries of 9 bits).

Back-to-back instructions
-------------------------

The two ALUs and the multiply unit take their next instruction in the cycle after the previous one has been granted its last micro-op, so the micro-ops of consecutive instructions follow each other without a bubble. The staged first micro-op of the next instruction is granted in its dispatch cycle, as in an idle unit.

- A unit has two contexts, each with the sequencer fields, ROB index, saturation and stop-point state of one instruction, and a pointer to the one it sequences. ``ex_busy`` is high while the sequenced context has micro-ops left to grant or both contexts hold an instruction. At most two instructions are held. In the multiply unit a third instruction that follows one of four micro-ops or fewer (LMUL 1 at SEW 32) therefore starts one cycle late, because the first is still writing back.
- Every micro-op carries its context bit through RD, EX and the later stages with the sequencer state from before its grant, as today. ``wb_*``, ``sat_rob``, ``cpl_rob``, ``rp_wbkill`` and the stop point use the context of the micro-op concerned.
- The older context is kept until its last write-back, then freed. Completions leave a unit in program order, one per cycle. A younger instruction without micro-ops (vl 0) completes only after the older context, in the cycle after the older one's completion.
- ``stop_valid``, ``stop_rob`` and ``stop_vstart`` name the older context while it has writes left, and otherwise the younger. Commit takes a stop point only for the ROB head, and the head can only be the older one while both are held.

Rewind with two contexts:

- A kill or squash rewinds to the oldest killed or squashed micro-op, whichever context it belongs to. When it belongs to the older context, every micro-op of the younger context was granted after it and is squashed with it: the younger instruction's first micro-op can be granted one cycle after the older one's last at the earliest, and the kill cycle makes no grant. The unit sequences the older context again from the rewind point, and the younger context restarts at its first micro-op once the older has been granted its last micro-op again. The younger has written nothing and collected nothing, so it needs only its first-micro-op state, which the context keeps (first index, mask group, cleared collect state).
- A dispatch to the unit in the kill cycle is possible when the older context had finished granting. The new instruction enters the free context and waits as above.
- While the unit sequences the older context again, ``ex_busy`` is high.
- A write-back suppressed for an uncorrectable old word (``rp_wbkill``) belongs to the context of the due write. The register file drops every later write of the unit, and those belong to that context or the younger one, which the trap flushes. The unit therefore reports no completion from either context after the suppression until the flush, so the younger instruction cannot complete ahead of the older one.

The reduction and permute unit keeps "busy until last write-back". The load-store unit overlaps only a load after a load (see Loads). A store keeps its write-tail hand-off.

Together, every checked read follows every older writer's write of its EG, and every write follows every older writer's write and every older reader's read of its EG.

Commit
------

``rgv_cmt`` keeps an 8-entry ROB in program order. Dispatch allocates the entry at the tail; configuration, CSR and illegal instructions are complete at dispatch and carry their response data. An entry completes when its unit signals completion. The oldest completed entry commits, one per cycle, and offers its response. vxsat accumulates the saturation reports of an entry and is updated in the issue unit at commit, so only committed elements set it.

An illegal instruction is allocated like any other, with its trap, and dispatch stops behind it. When it is the oldest, its trap response is sent, the queue and dispatch stage are flushed, and dispatch resumes with the next accepted instruction.

Register file
-------------

Each lane slice holds 128 words of 39 bits in flip-flops, one register per word so that synthesis infers no memory. Reads use registered one-hot selects. The RD stage carries the raw word to the operand registers and computes the syndrome and corrected word beside it, registering both. After reset both write ports clear the file in 64 cycles.

Each write port reads the old word of its next reservation one cycle before the write. The old-word read is selected by the reservation's address alone. Its valid bit, which a flush can clear late in the cycle, only enables the capture of the old word and the registered write select.

Load-store unit
---------------

``rgv_lsu`` is the AXI4 manager. It uses one ID, so reads and writes each return in order, and every transaction is a single beat (``AxLEN`` 0, INCR). Up to 8 reads and 8 writes are outstanding. Unit-stride accesses use aligned 16-byte beats with byte strobes for the active elements, so an EG at an unaligned base spans two beats. Strided and indexed accesses use one transaction per active element with ``AxSIZE`` equal to the element width.

``rgv_lsu_ctl`` holds the instruction, the fault-resolution state machine, the completion and the stop point. ``rgv_lsu_overlap`` holds the load overlap below: the younger load, the address generator's fields and the older load's stop point. ``rgv_lsu_tail`` holds a store whose writes have all been sent (see Stores). ``rgv_lsu_agen`` forms the transactions, ``rgv_lsu_ld`` and ``rgv_lsu_st`` hold the read and write channels with their tracking queues and buffers, and ``rgv_lsu_axi`` groups the two channels with the write tail. ``rgv_lsu_seq`` sequences the micro-ops through RD and EX.

Besides the common unit ports, the unit takes ``ds_rs2`` (the stride), ``ds_mop`` and ``ds_eew``, and ``ds_scalar`` carries rs1 (the base address). ``rob_head`` tells it when its instruction is the oldest. Its completion carries a fault: ``cpl_trap``, ``cpl_cause``, ``cpl_vstart`` and the element's address in ``cpl_data``.

Loads
~~~~~

- Reads are issued as soon as their addresses are known, before older instructions commit, because a read has no side effect on the RAM. A load can meet an older store only while that store sits in the write tail (see Stores). A read is then held while its 16-byte block matches the block of any entry of the write tracking queue. The compare is on whole blocks, so a read next to a store's bytes can wait for a response it does not need. It keeps the compare at eight 28-bit comparators. The read taken into the AR register is compared, so the compare uses registers only and holds ``ARVALID`` low. The queue gains no entry while a load runs, so a held read is released once and never withdrawn. A read already offered for a flushed load is not held.
- Returned data is collected per destination EG in a load buffer. Each EG is written once, by a write-only micro-op, when all of its active elements have arrived. Masked-off, prestart and tail elements keep their old value.
- Indexed loads read their index EGs (vs2, at the index EEW) through read micro-ops into an index buffer before the addresses that need them are formed.
- A mask-buffer load micro-op comes before the first element that needs each v0 EG, as in the other units.
- A read that is offered on AR in the flush cycle stays offered until it is accepted, and its answer is dropped. A read that the outstanding limit or the block compare still holds back in the flush cycle is dropped. The trap response comes in the flush cycle at the earliest, so no read of a discarded or trapping load is offered for the first time after it.
- A load write-back that the register file suppresses for an uncorrectable old word (``rp_wbkill``) counts as unwritten: the unit moves its write pointer back to that EG, issues no further write-back and reports that EG's first element as its stop point until the trap flushes it. The write pointer moves back one cycle after the suppression, so the suppression itself already keeps the load from completing or reporting an access fault.
- Within one instruction, unit-stride beats, strided and indexed elements are sent at one per cycle, and answers are taken at one per cycle, while each answer comes within 7 cycles of its request (``throughput_targets`` in ``make test-top-memory``). An answer at 8 cycles costs one cycle in 32, because the count of outstanding requests is registered. A store hands over to the write tail, so the next memory instruction starts while its write responses are due.
- A unit-stride load after a load overlaps. The unit takes it once the address generator has formed the last read of the older load, that load is not resolving a fault (in S_RUN) and no error answer of it is taken from the response stage in that cycle. Such an answer starts the older's drain, and the address generator must then keep the older's fields for its retries. It is then taken once the older is back in S_RUN with its last read formed, or once the older has completed. The younger is a unit-stride load, masked or not. A store, a strided or an indexed access after a load, and anything after a store until the hand-off to the write tail, keep ``ex_busy`` high. The unit therefore also looks at ``ds_op`` and ``ds_mop``, which come from the dispatch-stage register, when it forms ``ex_busy``, so the flag is not a pure register output in this unit. A third load is not taken while the older load's last writes are still in the sequencer, so at most two loads are held.
- The younger load waits in a context of its own (``y_*`` registers in ``rgv_lsu_overlap``). Its first beat is formed from the dispatch bus in the dispatch cycle and loaded straight into the address generator, which takes its fields from registers of its own (``ag_*``), loaded with those of the load whose reads it forms. Its first read is then offered two cycles after the older load's last read, within the 8 reads outstanding. Back-to-back unit-stride loads at LMUL 8 with answers 7 cycles after the request reach 0.985 beats per cycle (``back_to_back_loads`` in ``make test-top-memory``, target 0.95).
- Each read tracking-queue entry carries the load buffer bank of its load, and the in-order answers are taken into that bank. The load buffer has two banks of 8 EGs, and the main context's bank changes when the younger moves up. A beat that starts on an EG boundary needs one free EG of its bank, and any other beat needs two.
- The younger load requests no micro-op (mask-buffer load or write) until the older load has been granted its last write micro-op, so a younger micro-op that waits for a producer can never hold the request register against the older load's writes (``vle32.v v8``, ``vmsne.vi v0, v8, 0``, ``vle32.v v16, v0.t`` would otherwise hang). In the cycle after that grant the younger moves into the main context and takes the sequencer. The grant is registered first, so it does not reach the context registers. The older's write micro-ops still in RD, EX and write-back keep a context bit, with the older's group pointers, byte-mask fields and buffer bank (``ot_*`` in ``rgv_lsu_seq``). One that is killed or squashed is granted again before the younger requests anything, and the younger rewinds to its first micro-op as usual. The older completes from that record once its last write has passed write-back, ahead of the younger, and offers its stop point while it has writes left. A write-back of the older suppressed for an uncorrectable old word keeps it from completing, and the trap flushes both.
- A load after a load into the same registers is a same-unit WAW pair: it is per-EG when the two write the same EGs and waits at dispatch otherwise, as the table under Hazards per element group says, and its writes follow the older load's in order.
- An error response on a read of the older load makes it drain as a single load does. The younger's reads are then dropped: those on the bus are answered and discarded in order, and one not yet offered is withdrawn. The older sends its retries only once every dropped read has been answered, so that no answer of a dropped read is taken as its own. The younger restarts at its first read after the older completes and the dropped answers have gone.
- An error answer on a read of the younger load stays in the response stage, and the unit takes no further answer, until the older load has completed. The younger then sees the error as its own and resolves it as a single load does. The older's answers all come before the younger's, so the older never waits for it.
- For ``ex_idle``, the load-store unit holds no instruction when its main context is idle and no younger load is held. The write tail does not count.

Stores
~~~~~~

- A store reads its data EGs (chained, through RD) into an 8-EG store buffer as soon as they are ready, and sends addresses and data only once it is the oldest instruction.
- Once every write of the store has been accepted on AW and W, with no data read left, no error response in the response stage and none answered in the cycle, the store moves to the write tail (``rgv_lsu_tail``), if it still has a write unanswered after the cycle. An OKAY answered in the hand-off cycle is counted by the main context, which needs nothing more from it, and every response from the next cycle on belongs to the tail, so no response is seen by both owners or by neither. We allow the OKAY because write responses arrive every cycle while a store streams, and a hand-off that waited for a cycle without one would come only after the last response. The main context is then free, and the unit takes its next instruction in the following cycle. A store with nothing unanswered completes from the main context as before. A store reaches this point only as the oldest instruction, after the tail's previous store has been committed, so the tail is always free then.
- The write tail holds the store's ROB index, base address, EEW and addressing mode, and owns the write tracking queue and the write channel until it completes. Each tracking-queue entry holds the write's address, its register byte offset, the index of its first element, whether it is a single element, its strobes and its data. It completes the store when the last response has arrived with no error. Its completion goes out ahead of the main context's, which waits one cycle when both fall in one cycle.
- The main context can hold a younger load or store meanwhile. A younger store does not send until it is the oldest, which needs the tail's store to be committed, so the write channel is never shared. A younger load is only held back by the block compare under Loads.
- The write tail never reports a stop point and is never flushed. Commit takes a stop point only when its ROB index (``stop_rob``) is the head, so a stop point of the younger instruction in the main context is not taken while the tail holds the head. The tail's store is the oldest instruction, and a trap can be taken at it only after the tail has completed it. If the completion carries a fault, the store traps with it (cause 7), as any instruction that completes with its own trap does. Otherwise the store commits, and a register-file error latched meanwhile is taken at the next instruction by the usual rule. Reset clears the tail.
- An uncorrectable data word traps before it reaches the bus, so no element from it on is written.
- A store reports its stop point (``stop_valid``) only while no write of it is unanswered. A store whose writes have all been sent and answered has finished and reports none, so a pending register-file error commits it and traps at the next instruction.
- A store that could send a write in the cycle offers its stop point only every other cycle, and sends nothing in the cycles in which it offers it. The trap can then never take a stop point that a write of the same cycle has already passed, and a stalled store still offers its stop point within two cycles.
- At an unaligned base the element at the stop point can have its first bytes in a beat that was already written. The interface specification (Ordering) allows this.

Faults
~~~~~~

- An error response on a unit-stride beat is resolved to the element as the interface specification (Memory accesses) requires: the unit stops issuing (S_DRAIN), collects the answers of the transactions on the bus, then retries the beat's active elements alone (S_RETRY, the address generator's retry mode), and the first that fails is the faulting element. An element at an unaligned base is retried byte by byte over its bytes in the failed beat (``bmode_q`` in ``rgv_lsu_agen``), so no retry touches a neighbour's byte. While draining, the unit marks in ``beat_ok_q`` every beat answered OKAY (for a load, whose data went into the load buffer: an answer that does not fit is taken and dropped, so the drain cannot stall on a full buffer). ``beat_ok_q`` has one bit for each of the 33 beats an access can span, and the marks are kept until the next instruction. A clean retry loads the marks of the beats after the failed one into the address generator's ``skip_q``, which skips a marked beat in one cycle and shifts by one bit as it advances. Only bit 0 of that register reaches the request, so the request path does not grow. A later failed beat finds the marks of every earlier drain, so no beat answered OKAY is sent again at any distance from it. We keep a mark per beat rather than a window behind the failed beat, because the beats skipped after each retry let the beats on the bus run further ahead of the next failed beat: with 8 writes outstanding the distance grows by up to 6 beats with each beat that fails again.
- A load writes the elements below the faulting element and drops the remaining responses.
- After an error response on a write, no new write is issued and the outstanding responses are collected. Writes of later elements that were already on the bus may have been performed.
- The write tracking queue keeps the data of each outstanding write as it was sent (8 entries of 128 bits), and the data of the failed beat is held while its elements are retried. A store retry therefore reads no register, so it can go ahead while grants are stopped for a pending register-file error. Store data reads restart at the failed beat only after the retries, for the beats that follow.
- While an access fault is being resolved (misaligned element waiting for older answers, draining, retrying, and the cycle that reports the fault) a store withholds ``stop_valid``. A pending register-file error cannot then stop the store at the failed beat, and the access fault at an earlier element wins over cause 24. A load keeps reporting its stop point, because its write-backs below the fault need grants.
- A store that faults completes even if one of its data reads is still requested and not granted (grants stop for a pending register-file error). The unit keeps ``ex_busy_o`` high until that request has been granted or flushed, so it takes no new instruction before then.
- An earlier element's fault wins over a later one.
- The write tail resolves an error response without the address generator. It keeps each write answered with an error: the entry is pushed back at the tail of the tracking queue as it pops, which is free because the tail sends nothing while it collects responses. Once every write on the bus has been answered, the queue holds exactly the failed writes in the order they were sent. The tail then resolves them from the head. The first is resolved by element retries (AxSIZE the EEW, the element's address, and its bytes and strobes from the kept entry, or one transaction per byte at an unaligned base). Each later one is first sent again whole, and its elements are retried only if that write fails too. A failed single-element write (a strided or indexed element, or an element retry that the main context sent before the hand-off) is the faulting element (its index is in the entry). Retries and resends are not pushed: the entry under resolution stays at the head of the queue, and in the block compare that holds younger reads, until its last retry has been answered, and only then is it popped.
- The tail sends the retries of one entry at one per cycle, up to the outstanding limit, and matches the in-order write responses to them with a second pointer (two lane masks of the entry, one for the lanes still to send and one for the lanes still to be answered). A retry is taken only when it will be offered in the next cycle, so none is left to withdraw, and none is taken in a cycle that brings an error response. The first retry answered with an error gives the fault (cause 7, the element's address as tval, its index as vstart). The tail sends nothing more, collects the responses still due, clears the queue and completes with the fault. When the queue has emptied without a failing retry, the tail completes the store.
- A misaligned strided or indexed element raises cause 4 or 6 before any transaction for it is issued.
- The fault is reported with the completion (cause 5 or 7 for an error response, the element's address as tval, its index as vstart), and the trap is taken when the instruction is the oldest.

Reset
~~~~~

Reset abandons outstanding transactions. While ``rst_ni`` is low every AXI valid and ready output is low, and no channel accepts or offers a transfer.

Radiation handling
------------------

Upsets are found in four places: the RD stage checks every word it reads from the array, each write port checks the old word it reads one cycle before it writes, the scoreboard checks the parity of each copy, and the issue unit checks its dependency tables in every cycle. A single-bit error in an operand is corrected by replay, and a single upset in one scoreboard copy or one copy of a WAR record is outvoted. An uncorrectable word that an instruction needs, a scoreboard entry that fails in two copies and a failed check in the issue unit's tables raise a trap.

Scoreboard copies
~~~~~~~~~~~~~~~~~

The three copies are registers with the same inputs, clock and reset value, so a synthesis tool that merges equivalent registers would keep one copy and turn the voter into a wire. Every function of the design would be unchanged, and every simulation and equivalence check would still pass. Each copy is therefore a separate module instance whose hierarchy and registers are kept through synthesis and layout, and the synthesized netlist is checked to hold all 864 scoreboard flops (three copies of 32 entries of 9 bits).

A single upset is outvoted on the read in the same cycle and repaired at the next edge, because every copy is rewritten from the vote.

Dependency state
~~~~~~~~~~~~~~~~

The WAR records and the in-flight table decide when a younger write may land. An upset there could let a write overwrite an EG that an older reader has not yet read, or hold an instruction until the next flush, so both are protected.

- The WAR records of each aligned unit (both contexts, three records each, a valid bit and a 3-bit ROB index per record, 24 bits) are held in three copies inside ``rgv_war``. The gate and the record clear read the bitwise majority of the copies, and every copy is written each cycle from the vote with that cycle's updates, so a single upset is outvoted on the read and repaired at the next edge. The records are few bits, and a vote costs no trap and no restart. The synthesis script keeps equal registers, so the copies are not merged.
- Each in-flight entry carries a second copy of its valid bit, one parity bit over the unit field and one over the other fields written at dispatch (``dst``, ``src``, ``aligned``, ``emul``, ``mask``, ``body``, ``first_eg``, ``last_eg``). Each ``iss_last_rob`` register carries a parity bit.
- Every check is evaluated in every cycle, and any failure is ORed with the generation table's and registered as ``iss_fault``, so the trap path is that of the generation table. The fields of an entry are checked only while it is valid, because they are not read otherwise, and the valid bit is checked against its copy always. A flush clears the valid bits and the ``iss_last_rob`` registers with their parity, so an upset value does not report again after its trap. Every in-flight entry is gone after a flush, and the next dispatch to a unit writes its ``iss_last_rob`` before any record can name it.

The report register itself is not checked. An upset there raises a cause 25 trap that no table asked for, which is precise like any other, or hides a later report until the next flush, which takes a second upset to matter.

We kept both off the deep paths. The vote is formed from the copies' registers ahead of the gate's ROB-index compare, and the position compare beside it is unchanged. The parity bits are written from the dispatch-stage registers, except the unit field's bit, which is chosen by the same select as the unit itself. The checks feed only the registered fault. In ``make synth`` the paths from the record copies through the gate into the arbiter keep 518 ps of slack before repair, and the checks into the fault 1554 ps. With the constraints before the reset timing, the record paths kept 533 ps, against 619 ps for the RTL without the vote. In the routed design of ``make pnr-top`` they keep 900 ps at WC.

An upset that lands in cycle c is reported in c+1, the error is latched in c+2 and every unit's micro-ops in RD and EX are killed then, as for a two-copy scoreboard upset. A dispatch in c that used the upset value can have its first micro-op granted in c and a second in c+1, and both are killed or squashed before their writes land (ALU write-back at grant + 3). Grants stop until the flush, which discards the instruction.

Upsets by state
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - State
     - One upset
     - Test that deposits it
   * - register file (SECDED per 32-bit word)
     - a single-bit error is corrected and replayed. A double-bit error in a word that an instruction reads traps (cause 24)
     - ``test_top_radiation``, ``test_top_chain`` (``single_upset_behind_consumer``, ``double_upset_traps_older_writer``, ``flush_two_in_one_unit``), ``test_top_regress``, ``test_top_tail``
   * - scoreboard copies
     - outvoted and repaired. Two copies of one register upset in one cycle trap (cause 25)
     - ``dv/unit/sb`` (``test_sb_upset``), ``test_top_chain`` (``scoreboard_*``), ``test_top_radiation``, ``test_top_regress``
   * - generation table
     - trap (cause 25)
     - ``test_top_chain.generation_table_upset``
   * - WAR records
     - outvoted and repaired
     - ``test_top_chain.war_record_single_copy``
   * - in-flight table and ``iss_last_rob``
     - trap (cause 25)
     - ``test_top_chain.in_flight_upset``
   * - ROB
     - undetected. A response can be lost, sent twice or sent early, or carry the wrong data, cause or vstart
     - none
   * - undo log
     - a logged word is restored raw, and a single-bit error in it is corrected when it is next read. An upset in an entry's address, ROB index or valid bit is undetected and can restore the wrong EG or skip one after a trap
     - none
   * - issue queue and dispatch stage
     - undetected. An instruction word, operand or decoded field can change, which gives a wrong result or a stall until the next flush
     - none
   * - pipeline registers (unit sequencers and contexts, request registers, operand and result registers, chain registers, reservations, grant order and ages)
     - undetected. It can give a wrong result or address, a skipped or repeated micro-op, or a stall until the next flush. An upset in the grant order or the ages changes only the order of grants
     - none
   * - load-store tracking queues and buffers
     - undetected. It can give a wrong address, strobe or data on the bus, or a wrong loaded value
     - none
   * - CSRs (``vtype``, ``vl``, ``vstart``, ``vxrm``, ``vxsat``)
     - undetected. It can give a wrong configuration, rounding mode or saturation flag
     - none

Every state marked undetected can corrupt data without a trap. Only the register file, the scoreboard and the dependency state are protected, and these rows are listed in the README as known weaknesses.

Replay of a single-bit error
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The RD stage finds a correctable error in a word read from the array in cycle c, and registers the error with the unit whose micro-op read it and the corrected EG (all four lanes). In c+1:

- the faulting unit's micro-op, now in EX, is killed (``rp_kill`` for that unit): it updates no unit state and its write slot is cancelled;
- every micro-op in RD is squashed (``rp_squash`` to every unit), and their write slots are cancelled;
- no grant is made;
- each unit rewinds its sequencer to its oldest killed or squashed micro-op. A unit that lost no micro-op does not rewind, and micro-ops further along finish normally, so no EG is written twice and an accumulating instruction (``vmacc``) never adds a product twice.

The corrected EG is then written back through a write port at the first cycle in which a port has no reservation, and grants are held until that scrub write has been made. If an instruction write to the same EG falls due first, the scrub is dropped, because that write already merges into the corrected old word. A micro-op granted in the scrub cycle reads the corrected EG from the port's chain register. Units that collect one destination EG over several micro-ops (compares, narrowing, reductions) update what they collect only in EX and only from micro-ops that were not killed, so they resume at the faulting source EG and the cost does not depend on where the upset was.

A unit keeps the sequencer state of the micro-ops in its RD and EX stages, with their context, so that it can rewind to either. It keeps an instruction's context until its last write-back, so the micro-op it rewinds to always belongs to an instruction it holds, and a write-back suppressed for an uncorrectable old word (``rp_wbkill``) always finds its instruction still in the unit, which then reports that EG as its stop point (see Back-to-back instructions).

No write of a chained consumer or of a younger writer of the same EG can have been granted on a killed or squashed micro-op's behalf. A consumer reads EG x only after its producer's write of x, which is cancelled with the producer's micro-op and made again. A younger writer of x is held by the write gate until the older write of x is made, and by the WAR gate until the older reader's micro-op for x was granted in an earlier cycle, and that grant is at most two cycles before its kill, so the younger writer's micro-op is still in RD and squashed.

A failed guard vote (a read from the array or an early-chain read that the arbiter passed on as checked, whose ``sb_pend`` in the RD cycle is above ``rd_own + rd_inc + rd_early``) is handled in the same way, without the scrub write. The units whose slot failed the vote are killed.

The cost is 3 to 4 cycles for one instruction, and a chained consumer catches up by priority rule 2. The budget is 14 cycles.

Uncorrectable error and memory fault (trap)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Four events raise a trap: an uncorrectable operand word found in RD (cause 24), an uncorrectable old word that a write port needs for its merge (cause 24, the write is suppressed), two scoreboard copies failing parity on one register in one cycle or a failed check in the issue unit's dependency tables (cause 25), and a memory fault reported by the load-store unit for its instruction (causes 4 to 7). The first three are internal errors, and ``rgv_cmt`` runs the same sequence for each:

1. In the cycle after detection the error is latched with its cause and tval, all grants stop, and every unit's micro-ops in RD and EX are killed. Units rewind as for a replay. Later stages drain within four cycles.
2. The trap is taken at the oldest uncommitted instruction. Its unit reports the first element it has not written (``stop_vstart``) with ``stop_valid``, and drops ``stop_valid`` once the instruction has finished all its writes. An instruction that has finished all its writes is committed normally, and the trap is taken at the next instruction, because restarting it would apply its effect twice (a reduction into its own source, an in-place add at VLMAX). If no instruction is in flight, the error is held and taken at the next instruction dispatched, with that instruction's vstart.
3. Every younger instruction is flushed: the units discard their instructions, both contexts (``flush``), the ROB drops its younger entries, the issue unit empties its queue, dispatch stage, in-flight table and generation table, and the scoreboard returns every count to 0. A unit can hold the trapping instruction in its older context and a younger one in the other. Both are dropped, as the trapping instruction is sent again by the scalar core after the trap. vtype and vl are restored to the values the trapping instruction was dispatched with, and vstart is set to its ``stop_vstart``.
4. The trap response is offered. The issue port stays not ready until step 5 has finished.
5. The undo log is written back, newest entry first, two EGs per cycle through the two write ports.

The trap response is offered within 8 cycles of detection. An oldest store with writes outstanding is the one exception, because a write on the bus cannot be withdrawn: the 8 cycles count from its completion, which is its last write response, or the end of its fault resolution when a write was answered with an error. That resolution sends each failed beat again and retries its elements, so with eight failed beats of byte retries it takes several hundred cycles. The exception is listed as a known issue.

A write suppressed for an uncorrectable old word leaves its EG unchanged. In the next cycle the register file also drops the same unit's due write and cancels the unit's other reservations, so an instruction never writes beyond its stop point. The suppressed writes are still reported on ``wp_valid`` and ``wr_valid`` with their raw old words, so the scoreboard and the undo log see them as they see any other write.

A memory fault is reported with the load-store unit's completion of its instruction and marks the ROB entry. When that entry becomes the oldest, steps 3 to 5 run with the fault's cause, tval and vstart, because the load-store unit has already written exactly the elements below the faulting one.

Undo log
~~~~~~~~

The undo log holds up to 32 EGs that instructions other than the oldest uncommitted one have overwritten. Each entry holds the EG address, the writer's ROB index and the four raw 39-bit words read by the write port before the write, so the log is protected by the same check code as the register file. A word that is uncorrectable but only needed by the log (a write with every bit enabled) is logged raw and raises nothing.

Entries are pushed in write order (port 0 before port 1 in one cycle) and freed when their writer becomes the oldest instruction.

Two in-flight writers of one EG write it in program order, the younger only after the older's write has been made. The younger's entry therefore holds the older writer's result, and the older's entry, if logged, holds the value before both. Restoring newest first writes the older's result back and then the earlier value. The restore skips freed entries wherever they stand, because two writers' entries interleave in the log and the older writer's entries are freed when it becomes the oldest while the younger's above them are not:

- a trap at the older writer I (the oldest, so not logged) restores the younger writer's entries, which gives back I's results for the EGs I wrote, and I restarts at its stop point. The younger wrote only EGs that I had written, so every restored EG is below I's stop point;
- a trap at an instruction older than both restores both entries of an EG, the younger first, and the EG ends with the value before both;
- two entries of one EG restored in one cycle (ports 0 and 1) keep the older entry, as today;
- the log holds 32 entries, as before. Two writers of LMUL 8 that are both younger than the oldest instruction (a load, then ``vadd.vv v8, v8, v16`` and ``vadd.vv v8, v8, v24``) need up to 64 credits and stall until the load commits. We keep 32 entries, because 32 more would add about 20,000 flops, and list the lost throughput as a known issue. The log is a circular buffer whose tail passes freed entries, so a freed entry in the middle still takes room until the tail reaches it. The log reports its occupancy as a registered count of the entries from the tail to the head, freed ones included (``ul_used``).

The arbiter grants log space as credits. It keeps a registered count of the reserved writes whose ROB index is not the oldest, built from its next-state reservations. At the start of each cycle the credits are 32 minus the occupancy and that count, saturated at the number of units, so they are known before the requests arrive. In the grant chain every granted write of an instruction other than the oldest takes one credit, in the same way as a granted array read takes a read port. The log therefore never holds more than 32 entries. A reservation that a kill or squash cancels is still counted for one cycle, which can only withhold a credit.

The oldest instruction needs no credit, so the log cannot deadlock the block.

Cases with two writers in flight
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We worked these through the rules above, with P = ``vadd.vv v8, v8, v16`` in ALU 0 and C = ``vadd.vv v8, v8, v24`` in ALU 1 at SEW 32 and LMUL 8 unless stated. P dispatches in cycle 1 and is granted EG k in cycle 1+k. C dispatches in cycle 2 with ``own[C][v8]`` 1 and a WAR record for ALU 0, and is granted EG k in cycle 4+k, on P's due write of EG k (chain).

- Single-bit error in P's operand while C has written EGs of v8. P's micro-op for EG 10 (granted 11) finds it in RD in cycle 12. In 13 it is killed, P's EG 11 and C's EG 8 (both in RD) are squashed, and C's EG 7 (in EX) finishes. ``sb_pend`` of v8 EG 10 stays 2, so neither C's read nor C's write of it can be granted, and the scrub of the corrected word is not dropped for an instruction write. ALU 0 rewinds to EG 10 (``ex_pub_pos`` 10 from cycle 14) and ALU 1 to EG 8, whose read is ready (``sb_pend`` 1, ``own`` 1). C's EG 10 reads P's new result. C wrote EGs 0 to 7 once each.
- Uncorrectable word in the same read, P the oldest. Detected in 12, every unit's RD and EX micro-ops killed in 13, P's stop point is EG 10 (element 40). C wrote EGs 0 to 6, each after P's write of it, so C's log entries hold P's results. The flush discards C, the restore writes P's results back into EGs 0 to 6, and P restarts at vstart 40 over the original EGs 10 to 31. With an older instruction as the oldest instead, P's entries are logged too and are restored after C's, which leaves the values before both.
- Suppressed write of the older writer. A write of P whose old word is uncorrectable has ``due_bad`` set, so it is not a made write, and C's read and write of that EG wait. The suppression still lowers ``sb_pend``, but grants stop from the next cycle until the flush, so nothing uses the lowered count.
- Two instructions of one unit. A = ``vmul.vv v8, v1, v2`` and B = ``vmul.vv v12, v3, v4`` at LMUL 1 in the multiply unit. A is granted EGs 0 to 3 in cycles g to g+3, B dispatches and is granted its first micro-op in g+4. A single-bit error in A's EG 3 operand is found in RD in g+4. In g+5 A's EG 3 is killed, B's first micro-op is squashed, and no grant is made. The unit sequences A from EG 3 again and restarts B at its first micro-op after it. A trap flush in any of these cycles drops both contexts and their reservations past the due entry, and a trap at A takes A's stop point from the older context.
- Single-copy scoreboard upset on v8 EG 12 with ``sb_pend`` 2 (both P and C owing). The vote still gives 2, the copy is repaired at the next edge, and no grant changes.
- Two-copy upset on v8 in one cycle c, say EG 12 from 2 to 0. The vote is wrong in c, so a read or write of EG 12 can be granted in c or c+1. ``sb_fault`` is registered in c+1, and in c+2 every unit's micro-ops in EX and RD are killed or squashed, which cancels their write reservations (the earliest lands in c+3). Grants stop until the flush, which clears every count, and the undo log restores what P and C wrote. No write granted on the wrong count lands, and only ``a_no_early_read`` needs its exemption.

Interfaces
~~~~~~~~~~

The register file generates the kill and squash signals for every internal error, because it sees the RD stage, the write ports and the scoreboard report. ``rgv_cmt`` runs the trap sequence and holds the undo log (``rgv_undo``).

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - From, to
     - Meaning
   * - ``rp_kill``
     - 5
     - register file, units
     - per unit: its micro-op in EX is killed. In the cycle after a single-bit error or a failed guard vote, the units whose micro-op read the word. In the cycle after an uncorrectable error (RD stage, write port, or ``sb_fault``), every unit
   * - ``rp_squash``
     - 1
     - register file, units
     - in the same cycle: micro-ops in RD are squashed, and every unit rewinds to its oldest killed or squashed micro-op
   * - ``rp_wbkill``
     - 5
     - register file, units
     - per unit: its write-back in this cycle was suppressed because the old word was uncorrectable. The unit counts that EG as unwritten in the context of that write-back
   * - ``err_valid``, ``err_tval``
     - 1, 32
     - register file, commit
     - an uncorrectable register-file word was found (cause 24), with tval as doc/interface.rst gives it. Registered, in the cycle of the kill
   * - ``iss_fault``
     - 1
     - issue, register file and commit
     - a failed check in the generation table, the in-flight table or the last-instruction registers, registered. Handled as ``sb_fault`` (cause 25)
   * - ``cmt_fault_held``
     - 1
     - commit, issue
     - the ROB holds an entry that completed with a memory fault. Registered. Dispatch stops
   * - ``vrf_idle``
     - 1
     - register file, commit
     - no write slot is reserved, no micro-op is in RD or EX and no scrub write is pending
   * - ``trap_hold``
     - 1
     - commit, register file
     - no grants (a trap is pending or the undo log is being restored)
   * - ``flush``
     - 1
     - commit, units, issue, scoreboard, register file
     - one-cycle pulse: every instruction younger than the trapping one is discarded. Units drop both contexts, the scoreboard returns every count to 0, the issue unit empties its queue, dispatch stage, in-flight table and generation table
   * - ``stop_valid``, ``stop_rob``, ``stop_vstart``
     - 1, 3, 9 per unit
     - units, commit
     - the unit holds an instruction (ROB index ``stop_rob``, the older context while it has writes left) that has not finished its writes, and the first element of it that is not written is ``stop_vstart``. For an instruction that collects a destination EG (compares, narrowing), that is the first element of the first destination EG not yet written. A reduction reports 0. Never below the instruction's own vstart
   * - ``cpl_trap``, ``cpl_cause``, ``cpl_vstart``
     - 1, 5, 9
     - load-store unit, commit
     - with ``cpl_valid``: the instruction ended on a memory fault, with tval in ``cpl_data``
   * - ``alloc_vtype``, ``alloc_vl``
     - 9, 10
     - issue, commit
     - vtype (vill and bits 7:0) and vl in effect for the allocated instruction, restored on a trap
   * - ``cmt_trap``, ``cmt_trap_vstart``, ``cmt_trap_vtype``, ``cmt_trap_vl``
     - 1, 9, 9, 10
     - commit, issue
     - registered pulse with the trap response: restore the CSRs
   * - ``cmt_restore``
     - 1
     - commit, issue
     - the undo log is being written back: the issue port is not ready
   * - ``wr_valid``, ``wr_addr``, ``wr_rob``, ``wr_old``
     - 2, 2 x 7, 2 x 3, 2 x 156
     - register file, undo log
     - every instruction write: the EG, the writer, and the four raw 39-bit words it overwrote. The log keeps those of writers other than the oldest
   * - ``ul_used``
     - 6
     - undo log, register file
     - undo-log entries in use (0 to 32), freed entries below the tail included. Registered. The arbiter takes its credits from it
   * - ``ul_restore``, ``ul_restore_addr``, ``ul_restore_old``
     - 2, 2 x 7, 2 x 156
     - undo log, register file
     - write these raw words back into the array through write port p, while grants are held

The issue port's ready depends only on registered state. An instruction accepted in the cycle of ``cmt_trap`` is younger than the trapping one and is discarded with the rest.

Memory faults
~~~~~~~~~~~~~

An element of a strided or indexed access whose address is not a multiple of its width raises cause 4 (load) or 6 (store) at the first such active element, before any transaction for it is issued. An AXI error on a unit-stride beat is resolved to the element by retrying the beat's active elements alone, byte by byte for an element at an unaligned address (see Faults under Load-store unit).
