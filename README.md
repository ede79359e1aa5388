# Raglan-VPU

Raglan-VPU is a radiation-tolerant vector coprocessor for an RV32 payload processor. It executes a subset of RVV 1.0 Zve32x (SEW 8, 16 and 32, LMUL 1 to 8) at VLEN 512 on a four-lane, 128-bit datapath, next to the scalar core and on its clock. The register file is protected by a SECDED code, the scoreboard is held in three voted copies, and traps are precise to the element.

```
                 issue port (insn, rs1, rs2, tag)                 response port
                          |                                             ^
                          v                                             |
   +-------------------------------------------+          +------------------------+
   | rgv_issue: 8-entry queue, decode, vset,   |--alloc-->| rgv_cmt: ROB, commit,  |
   | CSRs, hazards, dispatch                   |          | traps, undo log        |
   +-------------------------------------------+          +------------------------+
        | dispatch bus                 | scoreboard dispatch        ^ completions
        v                              v                            |
   +---------+---------+-------+-------+-------+         +---------------------+
   | ALU 0   | ALU 1   | MUL   | RDP   | LSU   |<------->| rgv_sb: tag + ready |
   +---------+---------+-------+-------+-------+         | bits, 3 voted copies|
        | requests, operands, write-back |   |           +---------------------+
        v                                v   +------> AXI4 manager (128-bit)
   +-----------------------------------------------+
   | rgv_vrf: 4 lane slices x 128 words x 39 bits,  |
   | 3 read + 2 read-modify-write ports, RD stage,  |
   | chain registers, arbiter, scrub and replay     |
   +-----------------------------------------------+
```

## Features

- RVV 1.0 Zve32x subset: integer and fixed-point arithmetic with vxrm and vxsat, compares into masks, widening and narrowing forms, multiply and multiply-accumulate, reductions, slides, moves to and from scalars, unit-stride, strided and indexed loads and stores, vset and the vector CSRs. The list is in the interface specification.
- Two ALUs, a three-stage multiply pipe, a reduction and permute unit and a load-store unit, each moving one 128-bit element group per cycle.
- Element-group chaining: a consumer starts element group n the cycle after its producer writes it.
- Register file in flip-flops with 7 check bits per 32-bit word. A single-bit error in an operand is corrected and replayed. An uncorrectable word or a scoreboard entry lost in two copies raises a precise trap, and younger work is undone from an undo log.
- AXI4 manager with 8 reads and 8 writes outstanding and element-precise access faults.

## Documents

- [doc/interface.rst](doc/interface.rst): ports, responses, traps, CSRs, ordering, reset and test access.
- [doc/microarchitecture.rst](doc/microarchitecture.rst): pipeline, chaining, units, radiation handling.
- [doc/design_review.rst](doc/design_review.rst): review findings and the tests that cover them.
- [doc/verification.rst](doc/verification.rst): the verification plan, invariants, targets and mutants.
- [include/rgv_regs.h](include/rgv_regs.h): CSR numbers, fields and trap causes for software.
- [tools/README.rst](tools/README.rst): which tool runs each step, and their versions.

## Running the checks

`.ci/run` installs the Debian and Python packages it needs and runs the test command:

```
make -j"$(nproc)" lint test elab mutants
```

- `make lint`: Verilator (`-Wall`) and slang on the design, with and without the bound checkers.
- `make test`: builds the test programs, checks the reference model against the reference simulator, runs every unit and top-level cocotb test on the simulator with the checkers bound, and runs the smoke and review tests again on Verilator.
- `make elab`: the synthesis tool's design rules on the elaborated design (no latch, combinational loop, undriven or multiply driven net).
- `make mutants`: the 30 deliberate test bugs of `dv/mutants/mutants.tsv`, each on a copy of the RTL against its unit test.
- `make synth` (outside CI): the whole design at the ASAP7 slow corner, per-stage worst paths, and the check that the three scoreboard copies survive synthesis.

