Lockstep controller verification
================================

Plan
----

We verify the controller at its top level, in cocotb on the simulator, with the core pair, the memory and the register port all modelled in Python. Two instances of the core model sit on the ``main_*`` and ``shadow_*`` ports and are stepped in every cycle from the controller's outputs. A transaction-level reference model of the controller, written from the interface specification, watches both cores' outputs and the main core's handshakes and predicts every rollback source, the golden state, the store-buffer entries, the order in which stores must reach AXI, and the registers. The final judge of every program is the instruction-set model alone: final registers, memory and the ordered list of stores.

Upsets are stimulus. Tests flip bits in one core's registers and pc, corrupt one core output for one cycle, and deposit flips into the golden state, the store buffer and single copies of the voted state through the test-access names of the interface specification. Whatever was upset, the stores on AXI must be the program's stores, each once and in order.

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

With a seed, ``Timing.from_seed`` draws the fetch depth, the number of loads issued ahead, a chance of 1 to 4 extra cycles before an instruction retires, and a chance of 1 to 3 extra cycles between a load response and its retirement. Without a seed the model fetches four ahead, issues three loads ahead and never stalls. The draws come from a generator that is seeded again at every resume, from the seed, the resume pc and minstret as the restore left it, and is advanced only by the model's own steps. Two instances with the same seed and the same inputs therefore agree, and two instances that parted after an upset agree again from the resume that follows the same restore, because nothing else of the core's state decides their timing. ``test_core.test_restore_brings_a_parted_copy_back_in_step`` checks this on a copy whose draws were advanced before a restart. A copy that was upset since its last restart drops a response that finds nothing outstanding, since it may be the other copy's, where an intact copy stops the test with a protocol error.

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

The release and rollback rules were model-checked in Murphi while the RTL of the store buffer and the recovery sequencer was being written. There are two models in ``dv/lks/murphi``, both at the smallest size at which requests collide. ``make lks-model`` translates each with Rumur (Debian package ``rumur``), compiles the C with ``-O2 -mcx16``, runs it on two threads with a limit of five minutes, and fails on an invariant or assertion failure, a deadlock, a translation or compile error or a time-out. It runs outside CI.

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

Reference model
---------------

The reference model (``dv/lks/model/lks_model.py``) is stepped once per clock cycle with the compared outputs that both cores present in that cycle and the main core's fetch and data handshakes. It keeps the main core's outputs for D cycles, compares them with the shadow's in the groups of the specification, and makes the result an event D + 2 cycles after the main core presented it. An event takes effect only if no rollback source was flagged between the main core's cycle and the event's cycle, which is the epoch rule. From the events it keeps:

- the golden state, updated by equal retirement events as the specification lists, with the 64-bit minstret;
- the store entries, pending at acceptance, confirmed by their data event and committed by the k-th store retirement event, with a store retirement that finds no confirmed entry flagged as a store-order source;
- the committed stores in commit order, which is the list that must reach AXI;
- the retry count, the I/O read window and the fatal causes;
- the registers, with counters, ``IRQ_STATUS`` and the mismatch and bus-error records.

The testbench feeds it the APB writes in their last cycle, the resumes that it sees, the B responses with an error and the first cycle of each I/O read on AR. Its own pytest tests (``test_lks_model.py``, run by ``make lks-test-model``) cover each rule on short traces, and its SECDED encoder is checked against the positions of the specification.

Two points that the specification left open were settled in it, in a commit of their own: several sources flagged in one cycle record and count the lowest code, and the mismatch counters count a source that raises the fatal error too.

Testbench
---------

The testbench is in ``dv/lks/tb``. In each cycle it samples the controller's outputs to both cores, steps both core models and the reference model, and drives the cores' next outputs gated by that cycle's ``rs_restart_o``. Each core model takes its I/O window from its own ``io_en_o``, ``io_base_o`` and ``io_mask_o`` in every cycle, like its other inputs. The AXI monitor takes a read as an I/O read by the main core's window in the cycle its request was accepted, and tells the reference model so in the read's first cycle on AR. The testbench checks in every cycle:

