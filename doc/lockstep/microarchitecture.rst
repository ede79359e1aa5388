Lockstep controller microarchitecture
=====================================

The controller sits between the core pair, one AXI4 manager port and one APB4 register port. The main core's requests are served at once, the shadow core's outputs are compared with the main core's delayed ones, and the golden state and store buffer advance only on compare events. Every module has the prefix ``rgv_lks_`` and includes ``rgv_lks_defs.vh`` for its constants.

Units
-----

.. list-table::
   :header-rows: 1

   * - Module
     - Instance
     - Job
   * - ``rgv_lks_top``
     - 
     - wiring and ports
   * - ``rgv_lks_rstdly``
     - ``u_rstdly``
     - core resets: the main core's follows ``rst_ni``, the shadow core's is released D edges later
   * - ``rgv_lks_delay``
     - ``u_delay_in``, ``u_delay_out``
     - D-cycle delay of the main core's inputs to the shadow core, and of the main core's outputs, handshakes and epoch tag to the compare
   * - ``rgv_lks_cmp``
     - ``u_cmp``
     - both sides registered, the three groups compared, events and the mismatch registered
   * - ``rgv_lks_ckpt``
     - ``u_ckpt``
     - golden state in flip-flops with SECDED, written from retirement events, scrub, restore read port
   * - ``rgv_lks_stb``
     - ``u_stb``
     - 8-entry store buffer, entry states, forwarding lookup, scrub, discard on rollback, in-order release
   * - ``rgv_lks_axi``
     - ``u_axi``
     - both core ports' request buffers and response order, AR arbitration, read tracking and drop, I/O release, voted AR, AW and W payloads, path parity
   * - ``rgv_lks_rec``
     - ``u_rec``
     - recovery sequencer: rollback sources, stop, restore, resume, epoch, retry count, I/O read window, fatal causes, boot restore
   * - ``rgv_lks_regs``
     - ``u_regs``
     - APB4 registers, counters, interrupt status
   * - ``rgv_lks_tmr``
     - 
     - three-copy register voted on read and rewritten with the vote
   * - ``rgv_lks_secded_enc``, ``rgv_lks_secded_dec``
     - 
     - extended Hamming encoder and decoder, parameterized by data width

Signals between units
---------------------

Events from the compare are valid in the cycle named in the interface specification (cycle t + D + 2 for main-core cycle t). ``rec_src_any`` is high in any cycle in which a rollback source is flagged. An event takes effect only with ``rec_src_any`` low, and every unit that acts on an event gates it itself.

.. list-table::
   :header-rows: 1

   * - Signal
     - From
     - To
     - Meaning
   * - ``cmp_fetch_ev``
     - cmp
     - axi
     - a fetch handshake of the current epoch compared equal
   * - ``cmp_data_ev``
     - cmp
     - axi, stb
     - a data handshake of the current epoch compared equal
   * - ``cmp_data_we``
     - cmp
     - stb
     - the data handshake of ``cmp_data_ev`` was a store
   * - ``cmp_retire_ev`` and ``cmp_rt_*``
     - cmp
     - ckpt, stb, rec
     - a retirement of the current epoch compared equal, with the main core's record (pc, next pc, GPR write, CSR write, store, trap, cause, tval)
   * - ``cmp_mismatch``, ``cmp_mismatch_src``, ``cmp_mismatch_addr``
     - cmp
     - rec, regs
     - a difference in the current epoch, its group (source code 1 to 3) and address
   * - ``stb_order_err``
     - stb
     - rec
     - combinational in the event cycle: a retirement event with the store flag found no confirmed entry
   * - ``axi_parity_err``
     - axi
     - rec
     - a parity error in the main core's request or response path
   * - ``regs_force``
     - regs
     - rec
     - one cycle, the cycle after a write of 1 to ``CTRL.FORCE``
   * - ``rec_src_any``
     - rec
     - cmp, ckpt, stb, axi
     - a rollback source is flagged in this cycle
   * - ``rec_run``
     - rec
     - axi, stb
     - the controller is running: ports may accept requests and offer responses
   * - ``rec_stop``
     - rec
     - axi, stb
     - one cycle, the first stop cycle: discard pending and confirmed entries, waiting requests and unoffered responses, and mark every outstanding read dropped
   * - ``rec_fatal``
     - rec
     - axi, stb, regs
     - the fatal error is raised: nothing more is sent or answered
   * - ``rec_epoch``
     - rec
     - delay, cmp
     - the current epoch bit
   * - ``rec_rd_valid``, ``rec_rd_idx``
     - rec
     - ckpt
     - restore read of a golden word
   * - ``ckpt_rd_data``
     - ckpt
     - rec
     - the corrected word, in the cycle after the read
   * - ``ckpt_npc``
     - ckpt
     - rec
     - the golden next pc, corrected
   * - ``ckpt_ue``, ``stb_ue``
     - ckpt, stb
     - rec
     - an uncorrectable word was found
   * - ``ckpt_corrected``, ``stb_corrected``
     - ckpt, stb
     - regs
     - a single-bit error was corrected
   * - ``axi_drained``
     - axi
     - rec
     - no read is outstanding on AR and no request is waiting
   * - ``axi_io_open``
     - axi
     - rec
     - one cycle, the first cycle in which an I/O read is offered on AR, from which the I/O read is open
   * - ``stb_empty``, ``stb_used``
     - stb
     - axi, regs
     - the store buffer is empty, and its entries in use
   * - ``stb_full``, ``stb_busy``
     - stb
     - axi
     - every entry is in use, and the entries in use as a mask of the eight entries
   * - ``axi_st_*``
     - axi
     - stb
     - a store accepted on the data port this cycle: word address, byte enables, data and their parity
   * - ``stb_parity_err``
     - stb
     - axi
     - the store's parity failed at the check-bit encoder, reported on with ``axi_parity_err``
   * - ``axi_lu_*``, ``stb_lu_*``
     - axi, stb
     - stb, axi
     - lookup of the read offered on AR this cycle with the entries allocated before the read was accepted (``axi_lu_older``), and its registered result (miss, forward with corrected data, or partial with the overlapping entries)
   * - ``stb_wr_*``, ``axi_wr_take``
     - stb, axi
     - axi, stb
     - the oldest committed entry offered for sending, and its hand-over into the AW and W payload registers
   * - ``axi_b_valid``
     - axi
     - stb, regs
     - a B response, which frees the oldest sent entry
   * - ``axi_b_resp``
     - axi
     - regs
     - its ``BRESP``
   * - ``stb_b_addr``
     - stb
     - regs
     - the address of the entry freed by the B response
   * - ``rec_state``, ``rec_retry``, ``rec_rollback``, ``rec_src``, ``rec_src_addr``, ``rec_fatal_cause``
     - rec
     - regs
     - status, and the rollback start with its source and address
   * - ``regs_io_en``, ``regs_io_base``, ``regs_io_mask``, ``regs_retry_limit``
     - regs
     - axi, rec
     - configuration, with the window's base and mask as word addresses (bits 31:2)
