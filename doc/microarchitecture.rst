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
     - ``rgv_issue``, ``rgv_iq``, ``rgv_issue_pre``, ``rgv_issue_dec``, ``rgv_issue_clr``, ``rgv_issue_hazard``, ``rgv_issue_csr``
     - 8-entry queue with predecode, decode and dispatch, vector CSRs, vset, illegal instructions, RAW/WAR/WAW checks
   * - register file
     - ``rgv_vrf``, ``rgv_vrf_lane``, ``rgv_vrf_wport``, ``rgv_vrf_arb``, ``rgv_secded_enc``, ``rgv_secded_dec``
     - 4 lane slices of 128 words of 39 bits, 3 operand read ports and 2 read-modify-write ports, RD stage, chain registers, port arbiter, post-reset clear
   * - scoreboard
     - ``rgv_sb``, ``rgv_sb_copy``
     - writer tag and per-EG ready bits per register, three voted copies with parity
   * - ALU
     - ``rgv_alu`` (two instances), ``rgv_alu_stage``, ``rgv_alu_req``, ``rgv_alu_pipe``, ``rgv_alu_dp``, ``rgv_alu_add``
     - integer and fixed-point operations, compares, widening and narrowing
   * - multiply
     - ``rgv_mul``, ``rgv_mul_stage``, ``rgv_mul_req``, ``rgv_mul_pipe``, ``rgv_mul_dp``
     - multiply, multiply-high, widening multiply, multiply-accumulate, vsmul
   * - reduction and permute
     - ``rgv_rdp``, ``rgv_rdp_pipe``, ``rgv_rdp_dp``
     - reductions, slides, ``vmv.x.s``, ``vmv.s.x``
   * - load-store
     - ``rgv_lsu``, ``rgv_lsu_ctl``, ``rgv_lsu_seq``, ``rgv_lsu_agen``, ``rgv_lsu_ld``, ``rgv_lsu_st``, ``rgv_lsu_tail``
     - AXI4 manager, all addressing modes
   * - commit
     - ``rgv_cmt``, ``rgv_undo``
     - reorder buffer, in-order commit, responses, vxsat, traps, undo log

Each execution unit (ALU 0, ALU 1, multiply, reduction and permute, load-store) holds one instruction at a time in its own sequencer (the load-store unit can also hold an older store in its write tail) and emits one micro-op per cycle at most. In the ALU, multiply and reduction units the top module holds the sequencer, a ``_pipe`` module holds the read, execute and write-back stages, and in the ALU and multiply units a ``_stage`` module holds the staged first micro-op and a ``_req`` module builds the request fields. Unit indices are 0 to 4 in that order. The stop point of the arithmetic units comes from a shared module, ``rgv_stop``.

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

Dispatch sends one instruction per cycle at most to one unit. It needs a current decode, a free ROB entry, an idle target unit, no flush, no ``trap_hold`` and no hazard. While an internal error is latched, no instruction goes to a unit, and the next instruction is allocated without a unit into an empty ROB to carry the trap (see Uncorrectable error and memory fault). ``flush``, ``trap_hold`` and the latched error are registered. Because ``trap_hold`` includes the latched error, the allocation that carries a held error is the one allocation made under ``trap_hold``. The hazards are:

- WAR: no older in-flight instruction reads a register of the new instruction's destination group.
- WAW: no older in-flight instruction of another unit writes a register of the destination group. An older writer in the same unit is allowed, and an ALU instruction is steered to the ALU that holds such a writer.
- Vector CSR reads and writes of vstart, vxrm, vxsat and vcsr wait until the ROB is empty.

"In flight" means dispatched and not yet completed. An ALU instruction with no WAW constraint goes to an idle ALU, ALU 0 first.

The hazard checks compare the registered register sets of the dispatch stage with the in-flight table, which holds for each ROB entry its unit and the registered sets of registers it reads and writes. The table is written at dispatch and cleared at completion and flush, so a check sees every instruction dispatched up to the previous cycle, and a completion in the dispatch cycle is seen one cycle later. The producer units of an instruction (``ds_prod``) are the units of the in-flight entries whose written registers meet its read registers, without the unit that receives the instruction. This can name an older writer whose result was already overwritten, which only moves the instruction ahead of that unit in the grant order. The scoreboard tags are not read at dispatch.

Dispatch bus
~~~~~~~~~~~~

