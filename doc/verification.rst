Verification plan
=================

The block is verified against one transaction-level reference model, ``dv/model/rvv_model.py``, written from RVV 1.0 and the interface specification by verifiers who did not read the RTL. Before the model judges the design it must match a reference simulator instruction by instruction on every test program (``make test-model``). Spike is not available here, so QEMU's user-mode RISC-V emulator stands in for it (qemu-riscv32 with Zve32x, VLEN 512 and ELEN 32, logging the vector state after each instruction). QEMU cannot show traps or inject access faults, so those rules are checked against cases worked out from the specification in ``dv/model/test_model.py``.

A scalar-core model (``dv/model/rv32_iss.py``, RV32IM) runs the test programs in ``dv/tests/cases`` and sends each vector instruction with its operands over the issue port. Its own loads and stores use the same memory image as the AXI RAM model.

Levels
------

.. list-table::
   :header-rows: 1

   * - Level
     - Where
     - What it checks
   * - unit
     - ``dv/unit/<unit>``
     - each unit against an independent Python model in its own test: the register file and arbiter, the check code, the scoreboard with deposited upsets, the commit unit and undo log, the issue unit (with a legality sweep against the reference model), the ALU, multiply, reduction/permute and load-store units
   * - top
     - ``dv/tests/test_top_*.py``
     - the whole block through its ports: random streams on fixed seeds, programs, directed review cases, dependency chains, targets, reset, radiation, memory, the load-store write tail, configuration
   * - assertions
     - ``dv/checkers``
     - bound SystemVerilog checkers on every unit's handshakes, queues and invariants, on in every simulation; ``rgv_top_chk`` holds the block-level invariants (exactly once per committed instruction, undo-log restore, no read before the producer's write, issue handshake) and ``rgv_order_chk`` the write order per EG
   * - Verilator
     - ``make test-verilator``, ``make coverage``
     - the smoke and review tests on a second simulator; every top-level module there for coverage

Invariants
----------

The block-level checks in ``rgv_top_chk`` and ``rgv_order_chk`` keep their own record per ROB entry, built from the dispatch bus, the allocation, the grants, the write-port reports, the completions, the flush and the ports. They read no scoreboard state, ready bit, guard vote or unit counter. A read in RD is charged to the ROB index of the grant that made it, so a unit may hold a new instruction while an older one of its own still has micro-ops in flight.

- Every destination EG is written exactly once per committed instruction, also under replay. ``a_write_once`` checks each write and ``a_exactly_once_at_commit`` checks each response against the EGs that the checker computes from the dispatch fields. These are the EGs of the destination group that hold an element from vstart to vl-1 at the destination EEW, with one bit per element for a mask destination. A reduction and ``vmv.s.x`` write element 0 only, and ``vslideup`` starts at the larger of vstart and its offset. A trapped instruction must have written exactly the EGs of its elements below the trap's vstart.
- After a trap, every EG that a flushed instruction wrote holds again, once the undo log has been written back, the raw words that the oldest such write overwrote (``a_trap_restores_younger``). The check is exact. The testbench writes the XOR of every change it deposits into the register file into the checker's ``tb_flips`` through the simulator's access, and the checker takes each cycle's deposits from the change of that vector across the clock edge. A deposited bit counts as live until an instruction write that was not suppressed, or a write-back from the undo log, rewrites its EG. The restored word must then be as follows for each order of deposit, write and write-back:

  * a bit deposited before the write port reads the old word, one cycle before the write, is in the log (unless a scrub write has corrected it first) and comes back with the restore;
  * a bit deposited in the write cycle itself is overwritten and is not in the log, so the checker takes it off the image it recorded in that cycle;
  * a bit deposited between the write and the last write-back of its EG is overwritten by the write-back;
  * a bit deposited after that write-back is still live, and it is the only difference the check accepts.

  Scrub writes are not visible on the block-level nets. They need not be, because every EG that the check judges has been rewritten by its flushed writer after any earlier deposit. ``test_top_radiation.restore_deposit_orders`` deposits in each of these orders around one trap.
