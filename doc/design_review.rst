Design review
=============

The plan was reviewed twice before design work by reviewers who had no part in it and had only the requirements and the plan. They worked concrete cases through it and reported only faults they could show. The table keeps each finding, the fix now in the design, and the test or run that covers it. Tests are named as ``module.test`` under ``dv/tests`` (top level) or ``dv/unit`` (unit level).

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 30 10 30 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - ``vmslt.vv v0,v8,v16`` at LMUL 1 and 8: every micro-op merged its mask bits into one word through a stale old-destination read, and the first write marked the mask ready, so a chained ``v0.t`` consumer used a partial mask.
     - wrong data
     - Every destination EG is written by exactly one micro-op. Compares, narrowing and element-wise loads collect the EG first, and the mask is marked ready only by that write.
     - ``test_top_review.compare_then_masked_use`` (LMUL 1 and 8, masked vadd and vmerge), ``test_top_review.mask_producer_then_masked_use``, and the write-once assertion in ``rgv_top_chk``
   * - The read stage carried array mux, operand mux and correction in series, about 2.5 ns, and threw the correction away.
     - timing
     - The operand path carries the raw word. Syndrome and corrected word are registered beside it, the micro-op is killed in the next stage, and the correction feeds only the scrub write.
     - RD-stage timing in ``make synth`` (see the README); replay cost in ``test_top_radiation``
   * - Decode, dispatch and the first grant did not fit in cycle 1.
     - timing, latency target
     - The grant uses only registered state and the late dispatch valid. The first micro-op is requested in the dispatch cycle.
     - ``test_top_targets.issue_to_writeback`` (4 cycles); DS and GR timing in ``make synth``
   * - A double flip in the consumer's operand of a chained pair trapped only when the producer committed, 32 cycles later.
     - missed figure
     - An uncorrectable error traps at the oldest instruction at once, which stops at its first unwritten element, and younger work is undone.
     - ``test_top_radiation`` (trap latency, chained pair and behind a long instruction)
   * - ``vnclip.wv v4,v8,v12,v0.t`` needed five reads for one all-or-nothing grant and hung.
     - hang
     - Three read ports. The write port reads the old word itself, and masks load through a separate micro-op, so no micro-op needs more than three reads.
     - ``test_top_review.masked_narrow_widen`` (every masked narrowing and widening form at SEW 8 and 16, both mask policies)
   * - ``vmul.vv v8,v16,v24`` then an independent ``vadd.vv v0,v16,v24`` at LMUL 8: the add waited 33 cycles for read ports.
     - lost throughput
     - The old value for merge and undo log is captured at the write port, outside arbitration.
     - ``test_top_mulrdp.mul_and_add_overlap``
   * - vstart was cleared at completion but read at dispatch, so a younger ``vadd`` skipped elements after a restarted load.
     - wrong data
     - Each instruction captures vstart at dispatch and the dispatch copy is zeroed. CSR accesses to vstart wait for older instructions.
     - ``test_top_review.vstart_then_add``; ``test_top_memory.strided_load_fault_restart`` (restart of a masked strided load)
   * - A two-copy scoreboard upset was rewritten as the new majority after one cycle, so a consumer read an unwritten EG or waited forever.
     - broken invariant, hang
     - Two copies failing parity latch cause 25, all grants stop and the trap is taken at the oldest instruction.
     - ``dv/unit/sb`` (``test_sb_upset``), ``test_top_radiation`` (two-copy deposits on a chained source entry, both directions)
   * - A unit-stride access fault was charged to the whole 16-byte beat, so a handler looped on a good address.
     - imprecise trap
     - The beat's active elements are retried one transaction each.
     - ``dv/unit/lsu`` (``test_faults``), ``test_top_memory.unit_stride_masked_beat_faults`` (masked vle8 and vse8, error on inactive elements only and on the third active element)
   * - A double-bit error in store data while earlier writes were unacknowledged gave either an imprecise trap or an unbounded latency.
     - imprecise trap, missed figure
     - Unacknowledged writes are counted, the trap waits for them, an earlier access fault wins, and the store's 8 cycles count from its last response. The write tracking queue keeps each outstanding write's data, so the element retries of a failed beat need no register-file read while grants are stopped.
     - ``test_top_radiation.store_data_double_with_writes_outstanding`` (cause 24 at the first element of the bad EG, response 3 cycles after the last write response, no younger write on the bus), ``test_top_radiation.store_data_double_with_slverr_on_beat_2`` (the access fault at element 9 wins over cause 24), ``test_top_radiation.memory_upsets`` (store data, index reads, old-destination reads of loads)
   * - ``vmul`` v8, ``vmacc`` v8, ``vadd v0,v8`` at LMUL 8: one ready bit per EG could not track two writers of v8, so the add read the ``vmul`` result.
     - wrong data
     - A writer tag per register, updates only for the tagged writer, the in-pipeline write check, and same-unit WAW.
     - ``test_top_mulrdp.mul_macc_add`` (LMUL 1 and 8), ``test_top_mulrdp.vmacc_chain`` (throughput), ``test_top_review.same_destination_twice``
   * - Stores could read only once oldest, and the next iteration's load waited for every write response.
     - lost throughput
     - Stores read their data chained into an 8-EG store buffer and send once oldest. A store whose writes have all been sent moves to the write tail (see the fourth review), and a younger load waits only while its 16-byte block has an unanswered or unresolved write of the store.
     - ``test_top_memory.add_to_store_chain`` (measured, 35 cycles from the add's first write-back to the store's first data), ``test_top_memory.load_compute_store_loop`` (disjoint and overlapping buffers, against the model), ``test_top_memory.throughput_targets`` (one beat or element per cycle within an instruction), ``test_top_tail.load_starts_before_store_responses``, ``test_top_tail.store_then_load``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 10 30 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The three scoreboard copies load the same value every cycle, so register merging in synthesis could keep one copy, and every check would still pass.
     - silent loss of protection
     - Each copy is its own module instance, marked to keep its hierarchy and registers, and synthesis is given no leave to merge them. The flop count of the synthesized scoreboard is checked.
     - ``make synth`` (864 scoreboard flops, see the README)
   * - Replay rewound every sequencer to its oldest unwritten EG, so a ``vmacc`` whose EGs were still in the multiply pipe added them twice.
     - wrong data
     - Each sequencer rewinds to its oldest killed or squashed micro-op, and a sequencer that lost none does not rewind.
     - ``dv/unit/mul`` (accumulate chain with kills), ``test_top_radiation`` (vmacc chain with a flip)
   * - A double-bit trap could be taken at an oldest instruction that had already written its whole result, so a reduction into its own source would be applied twice on restart.
     - wrong data
     - An oldest instruction that has finished its writes commits normally and the trap is taken at the next one. With nothing in flight the error waits for the next instruction.
     - ``dv/unit/cmt`` (complete head, empty ROB), ``test_top_radiation`` (``vredsum.vs v8,v16,v8`` restart)
   * - Strided and indexed elements that cross a 16-byte word were silently truncated.
     - wrong data
     - A misaligned strided or indexed element raises cause 4 or 6 before any transaction for it.
     - ``dv/unit/lsu`` (``test_faults``), ``test_top_memory``
   * - An upset in the last source EG of a compare or reduction at LMUL 8 cost about 35 cycles, because the sequencer rewound to the first source EG.
     - missed figure
     - Collected mask bits and partial reductions are kept across a replay and updated only from micro-ops that were not killed, so the unit resumes at the faulting EG.
     - ``dv/unit/alu`` and ``dv/unit/rdp`` (replay cost by position), ``test_top_radiation``