``rgv_issue`` drives one bus to all units, with a one-hot valid. Every field except ``ds_rob`` and ``ds_prod`` comes from the dispatch-stage register. ``ds_prod`` is formed in the dispatch cycle from the in-flight table and the registered read set, and drops the unit chosen for the instruction. Only ``ds_valid`` and that last step depend on the dispatch decision.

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
     - the unit cannot take an instruction this cycle (registered in the unit)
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
     - ROB index, which is also the scoreboard writer tag
   * - ``ds_chk``
     - 4
     - per operand group {v0, vd, vs1, vs2}: the instruction reads the group, and each read of it is checked as Micro-op requests and grants says
   * - ``ds_prod``
     - 5
     - units holding an in-flight writer of one of the instruction's sources
   * - ``ds_mop``, ``ds_eew``
     - 2, 2
     - load-store addressing mode and EEW code

The staging bus (``st_*``) carries the same fields, except ``ds_rob`` and ``ds_prod``, for the instruction entering the dispatch stage, with ``st_valid`` in the cycle it is decoded. ``st_valid`` is raised for every instruction that enters the stage, and again when a stale instruction is decoded anew, so a unit stages what the bus carries without looking at the unit class. A unit that stages an instruction keeps it until the next ``st_valid`` or a flush. ``ds_rob`` is the ROB tail register, which does not change while an instruction waits in the dispatch stage, so a first request takes its ``gr_rob`` from it.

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
   * - ``gr_gnt``
     - 1 (in)
     - granted; the sequencer advances

Every request field comes from a register in the unit. While a unit runs an instruction, it computes during the cycle the request of the micro-op after the present one, from registered state alone, and the grant only selects whether the request register holds or advances. A rewind selects the request of the micro-op it rewinds to. An idle ALU or multiply unit presents its staged first micro-op with ``gr_first`` set. In the cycle the unit receives ``ds_valid``, the instruction's fields move into the sequencer, and the request register takes the staged first micro-op if it was not granted, or the micro-op after it if it was.

A read of EG x by a requested micro-op is ready when no granted write to x is still ahead in the pipeline (a reservation for a later cycle), and either the slot has no check or x is ready. x is ready when its ready bit in the scoreboard's stored state is set, when x's register is tagged with the reading instruction's own ROB index, or when the write falling due at x in this cycle is made by the writer that x's register is tagged with. The second condition is decided one cycle ahead: when a reservation reaches the entry before its due entry, its ROB index is compared with the scoreboard tag of its register, which must be valid, and the result is registered beside the reservation. A dispatch in that cycle that tags the register anew clears the result. The arbiter therefore reads no scoreboard output that depends on this cycle's write-backs. A due write whose old word has a double-bit error in any lane makes nothing ready, because the write port may suppress it and the write mask that decides this arrives too late for the grant. That flag is registered from the old-word read in the cycle before, and a reader of x then waits for the stored ready bit.

A read of a register that the reading instruction has tagged itself needs no ready bit. The instruction cleared those ready bits for its own writes at dispatch, and no older writer of the register is still writing: the WAW rule leaves only an older writer in the same unit, and a unit takes a new instruction only after the last write-back of the previous one. Every other source read waits for its ready bit, also when the source group overlaps the destination group, because the part of the source group outside the destination can have an older writer in another unit (the vs2 group of a narrowing instruction, a compare into a register of its own vs2 group, an index group that reaches past the data group). A first micro-op in its dispatch cycle reads its own destination before the tag is written, so it waits for the ready bit, which no older writer holds clear.

The arbiter passes the check to the read stage (``rd_chk``) only for a read that needed the ready bit. Two reads are not passed on:

- a read of a register tagged with the reader's own ROB index;
- a read by a first micro-op of a register that its own dispatch tags in the grant cycle (``sb_retag``), because that dispatch clears the register's ready bits at the same clock edge.

The guard vote in RD reads the stored ready bits of the RD cycle, that is, the scoreboard after the grant cycle's dispatch, write-backs and completions. A read that was passed on finds its bit clear there only after a scoreboard upset, because the WAR rule keeps a younger dispatch from clearing it, and a read of the reader's own destination never fails the vote.

When a write port writes x in this cycle, the operand comes from that port's chain register and uses no read port. This is only a source of data: a checked read of x still needs x to be ready, so the chain register of an older writer in the same unit, which the register is no longer tagged with, is never used by a checked read.

In the scoreboard a dispatch that tags a register wins over a write-back or a completion of the register's old writer in the same cycle: neither sets a ready bit that the new writer has just cleared, and the completion does not clear the new valid bit.

A micro-op is granted when all its reads are ready, the array reads fit in the read ports left over by higher-priority micro-ops, a write port is free at its write cycle, and, for a write of an instruction other than the oldest, an undo-log credit is left. Priority, in order:

