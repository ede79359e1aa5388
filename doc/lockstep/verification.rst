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

We execute in order, one instruction at a time. The fetch unit runs up to ``fetch_depth`` sequential fetches (1 to 4) ahead of execution, counting the requests outstanding and the words buffered. A taken branch, a jump, a trap, ``mret`` and ``FENCE.I`` start a new fetch stream: responses of older fetches are taken and dropped. A request that is presented stays unchanged until it is accepted, so a redirect never withdraws one.

A load or store presents its data request once the instruction before it has presented its record, so no load is speculative and an I/O load is issued only once every older instruction has retired. A store retires in the cycle after its request is accepted or later, and a load in the cycle after its response or later. Both ports keep at most four requests outstanding. An instruction without a data request can retire in the cycle after it starts, so the model reaches one record a cycle on straight-line code with fetch answered every cycle.

Interrupts are checked at every boundary, before the next instruction presents any request. mip follows the interrupt inputs of the current cycle. Fetches in the I/O window (given to the constructor) are never made ahead of execution.

With a seed, ``Timing.from_seed`` draws the fetch depth, a chance of 1 to 4 extra cycles before an instruction retires, and a chance of 1 to 3 extra cycles between a load response and its retirement. The draws come from a generator seeded by the seed alone and advanced only by the instruction stream, so two instances with the same seed and the same inputs still agree.

Cycle API
~~~~~~~~~

Cycle 0 is the first cycle after the core's reset is released, and the constructor gives the reset state (outputs all low, waiting for the boot restore). ``cycle()`` is called once per rising edge of the clock with the controller's outputs in the cycle that ends at that edge, and returns the core's outputs for the next cycle. mcycle counts these calls.

.. list-table::
   :header-rows: 1

   * - Call
     - Meaning
   * - ``CoreModel(seed=None, timing=None, io_base=0, io_mask=0, io_enable=False)``
     - a core out of reset. ``timing`` (a ``Timing``) overrides the seed's draw
   * - ``cycle(inputs)``
     - ``inputs`` is a ``CoreInputs``. Returns a ``CoreOutputs`` for the next cycle
   * - ``outputs``
     - the outputs of the current cycle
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
