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

Protocol models
---------------

The release and rollback rules were model-checked in Murphi before the RTL of the store buffer and the recovery sequencer was written. There are two models in ``dv/lks/murphi``, both at the smallest size at which requests collide. ``make lks-model`` translates each with Rumur (Debian package ``rumur``), compiles the C with ``-O2 -mcx16``, runs it on two threads with a limit of five minutes, and fails on an invariant or assertion failure, a deadlock, a translation or compile error or a time-out. It runs outside CI.

The program is the same in both:

- S0 stores the whole of word A, then S1 stores its low half.
- A load of word A reads its low half, its high half or the whole word, chosen at the start. The whole word is also what a fetch looks up.
- An I/O load ends the program.

So the load forwards from S1, forwards from S0 or meets a partial overlap and reads again. Up to two faults are injected at any point: a store request with a bad payload, a retirement that differs, or a rollback source of its own (a forced mismatch, a parity error or a difference of the shadow alone). ``RETRY_LIMIT`` is 0 or 1, so the retry-limit fatal error is reached too.

Message model
~~~~~~~~~~~~~

``messages.m`` has no clock. The main core presents store and load requests and retirement records under the core contract, and the compare delivers their events later, in the order of the outputs. A store request and its record in one cycle give a single event that confirms and commits. After a rollback the events of the old epoch still arrive and must take no effect. Memory accepts AR, AW and W after any delay and returns R and B in order, also after any delay. Any event or beat that a state does not expect fails an assertion: a data event without its pending entry, a retirement out of program order, an R beat that no read waits for.

Pipeline model
~~~~~~~~~~~~~~

``pipeline.m`` fires one rule per clock cycle and computes every register from the values of the cycle before. It holds the store buffer's 8-entry table with its head, send, commit, confirm and tail pointers, both reads with their AR state and lookup result, the R beats outstanding, the AW and W payload registers, the compare pipeline of D + 2 stages with its epoch tags, and the recovery sequencer. The timing is that of the interface specification:

- Events arrive D + 2 cycles after the main core's output, and a store's confirm and commit may fall in one cycle.
- A rollback source suppresses every event of its own cycle.
- The stop comes in cycle m + 1, with the epoch changed and every pending and confirmed entry gone, the one accepted in cycle m included.
- Restore writes run from m + 2. The resume follows once every dropped read has returned, and the controller runs from the next cycle.

Each cycle the core and the memory choose whether to present a request or a record, and whether ARREADY, AWREADY with WREADY, an R beat and a B response come.

Checks
~~~~~~

.. list-table::
   :header-rows: 1

   * - Check
     - Where
   * - no store of an unmatched instruction performed: a store written to memory is not bad and is below the golden next pc
     - W accepted
   * - every golden store performed exactly once and in program order, and memory holds the program's stores at the end
     - W accepted, end
   * - a load sees the core's latest store, and the golden state never takes a load that forwarded a bad store
     - response offered, retirement event
   * - no I/O read repeated, and none ahead of an older store
     - invariant, AR accepted
   * - ARVALID never falls before ARREADY (pipeline model)
     - every cycle
   * - the entry states lie in order from the head (sent, committed, confirmed, pending) and agree with the pointers (pipeline model)
     - invariant
   * - no rollback without a fault, and the fatal error only with an I/O read open or at the retry limit
     - rollback start, invariant
   * - no deadlock: from every state the program can finish, or the fatal error can settle with nothing left on AXI
     - liveness

The check at the end applies to runs that finish. After the fatal error, committed stores that were not yet sent are never written, as the interface specification requires.

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Run time
   * - messages
     - 211899
     - 537317
     - 4.6 s
   * - pipeline
     - 220072
     - 891627
     - 112.3 s

Measured by ``make lks-model`` on two threads. Each check was shown to fail on a deliberate test bug applied to a copy of a model, never to the models themselves:

.. list-table::
   :header-rows: 1

   * - Deliberate test bug
     - Model
     - First failure
   * - events of an old epoch take effect
     - both
     - a store's data event without its pending entry
   * - the I/O read opens only when AR is accepted
     - both
     - I/O read repeated
   * - the I/O load is offered with stores in the buffer
     - messages
     - an I/O read ahead of an older store
   * - forwarding from the oldest overlapping entry
     - messages
     - a load missed the core's latest store
   * - the resume never comes
     - both
     - deadlock (messages), the liveness check (pipeline)
   * - the events of a source's cycle take effect
     - pipeline
     - entry states disagree with the pointers
   * - a confirm and a commit in one cycle are refused
     - pipeline
     - a rollback without a fault
   * - an offered read is discarded at the stop
     - pipeline
     - ARVALID fell before ARREADY