- the shadow core's inputs equal the main core's of D cycles before, every bit;
- the main core's interrupt outputs follow the interrupt inputs one cycle later while running and are low otherwise, and the core ports are not ready while the controller is not running;
- ``rs_restart_o`` rises exactly in the cycle after the reference model flags a source, and at no other time but the boot;
- the restore writes since the last stop are x1 to x31 and the listed CSRs in order, with the reference model's golden values, and the resume comes after all 40 of them with the golden next pc;
- ``fatal_o`` and ``irq_o`` agree with the reference model;
- on AXI, single beats with the IDs and protection of the specification, payloads held while not ready, at most 8 reads (4 per ID) and 4 writes outstanding, ``RREADY`` and ``BREADY`` high out of reset, and every valid low in reset;
- every AW beat and every read but an I/O load is an aligned word with ``AxSIZE`` 2, and an I/O load (ARID 1, in the I/O window) is an aligned byte, halfword or word at its lowest enabled byte with ``ARSIZE`` 0, 1 or 2.

The memory side is cocotbext-axi's RAM model with latency, backpressure on every channel and SLVERR or DECERR on chosen words, as for Raglan-VPU. For the throughput figures, which need a RAM that answers in the cycle after AR, a cycle-exact subordinate with the same memory, devices and error map drives the port directly. Both hold the CLINT of the test programs (its ``msip`` drives ``irq_software_i``) and an I/O device at 0x02100000 whose reads have side effects: a counter that advances on every read and a FIFO that pops, so a read performed twice or lost changes every later value. Its interrupt register drives ``irq_external_i``. Tests with the I/O window set it over 0x02000000 to 0x02FFFFFF, which covers both devices.

A monitor records every read and the ordered list of stores (AW with its W). The APB driver checks that every access takes two cycles and that ``PSLVERR`` matches the register map, and a read carries the reference model's value of its last cycle. Deposits use the test-access names and flip bits in the cycle after an edge. A cycle watchdog ends a test after 3,000 cycles without a retirement or past its cycle limit.

At the end of a program the testbench waits for the finisher store, an empty store buffer and idle writes, then checks:

- the stores on AXI against the instruction-set run's stores, address, strobe and data, none missing, repeated or out of order;
- the reference model's committed stores against the stores on AXI;
- the golden state at the retirement event of the finisher store against the instruction-set run's registers, listed CSRs and pc;
- the main core's x1 to x31 against the instruction-set run, except in tests that upset a core register, where an upset that no later instruction reads stays in the core and is never compared;
- memory word by word against the instruction-set run;
- the controller's golden words, read through the test-access names and decoded, against the reference model;
- every register, read over APB, against the reference model.

Data that a program keeps in its timing section is compared by address and strobe only, and a program with a timing section may retire a timing-dependent number of instructions, so minstret is not compared for it. The instruction-set run is the core model's step with the I/O device in its memory and the testbench's error words answered with a bus error (``dv/lks/tb/reference.py``).

Top-level tests
---------------

``make lks-test-top-NAME`` runs ``dv/lks/tests/test_lks_NAME.py``. Random draws use ``SEED`` from the environment (default 1). The upset tests (upsets, recovery and random) run the core model with the seed's timing and with random stalls always on, since the stall draws are seeded again at every resume.

