# Raglan-VPU

Raglan-VPU is a radiation-tolerant vector coprocessor for an RV32 payload processor. It executes a subset of RVV 1.0 Zve32x (SEW 8, 16 and 32, LMUL 1 to 8) at VLEN 512 on a four-lane, 128-bit datapath, next to the scalar core and on its clock. The register file is protected by a SECDED code, the scoreboard is held in three voted copies, and traps are precise to the element.

Version 1.0. Every feature of the specification is built and tested at the top level, `make pnr` passes for every block at both corners, and no data corruption or hang is known. The whole design does not meet 400 MHz in `make synth`, and that and the other open points are listed under Known issues.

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
- Element-group chaining: a consumer starts element group n the cycle after its producer writes it.
- A decoded dispatch stage: the first micro-op of an ALU or multiply instruction is staged in its unit a cycle ahead, and the register-file arbiter grants from registered state with a registered grant order.
- Register file in flip-flops with 7 check bits per 32-bit word. A single-bit error in an operand is corrected and replayed. An uncorrectable word or a scoreboard entry lost in two copies raises a precise trap, and younger work is undone from an undo log.
- AXI4 manager with 8 reads and 8 writes outstanding and element-precise access faults, with the element retries of a faulting beat served from the write tracking queue.
- A write tail in the load-store unit: a store whose writes have all been sent collects its write responses and resolves their errors on its own, while the next memory instruction starts. A younger load reads any 16-byte block that the store has no unanswered write to.

## Documents

- [doc/interface.rst](doc/interface.rst): ports, responses, traps, CSRs, ordering, reset and test access.
- [doc/microarchitecture.rst](doc/microarchitecture.rst): pipeline, dispatch and grant, chaining, units, radiation handling.
- [doc/design_review.rst](doc/design_review.rst): review findings and the tests that cover them.
- [doc/verification.rst](doc/verification.rst): the verification plan, invariants, proofs, coverage, targets and mutants.
- [include/rgv_regs.h](include/rgv_regs.h): CSR numbers, fields and trap causes for software.
- [tools/README.rst](tools/README.rst): which tool runs each step, and their versions.

## Running the checks

`.ci/run` installs the Debian and Python packages it needs and runs the test command:

```
make -j"$(nproc)" lint test elab formal mutants coverage
```

- `make lint`: Verilator (`-Wall`) and slang on the design, with and without the bound checkers.
- `make test`: builds the test programs, checks the reference model against the reference simulator, runs every unit and top-level cocotb test on the simulator with the checkers bound, and runs the smoke and review tests again on Verilator. Tests listed in `dv/tests/known_failures.txt` are reported without failing the run; the list is empty now.
- `make elab`: the synthesis tool's design rules on the elaborated design (no latch, combinational loop, undriven or multiply driven net).
- `make formal`: the SymbiYosys proofs of `dv/formal` (issue queue order, the read rule, scoreboard upsets, commit order). `make formal-faults` shows each proof failing on a deliberate test bug.
- `make mutants`: the 90 deliberate test bugs of `dv/mutants/mutants.tsv`, each on a copy of the RTL against the unit test case named in its row, and the equivalence proofs of the rows marked equivalent (`make mutants-equiv` runs the proofs alone). `make mutants-draw MUTANT_SEED=...` adds rows drawn on a recorded seed.
- `make coverage`: every top-level test module on Verilator with line, branch and cover-group counters, with a floor of 90% for line and branch coverage and every cover point hit or listed.
- Outside CI: `make synth` (the whole design at the ASAP7 slow corner, per-stage worst paths, the three scoreboard copies), `make pnr` with `make pnr-summary` and `make pnr-equiv` (layout of each unit and the equivalence of each routed netlist), `make gate-test` and `make gate-reset` (the full-size netlist in the simulator).

