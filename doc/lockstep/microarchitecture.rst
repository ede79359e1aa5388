Lockstep controller microarchitecture
=====================================

The controller sits between the core pair, one AXI4 manager port and one APB4 register port. The main core's requests are served at once, the shadow core's outputs are compared with the main core's delayed ones, and the golden state and store buffer advance only on compare events. Every module has the prefix ``rgv_lks_`` and an ANSI port list. Its port widths come from the macros of ``rgv_lks_widths.vh``, included ahead of the module, and its body includes ``rgv_lks_defs.vh`` for the constants, whose widths take the same macros.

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
   * - ``rgv_lks_axi_port``
     - ``u_axi.u_fetch``, ``u_axi.u_data``
     - one core port's request slots, AR candidate and ordered response
   * - ``rgv_lks_rec``
     - ``u_rec``
     - recovery sequencer: rollback sources, stop, restore, resume, epoch, retry count, I/O read window, fatal causes, boot restore
   * - ``rgv_lks_regs``
     - ``u_regs``
     - APB4 registers, counters, interrupt status
   * - ``rgv_lks_tmr``
     - 
     - three-copy register voted on read and rewritten with the vote
   * - ``rgv_lks_secded_enc``, ``rgv_lks_secded_dec``, ``rgv_lks_secded_fix``
     - 
     - extended Hamming encoder, decoder and in-place correction of a stored word, parameterized by data width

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
     - a retirement of the current epoch compared equal, with the main core's record: write enables, register and CSR numbers, store and trap flags, and the values (pc, next pc, GPR value, CSR value, cause, tval) as SECDED words ``cmp_rt_*_word``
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
     - a parity error in the main core's request path (registered), or in the response word offered in this cycle
   * - ``regs_force``
     - regs
     - rec
     - one cycle, the cycle after a write of 1 to ``CTRL.FORCE``
   * - ``rec_src_any``
     - rec
     - ckpt, stb, axi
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
     - an uncorrectable word was found in this cycle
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
   * - ``stb_used``
     - stb
     - regs
     - the store buffer's entries in use
   * - ``stb_full``, ``stb_busy``
     - stb
     - axi
     - every entry is in use, and the entries in use as a mask of the eight entries, which also frees an I/O read's older entries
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
     - lookup of the read offered on AR this cycle with the entries allocated before the read was accepted (``axi_lu_older``), and its registered result (miss, forward with corrected data, or partial with the overlapping entries, also for a forward whose word is uncorrectable)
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
   * - ``rec_state``, ``rec_retry``, ``rec_rollback``, ``rec_src_log``, ``rec_src``, ``rec_src_addr``, ``rec_fatal_set``, ``rec_fatal_cause``
     - rec
     - regs
     - status, the rollback start, the taking of a source (rollback, retry limit or I/O read lost) with its code and address, and the cycle the fatal error is raised with its cause
   * - ``rec_boot``
     - rec
     - ckpt
     - the first cycle out of reset, in which the golden next pc takes ``boot_addr_i``
   * - ``regs_io_en``, ``regs_io_base``, ``regs_io_mask``, ``regs_retry_limit``
     - regs
     - axi, rec
     - configuration, with the window's base and mask as word addresses (bits 31:2)

Core resets and delay lines
---------------------------

``rgv_lks_rstdly`` passes ``rst_ni`` to the main core and releases the shadow core's reset on the D-th edge after ``rst_ni`` rises, from a chain of D flops that is cleared with the block reset. Both resets are asserted asynchronously.

``rgv_lks_delay`` is a chain of D registers of any width, cleared by the reset. ``u_delay_in`` carries every controller output of the main core (218 bits, the I/O window outputs included) to the shadow core. ``u_delay_out`` carries every compared output of the main core with its two handshakes (valid and ready) and the 2-bit epoch at the time it was presented. The handshakes and the epoch decide what an event does, so each travels in three copies (12 bits), which the compare votes.

Compare
-------

