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
     - the whole block through its ports: random streams on fixed seeds, programs, directed review cases, targets, reset, radiation, memory, configuration
   * - assertions
     - ``dv/checkers``
     - bound SystemVerilog checkers on every unit's handshakes, queues and invariants, on in every simulation; ``rgv_top_chk`` holds the block-level invariants (write once per instruction, no read before the producer's write, issue handshake)
   * - Verilator
     - ``make test-verilator``
     - the smoke and review tests on a second simulator, which will also measure line and branch coverage

Invariants
----------

- Every destination EG is written at most once per instruction, also under replay: ``a_write_once`` in ``rgv_top_chk``, checked in every top-level test including the radiation regression.
- No consumer reads an EG that its producer has not written: the read stage's guard vote, ``a_no_early_read`` in ``rgv_top_chk`` (off only in tests that deposit upsets on purpose).
- A single scoreboard upset is outvoted and repaired within one cycle: ``dv/unit/sb`` (``test_sb_upset``) compares every copy with a model each cycle, and ``test_top_radiation`` checks that the copies agree again one cycle after each random single-copy flip.

Targets
-------

Each target is measured by a test and printed as ``TARGET name=value limit=L``. The test fails when the value is over the limit.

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
   * - ``dependent_add_gap`` (two dependent vadd.vv, SEW 32, LMUL 8)
     - 5 cycles
     - ``make test-top-targets``
   * - ``replay_cost_single``, ``replay_cost_chained``
     - 14 cycles
     - ``make test-top-radiation``
   * - ``trap_latency`` (detection to trap response)
     - 8 cycles
     - ``make test-top-radiation``

Mutants
-------

``dv/mutants/mutants.tsv`` holds 30 deliberate test bugs: one-line faults on lines drawn once with shuf across the units, 15 in control logic and 15 in datapath files, each with the fault taken from a fixed list of operators (``dv/mutants/draw.py``). ``make mutants`` applies each one to a copy of the RTL and runs the unit test named in its row. A fault that does not build is an error, never a kill. Later draws only add rows.

Not run
-------

- Line and branch coverage, and the cover points it needs, are not measured yet.
- No SymbiYosys proof has been run yet.
- No gate-level simulation and no equivalence check of a netlist have been run.