Third review: dispatch and grant for 400 MHz
--------------------------------------------

The dispatch and grant cycles were restructured to meet the clock: a decoded dispatch stage with a staging bus, first micro-ops staged in the ALUs and the multiply unit, request fields from registers, a registered grant order, and ready lookups from registered state. A reviewer who had only the requirements and the revised microarchitecture worked the cases of the change through it. A second, shorter review covered the read-check rule that replaced the overlap rule of ``ds_chk``.

.. list-table::
   :header-rows: 1
   :widths: 30 10 30 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - ``vadd v8`` (ALU 0), ``vadd v8`` steered to ALU 0, then ``vslidedown`` reading v8 EG 3: the older writer's last write-back landed in the cycle the second writer tagged v8, set the ready bit again, or fed a checked read from its chain register, so the consumer read the older result.
     - wrong data
     - A dispatch that tags a register wins over the old writer's write-back and completion in the same cycle. A chain register is only a data source, and a checked read still needs the register's own writer.
     - ``dv/unit/sb`` (dispatch wins), ``dv/unit/vrf`` (checked chain read refused for an older same-unit writer), ``test_top_review.same_destination_twice``
   * - A double-bit error in the old word of an instruction's last write-back, found in the cycle its unit took the next instruction, left no stop point for the first instruction, so it committed with an unwritten EG. A flush in the dispatch cycle also met an allocation.
     - wrong data, broken precise trap
     - Dispatch needs no flush and no ``trap_hold``. A unit takes a new instruction only after the previous one's last write-back, so ``rp_wbkill`` always finds its instruction.
     - ``test_top_dispatch.suppressed_last_writeback`` (ALU and multiply), ``test_top_dispatch.trap_in_dispatch_cycle_double_bit``, ``_illegal``, ``_memory_fault``
   * - ``vsetvli`` then ``vadd`` with the queue empty: the add was decoded with the old vtype, found stale and dispatched one cycle late, so issue to first write-back took 5 cycles.
     - missed target
     - The next instruction is decoded with the vset's own result, and with vstart 0 behind a legal vector instruction. Only a CSR write and a trap make a decode stale.
     - ``test_top_dispatch.vset_then_add_empty_queue`` (4 cycles), ``test_top_dispatch.vset_then_dependent_queued``
   * - Two dependent ``vadd.vv`` at LMUL 8 meet the 5-cycle target only with a destination group disjoint from the producer's sources and destination, because WAR holds a consumer that writes the producer's source.
     - lost throughput
     - None. The target pair of the requirements uses a disjoint destination (``v0``). Letting an element-wise consumer write a producer's source is listed in the README's known issues.
     - ``test_top_targets`` (``dependent_add_gap``, 3 cycles)
   * - ``csrrwi vstart, 3`` then an illegal ``vredsum``: the staleness rule would have cleared vstart at the illegal dispatch.
     - broken precise trap
     - An illegal instruction leaves vstart unchanged, and only a legal vector instruction forwards vstart 0.
     - ``test_top_dispatch.illegal_keeps_vstart``
   * - A first request's ROB index was not named, and ``ds_prod`` could name the receiving unit itself, whose place above itself is undefined.
     - unclear specification
     - A first request takes ``gr_rob`` from the ROB tail register. ``ds_prod`` leaves out the receiving unit.
     - ``dv/unit/vrf`` (order placement), ``test_top_dispatch.dispatch_refused``
   * - A first micro-op that reads its own destination in its dispatch cycle passed its check to the read stage, where the guard vote saw the ready bit that the dispatch had just cleared and replayed it: ``vmacc.vv v8,v1,v2`` at e32 m1 wrote back first at cycle 9 instead of 6.
     - missed target
     - A granted first micro-op passes no check to the read stage for a register its own dispatch tags. The guard vote reads the stored ready bits of the read-stage cycle.
     - ``test_top_dispatch.macc_reads_own_destination`` (6 cycles, no replay), ``test_top_dispatch.own_destination_no_replay`` (four shapes), ``dv/unit/vrf`` (first micro-op reading its own destination)