What the models leave out
~~~~~~~~~~~~~~~~~~~~~~~~~

- The fetch port and the AR arbitration between the ports. The whole-word load stands in for a fetch's lookup.
- The restore is cut to 2 writes in the pipeline model and to one step in the message model, so the bound of 64 cycles to the first fetch is not checked.
- Upsets inside the controller (voted copies, check bits, the scrub, path parity) appear only as a rollback source. Uncorrectable words and bus errors on R and B are not modelled.
- Store responses to the core, interrupts, the I/O store and the register interface. The forced source is treated as any source, also while not running.
- The buffer never fills and its pointers never wrap, because the program has two stores. At most two faults, and ``RETRY_LIMIT`` of 0 or 1, not its reset value 3.
- The message model's compare holds at most six events, and the core waits while it is full.
- Memory is one word of two halves, standing for byte enables.

Cases from the protocol models
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every counterexample met while the models were written is a directed case for the top-level testbench.

.. list-table::
   :header-rows: 1

   * - Case
     - Sequence
     - Expected
   * - Read offered on AR at a rollback
     - ``sw`` to A, ``sh`` to the low half of A, then a load of word B (a miss). Hold ARREADY low from the load's first cycle on AR, and write 1 to ``CTRL.FORCE`` while ARVALID is high.
     - ARVALID, ARADDR and ARID stay unchanged until ARREADY. No response reaches the core for that read, and ``rs_resume_o`` comes only after its R beat. Both stores reach AXI once each, in order, after the resume.
   * - I/O read offered at a rollback
     - Stores to A and the low half of A, a load of A, then an I/O load. Hold ARREADY low once the I/O read is on AR, and write 1 to ``CTRL.FORCE`` so that the forced source is flagged in its first cycle there, and in a second run a few cycles later.
     - Fatal error with cause I/O read lost (``FATAL_INFO`` 4). Exactly one AR to the I/O address, whose R beat is dropped. No further request is accepted.
   * - Store on AW and W at the fatal error
     - ``RETRY_LIMIT`` written to 0. A store retires and is taken into the AW and W registers with AWREADY and WREADY held low, then ``CTRL.FORCE`` is written.
     - Fatal error with cause retry limit. AW and W stay valid and unchanged until accepted, the store is written once, and its B response is taken. No other store is offered.
   * - Two stores before the first one's events
     - ``sw`` and ``sh`` to word A presented on consecutive cycles, with the first one's record after the second one's request.
     - Each data event confirms the oldest pending entry. No store-order rollback, and both stores reach AXI once each, in order.
   * - Two committed stores with AW held off
     - Two stores committed back to back with AWREADY low for several cycles.
     - The second store is offered on AW and W only after both transfers of the first were accepted, and memory ends with the second store's bytes over the first.

The first three are rule changes in the interface specification. The read offered at a rollback or at the fatal error now stays on AR until accepted and is then dropped (Recovery, The fatal error). The I/O read is open from its first cycle on AR (I/O window), and a store in the AW and W registers counts as sent, so it completes after the fatal error (Store buffer). The fourth was an error in a model on a point that the specification left open, and the rule is now stated under Store buffer. The fifth was an error in a model alone.

Decisions the models forced
~~~~~~~~~~~~~~~~~~~~~~~~~~~

- Data requests are presented in program order. Without it a load could look up before an older store of its word is in the buffer and read stale memory. The core contract now says so.
- A store's data event confirms the oldest pending entry, and its retirement event commits the oldest entry not yet committed.
- The lookup is made in the first cycle a read is offered on AR, and its result holds while ARREADY is low. Older stores cannot arrive later, because data requests are in order, and younger ones cannot be presented before the load's response, because the load may still fail.
- A read offered on AR when the stop comes is dropped once accepted, and the resume waits for its R beat as for the other dropped reads.
- The I/O load is offered at the earliest in the cycle after its data event, once the buffer is empty. A rollback source in that first cycle already raises the fatal error.
- The stop discards a store accepted in cycle m together with the other pending entries.
- The I/O request is presented in a cycle after the record of the instruction before it.
- The models hold one store at a time in the AW and W registers.