The reference model in `dv/model` is checked against QEMU's user-mode RISC-V emulator (qemu-riscv32 with Zve32x, VLEN 512 and ELEN 32, per-instruction state logging), which stands in for Spike because no registry here serves Spike. Which tool runs each step is in [tools/README.rst](tools/README.rst).

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Issue to first write-back, ALU, queue empty | 4 cycles | 4 cycles | `make test-top-targets` |
| Issue to first write-back, multiply, queue empty | 6 cycles | 6 cycles | `make test-top-targets` |
| Second of two dependent vadd.vv (SEW 32, LMUL 8) completes after the first | at most 5 cycles | 3 cycles | `make test-top-targets` |
| vset then vadd with the queue empty, issue to first write-back (no separate target) | 4 cycles | 4 cycles | `make test-top-dispatch` |
| Single-bit upset in a source operand, extra cycles, worst over the seeds | at most 14 | 3 (one instruction), 5 (chained pair) | `make test-top-radiation` |
| Double-bit upset, detection to trap response, worst over the seeds | at most 8 cycles | 4 cycles | `make test-top-radiation` |
| Store with a double-bit data error, last write response to trap response | at most 8 cycles | 4 cycles (6 with SLVERR on an earlier beat) | `make test-top-radiation` |
| Double-bit upset while a store's write responses are due, the later of detection and the store's last write response to the trap response | at most 8 cycles | 4 cycles | `make test-top-tail` |
| Scoreboard flops in the synthesized netlist | 864 | 864 | `make synth` |
| Unit-stride, strided and indexed transfers within one instruction, RAM answering 7 cycles after the request | one per cycle | 1.000 | `make test-top-memory` |
| Unit-stride throughput across back-to-back instructions (no separate target) | one beat per cycle | 0.757 loads, 0.865 stores | `make test-top-memory` |
| Unit-stride pairs at a fixed answer delay, beats per cycle: store then load, store then store, load then load | (no target) | 0.776, 0.776, 0.677 | `make test-top-tail` |
| Store's last W handshake to the next load's first AR, answers at a fixed delay | (no target) | 7 cycles | `make test-top-tail` |
| Next load's first AR against the store's last B, write responses 16 cycles late | before the last B | 11 cycles before | `make test-top-tail` |
| vadd.vv into a dependent vse32.v, the add's first write-back to the store's first W (no target) | | 35 cycles | `make test-top-memory` |
| Line and branch coverage of `rtl/` | 90% each | 99.2% of lines, 99.5% of branches | `make coverage` |
| Cover points of the test plan hit | all, or listed with a reason | 91 of 91 | `make coverage` |
| Mutants killed or proved equivalent | every row, at most two waived | 78 of 90 killed, 10 proved equivalent, 2 waived (M50, M80) | `make mutants` |

### Synthesis