- No consumer reads an EG that its producer has not written (``a_no_early_read``). The checker records the EGs that each in-flight writer still owes and checks every operand read in RD against the older writers, reads of the instruction's own destination group included.
- No write of EG n passes an older in-flight reader of n or an older in-flight writer of n (``a_war_order`` and ``a_waw_order`` in ``rgv_order_chk``). At dispatch the checker records the EGs that the instruction must write, as for ``a_write_once``, and the EGs that it must read: for the ALU and multiply units the source groups at their EEW (vs2 wide for the ``.w`` and narrowing forms, the accumulator of ``vmacc`` and ``vnmsac``), for the load-store unit the store data and the index group, and the v0 EGs of the mask bits, in each case the EGs that hold an element from vstart to vl-1. When a write port reports a write of n, every older reader of n must have read it and every older writer of n must have reached it with a write (a suppressed write counts). The same write must come before any later read of n by an older instruction and any later write of n by an older writer, which also covers the reads of the reduction and permute unit, whose EGs are not predicted.
- Under replay, a read counts only if it stands: a squash in its RD cycle, or a kill of its unit in that cycle or in the next, when the micro-op is in EX, takes it back, and the instruction must read n again before a younger write of n. A flush ends every record, so the undo-log restore writes, which are not reported on the write ports, are never judged as instruction writes.
- All of these run in every top-level test, the radiation regression included, except while a deposit breaks them on purpose (see Checks under deposits below).
- ``rgv_sb_chk`` flags a voted pending-write count of 3, because at most two writers of an EG are in flight.
- A single scoreboard upset is outvoted and repaired within one cycle: ``dv/unit/sb`` (``test_sb_upset``) compares every copy with a model each cycle, and ``test_top_radiation`` checks that the copies agree again one cycle after each random single-copy flip. ``test_top_radiation.scoreboard_single_copy_mid_cycle`` flips one bit of one copy 100 ps to 1200 ps after a rising edge, before the falling edge, on six seeds of dependency-dense streams, mostly on registers with pending writes and about one flip in three followed by another in the next cycle, on the same register or another. No trap is allowed, the copies must agree just after the next rising edge, and every result must match the model.
- Every rising edge rewrites the copies of the scoreboard and of each unit's WAR records from their vote, and ``a_repaired`` (in ``rgv_copies_chk``, instantiated by ``rgv_sb_chk`` and ``rgv_war_chk``) checks that at every rising edge. The deposit helpers add each bit they flip in a copy to the checker's flip record, so the checker takes back the bits flipped since the previous edge and compares what that edge wrote. The check therefore holds wherever in the cycle a flip lands and when flips land in consecutive cycles, and it is on in every run.
- ``rgv_hazard_chk`` recomputes the checks of the generation table, the in-flight table (valid copy, unit parity, field parity, fields counted only while valid) and the last-instruction registers from their stored bits. Every check must pass in every cycle outside the deposits listed under Checks under deposits. A failing check must raise ``iss_fault`` in the next cycle unless it was already reported since the last flush (``a_fault_raised``), ``iss_fault`` must follow a failing check (``a_fault_quiet``), and it is a one-cycle pulse.
- The gate's use of the WAR-record vote is judged by ``a_war_gate`` in ``rgv_ctx_chk``, whose records come from the dispatch bus and which stays on under upsets.

Each check was shown to fail on a deliberate test bug applied to a copy of the RTL: an arbiter ready check forced true (``a_no_early_read``), a first micro-op that never writes (``a_exactly_once_at_commit``), and an undo log that is never written back or whose write-back flips one bit (``a_trap_restores_younger``), and the issue unit's WAR check and its WAW block each forced off (``a_war_order`` and ``a_waw_order``, in ``make test-top-chain``). With the WAR check off, the first failure came from a pair of ``test_top_chain.allocations`` in which the reference model saw no difference, because the younger write put back the value that the older reader needed.

