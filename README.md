# Raglan-VPU

Raglan-VPU is a radiation-tolerant vector coprocessor for an RV32 payload processor. It executes a subset of RVV 1.0 Zve32x (SEW 8, 16 and 32, LMUL 1 to 8) at VLEN 512 on a four-lane, 128-bit datapath, next to the scalar core and on its clock. The register file is protected by a SECDED code, the scoreboard and the WAR records are held in three voted copies, the issue unit's dependency tables carry parity, and traps are precise to the element.

Version 1.0. Every feature of the specification is built and tested at the top level, the whole design laid out in one piece meets 400 MHz at both corners, with recovery and removal of the reset checked (`make pnr`), and no data corruption or hang is known. The open points are listed under Known issues.

The repository also holds the first companion block, the lockstep and rollback controller for the scalar core pair (see Lockstep and rollback controller below).

```
                 issue port (insn, rs1, rs2, tag)                 response port
                          |                                             ^
                          v                                             |
   +-------------------------------------------+          +------------------------+
   | rgv_issue: 8-entry queue, decoded dispatch|--alloc-->| rgv_cmt: ROB, commit,  |
   | stage, vset, CSRs, hazards, dispatch      |          | traps, undo log        |
   +-------------------------------------------+          +------------------------+
        | staging bus, dispatch bus    | scoreboard dispatch        ^ completions
        v                              v                            |
   +---------+---------+-------+-------+-------+         +---------------------+
   | ALU 0   | ALU 1   | MUL   | RDP   | LSU   |<------->| rgv_sb: tag + ready |
   +---------+---------+-------+-------+-------+         | bits, 3 voted copies|
        | requests from registers, operands,   |           +---------------------+
        v write-back                           +------> AXI4 manager (128-bit)
   +-----------------------------------------------+
   | rgv_vrf: 4 lane slices x 128 words x 39 bits,  |
   | 3 read + 2 read-modify-write ports, RD stage,  |
   | chain registers, grant order, scrub and replay |
   +-----------------------------------------------+
```

## Features

- RVV 1.0 Zve32x subset: integer and fixed-point arithmetic with vxrm and vxsat, compares into masks, widening and narrowing forms, multiply and multiply-accumulate, reductions, slides, moves to and from scalars, unit-stride, strided and indexed loads and stores, vset and the vector CSRs. The list is in the interface specification.
- Two ALUs, a three-stage multiply pipe, a reduction and permute unit and a load-store unit, each moving one 128-bit element group per cycle.
- Element-group chaining through every dependency: a consumer starts element group n the cycle after its producer writes it, and write-after-read and write-after-write pairs of single-width element-wise instructions are resolved per element group too, with pending-write counts in the scoreboard and a generation table. The pairs that keep a whole-instruction hold are listed in the microarchitecture document.
- Back-to-back instructions: the two ALUs and the multiply unit take their next instruction once the previous one has been granted its last micro-op (two contexts each), and the load-store unit starts a unit-stride load while the previous load's data is still returning.
- A bounded grant wait: a ready micro-op is refused in at most 12 of the cycles in which it is ready, by an age rule in the grant order, proved without a depth bound.
- A decoded dispatch stage: the first micro-op of an ALU or multiply instruction is staged in its unit a cycle ahead, and the register-file arbiter grants from registered state with a registered grant order.
- Register file in flip-flops with 7 check bits per 32-bit word. A single-bit error in an operand is corrected and replayed. An uncorrectable word, a scoreboard entry lost in two copies or an upset in the issue unit's generation table, in-flight table or last-instruction registers raises a precise trap, and younger work is undone from an undo log. A single upset in a scoreboard copy or a WAR-record copy is outvoted. The microarchitecture document lists what one upset does in each class of state.
- AXI4 manager with 8 reads and 8 writes outstanding and element-precise access faults, with the element retries of a faulting beat served from the write tracking queue.
- A write tail in the load-store unit: a store whose writes have all been sent collects its write responses and resolves their errors on its own, while the next memory instruction starts. A younger load reads any 16-byte block that the store has no unanswered write to.

## Documents

- [doc/interface.rst](doc/interface.rst): ports, responses, traps, CSRs, ordering, reset and test access.
- [doc/microarchitecture.rst](doc/microarchitecture.rst): pipeline, dispatch and grant, chaining, units, radiation handling.
- [doc/design_review.rst](doc/design_review.rst): review findings and the tests that cover them.
- [doc/verification.rst](doc/verification.rst): the verification plan, invariants, proofs, coverage, targets and mutants.
- [include/rgv_regs.h](include/rgv_regs.h): CSR numbers, fields and trap causes for software.
- [tools/README.rst](tools/README.rst): which tool runs each step, and their versions.

The lockstep controller has its own documents, listed in its section below.

## Running the checks

`.ci/run` installs the Debian and Python packages it needs and runs the test command, which took 35 minutes on an eight-core machine, from a fresh clone with an empty HOME, while `make pnr` ran beside it:

```
make -j"$(nproc)" lint test elab formal mutants coverage
```