`make synth` synthesizes the whole design for ASAP7 (RVT cells, slow corner) at 2500 ps, with 750 ps of input and output delay on every data port. The stage table is the tool's path report before repair, with ideal clocks and wires estimated by fan-out. Timing is not met: on this RTL the worst slack is -416 ps (267,663 cells, 45,641 flops), on the load-store request into the grant. The same run's estimate after buffering and the clock tree (the tool's layout estimate) meets the clock with 70 ps to spare, but that is not a sign-off figure and the stage table is the one we track.

| Stage (endpoint registers) | Worst slack | Path |
| --- | --- | --- |
| dispatch (DS) | -364 ps | issue port through predecode and legality into the dispatch stage |
| grant (GR) | -416 ps | load-store request fields, built from its sequencer, into the arbiter's read selects |
| grant from arbiter state | +114 ps | |
| grant from scoreboard | -0.3 ps | scoreboard copies into the read selects |
| grant from ROB | -161 ps | ROB tail into the read selects |
| grant to units | +243 ps | |
| ALU execute (EX) | -322 ps | issue port into the ALU's staged first micro-op |
| ALU result (EX to WB) | -294 ps | ALU datapath |
| multiply datapath (EX1 to EX3) | -279 ps | multiply EX1 to EX2 |
| reduction and permute | -321 ps | load-store request into the reduction unit's request registers through the grant |
| load-store | -121 ps | load-store controls into the address generator's start product |
| read stage (RD) | +1477 ps | |
| write-back (WB) | +492 ps | |
| write ports | +398 ps | |
| scoreboard | +233 ps | |
| commit | +167 ps | |

Before the dispatch and grant restructure the worst slack was -946 ps, on the decode, dispatch and first-grant cycle. The restructure (decoded dispatch stage, staged first micro-ops, request fields from registers in the ALU and multiply units, registered grant order, ready lookups from registered state) was the first attempt at the clock, and a second round on the ALU and multiply datapaths was the second. Their last whole-design figures were -492 ps and, at best, -388 ps. The register-file grant was since rebuilt for its block layout, and the load-store unit gained the write tail. Results move by 100 to 300 ps between runs of similar RTL: four recent runs on RTL that differed only in the write tail's fault-address register, one hand-off term and the tracking queue's clear gave -399 ps, -453 ps, -434 ps and -416 ps (this RTL), and single stages moved by up to 290 ps between them.

### Layout

`make pnr` places and routes each unit on its own, from `pnr/config.mk` and `pnr/block.sdc`, on ASAP7 at 2500 ps at the WC and BC corners, because the whole design is far past the size the flow takes in one piece. Each unit port gets 30% of the period on each side. The figures below were measured on this RTL with `make pnr-block` for each block and `make pnr-summary` (`make pnr` runs the same steps one after another).

| Block | Cells | Area (µm²) | Setup WC | Hold WC | Setup BC | Hold BC | Unrouted nets | Router DRC | Result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| rgv_vrf (with the arbiter) | 198,668 | 26,562 | 6.6 ps | 17.7 ps | 425.9 ps | 3.9 ps | 0 | 0 | pass |
| rgv_sb | 9,683 | 1,262 | 974.1 ps | 30.7 ps | 1302.9 ps | 17.3 ps | 0 | 0 | pass |
| rgv_cmt | 31,251 | 4,524 | 503.4 ps | 29.0 ps | 721.6 ps | 16.4 ps | 0 | 0 | pass |
| rgv_issue | 10,556 | 1,439 | 66.6 ps | 20.1 ps | 516.0 ps | 16.0 ps | 0 | 0 | pass |
| rgv_alu (one instance) | 17,135 | 2,079 | 196.7 ps | 16.8 ps | 818.4 ps | 13.5 ps | 0 | 0 | pass |
| rgv_mul | 22,756 | 2,953 | 182.7 ps | 33.8 ps | 783.3 ps | 16.4 ps | 0 | 0 | pass |
| rgv_rdp | 8,425 | 1,077 | 681.9 ps | 11.4 ps | 839.2 ps | 12.1 ps | 0 | 0 | pass |
| rgv_lsu (with the write tail) | 40,849 | 5,353 | 372.5 ps | 37.5 ps | 1104.9 ps | 19.1 ps | 0 | 0 | pass |

Every block passes at both corners. The register file's worst path at the slow corner runs from a port to a port (the scoreboard tag into the grant output), which the block budget gives 40% of the period, and its margin of 6.6 ps is thin: layouts of earlier versions of the same grant logic landed between -19.1 ps and +19.1 ps. `make pnr-equiv` proves every routed netlist equal to its RTL (mode replace, registers not paired one to one; the issue, load-store and register-file blocks with the RTL's unknown values as don't-care). On the full-size netlist of `make synth`, `make gate-reset` (control outputs known from X through reset) and `make gate-test` (the smoke test and the first single-upset replay case) both pass.

## Known issues

- Timing is not met at 400 MHz after two attempts (see Synthesis). The whole-design figure of `make synth` on this RTL is -416 ps, on the load-store unit's request, whose fields are still built combinationally, into the arbiter's read selects and through the grant into the reduction unit. The dispatch port path (predecode and legality behind the 750 ps input delay), the ALU and multiply datapaths and the ROB tail into the grant also miss, and each stage moves by up to 290 ps between runs.
- Two loads in a row still lose cycles at the boundary (0.757 beats per cycle across instructions in `make test-top-memory`, 0.677 for load-load pairs in `make test-top-tail`), because a load holds the load-store unit until its last write-back. The write tail overlaps only a store's write responses with the next instruction. A store sends only as the oldest instruction, so in a vadd-to-vse chain the store's first data leaves 35 cycles after the add's first write-back.
- In the main context, a store beat that is answered OKAY more than 8 beats after a second failed beat of the same store is sent again with the same data, because the unit keeps OKAY marks for only the 8 beats after the failed one. The interface specification (Memory accesses) says such a beat is not sent again. Memory ends up correct. Found by reasoning and a scratch test during design, not reached by the committed tests.
- A trap for an uncorrectable register-file word that meets the oldest store with writes on the bus waits for the store's completion, because a write on the bus cannot be withdrawn. With failed writes in the write tail that includes their resolution: eight failed beats retried byte by byte take about eight times a resend, sixteen retries and two round trips, a few hundred cycles at the RAM's latency (estimated, not measured), past the 8-cycle target. An uncorrectable word found while an access fault is being taken is held and taken at the next instruction after that trap, the handler's first one (`test_top_tail.store_fault_with_vrf_error_pending` and `load_fault_with_vrf_error_pending`), so it reaches the scalar core later than 8 cycles after detection.
- A load that meets an access fault while a register-file error is pending stops at its first unwritten EG with cause 24, because its write-backs below the fault need grants, which are stopped. The interface specification allows this (the lower of the two elements is named), and `test_top_tail.load_fault_with_vrf_error_pending` checks it, but the access fault does not win there.
- Two dependent vadd.vv at LMUL 8 meet the 5-cycle target only when the consumer's destination group is disjoint from the producer's sources, because the WAR rule holds a consumer that writes a producer's source.
- The read-rule proof is bounded at 7 cycles and does not reach a multiply write retagged just before it falls due. The grant order is not proved free of starvation.
- `rgv_top.v` (734 lines) is mostly instance connections and has not been split.
- The register file meets setup at the slow corner in its own layout by only 6.6 ps (`make pnr-summary`), on port-to-port paths into the grant. Layout runs of the same logic vary by about 20 ps, so a re-run can miss. The block budget cannot see the cross-unit paths that `make synth` reports, so every block passes at block level while the whole design misses.
- A write-back suppressed for an uncorrectable old word still sets its scoreboard ready bit, as the microarchitecture states. Only the grant stop after the detection keeps readers off that EG until the trap.
- The specification does not say which EGs a `vslideup` writes below its offset. The block checker follows RVV 1.0 (writing starts at the larger of vstart and the offset), and the design agrees with it in every test.
- The undo-log restore check allows one bit per word to differ, because upsets are deposited at any cycle, so a restore that is off by exactly a deposited bit would pass.
- The read-rule proof leaves out the trap path, and the equivalence proof of mutant M05 assumes that dispatch never sends to a busy unit, under which the reduction unit's held-completion path cannot be reached.
- Mutants M50 (multiply pipeline token) and M80 (index-read bound of the load-store unit) are waived on reasoning, because their equivalence proofs on the whole unit did not finish within 600 s. The reasons are in `dv/mutants/waivers.tsv`. The seed of the first 30 mutant rows was not recorded.
- The equivalence of the routed netlists is proved with registers not paired one to one, and the chained replay cases cannot run on the gate-level netlist, because their trigger reads a net that synthesis does not keep.
- The load-store checker's read-hold property takes the RTL's own record of which tracking-queue entries still hold failed writes. Only writes on the bus are checked from the checker's own record, and the AXI monitor's byte-level read-order check covers the rest.