For the flipped bit, a copy of the RTL folder had ``.ul_restore_old_i (ul_restore_old ^ {{(RGV_NWR * OLD_W - 45){1'b0}}, 1'b1, 44'd0})`` at the register-file instance in ``rgv_top.v``, which flips data bit 5 of the lane 1 word in every write-back on port 0. ``make test-top-radiation RTL_DIR=`` with that folder (and a ``BUILD`` folder of its own) failed 22 of its 61 tests, each on ``a_trap_restores_younger``. The check with its former one-bit allowance let the same bug through in ``restore_deposit_orders`` and ``uncorrectable_source``, where only the testbench's comparison of the register file with the model at the trap failed.

Checks under deposits
---------------------

Every checker runs in every top-level module. A deposit that breaks a check on purpose turns off that check alone, through a flag in its checker, from the cycle of the deposit until the event that ends the upset. The testbench helper that makes the deposit sets the flag through the simulator's access, which works the same on Verilator, and the checker clears it. A flip of a scoreboard or WAR-record copy is instead added to the flip record of ``rgv_copies_chk``, which excuses the flipped bits until the next rising edge. The repair checks (``a_repaired``), the vote check (``a_outvoted``), the fault reports, the guard-vote part of ``a_read_after_write`` and every check not listed here stay on under every deposit. A register-file upset turns nothing off, so modules that deposit only into the register file (``test_top_cover``, ``test_top_tail``, ``test_top_dispatch``) run every check throughout.

.. list-table::
   :header-rows: 1

   * - Deposit (helper)
     - Modules
     - Turned off (flag)
     - Until
   * - one or more scoreboard copies (``Radiation.flip_copies``)
     - ``test_top_radiation``, ``test_top_chain``, ``test_top_regress``
     - ``a_parity_consistent`` in ``rgv_sb_chk`` (the flip record of its ``rgv_copies_chk``)
     - the next rising edge, which repairs the copies
   * - flips of two or three scoreboard copies that change an entry's vote (``Radiation.flip_copies``)
     - ``test_top_radiation``, ``test_top_chain``
     - ``a_count_bound`` in ``rgv_sb_chk`` (``count_upset``)
     - the next flush
   * - flips that change a scoreboard entry's vote, and a generation-table field raised from 1 to 3 (``GenerationTable.flip``, kind ``high``)
     - ``test_top_radiation``, ``test_top_chain``
     - ``a_no_early_read``, the read rule of ``a_read_after_write``, ``a_war_order`` and ``a_waw_order`` (``sb_double_upset`` in ``rgv_top_chk``)
     - the cause 25 trap response
   * - a generation-table field or parity bit (``GenerationTable.flip``), an in-flight entry (``InFlightTable.flip``) or a last-instruction register (``InFlightTable.flip_last``)
     - ``test_top_chain``
     - ``a_tables_consistent`` in ``rgv_hazard_chk`` (``table_upset``)
     - the next flush
   * - an in-flight entry (``InFlightTable.flip``), which can let a third writer of a group in before its trap
     - ``test_top_chain``
     - ``a_count_bound`` in ``rgv_sb_chk`` (``count_upset``)
     - the next flush

The scoreboard's unit benches under upsets (``make test-unit-sb-upset`` and ``make test-unit-sb-small-upset``) are the only runs with a whole-run switch. They deposit into the copies in almost every cycle, so they pass ``+rgv_upsets``, which keeps ``a_parity_consistent`` and ``a_count_bound`` off for the whole run. They record their flips as the top-level helpers do, so ``a_repaired`` stays on.

Targets
-------

Each target is measured by a test and printed as ``TARGET name=value limit=L``. The test fails when the value is over the limit, or below it for a rate. The completion gaps of two dependent instructions are measured between their responses, with the response port always ready. The back-to-back gaps run from the last write-back of the first instruction to the first write-back of the second, told apart by the ROB index of each write report.

.. list-table::
   :header-rows: 1

   * - Target
     - Limit
     - Test
   * - ``issue_to_writeback`` (ALU, queue empty)
     - 4 cycles
     - ``make test-top-targets``
   * - ``mul_issue_to_writeback``
     - 6 cycles
     - ``make test-top-targets``
   * - ``dependent_add_gap`` (two dependent vadd.vv, SEW 32, LMUL 8: ``vadd.vv v8, v16, v24`` then ``vadd.vv v0, v8, v16``)
     - 5 cycles
     - ``make test-top-targets``
   * - ``dependent_add_gap_in_place`` (``vadd.vv v8, v8, v16`` then ``vadd.vv v8, v8, v24``)
     - 5 cycles
     - ``make test-top-targets``
   * - ``dependent_add_gap_overwrite`` (``vadd.vv v8, v0, v16`` then ``vadd.vv v0, v8, v24``)
     - 5 cycles
     - ``make test-top-targets``
   * - ``vmacc_pair_gap`` (``vmacc.vv v8, v1, v2`` then ``vmacc.vv v8, v3, v4``, SEW 32, LMUL 1)
     - 1 cycle
     - ``make test-top-targets``
   * - ``vmul_pair_gap`` (two independent vmul.vv, SEW 32, LMUL 1)
     - 1 cycle
     - ``make test-top-targets``
   * - ``back_to_back_load_beats_per_cycle`` (four unit-stride loads, SEW 32, LMUL 8, every answer 7 cycles after its request, from the first to the last read beat)
     - at least 0.95 beats per cycle
     - ``make test-top-memory``
   * - ``replay_cost_single``, ``replay_cost_chained``
     - 14 cycles
     - ``make test-top-radiation``
   * - ``trap_latency`` (detection to trap response)
     - 8 cycles
     - ``make test-top-radiation``
   * - ``grant_wait_max`` (ready cycles in which a reduction micro-op is refused, against chained adds, multiplies and stores)
     - 12 cycles
     - ``make test-top-grant``

Proofs
------

``make formal`` runs the SymbiYosys proofs and bounded checks in ``dv/formal``, about 11 minutes on three cores of a loaded machine, most of it the read rule, and the grant bound adds about 4 minutes on one core. Each task has a time limit of 40 minutes, because the read rule took 19 minutes when the whole CI ran beside it. Each harness is a formal-only wrapper, and an undecided or timed-out task fails the target. Every proven property also runs as a concurrent assertion in every simulation.

.. list-table::
   :header-rows: 1

   * - Property
     - Proof
     - Assertion
   * - what enters the dispatch stage, from the queue or from the port past an empty queue, is exactly what was accepted, in order, with every predecoded field, across flush
     - unbounded (k-induction)
     - ``rgv_iq_chk``
   * - a first micro-op is granted only with its dispatch, the guard vote is given only checked reads that were granted, and an early-chain read of a write that the port then suppresses is killed in EX (scoreboard at 8 registers of 2 EGs with the register-file arbiter, replays and the trap path)
     - unbounded (PDR)
     - ``a_first_with_dispatch``, ``a_early_suppressed_killed`` and the granted-read part of ``a_read_after_write`` in ``rgv_read_chk``
   * - the read rule: a checked read, from an array port, a chain register or the early chain, finds no older in-flight writer whose write of its EG is still to be made (same configuration)
     - bounded, 7 time steps from reset (a miss, not a proof)
     - ``a_read_after_write`` in ``rgv_read_chk``
   * - the write order: a reported write of EG x finds every older in-flight writer of x having reached it and no younger one, and every older in-flight reader that must read x having read it in a micro-op that stands, and a read in RD finds no younger writer having reached its EG (same configuration)
     - bounded, 7 time steps from reset (a miss, not a proof)
     - ``a_war_order``, ``a_waw_order`` in ``rgv_order_chk``
   * - a single scoreboard upset is outvoted against an unupset reference, and the copies agree again one cycle later
     - unbounded (k-induction)
     - ``a_outvoted`` in ``rgv_sb_chk``, ``a_repaired`` in its ``rgv_copies_chk``
   * - two copies of one register upset in one cycle raise the scoreboard fault, and nothing else raises it
     - unbounded
     - ``a_fault_raised``, ``a_fault_quiet`` in ``rgv_sb_chk``
   * - every allocated instruction gets exactly one response, in allocation order, under free completion order, backpressure and traps
     - unbounded
     - ``a_resp_in_order``, ``a_resp_none_lost`` in ``rgv_cmt_chk``
   * - a ready ranked micro-op is refused in at most 12 ready cycles before its grant (the bound of Grant order), under any requests, ready bits, holds, kills, flushes and undo-log occupancy (register-file arbiter at 8 registers of 2 EGs)
     - unbounded (PDR)
     - ``a_grant_wait`` in ``rgv_vrf_chk``

``read_grant.sby``, ``read_rule.sby`` and ``write_order.sby`` run one harness, ``rgv_chain_fv``, around the scoreboard and the register-file arbiter at 8 registers of 2 EGs, with five units and an 8-entry ROB. The harness keeps its own record per ROB entry of the EGs each instruction must write and read, which writes it has been granted, reached and made, and which of its reads stand. It holds the generation table as the microarchitecture defines it, and the trap path: replays that kill one unit and squash RD, an uncorrectable word in any cycle, suppressed and dropped writes with the drain of the unit's reservations, the latched error and ``trap_hold``, a flush in any cycle, and a load-store completion with a memory fault. Each unit holds up to two instructions and sequences the older until it has been granted its last micro-op. Its requests are otherwise free within the rules below, so the harness covers every order of micro-ops that those rules allow, not only the units' own sequences.

The read rule and the write order are not proven without a bound. Run by hand outside the make targets on a loaded machine, ABC's PDR on the read-rule harness decided 35 of its 50 assertion outputs in the first 7 minutes and none of the other 15, which are the read rule itself, in the 13 minutes after, reaching frame 5. The 35 match the outputs of the grant side, which ``read_grant.sby`` now proves on its own. On the write order PDR reached frame 5 in 12 minutes and decided none of its 21 outputs. These runs used an earlier state of the harness, whose early-chain excuse covered every older writer of the EG rather than the one whose write lands in the read cycle. The deliberate test bug of the early chain showed this, because the earlier state let it through. We did not write the helper invariants that k-induction needs (``sb_pend`` against the unreached writes of the record, ``iss_own`` against the allocation order, and the arbiter's reservations against the granted writes), so no induction step was attempted. ``make formal`` therefore runs the read rule and the write order as bounded checks of 7 time steps (reset and 6 cycles) with ABC's ``bmc3``, and both are misses against this plan. Neither found a counterexample within that bound. A longer bounded run of the read rule, by hand, finished the seventh step after 11 minutes and had not finished the eighth 20 minutes later. The former read-rule harness had cover points. We dropped them, because the SMT engine did not finish the fourth step of a bounded run of this harness in nine minutes, so reachability rests on the deliberate test bugs, each of which fails at step 5 or earlier.

The harness assumes the rules below, which belong to the issue unit, the units and the commit unit. Each stands for a rule of the design, and the list also names what the model leaves out.

.. list-table::
   :header-rows: 1

   * - Assumption
     - Reason
   * - Dispatch sends at most one instruction per cycle into a free ROB entry at the tail, to a unit whose ``ex_busy`` is low, and never under a flush, a latched error or a held memory fault.
     - Dispatch, and the held fault under Scoreboard and chaining.
   * - A unit can take an instruction when it holds none, or holds one that has been granted its last micro-op (units 3 and 4 also need its writes made).
     - Back-to-back instructions. The load-store unit's overlap of two loads is left out.
   * - An instruction writes only EGs of its destination group and reads only EGs of its source groups that it must read.
     - Its ``sb_inc`` set and its operands.
   * - An older reader in another unit of the new destination is allowed only when both are in units 0 to 2, and a second writer only with the same group and EGs, as the only writer in flight, in the same unit or both in units 0 to 2.
     - The table under Hazards per element group. Units 0 to 2 stand for the aligned class and units 3 and 4 for every other instruction, so a widening or narrowing ALU instruction is represented only by units 3 and 4.
   * - A unit in units 0 to 2 reads each EG of an instruction in one micro-op that stands. Units 3 and 4 may read an EG again.
     - Aligned micro-op k reads EG k, and a rewind repeats only micro-ops that were taken back.
   * - A write is requested only for an EG still to be granted.
     - The write-once rule.
   * - ``gr_wr_ok`` passes a write of x only when every older in-flight reader of x in another unit has a read of x, granted in an earlier cycle, that still stands.
     - The contract of the WAR records (The WAR gate). ``rgv_war`` itself is not in the harness, so the records and the published positions are not proven here.
   * - An instruction is granted its last micro-op only after every read and write it owes, and completes only from its unit's older context, with nothing in RD, EX or due, and with every write made (a load-store completion with a memory fault may leave writes unmade, with none in flight).
     - Completion rules of the units.
   * - A replay kills a unit only when its micro-op granted two cycles before still stands, and a write is suppressed only when its old word is uncorrectable.
     - Replay of a single-bit error and Uncorrectable error and memory fault.

The generation table is modelled in the harness rather than taken from ``rgv_issue_hazard``, and scoreboard and ``iss_own`` upsets, scrub writes (other than their grant hold), the write tail and the store that completes with a read still requested are left out. ``make formal-faults`` applies each deliberate test bug of ``dv/formal/faults.tsv`` to a copy of the RTL, and each proof must fail on its own. For the chaining harness these are a first micro-op granted without its dispatch (grant side), a scoreboard that does not count a dispatch, an early chain without the count test and reservations that a flush does not cancel (read rule), and a write gate one count too lenient and reservations that a squash does not cancel (write order). We do not prove freedom from starvation in the grant order.

The grant-bound harness leaves every input of the arbiter free, except that dispatch sends to one unit at most. Readiness is taken from the arbiter's own read lookups and credit count, both in the proof and in ``a_grant_wait``. The proof therefore covers the grant order and not the lookups themselves, and a lookup that kept a ready read looking not ready would escape it. Two cover points show a reduction request refused while ready and one granted while urgent.

``make formal-faults`` applies each deliberate test bug of ``dv/formal/faults.tsv`` to a copy of the RTL, and each proof must fail on its own. The grant-bound proof's fault is a unit that never becomes urgent, which leaves the arbiter as it was before the age rule. On that copy ``make test-top-grant`` fails too, through ``a_grant_wait`` and its own limit.

``make test-top-grant`` issues 36 rounds of a chained add, a multiply of its sum and, every other round, a store of the sum, with a reduction after every third round's add. The stream is arranged so that each reduction is dispatched at the bottom of the grant order while every later instruction has a producer in flight, and the adds run on both ALUs. The test counts the ready cycles in which each reduction micro-op is refused, treating a cycle as ready when grants are not held and a needed credit is left (the reduction's sources have no writer), and checks every result against the reference model. On the copy without the age rule it measures 23.

Mutants
-------

``dv/mutants/mutants.tsv`` holds 90 deliberate test bugs. Each row is a one-line fault with its old and new text and the test that must catch it, and ``make mutants`` applies every row to a copy of the RTL, never to the design, and runs that test. The test is a make target and the one test case of it that kills the row (``test-unit-lsu:test_faults``), and only that case runs. The row is killed when that case fails, and the bench's cycle watchdog counts as a failure. A fault that does not build, a failed run without a failed case, and a run past the runner's time limit of 30 minutes are errors and never kills. A row whose line has moved is applied to the one line of its file that still reads as drawn, and a row whose line is gone or no longer builds is the only kind that may leave the table. Later draws only add rows.

We drew the table twice, and ``dv/mutants/draws.tsv`` records both draws:

- M01 to M30 were drawn with shuf, 15 in control and 15 in datapath files, with each line's fault the first operator of the list that applied. The seed of that draw was not recorded.
- M31 to M90 were drawn by ``make mutants-draw`` on a recorded seed (the commit of the drawer), 30 in control and 30 in datapath files.
- M91 to M96 were drawn the same way on the RTL of the per-EG hazard change, 3 in control and 3 in datapath files. They take the place of six rows of the second draw whose lines that change and the load-store fixes removed (M45, M46 and M75 in the load-store unit, M50, M51 and M52 in the multiply pipeline), which left the table by the rule above.

The drawer (``dv/mutants/draw.py``) reads the unit, the kind of logic and the unit test of every RTL file from ``dv/mutants/units.tsv``. The top level holds only instances and is not drawn. Each pool is shared out over the units in proportion to their logic lines, with at least one row for every unit in a pool it has lines in. Lines are then drawn per unit with shuf, whose random source repeats a digest of the seed and the pool's name. A line is a candidate when it holds an operator that changes behaviour. Reset branches, constant defaults at the head of a combinational block, loop headers, lint sinks and declarations without a value are left out, and so are operators between two elaboration constants (parameters, literals, loop indices). Each drawn line then gets one operator, drawn among those that apply to it, and one of that operator's places on the line.

.. list-table::
   :header-rows: 1

   * - Operators
     - Fault
   * - and-to-or, or-to-and, eq-to-ne, ne-to-eq, lt-to-ge, ge-to-lt
     - condition or comparison swapped
   * - compare-off-by-one
     - ``<`` and ``<=``, or ``>`` and ``>=``, exchanged
   * - plus-to-minus, minus-to-plus
     - arithmetic swapped
   * - bitand-to-bitor, bitor-to-bitand, xor-to-xnor, drop-invert, drop-not
     - bitwise operator swapped, inversion dropped
   * - one-to-zero, zero-to-one
     - a one-bit constant flipped
   * - mux-invert
     - the select of a ``?:`` inverted
   * - state-target
     - a state assigned to a state register replaced by the next state of its list
   * - drop-handshake
     - a valid, ready, busy, full, free or similar term dropped from an ``&&`` chain

Each row is run against its unit test first. A row that survives it is run against the top-level tests that reach the unit, and the test that kills it goes into the row. A row that survives both gets a new test written from the specification, a proof of equivalence, or a waiver with its reason in ``dv/mutants/waivers.tsv``. At most two rows may be waived, and the runner fails when more are.

Equivalent rows are proved equal to the original module at every output from reset with ABC's dprove on a miter (``make mutants-equiv``, ``dv/mutants/equiv``), and the runner checks such a row by running its proof. Registers without reset start equal in both copies. One proof (M05) assumes that dispatch never sends to a unit that reports ``ex_busy_o``.

.. list-table::
   :header-rows: 1

   * - Rows
     - Killed
     - Proved equivalent
     - Waived
   * - M01 to M30
     - 21
     - 9 (M01, M02, M03, M05, M07, M19, M23, M29, M30)
     - none
   * - M31 to M90 (54 rows left)
     - 52
     - 1 (M87)
     - 1 (M80)
   * - M91 to M96
     - 5
     - 1 (M93)
     - none

On the RTL of the per-EG hazard change every row was run again with ``make mutants`` on eight jobs (1057 s on a loaded machine), and every killed row was killed again by its case. The proofs of M02 on the multiply unit (13 minutes) and M07 on the commit unit (8 minutes) grew with those units and passed when run alone, so a proof step now has 25 minutes. M93 adds two to the count of writes to an EG per port, which a 2-bit sum with two ports wraps back, and its miter on ``rgv_sb_copy`` is combinational and unsatisfiable. Before that change, ``make mutants`` took 630 s with three jobs on a shared eight-core machine, most of it in the ten equivalence proofs. The 78 killing cases took 753 s together, the longest 189 s (M43). Before the rows named their case, whole unit targets ran for each row, and a run on the same machine had finished 51 of the 90 rows after 31 minutes, because a fault that hangs a unit costs one watchdog per test case. CI runs the whole table in ``make mutants``.

Nine of the first 30 rows change a reset value or a default that is written before it is read, which is why the second draw leaves those lines out. In the second draw 55 rows were killed by their unit tests. We gave M46 and M47 unit tests straight away, because a unit case costs seconds where a top-level module costs minutes in every run, and did not run the top-level tests against them. The five survivors were settled as follows:

- M46 drops the clearing of a store's OKAY marks when its second failed beat lies eight or more beats past the first, so beats the second error never reached were skipped. ``test_lsu.test_second_failed_beat_far`` kills it.
- M47 lets a store that waits behind the write tail offer an element of the older store as its stop point. The load-store bench now checks that every offered store stop point lies between vstart and vl with every active element below it written. That check kills the row in ``test_lsu.test_every_mode``, and ``test_lsu.test_stop_point_behind_tail`` sets up the case on purpose.
- M87 pads the reduction unit's mask window with ones, in bits that only elements above the element group's count can select. It is proved equivalent on ``rgv_rdp``.

M50 was waived on reasoning and has since left the table with its line. M80 is waived, on reasoning and not on a proof, because its miter on the whole unit did not finish within 600 s:

- M80 raises the index-read bound of an access with 8-bit indices in the three cycles between dispatch and the address generator's first element. At most three index reads can be granted in that time, against a bound of four in the original, so no schedule reaches the difference.

Before the waivers, ``make test-top-random`` and ``make test-top-regress`` ran against both rows, ``make test-top-mulrdp`` against M50, and ``make test-top-memory`` and ``make test-top-tail`` against M80. None of them killed either row. The other top-level modules were not run against them.

Memory ordering and the write tail
----------------------------------

The AXI monitor (``dv/tb/axi_mem.py``) checks every transaction against the access plans of the instructions in flight, which it builds from the interface specification. Besides the shape, strobes and data of each beat, it checks the ordering rules. A read is never offered while an older store has an unanswered write, or a failed write not yet resolved, to any byte of the same aligned 16-byte block, and a load reads nothing until every older store has sent each of its writes once. After an error response a store sends nothing until the writes on the bus are answered, and a store whose error arrives after its last write resolves its failed beats in the order they were sent, sending nothing else again. A read stays on AR, unchanged, until it is accepted. A strided access with rs2 = x0 is held to one transaction per active element like any other stride, because the interface specification (Memory accesses) makes that choice where RVV 1.0 allows fewer.

``dv/tests/test_top_tail.py`` (``make test-top-tail``) drives a store followed by a load to the same, an adjacent and a disjoint block, a store followed by a store, and a store followed by an indexed load whose index reads chain, with write responses 16 to 24 cycles late. It puts SLVERR on the last, the middle and two writes of a unit-stride store at aligned and unaligned bases, on a strided and an indexed element, and on the younger load itself. It deposits a double-bit upset while a store's responses are due, resets the block with eight writes outstanding, and runs a load-compute-store loop on overlapping and disjoint buffers under random latency and backpressure. It also measures the overlap (``tail_overlap_figures``) and checks that a load's first read comes before the older store's last write response when responses take 16 cycles.

The load-store unit bench (``dv/unit/lsu``) matches completions by ROB index, drives ``rob_head`` from an in-order commit and checks each access when it commits, so a store may complete after a younger access. Its tail tests cover the same block cases, write errors in the tail, an error response in the cycle of the last write's data (the hand-off race), completions of the tail and the main context in one cycle, a trap at a younger load, reset with the tail busy, and a flush after a store's stop point. Its back-to-back tests run two unit-stride loads at LMUL 8, 4 and 1 (also with replays around the hand-over), a masked load whose v0 read waits for a compare of the first load's data, an error on the older and on the younger load, and a flush and a reset with two loads held. A zero-stride masked store whose writes all fail is checked to send one write per active element and nothing again. The bench keeps the next access on the dispatch bus while it waits, because the unit's busy flag looks at its kind.

Dependency chains
-----------------

``dv/tests/test_top_chain.py`` (``make test-top-chain``) drives instructions that share register groups, each against the reference model. A pair that the microarchitecture document resolves per EG (Hazards per element group) can have both instructions in flight, and any other pair waits at dispatch.

- A renamed pair, an in-place pair, a consumer that overwrites its producer's source and two ``vmacc`` into one accumulator, at every SEW and LMUL, masked and unmasked, once with vl below VLMAX and a nonzero vstart on the first instruction and once over the whole group. A vstart write waits for an empty ROB, so only the first instruction of a pair can start above zero and still overlap the second.
- Two writers of one group in the two ALUs and in an ALU and the multiply unit, with the same vl and with either one shorter, a third writer while two are in flight, a reader between two writers of its source, and an older reader, accumulator or writer that waits for a load while a younger instruction is free to write the same group.
- A single-bit upset in a source word that the producer has still to read, deposited in the cycle of the consumer's first write to the shared group. A double-bit upset in the older writer's source, deposited once the younger writer of the same group has written or the older one has reached EG 8, must trap at the older writer with vstart at the first element of the bad EG, and after the restart a store of the group and the register file must match the model.
- A trap at the first of two instructions for one unit (ALU or multiply), and single-copy and two-copy scoreboard upsets on a register with two writers in flight. The deposit code knows the entry layout in one helper.
- Upsets in the dependency state, on dependency-dense streams: ten instructions at SEW 32 and LMUL 8 drawn on fixed seeds from in-place adds, ``vmacc`` chains, sources overwritten by their consumer and readers of v8 in the other units, so that writers carry WAR records of readers in other units. ``war_record_single_copy`` flips one bit (a valid bit or a ROB-index bit, on a live record when one exists at the drawn cycle) of one copy of the records of ALU 0, ALU 1 or the multiply unit, 8 seeds each. No trap is allowed, the copies must agree one cycle later, and every value must match the model at the end. At least half the flips of each unit must meet a live record. ``war_record_single_copy_mid_cycle`` flips live records of each unit 100 ps to 1200 ps after a rising edge, before the falling edge, through three dense streams a unit, some flips followed by another in the next cycle, with the same checks. ``in_flight_upset`` flips one bit of each field of an in-flight entry (the valid bit, its copy, the unit, both parity bits and every dispatch field) and of a last-instruction register or its parity bit, 4 seeds each, at a drawn cycle while an entry is valid and a younger instruction is outstanding. Every other seed flips the valid bit or its copy in a free entry, where unchecked it could hold a later instruction until the next flush. Exactly one cause 25 trap with tval 0 is allowed, the register file at the trap must be the model's after the older instructions and the trapping one's elements below vstart, and the restart must match the model.

Without upsets the copies and the parity must not change behaviour. Run by hand outside the make targets, the mutant rows' proof method (a miter from reset, ABC's dprove) proved ``rgv_war`` at its default unit equal at its output to the same module without the copies. The same proof of ``rgv_issue_hazard`` against the module without the parity and valid copy of its in-flight table and last-instruction registers, fault output included, was undecided after 25 minutes, so that module rests on the tests and ``a_tables_consistent``.

Two deliberate test bugs, each on a copy of the RTL, show that these cases can fail. With the WAR records' vote replaced by copy 0, ``war_record_single_copy`` failed for ALU 0 and ALU 1 (``a_war_gate``, then the testbench's cycle watchdog), and passed for the multiply unit, whose copy-0 flips met no record that mattered. With the in-flight table and the last-instruction registers left out of the fault, every case of ``in_flight_upset`` failed, with no trap for its upset and ``a_fault_raised`` in ``rgv_hazard_chk``. These two bugs and the two proofs above were run on an earlier RTL, in which ``rgv_war`` and ``rgv_issue_hazard`` had the logic they have now, and not again on the present one.