- `make lint`: Verilator (`-Wall`) and slang on the design, with and without the bound checkers.
- `make test`: builds the test programs, checks the reference model against the reference simulator, runs every unit and top-level cocotb test on the simulator with the checkers bound, and runs the smoke and review tests again on Verilator. Tests listed in `dv/tests/known_failures.txt` are reported without failing the run; the list is empty now.
- `make elab`: the synthesis tool's design rules on the elaborated design (no latch, combinational loop, undriven or multiply driven net).
- `make formal`: the SymbiYosys proofs of `dv/formal` (issue queue order, the grant side of the read rule, scoreboard upsets, commit order, the grant-wait bound) and the bounded checks of the read rule and the write order. `make formal-faults` shows each proof and check failing on a deliberate test bug.
- `make mutants`: the 90 deliberate test bugs of `dv/mutants/mutants.tsv`, each on a copy of the RTL against the unit test case named in its row, and the equivalence proofs of the rows marked equivalent (`make mutants-equiv` runs the proofs alone). `make mutants-draw MUTANT_SEED=...` adds rows drawn on a recorded seed.
- `make coverage`: every top-level test module on Verilator with line, branch and cover-group counters, with a floor of 90% for line and branch coverage and every cover point hit or listed.
- Outside CI: `make synth` (both blocks at the ASAP7 slow corner, per-stage worst paths before repair, the three scoreboard copies) and `make pnr`, the release checks of the layout of both blocks (see Layout). Its steps also run alone: `make pnr-top` with `make pnr-top-summary` and `make pnr-top-equiv` (layout of the whole design in one piece and the equivalence of its routed netlist), and `make gate-test` and `make gate-reset` (a full-size netlist in the simulator, that of `make synth` unless `GATE_NETLIST` names another).

The reference model in `dv/model` is checked against QEMU's user-mode RISC-V emulator (qemu-riscv32 with Zve32x, VLEN 512 and ELEN 32, per-instruction state logging), which stands in for Spike because no registry here serves Spike. Which tool runs each step is in [tools/README.rst](tools/README.rst).

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Issue to first write-back, ALU, queue empty | 4 cycles | 4 cycles | `make test-top-targets` |
| Issue to first write-back, multiply, queue empty | 6 cycles | 6 cycles | `make test-top-targets` |
| Second of two dependent vadd.vv (SEW 32, LMUL 8) completes after the first: renamed, in place (`vadd.vv v8, v8, v16` then `vadd.vv v8, v8, v24`), consumer overwriting the producer's source (`vadd.vv v8, v0, v16` then `vadd.vv v0, v8, v24`) | at most 5 cycles | 2, 2, 2 cycles | `make test-top-targets` |
| Two vmacc.vv into one accumulator (LMUL 1), and two independent vmul.vv (LMUL 1): the second's first write-back after the first's last | 1 cycle | 1, 1 cycle | `make test-top-targets` |
| In-place pair with a third add entering the older add's ALU (no separate target) | at most 5 cycles | 5 cycles | `make test-top-chain` |
| Longest wait of a ready micro-op for its grant, refused ready cycles, against a steady stream from the other units | at most 12 | 8 | `make test-top-grant` |
| vset then vadd with the queue empty, issue to first write-back (no separate target) | 4 cycles | 4 cycles | `make test-top-dispatch` |
| Single-bit upset in a source operand, extra cycles, worst over the seeds | at most 14 | 3 (one instruction), 4 (chained pair) | `make test-top-radiation` |
| Double-bit upset, detection to trap response, worst over the seeds | at most 8 cycles | 4 cycles | `make test-top-radiation` |
| Store with a double-bit data error, last write response to trap response | at most 8 cycles | 4 cycles (6 with SLVERR on an earlier beat) | `make test-top-radiation` |
| Double-bit upset while a store's write responses are due, the later of detection and the store's last write response to the trap response | at most 8 cycles | 4 cycles | `make test-top-tail` |
| Scoreboard flops in the synthesized netlist | 864 | 864 | `make synth` |
| WAR record flops in the synthesized netlist (three copies in each of the two ALUs and the multiply unit) | 216 | 216 | `make synth` |
| Four unit-stride loads back to back at LMUL 8, RAM answering 7 cycles after the request, read beats per cycle | at least 0.95 | 0.985 | `make test-top-memory` |
| Unit-stride, strided and indexed transfers within one instruction, RAM answering 7 cycles after the request | one per cycle | 1.000 | `make test-top-memory` |
| Unit-stride throughput across back-to-back instructions (no separate target) | one beat per cycle | 0.962 loads, 0.865 stores | `make test-top-memory` |
| Unit-stride pairs at a fixed answer delay, beats per cycle: store then load, store then store, load then load | (no target) | 0.776, 0.776, 0.934 | `make test-top-tail` |
| Store's last W handshake to the next load's first AR, answers at a fixed delay | (no target) | 7 cycles | `make test-top-tail` |
| Next load's first AR against the store's last B, write responses 16 cycles late | before the last B | 11 cycles before | `make test-top-tail` |
| vadd.vv into a dependent vse32.v, the add's first write-back to the store's first W (no target) | | 35 cycles | `make test-top-memory` |
| Line and branch coverage of `rtl/` | 90% each | 98.9% of lines, 99.2% of branches | `make coverage` |
| Cover points of the test plan hit | all, or listed with a reason | 91 of 91 | `make coverage` |
| Mutants killed or proved equivalent | every row, at most two waived | 78 of 90 killed, 11 proved equivalent, 1 waived (M80) | `make mutants` |

