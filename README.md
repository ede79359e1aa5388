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
- [include/rgv_regs.h](include/rgv_regs.h): CSR numbers, fields and trap causes for software.
- [tools/README.rst](tools/README.rst): which tool runs each step, and their versions.

## Running the checks

`.ci/run` installs the Debian and Python packages it needs and runs the test command:

```
make lint test elab
```

`make lint` runs Verilator and slang on the design with and without the bound checkers. `make test` builds the test programs, checks the reference model against the reference simulator, and runs every unit and top-level cocotb test on the simulator with the checkers bound. `make elab` checks the elaborated design for latches, combinational loops, undriven and multiply driven nets. `make synth` synthesizes the whole design at the slow corner (outside CI).

The reference model in `dv/model` is checked against QEMU's user-mode RISC-V emulator (qemu-riscv32, VLEN 512, ELEN 32, per-instruction state logging), which stands in for Spike because no registry here serves Spike.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Issue to first write-back, ALU, queue empty | 4 cycles | 4 cycles | `make test-top-targets` |
| Issue to first write-back, multiply, queue empty | 6 cycles | 6 cycles | `make test-top-targets` |
| Second of two dependent vadd.vv (SEW 32, LMUL 8) completes after the first | at most 5 cycles | 3 cycles | `make test-top-targets` |

## Known issues

- Timing is not closed at 400 MHz (see Synthesis below).
