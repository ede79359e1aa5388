Lockstep controller verification
================================

Core model
----------

The testbench pairs two instances of a Python core model (``dv/lks/model``) with the controller. The model meets the core contract of the interface specification. It is a pure function of the inputs it is given and of its seed, so the shadow instance, fed the main instance's inputs D cycles later, presents the same outputs D cycles later. It has three layers:

- ``Hart`` (``hart.py``) holds the architectural state and the RV32IM and machine-mode semantics. It knows nothing about timing or memory.
- ``CoreModel`` (``core.py``) wraps a hart in a cycle-level timing of the two ports and the retirement record.
- ``run_program`` (``isa.py``) runs a program with an ideal memory and no timing. The tests use it as the reference for final registers, memory and the ordered list of stores.

Timing
~~~~~~

We execute in order, one instruction at a time. The fetch unit runs up to ``fetch_depth`` sequential fetches (1 to 4) ahead of execution, counting the requests outstanding and the words buffered. A taken branch, a jump, a trap, ``mret`` and ``FENCE.I`` start a new fetch stream, and the responses of older fetches are taken and dropped. A request that is presented stays unchanged until it is accepted, so a redirect never withdraws one.

A load or store presents its data request once the instruction before it has presented its record, so an I/O load is issued only once every older instruction has retired. While a load waits for its data, up to ``load_ahead`` (0 to 3) of the loads that follow it in the fetch buffer are issued speculatively, as long as their base register is written by none of the loads before them and their address is aligned and outside the I/O window. Their data is used when they start, and dropped if the stream is redirected or an interrupt comes first. A store retires in the cycle after its request is accepted or later, and a load in the cycle after its response or later. Both ports keep at most four requests outstanding, and runs of loads reach four on the data port. An instruction without a data request can retire in the cycle after it starts, so the model reaches one record a cycle on straight-line code with fetch answered every cycle.

Interrupts are checked at every boundary, before the next instruction presents any request. mip follows the interrupt inputs of the current cycle. Fetches in the I/O window (given to the constructor) are never made ahead of execution.

With a seed, ``Timing.from_seed`` draws the fetch depth, the number of loads issued ahead, a chance of 1 to 4 extra cycles before an instruction retires, and a chance of 1 to 3 extra cycles between a load response and its retirement. Without a seed the model fetches four ahead, issues three loads ahead and never stalls. The draws come from a generator seeded by the seed alone and advanced only by the model's own steps, so two instances with the same seed and the same inputs still agree.

Cycle API
~~~~~~~~~

Cycle 0 is the first cycle after the core's reset is released, and the constructor gives the reset state (outputs all low, waiting for the boot restore). ``cycle()`` is called once per rising edge of the clock with the controller's outputs in the cycle that ends at that edge, and returns the core's outputs for the next cycle. mcycle counts these calls.