### Synthesis

`make synth` synthesizes the whole design for ASAP7 (RVT cells, slow corner) at 2500 ps, with 750 ps of input and output delay on every data port, and checks that the three scoreboard copies keep their 864 flops and the three copies of the WAR records their 216. The stage table is a diagnostic, not a sign-off figure. It is the tool's path report before repair, with ideal clocks and wires estimated by fan-out, and it shows where the logic is deepest. On this RTL (289,578 cells, 49,015 flops) its worst slack is -413 ps, on the multiply unit's sequenced context into the arbiter's read selects. The RTL before the load-store unit's last change gave -345 ps, the same logic before the restructuring of the ALU, multiply and load-store files -517 ps, the RTL without the WAR-record vote and the in-flight table's parity -569 ps, and earlier runs of nearly the same RTL moved by up to 290 ps, so the report moves by a few hundred picoseconds with small changes of the RTL or the constraints. The paths from the WAR record copies keep over 600 ps and the checks into the fault over 1600 ps. Timing is signed off on the routed design of `make pnr-top` (see Layout), which meets the clock at both corners. The synthesis inside `make pnr-top` gave -252 ps on this RTL.

| Stage (endpoint registers) | Worst slack before repair | Path |
| --- | --- | --- |
| dispatch (DS) | -98 ps | issue port into the dispatch stage's legality |
| dispatch from the in-flight table | +88 ps | in-flight table into the arbiter's read addresses |
| issue table fault | +1649 ps | in-flight table into the registered fault |
| grant (GR) | -413 ps | the multiply unit's sequenced context into the arbiter's read selects |
| grant from arbiter state | -347 ps | reservations into the read selects |
| grant from scoreboard | -38 ps | scoreboard copies into the read selects |
| grant from ROB | -344 ps | commit state into the read selects |
| grant to units | -193 ps | reservations into the reduction unit's request |
| grant from WAR records | +609 ps | WAR record copies through the vote into the read selects |
| WAR records | +868 ps | ALU sequencer state into the WAR record copies |
| read stage (RD) | +900 ps | |
| ALU execute (EX), and ALU result (EX to WB) | -394 ps | ALU datapath into the result |
| multiply (EX1 to EX3), and its datapath | -353 ps | multiply EX1 to EX2 |
| reduction and permute | -316 ps | the multiply unit's sequenced context into the reduction unit's request through the grant |
| load-store | -310 ps | access mode into the address generator's product |
| write-back (WB) | +222 ps | |
| write ports | +168 ps | |
| scoreboard | -171 ps | dispatch-stage clear into the scoreboard copies |
| commit | +105 ps | |

### Layout

`make pnr` runs the release checks of the layout for both blocks, one step after another, and each step runs even when an earlier one failed. The target fails at the end if any step did.

| Step | Raglan-VPU | Lockstep controller |
| --- | --- | --- |
| Synthesis, layout at both corners, summary | `make pnr-top` | `make lks-pnr` |
| Equivalence of the routed netlist and the RTL | `make pnr-top-equiv` | `make lks-pnr-equiv` |
| The routed netlist in the simulator: from X through reset, then top-level tests | `make pnr-top-gate` (`make gate-reset`, `make gate-test`) | `make lks-pnr-gate` (`make lks-gate-reset`, `make lks-gate-test`) |

Each block is laid out whole and flat, from one config and one SDC, so every unit is in its block's layout and none is laid out alone or at a reduced size. Raglan-VPU is past the 40,000 cells of the requirements (293,391 after synthesis) and still fits one layout of about 12 minutes. The summary fails on a missing report section or an unparsed line, an unrouted net, a router DRC violation, negative setup, hold, recovery or removal slack at either corner, recovery or removal on fewer pins than the reset reaches, a clock whose period is not 2500 ps, and a failed constraint check (an input without both delays, or an output or register that is not timed). The equivalence step fails on anything but a proof, and the simulator steps on any failed test or unknown control output. `make pnr` needs the Debian and Python packages that `.ci/run` installs. After `make synth` (3 minutes), it passed in a fresh clone in 75 minutes on eight cores, with a CI run beside it for the first 35. The figures below are those of that run.

`make pnr-top` synthesizes the whole design with the top-level constraints (`syn/rgv_top.sdc`) and lays it out flat, in one piece, under OpenROAD-flow-scripts from `pnr/config.mk`, on ASAP7 at 2500 ps at the WC and BC corners. The register file stays in flip-flops, with no memory macros. Every data port has 750 ps of maximum delay on each side for the scalar core and the RAM, and separate minimum delays for hold. The reset input is timed as the output of the integrator's reset synchronizer (see Reset timing below). The figures below were measured on this RTL with `make pnr-top`. Cells and area leave out fill and tap cells.

| Make target | Cells | Area (µm²) | Utilization | Setup WC | Hold WC | Recovery WC | Removal WC | Setup BC | Hold BC | Recovery BC | Removal BC | Unrouted nets | Router DRC | Worst setup path (WC) | Result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `make pnr-top` | 341,057 | 46,960 | 54.6% | 33.1 ps | 43.8 ps | 804.1 ps | 126.6 ps | 778.1 ps | 19.8 ps | 1412.3 ps | 173.0 ps | 0 | 0 | `u_lsu.u_axi.u_ld.rd_ptr_q[1]` to `m_axi_rready` | pass |