The compare (``rgv_lks_cmp``) registers both sides, the main core's from ``u_delay_out`` and the shadow core's straight from its ports, so the cores' port delays and the delay line never reach the compare logic. The three groups are compared in the next cycle under the masks of the interface specification, and the result is registered again. For a main-core output of cycle t:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
   * - t
     - the main core presents, ``u_delay_out`` samples
   * - t + D
     - the shadow core presents the same output, the delay line holds the main core's
   * - t + D + 1
     - both sides registered, groups compared
   * - t + D + 2
     - result registered, epoch filter, event or mismatch to the units

The result is in two parts. What decides an event (the three events, the store flag of a data event, the mismatch and its source code, the record's write enables, GPR index, CSR number, store and trap flags, and the epoch) is one voted register, ``u_cmp.u_event``. The record's six values are encoded in the compare cycle and registered with their check bits, so the golden state stores them without another encoder and one flipped bit there is corrected later like any golden word. The mismatch address is a plain register, used only for ``MISMATCH_ADDR``.

The epoch filter compares the voted epoch with ``rec_epoch`` after the result register, because the epoch changes at the same edge that loads the result of the cycle in which a rollback source is flagged. The compare does not use ``rec_src_any``, since every unit gates its events itself. When several groups differ in one cycle the lowest code is recorded.

Golden state
------------

The golden state (``rgv_lks_ckpt``) holds 41 words of 39 bits in flip-flops, ``g_word[W].word_q``, in the order of the test access table: x1 to x31, the listed CSRs in restore order, then the next pc. Out of reset every word is zero except mstatus, which holds 0x00001800 with its check bits. The read ports index a 64-entry array whose spare slots read as zero.

An equal retirement event in the run phase with no rollback source in its cycle writes, in the same cycle, the next pc, the GPR of its GPR write, the CSR of a listed CSR write, and on a trap mepc, mcause and mtval from the record's pc, cause and tval words. Every word comes from the compare with its check bits.

minstret and minstreth are incremented from their stored bits, so the decoder is not in the loop from the words through the 64-bit adder and encoder back to the words. Both sums, with and without this cycle's count, are built from the stored words and the held count and encoded, and the late count of the event only selects between them. The four encoded sums carry the ``keep`` attribute, because synthesis otherwise folds the count back into the carry chain of one shared adder, which puts the rollback gate in front of the 64-bit carry. A decoder checks both words beside it. When either word has a flipped bit in a cycle that needs an update, both words are rewritten corrected without the increment, the correction is counted, and the increment is held in a 2-bit voted count, ``u_ckpt.u_pend``, which is added in the next cycle. A word with two flipped bits is not rewritten, because its corrected value would be wrong. The increments stay held and the scrub or a restore read reports the word. A CSR write of either half stores the written word, and the held increments are added to the 64-bit value first, so the other half gets their carry.

The scrub reads one word every cycle, at its own pointer, and registers the raw word and its index, so every word is read once in 41 cycles. In the next cycle the word is decoded. A single-bit error is written back corrected and counted, and a double-bit error raises ``ckpt_ue``, unless an event or the boot load wrote that word in either cycle, in which case the word read is already replaced.

A restore read registers the raw word selected by ``rec_rd_idx``, and the decoder sits after that register, so ``ckpt_rd_data`` is corrected in the cycle after the read and an upset in the read register is corrected too. A double-bit error in the read word raises ``ckpt_ue`` in that cycle. Restore reads do not count corrections, because the scrub finds the same word later. ``ckpt_npc`` is the corrected next pc, decoded from the word every cycle, and is used only for ``MISMATCH_ADDR``.

Recovery sequencer
------------------

The recovery sequencer (``rgv_lks_rec``) keeps all of its state in one voted register, ``u_rec.u_state``:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 26:25
     - phase, in the ``STATUS.STATE`` codes (0 run, 1 stop, drain or restore, 2 fatal)
   * - 24
     - stop, the first cycle of a rollback
   * - 23
     - boot, the first cycle out of reset
   * - 22:17
     - golden word read in this cycle, 0 to 40
   * - 16
     - a restore write is presented in this cycle
   * - 15:10
     - golden word of that write
   * - 9:8
     - epoch, advanced at every rollback and at the fatal error
   * - 7:4
     - retry count
   * - 3:1
     - fatal cause
   * - 0
     - an I/O read is open

The reset value is the restore phase at word 0 with the boot bit set. A rollback source taken in cycle m sets the restore phase at word 0 with the stop bit, advances the epoch and raises the retry count, saturating at 15. The restore then runs one word a cycle:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Rollback
     - Boot
   * - stop, golden word 0 read
     - m + 1
     - 0
   * - restore writes of x1 to x31 and the listed CSRs
     - m + 2 to m + 41
     - 1 to 40
   * - next pc read
     - m + 41
     - 40
   * - earliest resume
     - m + 42
     - 41
   * - run, first fetch
     - m + 43
     - 42

The next pc is read through the same port as the other words, so an uncorrectable next pc is found before the resume. The resume waits while ``axi_drained`` is low, re-reading the next pc every cycle, and a rollback source or fatal error in its cycle holds it off, so it is always the last cycle of the restart. That puts the store-order check and the uncorrectable-word decoders in front of the ``rs_resume_o`` port, which the synthesis report lists among the longest paths. ``rs_wr_data_o`` and ``rs_pc_o`` are both the corrected restore read, and ``rs_wr_addr_o`` is decoded from the voted write index. With memory answering within 8 cycles the drain ends long before m + 42, so the first fetch comes 43 cycles after the mismatch is flagged.

Any rollback source is taken unless the fatal error is already raised. Taken with the retry count at or above ``RETRY_LIMIT``, or while an I/O read is open (from the cycle ``axi_io_open`` pulses until the next equal retirement event without a source in its cycle), it raises the fatal error instead. ``ckpt_ue`` and ``stb_ue`` raise it too, in the cycle they are found. The fatal error sets the fatal phase and its cause from the next cycle, the lowest code winning, and advances the epoch so that no older event takes effect. An equal retirement event in the run phase without a source in its cycle clears the retry count and closes the I/O read window.

The interrupt lines are registered once and passed to the main core only in the run phase.

Registers
---------

``rgv_lks_regs`` answers every access in its access phase, with ``PREADY`` from a flop that rises in the first cycle after reset. Read data is selected in the access phase from the registers as they are after the previous edge, so a read shows the events up to the previous cycle. An unmapped word, an address that is not a multiple of 4 or a write with ``PSTRB`` other than 4'b1111 gets ``PSLVERR`` and changes nothing. ``CTRL.FORCE`` is a one-cycle pulse, ``regs_force``, in the cycle after the write, and only when ``STATUS.STATE`` is run in the cycle of the write. ``FATAL_INFO`` reads the cause held in the sequencer's voted state. ``CTRL.IO_EN``, ``IO_BASE`` and ``IO_MASK`` are one voted register, ``u_regs.u_io`` (bit 60 ``IO_EN``, 59:30 ``IO_BASE`` bits 31:2, 29:0 ``IO_MASK`` bits 31:2), which drives the AXI manager and, through the top, the ``io_en_o``, ``io_base_o`` and ``io_mask_o`` outputs of both cores. ``RETRY_LIMIT``, ``IRQ_ENABLE``, the counters and the interrupt status are plain registers.

The counter events come late in the cycle, from the recovery decision and the SECDED checks. Every counter therefore keeps its saturated value plus one in a register of its own (``regs_plus_*_q``), and ``CNT_CORRECTED`` also its value plus two, so an event only selects the next value and the adders start from registers. A read still shows the events up to the previous cycle.

Store buffer
------------

The store buffer (``rgv_lks_stb``) holds eight entries in flip-flops. Each entry has a data word of 39 bits and an address word of 41 bits, both in the SECDED code of the interface specification, written by the check-bit encoders in the cycle the store is accepted. Entries are used as a ring: the tail allocates, the head frees on B, and a stop moves the tail back to the oldest discarded entry, so the entries in use always run from the head to the tail in age order.

Entry states and the five ring pointers form one voted register, ``u_state``. Every cycle it is rewritten from the vote with that cycle's changes applied.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 3E+2:3E
     - state of entry E (0 free, 1 pending, 2 confirmed, 3 committed, 4 sent)
   * - 26:24
     - head, the oldest entry in use
   * - 29:27
     - send, the next entry to send
   * - 32:30
     - commit, the next entry to commit
   * - 35:33
     - confirm, the next entry to confirm
   * - 38:36
     - tail, the next entry to allocate
   * - 39
     - the entry at the commit pointer is pending
   * - 40
     - the entry at the commit pointer is confirmed

Walking from the head, the states never rise: sent entries first, then committed, confirmed and pending ones. The pointers mark the boundaries, so a data event with a store confirms the entry at the confirm pointer and a store retirement commits the entry at the commit pointer without a search. A retirement whose entry is neither confirmed nor confirmed in the same cycle raises ``stb_order_err``. That check uses the data event before the ``rec_src_any`` gate, because the gate depends on the check. It reads bits 40:39, which hold the state at the commit pointer as computed for the next cycle, so no pointer multiplexer sits on the path from the store buffer through the recovery unit into the golden state.

An entry is sent when the AXI manager takes it into the AW and W payload registers. The send corrects the entry at the send pointer on the way out, offers it only while it is committed, both words are correctable, fewer than four entries are sent and the fatal error is not raised, and writes any corrected word back in the cycle it is taken. The send and the scrub correct a stored word by inverting the one bit that its syndrome names (``rgv_lks_secded_fix``), so no encoder sits on either write-back path. Every entry also checks its own two words in every cycle, and the send takes the error flags of the entry at its pointer through one-bit multiplexers, so the decoder is not on the paths from the send pointer to the AXI manager, ``stb_ue`` and ``stb_corrected``. Such a correction is counted like one found by the scrub. If both words of one entry are corrected in one take, a single count is made. An uncorrectable word at the send pointer raises ``stb_ue`` in every cycle the entry is committed there, and the send holds it.

The scrub reads one of the 16 words (entry, then data or address) in every cycle. If an allocation or a send write-back writes that word in the same cycle, the scrub register takes the new word instead, so the check in the next cycle can never write an old value back over a new store. The word is registered and checked in the next cycle, which keeps the read multiplexer off the decoder's path. Free entries are skipped. A single-bit error in an entry in use is written back corrected and counted, unless a send write-back of the same entry in that cycle has already done so, and a double-bit error raises ``stb_ue`` in the checking cycle. So every word is read once every 16 cycles and checked one cycle later.

Lookup
~~~~~~

The lookup runs in the first cycle that a read is offered on AR, on the voted AR payload's word address and byte enables. The AXI manager also passes ``axi_lu_older``, the entries that were in use when the read was accepted, with every entry freed since then removed. Only those entries take part, so a store accepted after a load on the same port is never forwarded to it. For each entry we compare the raw address bits and check the address word. An entry whose address word fails its check hits every read. Each entry's distance back from the tail orders the entries by age, so the youngest overlapping entry comes out as a one-hot mask (an overlapping entry with no closer overlapping entry), which selects the cover test and the data word without a serial scan.

The result is registered. Its kind (miss, forward or partial), the overlapping entries, the read's byte enables and a valid bit form the voted register ``u_lookup``, and the youngest entry's raw data word is a plain register beside it, protected by its check bits.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 14
     - a result is presented in this cycle
   * - 13:12
     - kind (0 miss, 1 forward, 2 partial)
   * - 11:4
     - overlapping entries
   * - 3:0
     - byte enables of the read

The data word is corrected after the register and masked to the read's lanes, so the decoder is not in the lookup cycle. A forward whose word is uncorrectable is turned into a partial result with the same overlapping entries in that cycle and raises ``stb_ue``, so the bad word never reaches a core and the read holds until the fatal error stops the pair. The lookup cycle holds the vote, the 30-bit compare, the overlap, the youngest select, the cover test and the result multiplexer. In the synthesis of the top (``make lks-synth``, stage store buffer) it is not the store buffer's worst path, which runs from the send pointer through the send's correction into the scrub register.

The store's request parity (over word address, byte enables and data, even) is checked at the encoder's inputs and reported as ``stb_parity_err``.

AXI manager
-----------

The AXI manager (``rgv_lks_axi``) contains one ``rgv_lks_axi_port`` per core port (``u_fetch`` for ARID 0, ``u_data`` for ARID 1), the voted AR, AW and W payload registers, the voted read tracking and the path parity.

Each port keeps four request slots in acceptance order. A slot is free, waiting for AR, issued, holding (a partial overlap waiting for its entries to be freed) or ready with its response, and it stays in use after its response until the R beat of its last read has arrived. The port is ready while it runs, fewer than four slots are in use, fewer than two wait or hold, the tail slot is free and, for the data port, the store buffer has a free entry. A forwarded load's slot stays in use until its dropped R beat arrives, while a younger store's slot is free as soon as its response has been offered, so slots can become free out of ring order. The tail test then holds the port until that beat has arrived. All of these come from registers, so ``ireq_ready_o`` and ``dreq_ready_o`` do not depend on the request. A store is written into the store buffer in the cycle it is accepted and its slot is ready at once, with zero data.

The AR candidate of a port is its oldest slot that waits or holds. If that slot holds, or is an I/O read not yet allowed, the port has no candidate, so no younger read passes it. A holding slot waits again once its overlapping entries are free and its first read's beat has arrived, so a slot never has two reads on AXI. An I/O read is allowed once its compare event has come in an earlier cycle, every store-buffer entry that was in use at its acceptance has been freed or discarded, and its request parity is good. The event is counted per slot: at acceptance the slot records how many of the port's accepted requests still owe their event, itself included, and every event of the port counts it down. With no slot waiting, a read accepted in this cycle that is not in the I/O window goes straight to AR. Its window check is the only logic between the request port and the AR payload register. No candidate is offered in a cycle with a rollback source, in the stop cycle or after the fatal error, so no read appears on AR for the first time from the first stop cycle on.

AR takes the eligible candidates in turn, starting with the port not taken last, whenever the AR payload register is empty or handing over, and the port's ID has fewer than four reads loaded or outstanding. A load pushes the slot into that ID's in-flight queue, which keeps AR order and one drop flag per read. R beats pop the queue of their ID and mark their slot's read as arrived. A beat is dropped when its flag is set, or when the lookup result of the same read arrives in the same cycle and is not a miss. Otherwise it is written into its slot and offered in the next cycle. A stop frees every slot and sets every drop flag, and ``axi_drained`` is high once both queues are empty. The resume waits for that, so every slot is free again when the ports next accept.

An I/O load goes on AR at the byte address of its lowest enabled byte, with ``ARSIZE`` 0, 1 or 2 for one, two or four enabled bytes, decoded from the voted payload's byte enables and I/O bit. Every other read is a word read.

The response of a port comes from its head slot when it is ready. A forward result for the head slot is offered in the cycle it arrives, which gives the response in the cycle after the lookup. A partial result puts the slot on hold with the overlapping entries.

A committed store is taken when the store buffer offers one and both the AW and W payload registers are empty or handing over. Both then offer it in the next cycle and each holds until accepted. ``RREADY`` and ``BREADY`` follow ``rst_ni``.

Voted registers
~~~~~~~~~~~~~~~

Every register below is an ``rgv_lks_tmr``. Its next value is computed once from the vote, and the logic that reads the state sits after the vote.

.. list-table::
   :header-rows: 1

   * - Register
     - Width
     - Bits
   * - ``u_ar``
     - 38
     - 37 valid, 36 ID, 35 I/O load, 34 request parity, 33:30 byte enables, 29:0 word address
   * - ``u_aw``
     - 31
     - 30 valid, 29:0 word address
   * - ``u_w``
     - 37
     - 36 valid, 35:32 strobes, 31:0 data
   * - ``u_fetch.u_slots``, ``u_data.u_slots``
     - 110
     - slot S in bits 25S+24:25S (24 read on AXI, 23:16 hold mask, 15:8 older entries, 7:4 events owed, 3 I/O, 2:0 state: 0 free, 1 waiting, 2 issued, 3 holding, 4 ready), 103:100 head as a one-hot mask (reset 4'b0001), 105:104 tail, 109:106 events owed by the port
   * - ``u_track``
     - 61
     - ID P in bits 19P+18:19P (18:16 reads on AXI, 15:14 write pointer, 13:12 read pointer, 11:8 drop flags, 7:0 slot of each queue entry, two bits each), then 38 lookup in this cycle, 39 its port, 41:40 its slot, 43:42 its queue entry, 51:44 its older entries, 52 result in this cycle, 53 its port, 55:54 its slot, 57:56 its queue entry, 58 port taken last, 59 first cycle of the AR payload, 60 that payload is an I/O read

Path parity
~~~~~~~~~~~

Request parity is made at the port over the word address and byte enables and travels with the slot into ``u_ar``. Each slot's stored request is checked into a register every cycle, and an I/O read is loaded only while that check passes. Every read's payload is checked again from the vote of ``u_ar`` in its first AR cycle. These request checks are registered into ``axi_parity_err``, together with ``stb_parity_err``.

Response parity is made at R over data and error, and over the corrected word for a forward result that is stored. Each slot's response register (``g_slot[S].rsp_q``: bit 33 parity, bit 32 error, bits 31:0 data) drives the core port through the head select. Every slot's register is checked beside that select, and the head slot's flag, picked by the one-hot head, raises ``axi_parity_err`` in the cycle the word is offered, so the rollback starts before the word is used. A slot's response register takes every lookup result of its read, since only a forward makes the slot ready, which keeps the uncorrectable check of the forwarded word off its load. A forward result offered in the cycle it arrives comes straight from the store buffer's decoder, with no register after the check bits.

Timing
~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Cycle
   * - read offered on AR
     - a + 1 after acceptance in cycle a, unless older reads or the other port go first
   * - lookup result, forwarded response
     - the cycle after the lookup, a + 2 at the earliest
   * - response from R
     - r + 1 after the R beat in cycle r
   * - store response
     - a + 1
   * - I/O read on AR
     - e + 2 at the earliest after its compare event in cycle e
   * - ``axi_io_open``
     - the I/O read's first cycle on AR

The unit test of the store buffer checks the lookup result in the cycle after the lookup. The other rows are left to the top-level tests.

Upsets in the memory side
-------------------------

.. list-table::
   :header-rows: 1

   * - State
     - One upset
     - Test
   * - store-buffer data word
     - corrected by the scrub within 17 cycles, by the send or by forwarding. Two flipped bits raise the fatal error (store-buffer word), and the entry is neither forwarded nor sent
     - ``test_scrub_corrects_data``, ``test_scrub_every_cycle``, ``test_double_error``, ``test_uncorrectable_not_forwarded`` (``make lks-test-unit-stb``)
   * - store-buffer address word
     - the entry overlaps every read partly until the scrub or the send corrects it
     - ``test_upset_address_is_partial``, ``test_send_corrects_address`` (``make lks-test-unit-stb``)
   * - one copy of ``u_stb.u_state`` or ``u_stb.u_lookup``
     - outvoted in the cycle it appears, repaired at the next edge
     - ``test_state_copy_upset``, ``test_lookup_copy_upset`` (``make lks-test-unit-stb``)
   * - lookup data register (``u_stb.lu_word_q``)
     - corrected by the decoder on the way to the core port. Two flipped bits turn the forward into a partial result and raise the fatal error
     - ``test_uncorrectable_not_forwarded`` flips the entry, not the register
   * - one copy of ``u_axi.u_ar``, ``u_aw`` or ``u_w``
     - outvoted, the port keeps its payload
     - top-level upset tests (not run for this note)
   * - one copy of ``u_axi.u_fetch.u_slots``, ``u_axi.u_data.u_slots`` or ``u_axi.u_track`` (slot states, owed events, older and hold masks, reads on AXI, in-flight queues with their drop flags, lookup and result stages)
     - outvoted, repaired at the next edge
     - none at the unit level. The deposit names are in the test access table of the interface specification
   * - slot request word (address, byte enables)
     - parity error, rollback with code 5: before AR for an I/O read, in the first AR cycle for any other
     - none yet
   * - slot response word (``g_slot[S].rsp_q``)
     - parity error in the cycle it is offered, rollback with code 5
     - none yet
   * - scrub position, scrub word register
     - the scrub visits words in another order, or corrects the word it read. Writing a word into another entry needs a second upset in the word read
     - none
   * - registered parity checks (per-slot request check, ``parity_err_q``)
     - not caught: a rollback that was not needed, or one check missed for one cycle
     - known weakness
   * - the decoder and lane mask between ``u_stb.lu_word_q`` and the core port
     - no state to upset. A transient in that logic reaches both cores alike
     - known weakness, outside the single-upset model

Upsets in the control side
--------------------------

.. list-table::
   :header-rows: 1

   * - State
     - One upset
     - Test
   * - golden word (``u_ckpt.g_word[W].word_q``)
     - corrected by the scrub and counted, or corrected on the restore read; two flipped bits in one word raise the fatal error (golden word)
     - ``golden_single_bit``, ``golden_single_bit_restored``, ``golden_double_bit`` (``make lks-test-top-upsets``)
   * - one copy of ``u_rec.u_state``
     - outvoted in the cycle it appears, repaired at the next edge
     - ``voted_copy_upset`` (``make lks-test-top-upsets``)
   * - one copy of ``u_ckpt.u_pend`` or ``u_cmp.u_event``
     - outvoted, repaired at the next edge
     - none yet
   * - compare values with check bits (``cmp_*_word_q``)
     - written into the golden state with one flipped bit, corrected there like a golden word
     - none
   * - restore read register (``ckpt_rd_word_q``)
     - corrected by the decoder after it
     - none
   * - minstret words during an increment
     - both words rewritten corrected, the increment added one cycle later
     - none
   * - delay lines, compare input registers, mismatch address
     - a difference that is flagged as a mismatch and rolled back, or a wrong ``MISMATCH_ADDR``. The epoch and handshake copies are outvoted
     - ``output_corrupted`` in ``make lks-test-top-recovery`` corrupts a core output for one cycle, which reaches the same registers
   * - core reset chain (``u_rstdly``)
     - the shadow core is reset for one cycle in mid-run. Its outputs differ and the pair rolls back, but its mcycle now differs from the main core's, so a program that reads mcycle rolls back until the retry limit raises the fatal error
     - none
   * - golden scrub pointer, index and word copy
     - the scrub visits words in another order, or writes back the word it read with one spurious count
     - none
   * - interrupt line register (``rec_irq_q``)
     - not caught: both cores see a one-cycle interrupt level that the inputs did not have, and may take it
     - known weakness
   * - one copy of ``u_regs.u_io`` (I/O window)
     - outvoted, repaired at the next edge
     - none yet
   * - ``RETRY_LIMIT`` and ``IRQ_ENABLE``
     - not caught: a changed limit changes when the fatal error is raised, a changed enable masks or raises ``irq_o``
     - known weakness
   * - counters and their next values (``regs_plus_*_q``), interrupt status, last mismatch and bus error registers
     - not caught: a wrong value is read by software, or a counter takes a wrong value at its next event
     - known weakness
