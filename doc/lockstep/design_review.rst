Design review
=============

The plan of the lockstep controller was reviewed before design work by a reviewer who had no part in it and had only the requirements and the plan. The reviewer worked concrete cases through it and reported only faults that could be shown. The table keeps each finding, the fix now in the specification, and the test or run that covers it. Tests are named as ``module.test`` under ``dv/lks/tests``, and run by ``make lks-test-top-NAME`` for ``test_lks_NAME``.

Review of the plan
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 10 30 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - x10 is upset in the main core and the next store uses it as its base. The data mismatch is flagged and the store's entry discarded, then the store's retirement, which carries no address, compares equal a cycle later and moves the golden state past it, so the store is lost. A wrong rd value followed by an equal retirement likewise moves the golden next pc past the bad write, and the outputs that follow raise further mismatches that count toward the retry limit.
     - wrong data
     - An epoch bit on every compared output, changed at each restart. From the flagged mismatch no event of the old epoch writes the golden state, commits a store or raises a mismatch. A store request comes no later than its retirement, and a store retirement without a confirmed entry is a mismatch.
     - ``test_lks_review.store_address_alone_differs`` and ``test_lks_review.wrong_rd_then_equal_retirement`` (main and shadow core, one source only, restore and resume checked against the reference model)
   * - A committed store's W data is upset while WREADY is low. AXI forbids changing the payload, the wrong word is written, and the store is golden, so no rollback can repair memory. The same upset in a held ARADDR of an I/O read reads the wrong device register, and the rollback would repeat the read.
     - wrong data
     - The AR, AW and W payload registers are held in three copies, and the port is driven by their vote. Parity stays on the read-data path, where a rollback recovers.
     - ``test_lks_upsets.w_payload_upset_under_backpressure`` (each copy) and ``test_lks_upsets.ar_payload_upset_io_read`` (device reads equal to the program's)
   * - Both cores left reset together, so ``csrr a0, mcycle`` retires a value two larger in the shadow every time, with no upset. The rollbacks repeat with no progress and the retry limit raises the fatal error.
     - deadlock
     - The controller drives both cores' resets and releases the shadow's D cycles after the main core's, through a reset-delay wrapper.
     - ``test_lks_review.mcycle_reads_without_rollback`` (frame loop, no rollback, at two RAM latencies)
   * - With two requests outstanding a port completes two every three cycles even with a zero-wait RAM (AR in r + 1, R in r + 2 at the earliest, response in r + 3).
     - missed figure
     - The core contract allows four outstanding per port, AXI takes 8 reads outstanding, and the throughput figure is stated for a RAM that answers in the cycle after AR.
     - ``test_lks_targets.port_throughput`` (one stream alone at one request a cycle, fetches and loads together keeping AR busy)
   * - The store-buffer lookup in front of ARVALID (SECDED correction, 30-bit compare, overlap, youngest select, cover decision) takes about 22 logic levels, about 2.9 ns.
     - timing
     - Reads go on AR from the request register with only the I/O window check in front. The lookup runs beside the read into a register, and the response takes the forwarded data or the R beat. A partial overlap drops the beat and reads again once the overlapping entries are gone. Raw address bits are compared, and an entry whose address word fails its check counts as a partial overlap. Fetches look up like loads.
     - ``test_lks_review.forwarding_and_overlap`` (forwarded loads, reads sent again after a partial overlap, fetches forwarded after FENCE.I)

Review of the specification
---------------------------

The interface specification written from the plan was reviewed by another reviewer, who had only the requirements and the specification with its unit boundaries. The review ran while the first RTL was being written, so each fix went into the specification and then into RTL that already existed. Cycle numbers below are the main core's, and an output presented in cycle t is compared in cycle t + 4.

.. list-table::
   :header-rows: 1
   :widths: 30 10 30 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The compare's output register carried no check. An upset that sets the store flag of an ``addi`` retirement event commits the next store early, its own retirement then finds no confirmed entry, and after the rollback the store, already sent, runs again. A flipped register index writes a value into the wrong golden register unnoticed.
     - wrong data
     - The event bits, flags and indexes of the compare's output register are held in three voted copies, and the record's values carry check bits from the main core's side of the compare into the golden state.
     - ``test_lks_findings.f01_event_copy_inverted`` (store flag, register index, store retirement), ``test_lks_findings.f04_voted_copy_upsets``, ``test_lks_upsets.voted_group_upset`` (outputs unmoved by a flipped copy)
   * - With a one-bit epoch, a mismatch flagged in cycle 100 and a forced source in cycle 101 bring the epoch back to its old value, so the events of cycles 98 to 100 count again and the golden state skips two bad instructions.
     - wrong data
     - The epoch is a 2-bit count, and an event other than a mismatch takes effect only while the controller is running.
     - ``test_lks_findings.f02_sources_in_consecutive_cycles``
   * - An I/O load waited for an empty store buffer, so a younger store accepted behind it could never commit, and the pair hung.
     - deadlock
     - An I/O read waits only for the entries allocated before it was accepted.
     - ``test_lks_findings.f03_io_load_before_younger_store``
   * - State that reaches both cores alike, before the shadow's copy splits off, carried no check: a flipped forwarded word makes both cores retire the same wrong value. The lookup result, a read's drop mark, the response order, the restore data and the I/O window registers had the same weakness.
     - wrong data
     - Every word offered to the main core carries parity or check bits to the register that drives the port. The read path's control state and the I/O window registers are held in three voted copies.
     - ``test_lks_findings.f04_voted_copy_upsets``, ``test_lks_findings.f04_f10_offered_word_parity`` (a response register's parity, and a forwarded word corrected from the lookup data register), ``test_lks_upsets.voted_group_upset`` (I/O window registers)
   * - An uncorrectable store-buffer word could be forwarded, or sent, in the cycles before the fatal error stopped the block.
     - wrong data
     - An uncorrectable word is never forwarded or sent, and the fatal error is raised in the cycle it is found.
     - ``test_lks_findings.f05_uncorrectable_entry`` (forward, send)
   * - The core could not know the I/O window, so a speculative load of a device FIFO down a mispredicted path was performed.
     - wrong data
     - The window registers are core outputs (``io_en_o``, ``io_base_o``, ``io_mask_o``), delayed for the shadow like every other input, and a request is classified with the values of its acceptance cycle.
     - ``test_lks_findings.f06_io_window_ports``, ``test_lks_findings.f06_speculative_io_load``, ``test_lks_findings.f06_window_of_acceptance_cycle``
   * - The I/O read window could close on an older instruction's retirement event in the cycle of the AR, so a later mismatch rolled back and read the device again.
     - wrong data
     - The AR of an I/O read goes out no earlier than the cycle after its data event, and the window closes at the first equal retirement event in a later cycle.
     - ``test_lks_findings.f07_io_read_window``
   * - An I/O byte load read the whole word, so a neighbouring FIFO register was popped.
     - wrong data
     - An I/O load goes on AR at the address of its lowest enabled byte with ``ARSIZE`` 0, 1 or 2.
     - ``test_lks_findings.f08_io_byte_loads``, ``test_lks_io.io_byte_and_halfword_loads`` (signed and unsigned loads of the counter and scratch register, with and without latency)
   * - The scrub ran only in cycles without a write, so a retirement every cycle starved it.
     - missed protection
     - One word is scrubbed every cycle, and a word written in the same cycle takes the new value. Every golden word is scrubbed within 41 cycles and every store-buffer word within 16.
     - ``test_lks_findings.f09_golden_scrub_bound``, ``test_lks_findings.f09_stb_scrub_bound``
   * - The path-parity source had no stated cycle and no deposit point.
     - ambiguity
     - The parity error is flagged in the cycle the word is offered, and the response registers have test-access names.
     - ``test_lks_findings.f04_f10_offered_word_parity``, ``test_lks_findings.f10_request_parity_on_ar``
   * - ``dreq_ready_o`` with a full store buffer and a load presented was not defined.
     - ambiguity
     - The data port is not ready while every entry is in use, whatever the request.
     - ``test_lks_findings.f11_ready_low_with_full_buffer``
   * - Forwarded loads at one a cycle with R after 8 cycles put six reads of one ID on AXI, against the limit of four.
     - ambiguity
     - A request stays outstanding until its response is offered and its R beat has arrived, and the forwarded response comes in the cycle after the lookup.
     - ``test_lks_findings.f12_forwarded_loads_per_id_limit``
   * - A fetch and a store to the same word accepted in one cycle had no stated outcome.
     - ambiguity
     - The fetch does not see the store.
     - ``test_lks_findings.f13_fetch_and_store_same_cycle``
   * - A minstret increment held after a corrected upset was not ordered against a CSR write or a rollback in the next cycle.
     - ambiguity
     - The held increment is added before any write of the next cycle and is never blocked by a rollback source.
     - ``test_lks_findings.f14_held_minstret_increment``
   * - The shadow's outputs were compared during its D reset cycles with no rule for them.
     - ambiguity
     - The core contract says a core drives its valid outputs low in reset.
     - ``test_lks_findings.f15_shadow_payloads_in_reset``
   * - Several timings were open: the cycles of the restore writes and the resume after a rollback and at boot, the store response order, ``STATUS.STATE`` during the stop, a source in the resume cycle, and a first AR offer after the stop.
     - ambiguity
     - Each is given one cycle in the specification, and a source in the resume cycle holds the resume off.
     - ``test_lks_findings.f16_boot_timing``, ``test_lks_findings.f16_rollback_timing``, ``test_lks_findings.f16_store_response_order``

Protocol models
---------------

The release and rollback rules were model-checked in Murphi (``make lks-model``) while the RTL of the store buffer and the recovery sequencer was being written. Each counterexample changed the specification, and each has a top-level test.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Counterexample
     - Fix
     - Covered by
   * - A load held on AR by ``ARREADY`` low when a rollback starts was discarded, which takes back an ARVALID.
     - A read already offered stays offered until accepted and its beat is dropped.
     - ``test_lks_findings.model_read_offered_at_rollback``
   * - An I/O read offered on AR when a rollback source arrives is performed after the resume, and the core then reads the device again.
     - The I/O read is open from its first cycle on AR.
     - ``test_lks_findings.model_io_read_offered_at_rollback``
   * - A committed store held in the AW and W registers under backpressure when the fatal error is raised would have had to be withdrawn.
     - A store taken into the AW and W registers counts as sent and completes.
     - ``test_lks_findings.model_store_on_aw_at_fatal``
   * - A data event confirmed the oldest uncommitted entry instead of the oldest pending one.
     - A store's data event confirms the oldest pending entry.
     - ``test_lks_findings.model_two_stores_before_events``
   * - Two stores offered on AW at once in the model.
     - One store is held in the AW and W registers at a time.
     - ``test_lks_findings.model_two_committed_stores_aw_held``