Synthesis gave 293,391 cells and 49,015 flops, and repair and the clock tree add the rest. The layout took 16 minutes on 4 threads of a shared machine, and synthesis 4 more. The RTL before the load-store unit's last change (one gate in the condition for taking a younger load) gave 165.4 ps of setup slack at WC, the same logic before the restructuring of the ALU, multiply and load-store files 192.7 ps, the RTL before the WAR-record vote and the in-flight table's parity 121.4 ps with the reset timed and 158.2 ps with it untimed, and a layout one commit before that 88.7 ps, so runs of nearly the same RTL spread by about 160 ps. The worst path at WC now runs from the load buffer's read pointer to the `m_axi_rready` output, against the port's 750 ps of output delay. The next ones, at 133 ps and more, run into the register file's error report and from the issue port into the dispatch stage.

The layout also reports the worst setup path at the slow corner into each stage group (`6_stages.rpt`). Every group meets. The grant, whose paths cross from the units, the scoreboard and the ROB into the register file's arbiter, has 176 ps to spare.

| Stage (endpoint registers) | Setup WC | Path |
| --- | --- | --- |
| dispatch (DS) | 143.3 ps | `issue_insn_i` into the dispatch stage's vset result |
| dispatch from the in-flight table | 341.3 ps | in-flight table into the arbiter's read selects |
| issue table fault | 1411.9 ps | in-flight table into the registered fault |
| grant (GR) | 175.8 ps | an ALU's sequenced context into the arbiter's read selects |
| grant from arbiter state | 227.7 ps | reservations into the read selects |
| grant from scoreboard | 212.6 ps | a scoreboard copy into the read selects |
| grant from ROB | 217.1 ps | ROB tail into the read selects |
| grant to units | 264.2 ps | reservations into an ALU's request |
| grant from WAR records | 741.3 ps | a WAR record copy of the multiply unit into the read selects |
| WAR records | 909.1 ps | ALU sequencer state into the WAR record copies |
| read stage (RD) | 580.5 ps | |
| ALU execute (EX) | 161.0 ps | `issue_insn_i` into an ALU's staged read address |
| ALU result (EX to WB) | 190.3 ps | ALU datapath into the result |
| multiply (EX1 to EX3), and its datapath | 165.5 ps | multiply EX1 to EX2 |
| reduction and permute | 223.4 ps | load-store read pointer into the reduction unit's request |
| load-store | 230.4 ps | load-store element width into the address generator's product |
| write-back (WB) | 329.5 ps | |
| write ports | 175.2 ps | reservations into the write port's old word |
| scoreboard | 519.7 ps | |
| commit | 548.4 ps | |

The units are no longer laid out one at a time. A quick check per unit would need port budgets that add up to no more than the period across every boundary, at most 50% a side, and that leaves nothing for a path from a port to a port inside a unit. The register file's grant has such paths by design, so these checks would fail there whatever the layout, while the whole design is synthesized and laid out in under half an hour.

`make pnr-top-equiv` proves the routed netlist of the whole design equal to the RTL in one run, without splitting it by unit (mode replace, registers not paired one to one, the RTL's unknown values as don't-care, because two array reads in the register file and the address generator can pass the end of their range). On the layout of the present RTL it proved the routed netlist equal in 6 minutes (13 minutes on a machine shared with a CI run). The gate-level tests take the routed netlist through `GATE_NETLIST` (`make gate-reset GATE_NETLIST=build/pnr-top/rgv_top/layout/results/asap7/rgv_top/base/6_final.v`, and the same for `make gate-test`). On the layout of the present RTL `make gate-reset` passes (control outputs known from X through reset), and so does the smoke test of `make gate-test`; its replay cases (the first single-upset case, and every chained-pair and accumulate-chain case) pass too, 8 of 8. The three modules took 25 minutes in `make pnr-top-gate`.

### Reset timing