Fourth review: load-store write tail
-----------------------------------

The load-store unit was given a write tail, so that a store's write responses overlap the next memory instruction. A reviewer who had only the requirements and the revised interface and microarchitecture worked the cases of the change through it.

.. list-table::
   :header-rows: 1
   :widths: 30 10 30 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - ``vse8`` in the tail as the head, a load in the main context offering its stop point, and a double-bit error pending: the text did not say whose stop point commit takes, nor what happens when the tail then resolves a fault at element 35.
     - broken precise trap
     - Commit takes a stop point only when ``stop_rob`` is the head, so it waits for the tail's completion. A completion with a fault traps at the store with cause 7, and the latched error is taken at the next instruction by the usual rule.
     - ``test_top_tail.vrf_double_while_store_responses_due``, ``test_top_tail.store_fault_with_vrf_error_pending``, ``dv/unit/lsu`` ``test_tail_trap_at_younger_load``, the stop-point assertion of ``rgv_lsu_chk``
   * - ``vse32`` at 0x1000 in the tail with beat 0 answered SLVERR, then ``vle32`` from 0x1000: once the tail took the failed entry out of the queue to retry it, the load's block compare no longer matched, and the load read the old data.
     - wrong data
     - The entry under resolution stays at the head of the queue, and in the compare, until its last retry has been answered.
     - ``test_top_tail.unit_store_error_then_load`` (the load reads the store's blocks), ``dv/unit/lsu`` ``test_tail_blocks`` and ``test_tail_write_errors``, the read-order check of the AXI monitor
   * - ``vsse32`` with element 5 answered SLVERR in the tail: the tail held no element index, and a stride cannot be divided back out.
     - broken precise trap
     - Each tracking-queue entry keeps the index of its first element, and the tail reports it.
     - ``test_top_tail.element_store_error_then_load`` (strided and indexed), ``dv/unit/lsu`` ``test_tail_element_errors``
   * - Eight failed beats resolved one retry at a time delay a pending double-bit trap by hundreds of cycles, past the 8-cycle target, and the exception was not stated.
     - missed target
     - Retries of an entry go out at one per cycle up to the outstanding limit. The exception for an oldest store with writes outstanding, which already existed, now names the end of the fault resolution and is listed as a known issue with its worst case.
     - ``test_top_tail.vrf_double_while_store_responses_due`` (4 cycles from the store's completion), README known issues
   * - The last W accepted in the cycle in which an earlier write is answered with SLVERR: the response had no owner, so its entry could be lost or resolved twice.
     - wrong data
     - The hand-off waits for a cycle with no error response, in the response stage or answered in the cycle. An OKAY answered in the hand-off cycle is counted by the main context and every later response belongs to the tail, so every response has exactly one owner. A first version waited for a cycle with no response at all, which never comes while a store streams its writes.
     - ``dv/unit/lsu`` ``test_tail_handoff_race`` (error responses in the cycle of the last write's data), ``test_top_tail.unit_store_error_then_load`` (SLVERR on the last write)
   * - ``vse8`` at vl 128 with beat 0 answered SLVERR at element 3: elements 16 to 127 are already in memory at the trap, which reads against "stores drain only up to the faulting element".
     - unclear requirement
     - None in the design. We read the requirement as no write being sent once a fault is known, which the tail keeps, while writes already on the bus complete, as the interface specification (Ordering) allows and RVV 1.0 permits for idempotent memory. The tail only sends more of the store before the fault is known.
     - ``test_top_tail.unit_store_error_then_load``, ``test_top_memory`` fault cases (the AXI monitor fails any write sent after a known fault)

Fifth review: chaining through every dependency
-----------------------------------------------

Write-after-read and write-after-write hazards were made per element group, the scoreboard's ready bits became pending-write counts with a generation table beside them, and the ALUs and the multiply unit were given two contexts so that they take the next instruction once the previous one has been granted its last micro-op. A reviewer who had only the requirements and the revised microarchitecture worked the cases of the change through it.

.. list-table::
   :header-rows: 1
   :widths: 30 10 30 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - ``vadd.vv v16, v8, v9`` in ALU 0 completes in the cycle in which ``vmul.vv v8, v1, v2`` dispatches. The in-flight table still showed the add, so the multiply took a WAR record that no later completion would clear, and every write of it waited.
     - hang
     - A completion of the recorded instruction in the dispatch cycle clears the record as the unit takes it.
     - ``test_top_chain.reader_between_writers`` and the reader cases of ``test_top_chain.slow_older``, under the cycle watchdog of every top-level test. Neither arranges the completion in the dispatch cycle on purpose
   * - ``vmacc.vv v8, v1, v2`` then ``vmacc.vv v8, v3, v4`` (LMUL 1, the registers force it): the second could read the accumulator only from the chain register after the first's write, two cycles after the first's last write-back against a target of one.
     - missed target
     - An early chain: a read may be granted when the one older writer's write to its EG is reserved for the next cycle, and takes that write's word in RD. A suppressed write traps and kills the reader in EX. The guard vote allows for it (``rd_early``).
     - ``test_top_targets.vmacc_pair_gap``
   * - ``vle32.v v8``, ``vmsne.vi v0, v8, 0``, ``vle32.v v16, (a1), v0.t``: the younger load's mask-buffer load held the request register while it waited for the compare, which waited for the older load's writes, which needed the request register.
     - hang
     - The younger load requests no micro-op until the older load has been granted its last write micro-op.
     - ``dv/unit/lsu`` ``test_load_then_masked_load``. No top-level test runs this sequence
   * - The load-store unit's ``ex_busy`` followed the arithmetic units' rule, so the next load waited for the older load's write micro-ops and back-to-back loads reached about 0.76 beats per cycle. The text also allowed and forbade a load after a load into the same registers.
     - missed target, unclear rule
     - The load-store unit has its own ``ex_busy`` rule (the next load is taken once the last read address is formed), and a load after a load into the same registers follows the WAW table.
     - ``test_top_memory.back_to_back_loads``
   * - An upset in the generation table (``own`` of the younger in-place add flipped from 1 to 3) let the add read v8 before the older add wrote it, and the guard vote used the same wrong value. A flip to 0 held it forever.
     - wrong data, hang
     - A parity bit per generation-table field, checked every cycle, raises the cause 25 trap through the scoreboard-fault path, which kills the micro-op before its write lands. The flush clears the table, so the upset field does not raise the fault again (the first build kept it, and every later instruction trapped). Upsets in the WAR records and the in-flight table were listed as a known weakness at the time. The WAR records are now held in three voted copies, and the in-flight table and the last-instruction registers carry parity that reports through the same fault.
     - ``test_top_chain.generation_table_upset`` (a field bit each way and the parity bit), and for the later protection ``war_record_single_copy`` and ``in_flight_upset``
   * - A load completes with a fault, two further writers of its destination dispatch behind it, and a count reaches 3, which the scoreboard checker takes for an upset.
     - broken invariant
     - Dispatch stops while the ROB holds an entry that completed with a fault (``cmt_fault_held``).
     - ``test_top_chain.load_fault_then_writers``
   * - A load, then two in-place adds at LMUL 8, both younger than the load: both are logged and need up to 64 undo-log credits, so they stall until the load commits.
     - lost throughput
     - None. The log keeps 32 entries, because 32 more cost about 20,000 flops. Listed as a known issue.
     - README known issues
   * - Two writers' log entries interleave. A trap at the older writer after it became the oldest could restore its freed entries that lie above the younger's.
     - wrong data (text)
     - The restore skips freed entries wherever they stand, which the log already does. The text now says so.
     - ``test_top_chain.double_upset_traps_older_writer``
   * - A third instruction enters ALU 0 after the older add's last grant. The published ROB index changed, so the younger add's record stopped passing until the older completed, and the in-place pair ended exactly at the 5-cycle limit.
     - lost throughput
     - Each unit also publishes its older context's ROB index once that context has been granted all its micro-ops, and a record passes on it.
     - ``test_top_chain.dependent_add_gap_in_place_with_third``
   * - ``vadd.vv v16, v8, v9`` then ``vadd.vv v8, v1, v2`` with the queue empty: the WAR record held the second's first micro-op in its dispatch cycle, 5 cycles from issue to write-back against 4.
     - missed target
     - ``ds_first_hold`` is set only for a record that does not already pass for the first micro-op's EG. With a second ``.vv`` writer the first micro-op still waits, for read ports: the reader takes two of the three in every cycle, so the writer's first micro-op is granted only after the reader's last (7 cycles at LMUL 1, 13 at LMUL 8). The 4-cycle figure of the requirements is measured with the block idle, and holds for a writer that reads one group.
     - ``test_top_chain.issue_to_writeback_behind_reader`` (a ``vadd.vi`` writer behind a ``vadd.vv`` reader at LMUL 8)

Found in verification
---------------------

These faults were found by the block checker, the random regression and the write-tail tests after the restructure. Each is fixed in the design and kept as a test.

.. list-table::
   :header-rows: 1
   :widths: 30 10 30 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - ``vle8.v v1``, ``vmul.vv v9,v1,v2``, ``vnsrl.wv v8,v8,v3``: the check bit of a source group that overlaps the destination was cleared for the whole group, so v9 was read before the multiply wrote it. A compare into its own vs2 group and an indexed load whose index group reaches past its data group did the same.
     - wrong data
     - Every source group is checked, and a read of a register tagged with the reader's own ROB index is ready without its bit.
     - ``test_top_review.narrow_source_beyond_destination``, ``test_top_review.compare_source_beyond_destination``, ``test_top_memory.index_group_beyond_data_group``, ``dv/unit/vrf`` (own-tagged read)
   * - A checked chain read was granted on the due-write tag result of a write that its port then suppressed for an uncorrectable old word (radiation seed 11: the reduction unit read v0 EG 2 before the ALU wrote it).
     - broken invariant
     - A double-bit flag from the old-word read is registered beside the reservation, and a flagged due write makes no read ready.
     - ``test_top_radiation.random_radiation`` (seed 11), ``dv/unit/vrf`` (due write over a bad old word)
   * - A load whose last write-back was suppressed for an uncorrectable old word completed in the same cycle, and a store that had sent every write still reported a stop point, so traps landed on the wrong instruction or with vstart at vl.
     - broken precise trap
     - A suppressed write-back holds the load open in its own cycle, and a store whose writes are all answered drops its stop point. A store never sends a write in the cycle its stop point is taken.
     - ``test_top_regress`` (the full mix, default seeds), ``dv/unit/lsu`` (suppressed write-back)
   * - A unit-stride store with two beats answered SLVERR whose failed bytes were inactive: after the second beat's retries, the unit sent again a later beat that had been answered OKAY, and one OKAY mark could land on the wrong beat, so a failed beat could be skipped.
     - wrong data
     - Every beat answered OKAY while the access drains is marked for the rest of the access, one mark per beat, so no beat answered OKAY is sent again however far it lies behind a later failed beat. A first fix kept eight marks behind the failed beat, and a beat answered more than 8 beats past a second failed beat was still sent again.
     - ``test_top_tail.unit_store_error_then_load`` (case two, inactive, offsets 0 and 2), ``dv/unit/lsu`` ``test_tail_two_failed_writes`` and ``test_beat_fails_again``, ``test_top_memory.unit_stride_store_beat_fails_again``, ``a_okay_beat_not_again`` in ``rgv_lsu_chk``
   * - Random regression seed 25, ``vse16.v v0`` at 0x20b86c: an element retry sent by the main context before the hand-off failed in the write tail, and the tail reported a stale offset in its tval (the previous element's address in that run). The fault came with the change that registered the offset for timing.
     - wrong trap value
     - A failed single-element write in the tail registers its element's offset with its index, as a failed element retry of a beat does.
     - ``test_top_regress`` seed 25 (default seeds)