Random regression
-----------------

``dv/tests/test_top_regress.py`` runs one random stream per seed through the whole block. A stream mixes ALU, multiply, reduction and permute instructions, vset forms, CSR reads and writes of vstart, vxrm, vxsat and vcsr, and illegal encodings. It also holds loads and stores in a 64 KiB window: unit-stride at any base alignment, strided with positive, negative, zero and x0 strides, and indexed with index EEW 8, 16 and 32, masked or not.

Each seed draws its own traffic:

- the response-port ready rate, and whether the scalar core offers only when ready;
- AXI latency of up to 30 cycles and pauses on all five channels;
- access faults on a random element of a load or a store;
- single-bit and double-bit register-file upsets and single-copy scoreboard flips at random cycles;
- single-copy flips of the WAR records of the ALUs and the multiply unit, in about one cycle in 20, drawn on a generator of their own so that the streams of existing seeds are unchanged. Records are seldom valid in these streams, and of the flips of the default and dense seeds 27 met a valid record (8 in the default seeds);
- up to two resets in mid-traffic, after which a vset and a load are offered in the first ready cycle.

The dependency-dense seeds (``dense_regression``) add runs of a few instructions on two or three register groups from a small set: in-place updates, accumulators, a source overwritten by its consumer, a reader between two writers of its source, three writers of one group, and widening and narrowing neighbours.