The reset input is a false path in synthesis, where it is one net with 10,595 loads, and in the layout up to the clock tree. After clock tree synthesis the layout lifts that exception (`pnr/reset_timing.tcl`), so the repair after global routing and the final report check recovery and removal at every register pin of the reset, at both corners. The release is taken to come from a flop on the same clock tree, 132 ps after its clock edge at WC and 42 ps at BC (the synchronizer's clock to output, given in `syn/rgv_top.sdc`). Every register with an asynchronous reset or set maps to DFFASRHQNx1_ASAP7_75t_R, and the SS and FF Liberty files of the platform have `recovery_rising` and `removal_rising` arcs against CLK on both its RESETN and SETN pins. `make pnr-top-summary` fails if recovery or removal is missing at a corner, or covers fewer than the reset pins that are not tied off (10,595 here, 10,416 before the WAR-record vote).

The reset tree is not built as a clock tree. The layout's repair buffers the reset net before the clock tree for slew, capacitance and fan-out like any other net, and the repairs after it resize and pad it. In the layout of the RTL before the WAR-record vote it had 362 buffers, the port's input buffer included, in up to 20 levels and with at most 65 loads a buffer (counted on the routed design, outside the make targets), and five of them were hold buffers, two in the trunk. The reset feeds no data pin, so they were put in for removal, which missed by 0.9 ps at WC right after the clock tree (a check outside the make targets, on placement estimates). These counts were not taken again on the present layout. There, from the port to a register pin, the reset takes 345 ps to 1,580 ps at WC and 172 ps to 763 ps at BC (`make pnr-top-summary`), and recovery at WC has 804 ps to spare, so the tree needs no balancing at this clock.

## Known issues

- The stage table of `make synth`, the path report before repair, misses the clock by up to 413 ps on this RTL (see Synthesis). The routed whole design meets it at both corners (`make pnr-top`, 33.1 ps of setup slack at WC, on a register-to-output path into `m_axi_rready`), and seven layout runs of nearly the same RTL gave 33.1 ps to 192.7 ps (see Layout). A run of the present RTL on another machine gave the same figures in every column, so the layout repeats on one RTL, but the spread between runs is known only from those seven and the margin at WC is small.
- Recovery and removal of the reset are timed from the clock tree on, for a release from a synchronizer flop on the same clock as the interface specification requires. The reset input counts, like the data ports, from a virtual clock with one latency for both corners: 200.8 ps early, the earliest register clock at BC, and 382.6 ps late, against a latest register clock of 398.3 ps at WC (read on the routed design of the RTL before the WAR-record vote, outside the make targets, and not read again on the present one). Removal at WC is therefore timed 156 ps too pessimistically, which cost hold buffers in the reset tree, and recovery at WC can read up to 16 ps better than it is, against 804 ps of slack on the present layout. Synthesis and placement do not see the reset at all.
- Only a unit-stride load overlaps a load. A strided or indexed access, or a store, behind a load still waits until the load's last write-back, and the write tail overlaps only a store's write responses with the next instruction. A store sends only as the oldest instruction, so in a vadd-to-vse chain the store's first data leaves 35 cycles after the add's first write-back.
- A trap for an uncorrectable register-file word that meets the oldest store with writes on the bus waits for the store's completion, because a write on the bus cannot be withdrawn. With failed writes in the write tail that includes their resolution: eight failed beats retried byte by byte take about eight times a resend, sixteen retries and two round trips, a few hundred cycles at the RAM's latency (estimated, not measured), past the 8-cycle target. An uncorrectable word found while an access fault is being taken is held and taken at the next instruction after that trap, the handler's first one (`test_top_tail.store_fault_with_vrf_error_pending` and `load_fault_with_vrf_error_pending`), so it reaches the scalar core later than 8 cycles after detection.
- A load that meets an access fault while a register-file error is pending stops at its first unwritten EG with cause 24, because its write-backs below the fault need grants, which are stopped. The interface specification allows this (the lower of the two elements is named), and `test_top_tail.load_fault_with_vrf_error_pending` checks it, but the access fault does not win there.
- Per-EG write-after-read and write-after-write cover single-width element-wise ALU and multiply pairs with equal EMUL (and equal EG sets for two writers). Every other pair waits at dispatch for the older instruction to complete, as the microarchitecture lists. A second writer in the same unit whose EGs differ from the first's (`vmul.vv v8` at vl 16, then `vmacc.vv v8` at vl 8) now waits at dispatch, where it used to follow in the unit.
- A `.vv` writer accepted right behind a `.vv` reader of its destination waits for read ports, because the reader takes two of the three in every cycle: 7 cycles from issue to write-back at LMUL 1 and 13 at LMUL 8, against the 4 of an idle block (`test_top_chain.issue_to_writeback_behind_reader` measures the one-group case, 4 cycles).
- The undo log keeps 32 entries. Two LMUL 8 writers that are both younger than the oldest instruction (a load, then two in-place adds) need up to 64 credits, so they stall until the load commits.
- An instruction's pending-write counts must match the EGs it writes, or its readers wait until the next flush. Every unit writes exactly its increment set in every test; `vslideup` was the one exception found and is fixed (its set starts at the larger of vstart and the offset).
- Only the register file, the scoreboard and the dependency state (generation table, in-flight table, last-instruction registers, WAR records) are protected. One upset in the ROB, the control fields of the undo log (address, ROB index, valid), the issue queue and dispatch stage, the pipeline registers (unit sequencers and contexts, request, operand, result and chain registers, reservations), the load-store tracking queues and buffers, or the CSRs is undetected and can corrupt data or a response without a trap, or stall the block until the next flush, because none of them carries a check. No test deposits into them. The upset table in the microarchitecture document (Radiation handling) gives the effect of each.
- The random regression flips WAR record copies, but it deposits nothing into the in-flight table or the last-instruction registers, because its trap handling takes cause 24 alone. Those upsets are deposited only by `test_top_chain.in_flight_upset`, four seeds a field. A proof that `rgv_issue_hazard` behaves as before without upsets was undecided after 25 minutes (see the verification plan).
- The read rule and the write order are checked only to 7 time steps from reset on the 8-register, 2-group configuration, with the trap path; they are not proved without a bound (the unbounded runs did not finish, see the verification plan). The grant side of the read rule is proved without a bound. The formal harness leaves out the WAR records and published positions (their contract is assumed), the load-store unit's overlap and write tail, and upsets.
- The grant-bound proof and its assertion take a request's readiness from the arbiter's own read and credit lookups, so a fault that kept a ready read looking not ready would escape them and show only as a slower run or the testbench's watchdog. A write that needs an undo-log credit waits outside the bound while the log has none, for as long as the oldest instruction takes to commit.
- `rgv_top.v` (753 lines, 698 of them logic, that is neither blank nor comment) is mostly instance connections and has not been split. The execution units are not grouped in a wrapper. Five more files are past 600 lines in all but at or near 600 lines of logic: `rgv_lsu_ctl.v` (703 lines, 613 of logic, 132 of those its port list), `rgv_vrf.v` (682, 557), `rgv_issue.v` (667, 587), `rgv_lsu.v` (630, 586) and `rgv_alu_dp.v` (607, 538). `rgv_vrf.v` and `rgv_issue.v` have not been split.
- A write-back suppressed for an uncorrectable old word still lowers its pending-write count, as the microarchitecture states. Only the grant stop after the detection keeps readers off that EG until the trap.
- The specification does not say which EGs a `vslideup` writes below its offset. The block checker follows RVV 1.0 (writing starts at the larger of vstart and the offset), and the design agrees with it in every test.
- The equivalence proof of mutant M05 assumes that dispatch never sends to a busy unit, under which the reduction unit's held-completion path cannot be reached.
- The equivalence of the routed netlists is proved with registers not paired one to one.
- The load-store unit's `ex_busy` looks at `ds_op` and `ds_mop` of the dispatch-stage register, so that it is low only for a unit-stride load behind a load. The load-store and reduction units drive `ex_idle` as the inverse of `ex_busy`, which only the ALU choice reads.
- The AXI monitor lets a load read a beat again once an older load has had an error answer, whether or not the younger was dropped, so a needless second read of such a load is not caught at the top level. The load-store unit tests check the drop and restart with two loads held.
- Mutant M80 (index-read bound of the load-store unit) is waived on reasoning, because its equivalence proof on the whole unit did not finish within 600 s. The reason is in `dv/mutants/waivers.tsv`. The seed of the first 30 mutant rows was not recorded, and six rows of the second draw left the table when the chaining and load-store changes removed their lines; six rows drawn on the new RTL took their place.
- No check counts the reads that a load still offers after an error answer, which the interface specification bounds at two (Memory accesses). The AXI monitor and the tests check that every read belongs to a load in flight and that retries lie inside the failed beat, not how many beats follow the error.
- A failed assertion of a bound checker fails a test module's run through the simulator's exit status, not the test that was running, so the results file marks that test as passed and the log places the failure only by its time. A module with a listed known failure also ends with a failed status, and the run script passes such a module when its results file holds nothing but passes and listed failures, so an assertion failure in another test of that module would go unseen. This holds for both blocks. No known failure is listed now.
- The load-store checker's read-hold property takes the RTL's own record of which tracking-queue entries still hold failed writes. Only writes on the bus are checked from the checker's own record, and the AXI monitor's byte-level read-order check covers the rest.

## Lockstep and rollback controller

The lockstep controller (`rgv_lks_top`, RTL in `rtl/lks`) is a companion block, usable without Raglan-VPU. It runs two identical RV32IM cores as one: the main core's requests reach memory, the shadow core gets every input of the main core D = 2 cycles later, and every output of the two is compared. On a difference both cores are restored from the controller's own protected copy of the last identically retired state, and no store of an instruction that did not retire identically in both cores ever reaches memory. It has its own file list (`rtl/lks/rgv_lks.f`), constraints (`syn/rgv_lks_top.sdc`), tests (`dv/lks`) and make targets (`lockstep.mk`), and builds and tests without Raglan-VPU's RTL.

```
  main core ----requests, retirement----+---------------------------> rgv_lks_axi --> AXI4 manager
     ^                                  |                               ^   |            (32-bit)
     | ready, responses, restore,       v                               |   v
     | interrupts, I/O window     rgv_lks_delay (D) --> rgv_lks_cmp --> rgv_lks_stb (8 stores)
     |                                                   ^    |   events      |
     +--> rgv_lks_delay (D) --> shadow core -------------+    v               v
                                                         rgv_lks_ckpt <-- rgv_lks_rec --> core resets,
                                                         (golden state)   (stop, restore,    fatal_o
                                                                          resume, epoch)
                                          APB4 --> rgv_lks_regs --> irq_o
```

### Features

- Time-shifted lockstep: the shadow core gets the main core's inputs, its reset release and its restore sequence D = 2 cycles late, so a difference is flagged D + 2 cycles after the main core presented it, in three compared groups (fetch, data, retirement).
- Golden state (x1 to x31, nine machine CSRs, minstret and the next pc) in flip-flops with SECDED, written only from retirements compared equal in the current epoch, and scrubbed one word a cycle.
- An 8-entry store buffer whose entries go pending, confirmed, committed, sent and freed. A rollback discards only pending and confirmed stores, so every golden store is written exactly once and in order. Loads and fetches look up the buffer beside the read and take forwarded data, or read again after a partial overlap.
- An I/O window (base, mask and enable in registers, also given to both cores) whose reads are performed only after the shadow's request compared equal and every older store was written, at their byte address. A mismatch while an I/O read is open raises the fatal error instead of reading the device twice.
- Recovery in 43 cycles from the flagged mismatch to the main core's first fetch: stop, drain of the reads on AXI, restore of 40 words, resume. A retry limit, a 2-bit epoch on every compared output, and fatal causes for the retry limit, uncorrectable words and a lost I/O read.
- Voted control state (recovery sequencer, store-buffer states, read path, compare events, I/O window registers) and voted AR, AW and W payload registers, and parity or check bits on every word offered to the main core.
- An APB4 register port with status, counters, the last mismatch, interrupts and a forced mismatch for self-test. The register header is `include/rgv_lks_regs.h`.

### Documents

- [doc/lockstep/interface.rst](doc/lockstep/interface.rst): ports, the core contract, timing, where requests meet, registers, reset, upset protection and test access.
- [doc/lockstep/microarchitecture.rst](doc/lockstep/microarchitecture.rst): units and the signals between them, each unit, voted register layouts and the upset table.
- [doc/lockstep/design_review.rst](doc/lockstep/design_review.rst): the review of the plan, the review of the specification and the protocol models' counterexamples, each with its fix and test.
- [doc/lockstep/verification.rst](doc/lockstep/verification.rst): the core model, the protocol models, the reference model, the tests, the targets and the mutants.

### Running its checks

The CI command above runs the block's checks too: `make lint` includes `make lks-lint` (Verilator `-Wall` and slang, with and without the bound checkers), `make elab` includes `make lks-elab`, `make test` includes `make lks-test`, and `make mutants` includes `make lks-mutants`.

- `make lks-test`: builds the rv32im test programs of `dv/lks/tests/cases`, checks the core model against QEMU's system emulator (qemu-system-riscv32 on its virt machine, machine mode, per-instruction logging) instruction by instruction, runs the models' own tests, the store buffer's unit test and the top-level test modules `dv/lks/tests/test_lks_*.py` (programs, memory, recovery, upsets, I/O, registers, reset, the review findings, random runs on fixed seeds and the targets) with the checkers bound. Tests listed in `dv/lks/tests/known_failures.txt` are reported without failing the run; the list is empty now.
- `make lks-mutants`: the 30 deliberate test bugs of `dv/lks/mutants/mutants.tsv`, drawn on a recorded seed, each on a copy of the RTL against the test named in its row.
- Outside CI: `make lks-model` (the release and rollback rules in Murphi, with Rumur from Debian), `make lks-synth` (the whole block at the ASAP7 slow corner, per-stage worst paths before repair, also run by `make synth`), and the release checks of its layout in `make pnr` (`make lks-pnr`, `make lks-pnr-equiv`, `make lks-pnr-gate`, see Layout below).

The core model stands in for the cores, and three programs are not compared with the emulator: `misaligned` (the emulator performs misaligned accesses instead of trapping), and `io_traffic` and `irq_loop` (they use the testbench's I/O device). Coverage and proofs of this block are not done yet.

### Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Fetch or RAM load without a store-buffer hit: AR after acceptance, response after R | 1 and 1 cycle | 1 and 1 cycle | `make lks-test-top-targets` |
| Forwarded load, acceptance to response | 2 cycles | 2 cycles | `make lks-test-top-targets` |
| One fetch stream or one load stream, RAM answering in the cycle after AR | one request a cycle | 1.000 each | `make lks-test-top-targets` |
| Fetches and loads together, AR handshakes a cycle | 1 | 1.000 | `make lks-test-top-targets` |
| Stores accepted back to back until the buffer is full | one a cycle, 8 | 8 in 8 cycles | `make lks-test-top-targets` |
| Detection after the main core's output | D + 2 = 4 cycles | 4 cycles (each group) | `make lks-test-top-targets` |
| Flagged mismatch to the main core's first fetch after restore, RAM within 8 cycles | at most 64 cycles | 43 cycles (8 rollbacks) | `make lks-test-top-targets` |
| Double-bit golden or store-buffer word found to the fatal error | at most 8 cycles | 0 cycles | `make lks-test-top-targets` |
| Protocol models: states, run time | under 5 minutes each | 211,899 states in 4.6 s, 220,072 in 112 s | `make lks-model` |
| Mutants killed or proved equivalent | every row, at most two waived | 29 killed, 1 proved equivalent, none waived | `make lks-mutants` |

### Synthesis

`make lks-synth` synthesizes the block for ASAP7 (RVT, slow corner) at 2500 ps with the port delays of `syn/rgv_lks_top.sdc`: 29,690 cells and 7,280 flops. The synthesis tool's estimate of the finished layout meets the clock with 9 ps to spare. Its path report before repair, with ideal clocks, misses by 236 ps, because the tool builds two register-to-register adders as slow ripple chains while its own estimate leaves room: the counters' precomputed next value (`u_regs`, -236 ps) and the held minstret increment into the encoded golden word (-146 ps). The routed block meets the clock at both corners (see Layout).

| Stage (endpoint registers) | Worst slack before repair | Path |
| --- | --- | --- |
| core resets | +2153 ps | |
| delay to the shadow | +984 ps | forwarded word into the shadow's delay line |
| delay to the compare | +1483 ps | core port into the main side's delay line |
| compare inputs, shadow side | +1720 ps | shadow core port into the compare |
| compare to result | +1385 ps | compare input registers into the registered result |
| golden words | -146 ps | held minstret count through the 64-bit increment into minstreth |
| event to golden words | +206 ps | voted compare event into the golden words |
| store order to golden words | +633 ps | store-buffer state into the golden write enable |
| minstret held count | +1124 ps | |
| golden scrub | +881 ps | |
| restore read | +927 ps | |
| recovery state and rollback sources | +543 ps | read slots into the recovery sequencer |
| interrupt lines | +1720 ps | |
| store buffer | +133 ps | entry state into the scrub |
| AXI manager | +172 ps | entry state into the AW payload |
| registers | -236 ps | a counter's precomputed next value |

### Layout

`make lks-pnr` synthesizes the block with its own constraints (`syn/rgv_lks_top.sdc`) and lays it out flat, in one piece, from `pnr/lks_config.mk`, on ASAP7 at 2500 ps at the WC and BC corners, with the same summary as Raglan-VPU's. Every data port has 750 ps of maximum delay on each side and separate minimum delays. The reset input counts from the block's clock at 200 ps late and 40 ps early, as the output of the integrator's synchronizer. The figures below were measured on this RTL with `make lks-pnr`, and the layout took 137 s on 4 threads.

| Make target | Cells | Area (µm²) | Utilization | Setup WC | Hold WC | Recovery WC | Removal WC | Setup BC | Hold BC | Recovery BC | Removal BC | Unrouted nets | Router DRC | Worst setup path (WC) | Result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `make lks-pnr` | 38,605 | 5,862 | 57.1% | 292.9 ps | 21.8 ps | 1491.4 ps | 98.0 ps | 624.3 ps | 20.9 ps | 1922.2 ps | 43.4 ps | 0 | 0 | `s_apb_paddr[11]` to `s_apb_prdata[1]` | pass |

Synthesis gave 29,893 cells and 7,280 flops. The ten worst paths at WC all run from the APB address to the read data, through the register port's read select, which has no register, against 750 ps of delay at each port. Every stage group of the synthesis table meets in the layout. The least slack is in the golden words (604.7 ps), the store buffer (639.6 ps), the AXI manager (643.4 ps) and the registers (651.9 ps), where the synthesis report before repair gave -146 ps, +133 ps, +172 ps and -236 ps.

`make lks-pnr-equiv` proved the routed netlist equal to the RTL in 21 s (mode replace, registers not paired one to one, the RTL's unknown values as don't-care). On the routed netlist `make lks-gate-reset` passes (control outputs known and at their specified values from X through reset and the boot restore) and so does `make lks-gate-test` (the `arith` program, with stores, memory, registers and golden words against the reference models), in 11 s and 5 minutes.

### Known issues of the lockstep controller

- The stage table of `make lks-synth` misses the clock before repair (see Synthesis). The routed block meets it at both corners with 292.9 ps of setup slack at WC (`make lks-pnr`), from one layout run only.
- The reset input of `syn/rgv_lks_top.sdc` counts from the block's clock at the port, with no clock-tree latency, where Raglan-VPU's follows the tree. Recovery therefore reads better than it is by up to the tree's latency, about 200 ps at WC on this layout, against 1491.4 ps of slack, and removal reads worse by as much.
- Line and branch coverage and SymbiYosys proofs (store release order, exactly-once release, voted-copy repair, recovery within a bound) are not done for this block.
- Upsets not caught by design, listed in the microarchitecture's upset table: the interrupt-line register (a spurious one-cycle interrupt to both cores), `RETRY_LIMIT`, `IRQ_ENABLE`, the counters and their precomputed next values, the status registers, the shadow's reset-delay chain (a reset of the shadow in mid-run, which a program reading mcycle turns into the fatal error), a registered parity check (a needless rollback), and a transient in the decoder between the store buffer's forwarding register and the core port. An upset that loses a request-acceptance count can hang both cores alike.
- The core model runs one instruction at a time and issues only loads ahead. Some modules (I/O, registers, review, targets and the directed findings programs) run it without random stalls.
- The testbench's AXI monitor finds a read's acceptance cycle, and so the I/O window that classifies it, by its word address among the last 16 accepted reads of its ID. A read with no matching request is judged by the window of its AR cycle.
- Mutant M16 is proved equivalent only on `rgv_lks_ckpt`, assuming restore reads name one of the 41 golden words; the proof on the whole block did not finish.
- The lockstep testbench shares testbench files with Raglan-VPU's, none of them RTL: the ELF loader, the sparse memory and the program builder (`dv/model/elf.py`, `memory.py`, `build_cases.py`), the delayed-response RAM port (`dv/tb/axi_ports.py`), and the repair checker of voted copies with the helper that writes its flip record (`dv/checkers/rgv_copies_chk.sv`, `dv/tb/flip_record.py`).
- `rgv_lks_top.v` (725 lines) is past the 600-line guideline, nearly all of it ports and instance connections. The duplicates tool lists the two request-port instances in `rgv_lks_axi.v` (separate hardware from one module), the port lists repeated between the top and its units, and the bit-position function that `rgv_lks_secded_enc.v` and `rgv_lks_secded_fix.v` each carry.
