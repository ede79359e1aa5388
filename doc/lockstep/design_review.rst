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