1. a micro-op that reads a chain register, since the chain register holds that value for one cycle only;
2. otherwise the registered grant order of the units;
3. a request with ``gr_first`` set comes last, below every other request, and is granted only in the cycle its unit receives ``ds_valid``.

Grant order
~~~~~~~~~~~

The arbiter keeps the order of the five units as a registered matrix, one bit per pair. Reset orders the units by index, ALU 0 highest, and the matrix changes only at dispatch. The unit receiving an instruction is placed directly above the highest-placed unit named in ``ds_prod`` (which never names the receiving unit), or at the bottom when ``ds_prod`` is empty. Every other pair keeps its order. A consumer therefore stands above each of its producers, so it catches up with them, and otherwise the unit that received its instruction earlier stands higher, which is the older-first rule. The place of an idle unit does not matter, because an idle unit requests only with ``gr_first``, at the lowest rank. No ROB index is compared in the grant cycle.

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

The dispatch cycle carries, from registers: the hazard checks and producer units against the in-flight table, the ROB and unit-busy checks, the unit choice, and ``ds_valid``. The grant cycle carries, from registers: the slot lookups (reservations, registered ready bits and due-write tag results), the chain test against the reservations falling due, the service order from the chain bits and the registered order, the grant decision, and the read selects. ``ds_valid`` enters only in the grant of the dispatching unit and in the read selects of its ports. The decode of an instruction that finds the queue empty runs in cycle 0 behind the issue port's input delay.

The request fields reach ``gr_gnt`` in the same cycle, so the grant decision avoids a ripple through the five units in priority order. We form it in ``rgv_vrf_grant`` from sets of units:

- For each of the 32 sets of units, the arbiter checks that the set fits as a whole: its array reads in the three read ports, its writes at each latency in the ports free at that latency, and its writes for instructions other than the oldest in the undo-log credits. The counts are thermometers summed over the lower and upper units of the set.
- A set is the granted one when it fits, its members are ready, and every other ready unit fails to fit beside the members served before it. Taken along the service order, only the greedy result passes this test, so exactly one set passes. A set that fits also fits without any of its members, so the members need no test of their own.
- The ready bits of the slots arrive last and meet the fits in the final AND. A unit's grant is the OR of the sets that hold it.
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

For each register the scoreboard holds a valid bit and writer tag (the ROB index of its latest dispatched writer) and one ready bit per EG, with one parity bit over the nine bits. There are three copies, each in its own module instance. Each cycle every copy is written with the bitwise majority of the three copies, with that cycle's updates applied and parity recomputed, so a single upset is outvoted on the read and repaired at the next edge.

- Dispatch of a writer sets valid and the tag of every register of its destination group, and clears the ready bits of the EGs that it will write (the EGs that hold a body element, from vstart to vl-1).
- A write-back sets the ready bit of its EG when the register's tag names the writer.
- Completion of an instruction sets every ready bit and clears valid for each register whose tag names it.
- With nothing in flight every entry is invalid and ready.

A WAR dispatch rule and the scoreboard together mean that any source read either belongs to an older producer or is ready. A read of a register that the instruction has tagged itself is ready by the rule in Micro-op requests and grants.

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

``rgv_lsu_ctl`` holds the instruction, the fault-resolution state machine, the completion and the stop point. ``rgv_lsu_tail`` holds a store whose writes have all been sent (see Stores). ``rgv_lsu_agen`` forms the transactions, ``rgv_lsu_ld`` and ``rgv_lsu_st`` hold the read and write channels with their tracking queues and buffers, and ``rgv_lsu_seq`` sequences the micro-ops through RD and EX.

Besides the common unit ports, the unit takes ``ds_rs2`` (the stride), ``ds_mop`` and ``ds_eew``, and ``ds_scalar`` carries rs1 (the base address). ``rob_head`` tells it when its instruction is the oldest. Its completion carries a fault: ``cpl_trap``, ``cpl_cause``, ``cpl_vstart`` and the element's address in ``cpl_data``.

Loads
~~~~~