.. list-table::
   :header-rows: 1

   * - Module
     - Test
     - What it checks
   * - smoke
     - ``arith``
     - one program from boot to the finisher, no rollback
   * - programs
     - ``program``, ``program_at_full_rate``
     - every program in ``dv/lks/tests/cases`` under latency and backpressure drawn from the seed, with the I/O window on, and no rollback: among them the frame loop that reads mcycle, the store-heavy copy, self-modifying code with FENCE.I, the interrupt loops and the I/O window traffic
   * - memory
     - ``bus_errors``
     - SLVERR and DECERR on a fetch, a load and a store: the core traps on the first two as the instruction-set run does, the store's error is recorded in ``BUS_ERROR_ADDR``, ``BUS_ERROR_INFO`` and ``CNT_BUS_ERROR`` without a rollback
   * - memory
     - ``heavy_backpressure``, ``one_channel_held``
     - latency up to 8 cycles and a pause chance of one half on every channel, and each channel stalled for 120 cycles in mid-traffic
   * - recovery
     - ``core_register_upset``, ``core_pc_upset``
     - a bit of x27, x8 or x2, or of the pc, flipped in the main or the shadow core
   * - recovery
     - ``output_corrupted``
     - one output of each group corrupted for one cycle in either core (fetch address, load address, store data and strobes, rd value, next pc, store flag): the first source has the group's code and is flagged D + 2 cycles after a main-core output, 2 after a shadow one
   * - recovery
     - ``forced_mismatch``
     - ``CTRL.FORCE`` ignored during the boot restore and a rollback with code 6 while running
   * - recovery
     - ``mismatch_in_recovery``
     - a retirement mismatch of the new epoch flagged during the drain (RAM latency 30), in mid-restore and from the resume cycle: the sequence starts again and the program completes. The stop cycle itself cannot see one, since the first output of the new epoch is flagged D + 2 cycles after it
   * - recovery
     - ``retry_limit``
     - with ``RETRY_LIMIT`` 3, 1 and 0, a mismatch in each resume cycle until the fatal error with cause retry limit, the stores on AXI a prefix of the program's
   * - upsets
     - ``golden_single_bit``, ``golden_single_bit_restored``
     - a single-bit flip in an unwritten golden word, corrected and counted, and one read by a restore before the scrub
   * - upsets
     - ``golden_double_bit``, ``stb_double_bit``
     - the fatal error with cause golden word or store-buffer word within 8 cycles of ``ckpt_ue`` or ``stb_ue``
   * - upsets
     - ``stb_single_bit``
     - a flip in the data or address word of all 8 entries of a full buffer, each corrected once
   * - upsets
     - ``voted_copy_upset``
     - six flips in one copy of each voted register (store buffer, recovery sequencer, AR, AW, W) under backpressure, with no rollback
   * - upsets
     - ``voted_group_upset``
     - eight flips, each of one bit of one drawn copy, in the held minstret increment count, the compare's output and the I/O window registers, in the second half of drawn cycles of a running program: the top's outputs do not move when the copy flips, the copies agree after the next edge, the golden words equal the reference model's in every cycle, and the run ends with no rollback and the program's stores and state
   * - upsets
     - ``voted_upset_in_consecutive_cycles``
     - six runs of two to five consecutive cycles, each with a flip of one bit of one copy of the recovery state or of the compare's output just after its edge, the flips after the first on the same copy and bit, the same copy and another bit, or another copy: the copies agree after every edge, the golden words equal the reference model's in every cycle of a run and the 8 after it, and the program ends with no rollback and its stores and state
   * - upsets
     - ``w_payload_upset_under_backpressure``, ``ar_payload_upset_io_read``
     - flips in one copy of the W payload of a committed store while WREADY is low, and of the AR payload of an I/O read while ARREADY is low, with the device's reads equal to the program's
   * - io
     - ``io_window_traffic``
     - the I/O program with and without latency: every I/O read first offered on AR with the store buffer empty, and the device's reads and log equal to the program's
   * - io
     - ``io_byte_and_halfword_loads``
     - signed and unsigned byte and halfword loads of the device's counter and scratch register among word loads, with and without latency: each I/O read on AR once, at its lowest byte with ``ARSIZE`` 0 or 1, and the device's reads and the loaded values equal to the program's
   * - io
     - ``io_read_meets_rollback``, ``io_load_rolled_back_before_ar``
     - a forced mismatch while an I/O read is held on AR ends in the fatal error with cause I/O read lost and no second read, and one flagged before the read reaches AR rolls back with the read performed once
   * - regs
     - ``every_register``, ``events_and_interrupt``
     - reset values, four patterns written to every register, ``PSLVERR`` on unmapped addresses and partial strobes, ``STATUS`` during the boot restore, ``irq_o`` from a rollback event, the W1C clear and the counter clear
   * - reset
     - ``reset_in_mid_traffic``, ``apb_in_first_cycle_after_reset``
     - reset at three points with stores and reads in flight (the stores before it a prefix of the program's, then the whole program again), and an APB read started in the first cycle after reset release
   * - review
     - see the design review
     - one test for each finding
   * - random
     - ``random_upsets``
     - eight runs with a program, latency, backpressure and one to four upsets (core register, pc, one output, forced mismatch) drawn from the seed; an upset during an open I/O read may end in the fatal error with cause I/O read lost, and then the stores on AXI must be a prefix of the program's
   * - targets
     - see Targets
     - the measured figures. The stream runs have no program, so they end without the program checks

Checkers during deposits
~~~~~~~~~~~~~~~~~~~~~~~~

Every top-level module runs with every assertion of the bound checkers on, apart from the windows below. A deposit that breaks an assertion on purpose sets a switch in that assertion's checker. The switch is set by ``flip`` in ``dv/lks/tb/access.py``, through which every deposit into stored state is made, and cleared just after the first later edge at which the testbench sees the deposited state repaired, so the assertion is on again from the next edge. A reset clears every switch. Cases that deposit nothing run with no switch set.

.. list-table::
   :header-rows: 1

   * - Assertion (checker)
     - Turned off by
     - From the deposit until
   * - ``a_copies_agree`` (AXI, store buffer)
     - a flip of one copy of a voted register of that unit
     - the three copies agree again, which is the next edge
   * - ``a_changed_by_write`` of the flipped word (golden state)
     - any flip of a golden word
     - the next edge
   * - ``a_no_held_count`` (golden state)
     - any flip of minstret or minstreth (words 38 and 39)
     - both words decode clean and no increment is held, or the fatal error is raised with none held
   * - ``a_addresses_clean`` (store buffer)
     - a flip that leaves an address word with an error
     - the word decodes clean or its entry is free
   * - ``a_no_uncorrectable`` (store buffer)
     - a flip that leaves a data or address word uncorrectable
     - the word is no longer uncorrectable or its entry is free. The send holds such an entry, so after the fatal error that is the next reset
   * - ``a_no_parity_error`` (AXI)
     - a flip of a core port's response register, or a flip that changes the vote of the AR, AW or W payload
     - the cores have gone into restart and left it again, that is, the rollback the parity error starts has resumed them

The repair of the recovery state and of the compare's output is judged by ``a_repaired`` in ``rgv_copies_chk``, the repair checker of the Raglan-VPU testbench, which the recovery and compare checkers instantiate. Every rising edge rewrites the three copies from their vote, so at every rising edge the copies, with the bits flipped since the previous edge taken back, must agree. ``flip`` adds each bit it deposits into one of these copies to the checker's flip record, so the check stays on through every deposit, wherever it lands in the cycle and when the same register is upset in consecutive cycles. It needs no switch.

Flips of the lookup data register and of the copies of the held minstret count and the I/O window registers break no assertion and set no switch. A switch whose repair never comes stays set until the next reset. The test that made the deposit checks the repair itself (the copies, the scrub, the rollback source or the fatal error), and fails then.

The store buffer's unit test ``test_lks_stb_upsets`` deposits throughout its run, so ``make lks-test-unit-stb`` runs that module with ``+lks_upsets``. This turns ``a_copies_agree``, ``a_addresses_clean`` and ``a_no_uncorrectable`` of the store-buffer checker off for the whole module. It is the only whole-run switch.

Results
~~~~~~~

The top-level modules were run on SEED 1 and SEED 2 by ``make lks-test-top-<module>`` after the testbench took the I/O window from the core ports. Smoke, regs and the SEED 2 programs run used the first form of that change, which differed from the final one only for the scripted cores of other tests. The rows marked not run had not finished when these notes were written.

.. list-table::
   :header-rows: 1

   * - Module
     - Tests
     - SEED 1
     - SEED 2
   * - smoke, regs, io, findings, upsets, targets, recovery, memory, reset
     - 2, 2, 7, 45, 31, 13, 33, 13, 4
     - all pass
     - all pass
   * - programs
     - 17
     - not run
     - all pass
   * - review, random
     - 9, 8
     - not run
     - not run

Since the compare and recovery checkers judge the repair of their voted copies with ``rgv_copies_chk``, the upsets module (33 tests), the findings module (45) and the targets module (13) were run again on SEED 1, and the upsets module on SEED 2, and all pass.

``every_register`` failed on SEED 2 (test seed 16338) with a restore after the reference model's fatal error. The testbench had handed a new window to both core models and to the AXI monitor in the cycle of the ``CTRL`` write, while the specification gives it to the main core in the next cycle and to the shadow D cycles later. The shadow model refused a fetch that the main core presented, and the monitor took a fetch accepted before the change as an I/O read, so the reference model expected the I/O read lost error where the design rolled back. It passes on both seeds with the window taken from the ports. The pytest tests of ``dv/lks/model`` pass, 205 of them, among them the retry-limit case where ``RETRY_LIMIT`` is lowered below the retry count.

Targets
-------

``make lks-test-top-targets`` measures the figures below and prints each as a line that starts with ``TARGET``. The read figures use a synthetic stream core on both core ports that keeps four requests outstanding, and the cycle-exact subordinate answering in the cycle after AR. Detection and recovery use the store-heavy copy program.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Test
   * - fetch or RAM load without a hit: AR after acceptance, response after R
     - 1 and 1 cycle
     - 1 and 1 cycle, fetch and load
     - ``read_latency``
   * - forwarded load: response after acceptance
     - 2 cycles
     - 2 cycles
     - ``forwarded_load_latency``
   * - one fetch stream or one load stream
     - one request a cycle
     - 1.000 a cycle each
     - ``port_throughput``
   * - fetches and loads together: AR handshakes a cycle
     - 1
     - 1.000 (0.500 fetches and 0.500 loads)
     - ``port_throughput``
   * - stores accepted back to back with AW held
     - one a cycle until the buffer is full (8)
     - 8 in 8 consecutive cycles
     - ``store_acceptance``
   * - detection after the main core's output
     - D + 2 = 4 cycles
     - 4 cycles (fetch, data and retirement group)
     - ``detection_latency``
   * - mismatch flagged to the main core's first fetch after the restore, RAM within 8 cycles
     - at most 64 cycles
     - 43 cycles in each of 8 rollbacks
     - ``recovery_time``
   * - double-bit golden or store-buffer word found to the fatal error
     - at most 8 cycles
     - 0 cycles (golden word and store-buffer word)
     - ``double_bit_to_fatal``

The figures are from ``make lks-test-top-targets`` with the default seed, in which every target was met. Detection is measured from the cycle in which the corrupted output is driven to the cycle before ``rs_restart_o`` rises. The double-bit figure is measured from the first cycle in which ``ckpt_ue`` or ``stb_ue`` of the top is high to the cycle before ``fatal_o`` rises.

Mutants
-------

``dv/lks/mutants/mutants.tsv`` holds 30 deliberate test bugs of the controller's RTL, kept like Raglan-VPU's table: each row is a one-line fault with its old and new text and the test that must catch it. ``make lks-mutants`` applies every row to a copy of ``rtl/``, which the row's make target reads through ``RTL_DIR``, and runs that target. A row is killed by a failed test case, the named one when the row names a case, and the testbench's cycle limits count as failures. A failed assertion of a bound checker also kills a row that names no case. A build error or a run past the runner's time limit of 30 minutes is never a kill.

The rows were drawn once by ``make lks-mutants-draw`` on the RTL with ANSI port lists, and the commit of that RTL is the seed recorded in ``dv/lks/mutants/draws.tsv``. Half of the rows come from control files and half from datapath files. ``dv/lks/mutants/units.tsv`` gives every file of the block except the top level its unit, its kind and its first test. The delay line has no line that an operator of the list changes, so it is drawn with the compare it feeds. Each pool is shared out over its units by logic lines, with at least one row per unit.

.. list-table::
   :header-rows: 1

   * - Unit
     - Kind
     - Rows
     - First test
   * - AXI manager and core ports (``axi``)
     - control
     - 8
     - ``lks-test-top-memory``
   * - recovery sequencer (``rec``)
     - control
     - 3
     - ``lks-test-top-findings``
   * - registers (``regs``)
     - control
     - 3
     - ``lks-test-top-regs``
   * - core resets (``rstdly``)
     - control
     - 1
     - ``lks-test-top-reset``
   * - compare and delay line (``cmp``)
     - datapath
     - 5
     - ``lks-test-top-recovery``
   * - golden state (``ckpt``)
     - datapath
     - 3
     - ``lks-test-top-smoke``
   * - store buffer (``stb``)
     - datapath
     - 5
     - ``lks-test-unit-stb``
   * - SECDED (``secded``)
     - datapath
     - 1
     - ``lks-test-unit-stb``
   * - voted register (``tmr``)
     - datapath
     - 1
     - ``lks-test-unit-stb``

The first run killed 25 rows with their first test and left five. Each now has the test that kills it, or a proof:

- M02 counts the owed compare events of a core port's slot up instead of down, so an I/O read never goes on AR. The memory test performs no I/O read, and ``lks-test-top-io`` kills it.
- M07 allocates a store-buffer entry for a store the data port has not accepted. Programs never present a store while the port holds them, so we added ``test_lks_memory.store_held_by_waiting_reads``: three loads with ARREADY low fill the port's waiting reads, and the store presented behind them must be written exactly once, like the eight stores after it.
- M16 reads the unused slots of the golden state's read ports as ones instead of zeros. It is proved equivalent on ``rgv_lks_ckpt`` under the rule that a restore read names one of the 41 golden words, which the recovery sequencer's restore position keeps (Lockstep controller interface specification, section Recovery).
- M19 raises a fetch event only for fetches that differ. Only a fetch of the I/O window waits for its own fetch event, and no test fetched from there, so we added ``test_lks_io.io_fetch_after_its_event``. The fetch must go on AR exactly once, no earlier than the cycle after its event.
- M29 takes every valid lookup result as a forward when it checks the looked-up word, so a partial overlap of an entry with an uncorrectable data word raises the fatal error. The specification leaves that word to the scrub and the send, and ``test_lks_stb_upsets.test_partial_lookup_of_uncorrectable_word`` checks that partial lookups in every cycle add no cycle in which ``ue_o`` is high.

After the counter timing change, the lines of M12 and M13 moved, and their rows follow their text. The proof of M16 runs with every ``make lks-mutants`` (``dv/lks/mutants/equiv/proofs.tsv``). Three rows (M11, M18 and M22) fail no test case and are killed by an assertion of the recovery, golden-state and compare checkers.

.. list-table::
   :header-rows: 1

   * - Rows
     - Killed
     - Proved equivalent
     - Waived
     - Survived
   * - M01 to M30
     - 29
     - 1 (M16)
     - none
     - none

Every row was last run by the runner of ``make lks-mutants`` on the RTL after the counter timing change, which took 956 s on two jobs for the 29 rows with a test, and the proof of M16 took 67 s.

Netlists and layout
-------------------

``make lks-pnr`` lays out the block in one piece, with the summary of Raglan-VPU's layout, and ``make lks-pnr-equiv`` proves the routed netlist equal to the RTL. ``make lks-gate-reset`` and ``make lks-gate-test`` run a full-size netlist in the simulator, four-state from X with the kit's cell models and no timing checks: that of ``make lks-synth``, or the routed one that ``make lks-pnr-gate`` names. ``make pnr`` runs all of these on the routed netlist. None of them runs in CI.

- ``test_lks_gate_reset`` drives every input quiet and holds the reset low from time 0. Every control output of the block and of both core ports must be known and low before the first edge and at each reset edge. After the release it checks every cycle for 200 cycles: the core resets, the register port's ready, the boot restore's 40 writes and resume against the reference model's reset checkpoint, both ports ready from the cycle after the resume, no AXI request, response, interrupt, fatal error or I/O window, and each shadow output equal to the main core's of D cycles before.
- ``test_lks_gate_smoke`` runs the ``arith`` case of the smoke module with its end checks: stores, memory and registers against the instruction-set run, and every golden word, read from the netlist's flip-flops, against the reference model.

Each was seen to fail on deliberate test bugs in copies of the synthesized netlist: an output driver tied to X, a reset removed from the shadow's reset-delay flop, ``m_axi_rready`` tied low, a restore-sequencer reset value inverted in all three copies, a write-data bit tied off and a golden word bit stuck. A wrong reset value in state that no output shows during a quiet boot was not caught (the open I/O read bit of the recovery state), nor would one wrong copy of a voted register or one wrong bit of a golden word be, because the vote and the code correct them. Payloads other than the restore words and the resume pc are not judged by the reset test.

Known issues
------------

Tests that fail on the design as it stands are listed in ``dv/lks/tests/known_failures.txt`` with their case, and the judge reports them without failing the run. Weaknesses of the top-level tests:

- The I/O, registers, review and targets modules still run their upsets and directed cases without random stalls, as do the directed findings programs, whose cycle plans depend on fixed timing.
- The monitor finds the acceptance cycle of a read by its word address among the last 16 reads the main core handed over with the same ARID. A read with no such request is judged by the window of its AR cycle, and a flushed request to the same word as a later one can lend it its window.
- ``voted_group_upset`` judges the outputs only in the cycle of each flip. Later cycles are judged through the reference model, the golden words and the end checks, not against a run without the flips.
- The RW0 counters are not driven to saturation, which would take 2^32 events. Saturation is checked in the reference model's tests only.
- cocotbext-axi's RAM model answers at the earliest two cycles after AR, and it returns R and B in order, so reads of the two IDs are never reordered. The cycle-exact subordinate answers in the cycle after AR but is used only for the figures.
- The double-bit figure is measured against ``ckpt_ue`` and ``stb_ue``, the unit signals of the microarchitecture, since no port shows when the word was found.
- In one run a read of the golden words in the cycle right after a retirement event showed minstret one cycle behind the next pc, while the comparison in every cycle (``test_lks_smoke.golden_every_cycle``, and the same run with it) never did. The end-of-test comparison is made two cycles clear of retirement events, and the question is open.
- Programs with a timing section do not have minstret compared, and their timed words are compared by address and strobe only.
- Interrupts are taken at points that do not depend on timing only in the interrupt programs here. Random interrupt lines from the testbench are not driven.