The reference model in `dv/model` is checked against QEMU's user-mode RISC-V emulator (qemu-riscv32 with Zve32x, VLEN 512 and ELEN 32, per-instruction state logging), which stands in for Spike because no registry here serves Spike. Which tool runs each step is in [tools/README.rst](tools/README.rst).

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Issue to first write-back, ALU, queue empty | 4 cycles | 4 cycles | `make test-top-targets` |
| Issue to first write-back, multiply, queue empty | 6 cycles | 6 cycles | `make test-top-targets` |
| Second of two dependent vadd.vv (SEW 32, LMUL 8) completes after the first | at most 5 cycles | 3 cycles | `make test-top-targets` |
| Single-bit upset in a source operand, extra cycles, worst over the seeds | at most 14 | 3 (one instruction), 5 (chained pair) | `make test-top-radiation` |
| Double-bit upset, detection to trap response, worst over the seeds | at most 8 cycles | 4 cycles | `make test-top-radiation` |
| Scoreboard flops in the synthesized netlist | 864 | 864 | `make synth` |
| Unit-stride throughput, RAM answering at once (no separate target) | one beat per cycle | 0.76 loads, 0.80 stores | `make test-top-memory` |
| vmacc accumulate chain, cycles per element group (no target) | | 2.13 at LMUL 1, 1.14 at LMUL 8 | `make test-top-mulrdp` |

### Synthesis

`make synth` synthesizes the whole design for ASAP7 (RVT cells, slow corner) at 2500 ps, with 750 ps of input and output delay on every data port. Timing is not met: the worst slack is -946 ps (254,088 cells, 43,000 flops). The best whole-design figure so far was -829 ps, measured before the ALU change below.

| Stage (endpoint registers) | Worst slack | Path |
| --- | --- | --- |
| dispatch (issue queue entry) | -134 ps | instruction port through predecode |
| grant and read selects | -881 ps | dispatch entry, decode and dispatch, first request, arbiter, read select |
| ALU, multiply, reduction, load-store request registers | -635 to -947 ps | the same dispatch and grant path, captured at the grant |
| read stage (operand registers) | +1451 ps | |
| write-back (register-file words) | +114 ps | |
| scoreboard copies | -87 ps | vtype through dispatch into the scoreboard update |
| commit | +3 ps | |

Two attempts were made: the arbiter was restructured (registered write-pending vector, thermometer port counts, one-hot ranks; the arbiter alone went from -895 to -56 ps with 30% port delays), and the ALU execute stage was restructured (decoded controls registered in RD; the ALU alone went from -210 to -149 ps, and no path from an EX register fails). What remains is the decode, dispatch and first-grant cycle, which is listed below.

## Known issues

- Timing is not met at 400 MHz after two attempts (see Synthesis). The worst path is the dispatch cycle: decode of the queue entry, the hazard checks, the unit's first micro-op request and the arbiter's grant in one cycle, -946 ps (best -829 ps). The ALU alone misses by 149 ps on paths from its operand inputs. Closing it needs the decoded instruction and the first micro-op's request fields registered before the dispatch cycle and a registered age order in the arbiter.
- A load behind a store waits for the store's write responses, because the load-store unit holds one instruction at a time. The overlap of a load with an older store's unacknowledged writes, which would let the next load of a strip-mined loop start early, is not built. Measured unit-stride throughput at the top level is 0.76 beats per cycle for loads and 0.80 for stores (`make test-top-memory`), below one beat per cycle, and the store in a vadd-to-vse chain sends its first data 34 cycles after the add's first write-back, because it sends only once oldest.
- The retry of an access-fault beat that holds a unit-stride element spanning two beats is not specified. The unit retries the element with its own width at its unaligned address, which can read bytes outside it and charge an error to a neighbour. No test covers it. After a beat error that resolves to no faulting element, the unit reads beats again that were already on the bus, and no test reaches that case.
- Design-review finding 10 (a double-bit error in store data while earlier writes are unacknowledged, with and without an access fault on beat 2) has no test yet, and no radiation test deposits upsets on store data or index reads.
- Ten of the 30 mutants survive (`make mutants`, listed as `open` in `dv/mutants/mutants.tsv`). M01, M02, M03, M05, M07, M19, M23, M29 and M30 change the reset value or the default assignment of a register or variable that is written before it is read. No equivalence proof has been run for them, so they count as survivors. M09 weakens the cancel of queued writes after a write error in the load-store unit, and no test has a write error while later writes wait to be sent.
- Line and branch coverage, SymbiYosys proofs, place and route, the equivalence check of a netlist and gate-level simulation have not been run.
- Several RTL files pass the 600-line guide: `rgv_alu.v`, `rgv_mul.v`, `rgv_rdp.v`, `rgv_lsu.v` and `rgv_vrf_arb.v` (their logic is near or above 600 lines).