The regression does not deposit into the in-flight table or the last-instruction registers, because its trap handling takes only the traps that the model predicts and cause 24. Those upsets are covered by ``test_top_chain.in_flight_upset``.

Every response is checked in order against the reference model, and the scalar-core model handles each trap as a handler would. At every trap, and at the end of a run, the register file, memory and CSRs are compared with the model. ``make test-top-regress`` runs the default seeds in about 4 minutes on a quiet machine, and the eight dependency-dense seeds add under a minute. ``REGRESS_SEEDS``, ``REGRESS_FIRST``, ``REGRESS_DENSE_SEEDS``, ``REGRESS_DENSE_FIRST``, ``REGRESS_LENGTH`` and ``REGRESS_ENABLE`` change the seed sets, the stream length and the stimulus kinds. Dense seed 106 holds a masked store with a zero stride (rs2 = x0) whose writes fail after every write was sent.

Coverage
--------

``make coverage`` runs every top-level test module on one Verilator build with line, branch and cover-group counters, and the load-store unit test on a build of its own, because it reaches lines that the top-level tests miss. ``verilator_coverage`` merges the data files, and ``dv/coverage/report.py`` counts the line and branch points of ``rtl/`` and prints every cover point with its hits. The target fails when line or branch coverage is below 90%, when a cover point is unhit and not listed, when a data file is missing or cannot be read, and when a test fails that is not a listed known failure.