.. list-table::
   :header-rows: 1

   * - Call
     - Meaning
   * - ``CoreModel(seed=None, timing=None, io_base=0, io_mask=0, io_enable=False)``
     - a core out of reset. ``timing`` (a ``Timing``) overrides the seed's draw
   * - ``cycle(inputs, driven=None)``
     - ``inputs`` is a ``CoreInputs``. Returns a ``CoreOutputs`` for the next cycle. ``driven`` gives the outputs that were actually driven in the current cycle when the testbench changed them itself, so that the model's handshakes follow the port
   * - ``outputs``
     - the outputs of the current cycle
   * - ``set_io_window(base, mask, enable)``
     - the I/O window, as ``IO_BASE``, ``IO_MASK`` and ``CTRL.IO_EN``, that speculative fetches and loads stay out of. The shadow instance must get the change D cycles after the main one
   * - ``CoreOutputs.gated(restart)``
     - the outputs as driven, with every valid low while ``rs_restart_o`` is high
   * - ``arch_state()``
     - ``ArchState`` with ``x`` (32 GPRs), ``csr`` (the listed CSRs by address) and ``pc`` (the next instruction's)
   * - ``flip_gpr(index, bit, at_cycle=None)``, ``flip_pc(bit, at_cycle=None)``
     - flip one bit at the edge that ends cycle ``at_cycle``, or at once. A pc flip applies to the next instruction to start
   * - ``corrupt_output(name, mask, at_cycle)``
     - XOR ``mask`` into output field ``name`` in cycle ``at_cycle`` only (a valid is inverted). The model's state is unchanged, and the handshake follows what was driven
   * - ``run_program(path, max_instructions, lines=None)``
     - instruction-set-only run to the finisher store. Returns an ``IsaResult`` with ``x``, ``csr``, ``pc``, ``memory``, ``stores`` (``Store(addr, be, data)`` in program order), ``records``, ``exit_code`` and ``timing_ranges``

``CoreInputs`` and ``CoreOutputs`` are dataclasses whose fields are the core port names without the ``main_``/``shadow_`` prefix and the ``_i``/``_o`` suffix (``ireq_ready``, ``irsp_data``, ``rs_wr_addr``, ``rt_npc`` and so on). Valids are ``bool`` and payloads ``int``.

The core contract asks for request and record valids to be low in the first cycle of a restart, which the controller announces in that same cycle. The model cannot know it when it computes its outputs, so the testbench must drive ``outputs.gated(rs_restart_o)`` and pass the same cycle's ``rs_restart_o`` to the next ``cycle()``. A record that was gated off in this way is dropped with the rest of the pipeline, and the restore overwrites its effect.

``cycle()`` raises ``ProtocolError`` when the controller breaks the contract: a response with nothing outstanding, a response during restart or before the boot resume, or a restore write or resume without restart.

Where the contract is silent, the model makes these choices:

- A CSR that is neither listed nor mcycle, mcycleh, mip or misa reads as zero. A write to it, to mcycle or mcycleh, or to mip is ignored and reported as no CSR write. A write to an address in the read-only range (bits 11:10 set, mvendorid to mhartid) raises an illegal-instruction exception, as the privileged architecture requires.
- mstatus keeps MIE and MPIE, and MPP reads 3. mie keeps MSIE, MTIE and MEIE. mtvec keeps its base and mode bit 0 (vectored interrupts). mepc keeps bits 31:2.
- mtval is the instruction word for an illegal instruction, the pc for ``ebreak``, the address for a misaligned or faulting access, the target for a misaligned jump and zero otherwise. A fetch bus error traps with cause 1 and the fetch address.
- ``wfi`` retires as a no-op.
- mcycle, as read by an instruction, is the number of the cycle after the one in which the instruction started.

Test programs
~~~~~~~~~~~~~

The programs in ``dv/lks/tests/cases`` are built by ``make lks-cases`` with the RISC-V GCC cross compiler for ``rv32im_zicsr_zifencei`` and linked at 0x80000000, which is the boot address the testbench gives the controller. The startup code clears every GPR, points mtvec at the program's ``trap_entry`` (a default one ends the program with a failure), sets mstatus.MPP and calls ``main``. A program ends with a word store to the finisher at 0x00100000, of 0x5555 when ``main`` returned zero and of ``(code << 16) | 0x3333`` otherwise, at the symbol ``finish``, and then loops at ``halt``. Results that depend on timing are kept in the ``.timing`` section, between ``__timing_start`` and ``__timing_end``, and every comparison leaves that range out. The programs that use the CLINT expect its msip register at 0x02000000 (bit 0 drives the software interrupt line), mtimecmp at 0x02004000 and mtime at 0x0200BFF8, which are the addresses of the reference simulator's virt machine.

.. list-table::
   :header-rows: 1

   * - Program
     - Exercises
   * - ``arith``
     - register and immediate arithmetic, logic, shifts and compares on edge operands, ``lui``, ``auipc``, writes to x0
   * - ``branches``
     - every branch condition taken and not taken, backward loops, ``jal`` and ``jalr`` calls
   * - ``mem_widths``
     - signed and unsigned loads of every width at every lane, stores of every width, negative offsets
   * - ``muldiv``
     - the four multiplies and four divides, with division by zero and the overflow case
   * - ``csr_ops``
     - all six CSR instructions with and without a write on the listed CSRs, vectored mtvec, minstret reads and writes
   * - ``traps``
     - ``ecall``, ``ebreak`` and five illegal encodings, a write to a read-only CSR, the MIE and MPIE swap, ``mret``
   * - ``misaligned``
     - misaligned loads and stores of each width and a misaligned jump, each checked in the handler against the expected mcause and mtval
   * - ``store_copy``
     - word, halfword and byte copies, a burst of 24 stores, an overlapping byte move, stores read back at once
   * - ``smc_fence``
     - instructions written as data and run after ``FENCE.I``, including code already fetched
   * - ``clint_irq``
     - software interrupts raised through msip and taken in a spin loop, a handler that clears and reads back msip
   * - ``clint_io``
     - word accesses to msip, mtimecmp and mtime mixed with memory accesses, with interrupts disabled
   * - ``frame_loop``, ``io_traffic``, ``irq_loop``
     - written with the testbench (frames timed with mcycle, the testbench's I/O device and its interrupt)

Reference simulator
~~~~~~~~~~~~~~~~~~~

``make lks-test-model`` compares the instruction-set model with QEMU's ``qemu-system-riscv32`` (Debian package ``qemu-system-misc``) on every program, then runs the model's own tests. We chose the system emulator because the programs run in machine mode, trap, return with ``mret`` and touch machine CSRs and the CLINT, none of which the user-mode ``qemu-riscv32`` can run. The emulator runs the virt machine with a CPU reduced to RV32IM with Zicsr, Zifencei and the counters, one instruction per translation block, and logs the pc, the GPRs and the machine CSRs before every instruction. A debug stub stops it at ``finish``, where the comparison reads the GPRs and the memory image.

The model starts from the emulator's state at the program's entry, because the emulator's boot code leaves values in a few registers and resets mstatus.MPP to 0. After every instruction it compares the pc, x0 to x31, mstatus, mie, mtvec, mscratch, mepc, mcause and mtval with the next logged state. At ``finish`` it compares the GPRs and every byte from 0x80000000 to ``__timing_start`` (code, constants, data and stack). Any difference, a program that does not build, a missing emulator, a log line that does not parse, a program that does not reach ``finish`` or reports a failure, fails the run.

These parts depend on timing and are taken from the emulator or left out:

- The destination of a read of mcycle, mcycleh, minstret or minstreth, and of a load of mtime, takes the emulator's value, because the emulator counts host time. Everything that follows from that value is still compared.
- mip is not compared, because the emulator's timer interrupt is pending from the start.
- An interrupt is taken where the next logged state shows it taken, if the model has it pending and enabled at that point, because the emulator takes a raised interrupt at a boundary of its own choosing.
- minstret is never compared against the emulator. Its rules are checked by the model's own tests.

Three programs are not compared. ``misaligned`` needs traps that the emulator does not raise, because it performs misaligned loads and stores, so its handler checks each mcause and mtval itself and the model's tests run it. ``io_traffic`` and ``irq_loop`` use the testbench's I/O device, which the virt machine lacks.

The model's own tests (``test_hart.py``, ``test_core.py``) check the instruction semantics from the RISC-V specification (divide and multiply corners, shifts, sign extension, CSR write rules and legal values, trap and ``mret`` CSR updates, minstret rules) and the timing against the core contract: at most four outstanding per port and four loads reached, requests held until accepted, responses taken in order, no valid output during restart, the first fetch after resume, I/O requests only for the next retirement, and an interrupt before any request. They also run every program that does not need the testbench's device on the timed core with four timing seeds, random backpressure and latency, compare registers, listed CSRs, memory and the ordered stores with the instruction-set run, restart and restore the core from a golden state rebuilt from its records alone, and check that a second instance fed the same inputs presents the same outputs.

Limits of the model:

- Execution is one instruction at a time. Only loads are issued ahead and only behind loads, so no request ever passes a store, and a speculative load is never followed by a speculative store.
- A fetch from the I/O window is made only for the next instruction and holds off interrupts until that instruction starts. Nothing else stops the first fetch after a resume at an I/O address.
- The instruction-set run gives the CLINT's mtime the record count and raises no timer interrupt from mtimecmp.