- Reads are issued as soon as their addresses are known, before older instructions commit, because a read has no side effect on the RAM. A load can meet an older store only while that store sits in the write tail (see Stores). A read is then held while its 16-byte block matches the block of any entry of the write tracking queue. The compare is on whole blocks, so a read next to a store's bytes can wait for a response it does not need. It keeps the compare at eight 28-bit comparators. The read taken into the AR register is compared, so the compare uses registers only and holds ``ARVALID`` low. The queue gains no entry while a load runs, so a held read is released once and never withdrawn. A read already offered for a flushed load is not held.
- Returned data is collected per destination EG in a load buffer. Each EG is written once, by a write-only micro-op, when all of its active elements have arrived. Masked-off, prestart and tail elements keep their old value.
- Indexed loads read their index EGs (vs2, at the index EEW) through read micro-ops into an index buffer before the addresses that need them are formed.
- A mask-buffer load micro-op comes before the first element that needs each v0 EG, as in the other units.
- A read that is offered on AR in the flush cycle stays offered until it is accepted, and its answer is dropped. A read that the outstanding limit or the block compare still holds back in the flush cycle is dropped. The trap response comes in the flush cycle at the earliest, so no read of a discarded or trapping load is offered for the first time after it.
- A load write-back that the register file suppresses for an uncorrectable old word (``rp_wbkill``) counts as unwritten: the unit moves its write pointer back to that EG, issues no further write-back and reports that EG's first element as its stop point until the trap flushes it. The write pointer moves back one cycle after the suppression, so the suppression itself already keeps the load from completing or reporting an access fault.
- Within one instruction, unit-stride beats, strided and indexed elements are sent at one per cycle, and answers are taken at one per cycle, while each answer comes within 7 cycles of its request (``throughput_targets`` in ``make test-top-memory``). An answer at 8 cycles costs one cycle in 32, because the count of outstanding requests is registered. Between two loads the unit loses about 10 cycles (start-up of the address generator, the last write-back and the completion), because a load holds the unit until its last write-back. A store hands over to the write tail, so the next memory instruction starts while its write responses are due.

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

Upsets are found in three places: the RD stage checks every word it reads from the array, each write port checks the old word it reads one cycle before it writes, and the scoreboard checks the parity of each copy. A single-bit error in an operand is corrected by replay. An uncorrectable word that an instruction needs, and a scoreboard entry that fails in two copies, raise a trap.

Scoreboard copies
~~~~~~~~~~~~~~~~~

The three copies are registers with the same inputs, clock and reset value, so a synthesis tool that merges equivalent registers would keep one copy and turn the voter into a wire. Every function of the design would be unchanged, and every simulation and equivalence check would still pass. Each copy is therefore a separate module instance whose hierarchy and registers are kept through synthesis and layout, and the synthesized netlist is checked to hold all 864 scoreboard flops (three copies of 32 entries of 9 bits).

A single upset is outvoted on the read in the same cycle and repaired at the next edge, because every copy is rewritten from the vote.

Replay of a single-bit error
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The RD stage finds a correctable error in a word read from the array in cycle c, and registers the error with the unit whose micro-op read it and the corrected EG (all four lanes). In c+1:

- the faulting unit's micro-op, now in EX, is killed (``rp_kill`` for that unit): it updates no unit state and its write slot is cancelled;
- every micro-op in RD is squashed (``rp_squash`` to every unit), and their write slots are cancelled;
- no grant is made;
- each unit rewinds its sequencer to its oldest killed or squashed micro-op. A unit that lost no micro-op does not rewind, and micro-ops further along finish normally, so no EG is written twice and an accumulating instruction (``vmacc``) never adds a product twice.

The corrected EG is then written back through a write port at the first cycle in which a port has no reservation, and grants are held until that scrub write has been made. If an instruction write to the same EG falls due first, the scrub is dropped, because that write already merges into the corrected old word. A micro-op granted in the scrub cycle reads the corrected EG from the port's chain register. Units that collect one destination EG over several micro-ops (compares, narrowing, reductions) update what they collect only in EX and only from micro-ops that were not killed, so they resume at the faulting source EG and the cost does not depend on where the upset was.

A unit keeps the sequencer state of the micro-ops in its RD and EX stages so that it can rewind to either. It takes a new instruction only once the last write-back of the previous one has been made, so the micro-op it rewinds to always belongs to the instruction it holds, and a write-back suppressed for an uncorrectable old word (``rp_wbkill``) always finds its instruction still in the unit, which then reports that EG as its stop point. This costs one cycle between two instructions in the same ALU and three in the multiply unit, against taking the next instruction once the last micro-op has left EX.

A failed guard vote (a read from the array that the arbiter passed on as checked, whose ready bit is clear in the RD cycle) is handled in the same way, without the scrub write.

The cost is 3 to 4 cycles for one instruction, and a chained consumer catches up by priority rule 2. The budget is 14 cycles.