- Exclusions are kept in ``dv/coverage/exclusions.tsv``, one line or branch and one reason per entry. An entry that matches no point, or whose point was hit, fails the report.
- Cover points that are known to stay unhit are listed in ``dv/coverage/known_unhit.tsv`` with their reasons and printed with the report.
- The cover groups are in ``dv/checkers/rgv_top_cov.sv``, bound to ``rgv_top`` through the coverage-only list ``dv/checkers/cover.f``.

.. list-table::
   :header-rows: 1

   * - Group
     - Event
     - Bins
   * - ``cg_chain``
     - a granted micro-op reads an operand from a chain register
     - EG index within the aligned group of the instruction's LMUL, 0 to 31
   * - ``cg_replay``
     - ``rp_kill`` of a unit (EX) or a micro-op of the unit in RD under ``rp_squash``, without an uncorrectable word or a scoreboard fault
     - ALU 0, ALU 1, multiply, reduction and permute, load-store, each in RD and EX
   * - ``cg_trap``
     - a trap response
     - causes 2, 4, 5, 6, 7, 24 and 25
   * - ``cg_access_fault``
     - a load-store completion with cause 5 or 7
     - addressing mode, load or store, first, middle or last element
   * - ``cg_full``
     - a full resource
     - issue queue, ROB, store buffer, undo log
   * - ``cg_two_writers``
     - a write of an EG that has a second in-flight writer
     - same unit, other unit; with a replay of the older writer, a trap at the older writer, a trap at an older instruction, a single-copy and a two-copy scoreboard upset on the register
   * - ``cg_back_to_back``
     - a unit holds two instructions
     - ALU 0, ALU 1, multiply, load-store; with a rewind into the older one, with a flush
   * - ``cg_contention``
     - an arbiter decision
     - chain reader over the oldest, consumer over its producer, refusal for a write port, refusal for a log credit, refusal by the write gate, refusal by ``gr_wr_ok``
   * - ``cg_saturation``
     - a unit reports saturation
     - vxrm of the instruction: rnu, rne, rdn, rod
   * - ``cg_vtype``
     - dispatch
     - SEW 8, 16, 32 by LMUL 1, 2, 4, 8

Known failures
--------------

A new test that fails on the design stays in the suite. ``dv/tests/known_failures.txt`` lists each such test with its reason. The results judge reports a listed failure without failing the run, and fails the run when a listed test passes, so the list stays exact. It is empty now.

Netlists and layout
-------------------

``make pnr-top`` lays out the whole design in one piece, and ``make pnr-top-summary`` fails on any unrouted net, router DRC violation or negative setup, hold, recovery or removal slack at either corner. It also fails when recovery or removal is missing at a corner, or is checked on fewer pins than the registers have reset and set pins that are not tied off, when a clock's period is not 2500 ps, and when the router's constraint check finds an input without both its delays or an output or register that is not timed. ``make pnr-top-equiv`` proves the routed netlist equal to the RTL. ``make pnr`` runs these, then the gate-level targets below on the routed netlist, and the same steps for the lockstep controller. These run outside CI. The README gives the figures and the RTL they were measured on.

``make gate-reset`` and ``make gate-test`` run on a full-size netlist, that of ``make synth`` or the routed one named by ``GATE_NETLIST``, also outside CI. The first checks the control outputs from X through reset. The second runs the smoke test and these radiation cases (``dv/tests/test_gate_radiation.py``), with expected values from the reference model as on the RTL:

- the first case of ``replay_cost_single``;
- every case of ``replay_cost_chained``, with the same seeds, words and bits;
- every case of ``vmacc_chain_single_flips``.