Uncorrectable error and memory fault (trap)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Four events raise a trap: an uncorrectable operand word found in RD (cause 24), an uncorrectable old word that a write port needs for its merge (cause 24, the write is suppressed), two scoreboard copies failing parity on one register in one cycle (cause 25), and a memory fault reported by the load-store unit for its instruction (causes 4 to 7). The first three are internal errors, and ``rgv_cmt`` runs the same sequence for each:

1. In the cycle after detection the error is latched with its cause and tval, all grants stop, and every unit's micro-ops in RD and EX are killed. Units rewind as for a replay. Later stages drain within four cycles.
2. The trap is taken at the oldest uncommitted instruction. Its unit reports the first element it has not written (``stop_vstart``) with ``stop_valid``, and drops ``stop_valid`` once the instruction has finished all its writes. An instruction that has finished all its writes is committed normally, and the trap is taken at the next instruction, because restarting it would apply its effect twice (a reduction into its own source, an in-place add at VLMAX). If no instruction is in flight, the error is held and taken at the next instruction dispatched, with that instruction's vstart.
3. Every younger instruction is flushed: the units discard their instructions (``flush``), the ROB drops its younger entries, the issue unit empties its queue and dispatch stage, and the scoreboard returns to idle (every register invalid and ready). vtype and vl are restored to the values the trapping instruction was dispatched with, and vstart is set to its ``stop_vstart``.
4. The trap response is offered. The issue port stays not ready until step 5 has finished.
5. The undo log is written back, newest entry first, two EGs per cycle through the two write ports.

The trap response is offered within 8 cycles of detection. An oldest store with writes outstanding is the one exception, because a write on the bus cannot be withdrawn: the 8 cycles count from its completion, which is its last write response, or the end of its fault resolution when a write was answered with an error. That resolution sends each failed beat again and retries its elements, so with eight failed beats of byte retries it takes several hundred cycles. The exception is listed as a known issue.

A write suppressed for an uncorrectable old word leaves its EG unchanged. In the next cycle the register file also drops the same unit's due write and cancels the unit's other reservations, so an instruction never writes beyond its stop point. The suppressed writes are still reported on ``wp_valid`` and ``wr_valid`` with their raw old words, so the scoreboard and the undo log see them as they see any other write.

A memory fault is reported with the load-store unit's completion of its instruction and marks the ROB entry. When that entry becomes the oldest, steps 3 to 5 run with the fault's cause, tval and vstart, because the load-store unit has already written exactly the elements below the faulting one.

Undo log
~~~~~~~~

The undo log holds up to 32 EGs that instructions other than the oldest uncommitted one have overwritten. Each entry holds the EG address, the writer's ROB index and the four raw 39-bit words read by the write port before the write, so the log is protected by the same check code as the register file. A word that is uncorrectable but only needed by the log (a write with every bit enabled) is logged raw and raises nothing.

Entries are pushed in write order and freed when their writer becomes the oldest instruction. The log is a circular buffer whose tail passes freed entries, so a freed entry in the middle still takes room until the tail reaches it. The log reports its occupancy as a registered count of the entries from the tail to the head, freed ones included (``ul_used``).

The arbiter grants log space as credits. It keeps a registered count of the reserved writes whose ROB index is not the oldest, built from its next-state reservations. At the start of each cycle the credits are 32 minus the occupancy and that count, saturated at the number of units, so they are known before the requests arrive. In the grant chain every granted write of an instruction other than the oldest takes one credit, in the same way as a granted array read takes a read port. The log therefore never holds more than 32 entries. A reservation that a kill or squash cancels is still counted for one cycle, which can only withhold a credit.

The oldest instruction needs no credit, so the log cannot deadlock the block.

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
     - per unit: its write-back in this cycle was suppressed because the old word was uncorrectable. The unit counts that EG as unwritten
   * - ``err_valid``, ``err_tval``
     - 1, 32
     - register file, commit
     - an uncorrectable register-file word was found (cause 24), with tval as doc/interface.rst gives it. Registered, in the cycle of the kill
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
     - one-cycle pulse: every instruction younger than the trapping one is discarded. Units drop their instruction, the scoreboard returns to idle, the issue unit empties its queue, dispatch stage and in-flight table
   * - ``stop_valid``, ``stop_rob``, ``stop_vstart``
     - 1, 3, 9 per unit
     - units, commit
     - the unit holds an instruction (ROB index ``stop_rob``) that has not finished its writes, and the first element of it that is not written is ``stop_vstart``. For an instruction that collects a destination EG (compares, narrowing), that is the first element of the first destination EG not yet written. A reduction reports 0. Never below the instruction's own vstart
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