The testbench reaches the register-file words through the flip-flops that synthesis names after the RTL's ``word_q`` bits. A deposit forces their D inputs over the next rising edge, because a cell model's state cannot be written, so the word changes at that edge and not at the falling edge as on the RTL. A write by the design at that same edge would be lost. None of these cases deposits into a word that is written at that edge, and a lost write would show as a difference from the model. The RTL cases of the chained pair and the vmacc chain deposit when the write port reports a write of a trigger EG (``u_vrf.wp_valid_wb``), which synthesis does not keep. On the netlist they deposit once the flops of that EG have changed, half a cycle after the write instead of half a cycle before it. On the netlist, ``make gate-test`` measured a replay cost of 3 cycles for the single case, 5 for every chained-pair case and 9 for every vmacc-chain case, the same as the RTL tests. The netlist cases were also run once on the RTL, outside the make targets, with the same costs.

Not run
-------

CI runs ``make lint test elab formal mutants coverage``. ``make synth``, ``make formal-faults`` and ``make test-unit-issue-sweep-full`` run only by hand outside it, like the layout and gate-level targets above. These are not run at all:

- KLayout DRC or LVS.
- The radiation tests on the netlist other than the cases of ``make gate-test``, the other cases that deposit on a write-port report among them (the chained cases of ``uncorrectable_source`` and ``scoreboard_two_copies_chained``). The netlist has no bound checkers, so ``a_trap_restores_younger`` and the other block-level checks do not run there.
