Lockstep controller interface specification
===========================================

The lockstep controller (``rgv_lks_top``) runs two identical RV32IM scalar cores as one. The main core's requests reach memory. The shadow core receives exactly the main core's inputs D = 2 cycles later, and its outputs are only compared with the main core's. When the two differ, the controller discards what the pair did since the last instruction that both retired identically, restores both cores from its own protected copy of the architectural state (the golden state), and lets them run again. No store of an instruction that did not retire identically in both cores ever reaches memory.

The block has one clock, shared with the cores, and one active-low asynchronous reset, which also resets the cores. It is usable without Raglan-VPU. This document specifies what is seen at its ports and registers, fully enough to build a testbench and a reference model from it alone, and the contract that a core must meet to be paired.

Ports
-----

Clock, reset and events
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk_i``
     - in
     - 1
     - clock, rising edge
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low, released synchronously to ``clk_i`` by the integrator
   * - ``boot_addr_i``
     - in
     - 32
     - next pc of the reset checkpoint, a multiple of 4. Sampled in the first cycle after reset release
   * - ``irq_external_i``, ``irq_timer_i``, ``irq_software_i``
     - in
     - 1 each
     - machine external, timer and software interrupt lines, level-sensitive
   * - ``main_rst_no``
     - out
     - 1
     - reset of the main core, low while ``rst_ni`` is low
   * - ``shadow_rst_no``
     - out
     - 1
     - reset of the shadow core, low while ``rst_ni`` is low and for D further rising edges of ``clk_i``
   * - ``irq_o``
     - out
     - 1
     - interrupt, high while any bit is set in both ``IRQ_STATUS`` and ``IRQ_ENABLE``
   * - ``fatal_o``
     - out
     - 1
     - fatal error, held until reset

Core ports
~~~~~~~~~~

Each core has the ports below. The main core's carry the prefix ``main_`` and the shadow core's the prefix ``shadow_``, with identical names after it. Directions are those of the controller.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``ireq_valid_i``
     - in
     - 1
     - instruction fetch request
   * - ``ireq_ready_o``
     - out
     - 1
     - the controller accepts the fetch request
   * - ``ireq_addr_i``
     - in
     - 32
     - fetch address, a multiple of 4
   * - ``irsp_valid_o``
     - out
     - 1
     - fetch response, one cycle, never refused
   * - ``irsp_data_o``
     - out
     - 32
     - instruction word
   * - ``irsp_err_o``
     - out
     - 1
     - the fetch failed (bus error)
   * - ``dreq_valid_i``
     - in
     - 1
     - data request
   * - ``dreq_ready_o``
     - out
     - 1
     - the controller accepts the data request
   * - ``dreq_addr_i``
     - in
     - 32
     - address, a multiple of 4
   * - ``dreq_we_i``
     - in
     - 1
     - store (1) or load (0)
   * - ``dreq_be_i``
     - in
     - 4
     - byte enables, not zero, for loads and stores
   * - ``dreq_wdata_i``
     - in
     - 32
     - store data, bytes placed at their lanes of the word
   * - ``drsp_valid_o``
     - out
     - 1
     - data response, one cycle, never refused
   * - ``drsp_data_o``
     - out
     - 32
     - load data, the whole word; zero for a store
   * - ``drsp_err_o``
     - out
     - 1
     - the load failed (bus error); always low for a store
   * - ``rt_valid_i``
     - in
     - 1
     - a retirement record
   * - ``rt_pc_i``
     - in
     - 32
     - pc of the retired instruction; for an interrupt, the pc at which it was taken
   * - ``rt_insn_i``
     - in
     - 32
     - instruction word; zero for an interrupt or an instruction fetch fault
   * - ``rt_npc_i``
     - in
     - 32
     - pc of the next instruction to execute
   * - ``rt_rd_we_i``, ``rt_rd_idx_i``, ``rt_rd_val_i``
     - in
     - 1, 5, 32
     - GPR write. ``rt_rd_idx_i`` is not zero when ``rt_rd_we_i`` is high
   * - ``rt_csr_we_i``, ``rt_csr_addr_i``, ``rt_csr_val_i``
     - in
     - 1, 12, 32
     - CSR write, the value the CSR holds after the instruction
   * - ``rt_store_i``
     - in
     - 1
     - the retired instruction is a store
   * - ``rt_trap_i``
     - in
     - 1
     - the record is a trap (exception or interrupt), not a retired instruction
   * - ``rt_cause_i``, ``rt_tval_i``
     - in
     - 32 each
     - mcause and mtval of a trap record
   * - ``irq_external_o``, ``irq_timer_o``, ``irq_software_o``
     - out
     - 1 each
     - interrupt lines of the core
   * - ``rs_restart_o``
     - out
     - 1
     - restart: the core drops its pipeline and outstanding requests and waits
   * - ``rs_wr_valid_o``
     - out
     - 1
     - a restore write
   * - ``rs_wr_csr_o``
     - out
     - 1
     - the restore write is a CSR (1) or a GPR (0)
   * - ``rs_wr_addr_o``
     - out
     - 12
     - CSR address, or the GPR index in bits 4:0
   * - ``rs_wr_data_o``
     - out
     - 32
     - value written
   * - ``rs_resume_o``
     - out
     - 1
     - resume at ``rs_pc_o``
   * - ``rs_pc_o``
     - out
     - 32
     - resume pc
   * - ``io_en_o``, ``io_base_o``, ``io_mask_o``
     - out
     - 1, 32, 32
     - the I/O window: ``CTRL.IO_EN``, ``IO_BASE`` and ``IO_MASK`` as the registers hold them

The shadow core's outputs of the controller are the main core's outputs delayed by D cycles, every bit of them. The shadow core's inputs to the controller are only compared.

AXI4 manager
~~~~~~~~~~~~

The AXI4 manager uses the names of the AXI4 specification with the prefix ``m_axi_``: ``awid``, ``awaddr``, ``awlen``, ``awsize``, ``awburst``, ``awprot``, ``awvalid``, ``awready``, ``wdata``, ``wstrb``, ``wlast``, ``wvalid``, ``wready``, ``bid``, ``bresp``, ``bvalid``, ``bready``, ``arid``, ``araddr``, ``arlen``, ``arsize``, ``arburst``, ``arprot``, ``arvalid``, ``arready``, ``rid``, ``rdata``, ``rresp``, ``rlast``, ``rvalid`` and ``rready``. Data is 32 bits, addresses 32 bits and IDs 1 bit.

Every transaction is a single beat: ``AxLEN`` 0, ``AxBURST`` INCR and ``WLAST`` high. Fetches, loads of memory and every write use ``AxSIZE`` 2 and a word-aligned address. An I/O load uses the address of its lowest enabled byte and ``ARSIZE`` 0, 1 or 2 for one, two or four enabled bytes, because a device register may have a side effect on a read of its neighbours. Fetches use ARID 0 and ``ARPROT`` 3'b100. Loads use ARID 1 and ``ARPROT`` 3'b000. Writes use AWID 0 and ``AWPROT`` 3'b000, and ``WSTRB`` is the store's byte enables. Up to 8 reads (at most 4 of each ID) and 4 writes are outstanding. ``RREADY`` and ``BREADY`` are high in every cycle out of reset. ``SLVERR`` and ``DECERR`` are both bus errors.

APB4 subordinate
~~~~~~~~~~~~~~~~

The register port uses the APB4 names with the prefix ``s_apb_``: ``psel``, ``penable``, ``pwrite``, ``paddr`` (12 bits), ``pwdata`` (32 bits), ``pstrb`` (4 bits), ``pprot`` (3 bits, ignored), ``pready``, ``prdata`` (32 bits) and ``pslverr``. ``PREADY`` is low in the first cycle after reset release (cycle 0, as under Boot) and high from cycle 1, so every access takes two cycles, also one started in cycle 0. An access to an address that is not in the register map, or a write with ``PSTRB`` other than 4'b1111, gets ``PSLVERR`` and changes nothing. A write to a read-only register is ignored without an error.

Core contract
-------------

A core can be paired if it meets every rule below. The testbench's core model is built to them.

Requests and responses:

- Both ports use valid/ready requests. Once ``valid`` is raised, the request stays stable until it is accepted, unless ``rs_restart_o`` rises. A request is accepted in a cycle in which ``valid`` and ``ready`` are high at the rising edge.
- At most four requests are outstanding per port, counted from acceptance to response. Responses come in the order of the requests on each port, and the core takes a response in the cycle it is offered.
- Every data request address and every fetch address is a multiple of 4. The core places store bytes at their lanes and raises the byte enables of the bytes it loads or stores, a naturally aligned group of one, two or four bytes. A misaligned access traps in the core and makes no request.
- A load or fetch request may be speculative, except one of the I/O window, which the core knows from its ``io_en_o``, ``io_base_o`` and ``io_mask_o`` inputs in the cycle it presents the request. The core presents an I/O request only once the record of every older instruction has been presented in an earlier cycle, and the next record it presents is that of the I/O request's own instruction, a retirement or a trap.
- Data requests are presented in program order, so a load is presented only once the store requests of every older store have been accepted.
- A store request is issued only for an instruction that will retire. The k-th store request belongs to the k-th retirement record with ``rt_store_i`` set, and is accepted no later than the cycle in which that record is presented.

Retirement:

- At most one record a cycle. A retired instruction presents its pc, word, next pc, and its GPR and CSR writes. A load retires after its response.
- A trap record (``rt_trap_i`` high) presents ``rt_pc_i`` as the new mepc, ``rt_cause_i`` and ``rt_tval_i`` as the new mcause and mtval, ``rt_npc_i`` as the handler address, and the new mstatus as its CSR write (``rt_csr_we_i`` high, ``rt_csr_addr_i`` 0x300). It has no GPR write and is not counted by minstret.
- ``mret`` retires with its new mstatus as its CSR write. A CSR instruction reports the value the CSR holds after it, and no CSR write if it does not write one. Other implicit CSR changes are not allowed.
- Only these CSRs are writable and keep state (the listed CSRs): mstatus (0x300), mie (0x304), mtvec (0x305), mscratch (0x340), mepc (0x341), mcause (0x342), mtval (0x343), minstret (0xB02) and minstreth (0xB82). mcycle and mcycleh (0xB00, 0xB80) count every clock cycle out of reset, are read-only to software and are never restored. mip reflects the interrupt inputs. Other CSRs are constants.
- minstret counts retired instructions. A retirement that writes minstret or minstreth sets that half to the value written and is itself not counted.

Reset: while its reset is low, the core drives ``ireq_valid_i``, ``dreq_valid_i`` and ``rt_valid_i`` low.

Interrupts: the core samples its three interrupt inputs as level-sensitive lines into mip and takes an interrupt only at an instruction boundary, before issuing any request of the next instruction.

Restore:

- In every cycle in which ``rs_restart_o`` is high, the core drives ``ireq_valid_i``, ``dreq_valid_i`` and ``rt_valid_i`` low, also in the first such cycle, and forgets every outstanding request. It takes no response while ``rs_restart_o`` is high, and the controller offers none.
- A restore write (``rs_wr_valid_o``) comes only while ``rs_restart_o`` is high and sets a GPR or a listed CSR at the clock edge.
- ``rs_resume_o`` is high for one cycle, the last cycle in which ``rs_restart_o`` is high. The core presents its first fetch of ``rs_pc_o`` in the next cycle, or later if it is stalled by ``ireq_ready_o``.
- A restart followed by the writes of x1 to x31 and the listed CSRs and a resume makes the core behave exactly as it did from that point. Nothing else of the core's state may matter.

The shadow core sees every one of these signals D cycles after the main core, so it meets the same rules D cycles later.

Time shift and comparison
-------------------------

The main core's inputs from the controller reach the shadow core D = 2 cycles later, every bit of them: request ready, responses, interrupt lines and the restore interface. The main core's interrupt outputs are the interrupt inputs registered, so they follow them one cycle later, while the controller is running, and are low otherwise. The shadow core's reset is released D cycles after the main core's, so the shadow is a delayed copy of the main core from its first cycle, and mcycle agrees at equal points of execution.

The outputs of a core form three groups. Valid bits are compared always, and payloads only where the table says so.

.. list-table::
   :header-rows: 1

   * - Group
     - Compared
   * - fetch
     - ``ireq_valid_i``; ``ireq_addr_i`` when valid
   * - data
     - ``dreq_valid_i``; ``dreq_addr_i``, ``dreq_we_i`` and ``dreq_be_i`` when valid; ``dreq_wdata_i`` when valid and ``dreq_we_i`` is high
   * - retirement
     - ``rt_valid_i``; when valid, ``rt_pc_i``, ``rt_insn_i``, ``rt_npc_i``, ``rt_rd_we_i``, ``rt_csr_we_i``, ``rt_store_i`` and ``rt_trap_i``; ``rt_rd_idx_i`` and ``rt_rd_val_i`` when ``rt_rd_we_i`` is high; ``rt_csr_addr_i`` and ``rt_csr_val_i`` when ``rt_csr_we_i`` is high; ``rt_cause_i`` and ``rt_tval_i`` when ``rt_trap_i`` is high

A difference that the main core presents in cycle t is flagged as a mismatch in cycle t + D + 2. The result of the compare of cycle t (a mismatch, or the equal retirement, store request or I/O request that it confirms) is called an event of cycle t + D + 2.

Every compared output belongs to an epoch, a 2-bit count that advances at each restart. From the cycle in which a mismatch is flagged, no event of an older epoch takes effect: it writes no golden state, confirms or commits no store, releases no I/O request and raises no further mismatch. An event other than a mismatch takes effect only while the controller is running, and no event of a cycle in which any rollback source (see Recovery) is flagged takes effect. So a stale event can never count again after two restarts close together. Detection stays armed for the new epoch, including during the restore. A mismatch of an older epoch can be seen again only after four restarts within D + 2 cycles, and then causes a rollback that was not needed.

Golden state
------------

The golden state is the architectural state after the last instruction that both cores retired identically: x1 to x31, the listed CSRs and the next pc. Every word is held with 7 check bits (see Upset protection).

An equal retirement event of the current epoch updates it, so the golden state of cycle c + 1 includes every equal retirement event up to cycle c:

- the next pc becomes ``rt_npc_i``;
- a GPR write sets its register;
- a CSR write sets its CSR if it is a listed CSR and is otherwise ignored;
- a record that is not a trap and writes neither minstret nor minstreth increments the 64-bit minstret;
- a trap record also sets mepc to ``rt_pc_i``, mcause to ``rt_cause_i`` and mtval to ``rt_tval_i``.

The one exception is minstret after a corrected upset. An increment that finds a single-bit error in minstret or minstreth rewrites both words corrected and adds the increment one cycle later, so the count can lag by one for one cycle. A held increment is added before any write of the next cycle and is never blocked by a rollback source, because its event has already taken effect.

The reset checkpoint is the golden state after reset: every GPR zero, mstatus 0x00001800, every other listed CSR zero, and the next pc ``boot_addr_i``.

Memory side
-----------

Reads
~~~~~

Fetches and loads of addresses outside the I/O window are performed for the main core at once, because they have no side effect. The shadow core's matching request is only compared.

- Each port holds its requests in four slots taken in turn, and accepts a request while the next slot in turn is free, it has fewer than two requests waiting for AR, and the controller is running. The data port also needs a free store-buffer entry, whatever the request. A request is outstanding from its acceptance until its response has been offered and, for a read, its R beat has arrived, and a slot is free once the request that last used it is no longer outstanding. So no more than four reads of one ID are ever on AXI, and a forwarded read whose dropped R beat is late holds back the port's next request once the slots come round to it, even with fewer than four outstanding. A read held after a partial overlap counts as waiting for AR from the cycle after its lookup result. ``ireq_ready_o`` and ``dreq_ready_o`` depend only on the controller's state.
- A request accepted in cycle a is offered on AR from cycle a + 1. When both ports have a request waiting, AR takes them in turn, starting with the port that was not taken last. Requests of one port go on AR for the first time in the order accepted. A read offered again after a partial overlap may go on AR before or after younger reads of its port.
- The response to a read whose data comes from memory is offered in the cycle after its R beat is accepted, with ``RDATA`` as data and the bus error as ``err``, once every older response of its port has been offered. Otherwise it waits for them and follows the last in the next cycle.

Store buffer
~~~~~~~~~~~~

Stores go into an 8-entry store buffer in the order accepted, one entry per store. A store is accepted while the buffer has a free entry and the controller is running, and gets its response in the cycle after acceptance or in the cycle after every older response of the data port has been offered, whichever is later. An entry moves through these states:

.. list-table::
   :header-rows: 1

   * - State
     - Entered when
   * - pending
     - the main core's store request is accepted
   * - confirmed
     - the shadow's store request compared equal (the data event of the store, D + 2 cycles after acceptance, which confirms the oldest pending entry)
   * - committed
     - the equal retirement event of its store instruction (the k-th record with ``rt_store_i`` set in the current epoch, for the k-th entry not yet committed)
   * - sent
     - it was taken into the AW and W payload registers, which offer it until both transfers are accepted
   * - freed
     - its B response arrived

An entry becomes confirmed at the data event of its store and committed at its retirement event. Both may happen in the same cycle. A retirement event with ``rt_store_i`` set whose entry is neither confirmed nor confirmed in the same cycle, or that has no entry, is flagged as a store-order mismatch in the cycle of that event, so the event itself takes no effect.

Committed entries are sent oldest first, one a cycle at most, with AW and W of a store offered in the same cycle and each held until accepted. Up to 4 sent entries wait for their B response. The B responses arrive in order, and each frees the oldest sent entry. A bus error on B comes after its instruction retired, so it is reported as an imprecise bus error: ``BUS_ERROR_ADDR`` and ``BUS_ERROR_INFO`` are written, ``CNT_BUS_ERROR`` counts it and ``IRQ_STATUS.BUS_ERROR`` is set. It does not roll back.

A rollback discards every pending and confirmed entry and keeps the committed and sent ones, which drain normally. So every store that reaches memory belongs to an equal retirement, is written exactly once and in program order, and is never taken back.

Forwarding
~~~~~~~~~~

Every fetch and every load of the main core looks up the store buffer in the first cycle its read is offered on AR, whatever the state of the entries, and the result holds while the read waits for ARREADY. A fetch looks up with byte enables 4'b1111. Only entries allocated before the read was accepted take part, so a younger store of the same port is never seen. The entries that overlap the read are those of them whose word address is equal and whose byte enables share a byte with it. Then:

- no overlap: the data comes from memory;
- the youngest overlapping entry has every byte of the read: the response is offered with that entry's bytes, corrected by its check bits, in the read's lanes and zero in the others, without error, in the cycle after the lookup (two cycles after acceptance when the read goes on AR at once), once every older response of its port has been offered, and the R beat is dropped when it arrives;
- otherwise (a partial overlap): the R beat is dropped when it arrives, and the read is offered on AR again once that beat has arrived and every entry that overlapped it has been freed or discarded, and looked up again then.

An entry whose stored address word does not pass its check in the lookup cycle counts as a partial overlap of every read, whatever its address, until the scrub has corrected it. So an upset address can delay a read but never hide a store. An entry whose data word has an uncorrectable error is never forwarded: it counts as a partial overlap too, and the fatal error follows.

A fetch looks up like a load, so code that the core has stored is fetched correctly after its FENCE.I.

I/O window
----------

Addresses a with ``(a & IO_MASK) == (IO_BASE & IO_MASK)`` are in the I/O window while ``CTRL.IO_EN`` is set. After reset the window is empty. The controller decides whether a request is in the window with the register values of its acceptance cycle, which are the values the main core sees on ``io_en_o``, ``io_base_o`` and ``io_mask_o`` in that cycle. A register write changes them from the cycle after its access phase. An access there may have a side effect, so it is never performed on the main core's word alone:

- An I/O load or fetch is offered on AR no earlier than the cycle after its own data or fetch event (the shadow's matching request compared equal), and only once every store-buffer entry allocated before it was accepted has been freed. It looks up nothing, and its response is the R beat as for a read from memory.
- An I/O store is a store-buffer entry like any other and is performed when committed.
- Requests of a port go on AR for the first time in the order accepted (see Reads), so an I/O request holds the younger requests of its port.

A rollback must never make an I/O read happen twice. The I/O read of a request is open from the first cycle in which it is offered on AR, because ARVALID cannot be taken back once raised, until the first equal retirement event of the current epoch in a later cycle. A mismatch flagged while an I/O read is open is not rolled back: the controller stops both cores and raises the fatal error with cause I/O read lost. Because the core issues the I/O request only once every older record has been presented, and the I/O request's data event precedes its AR, the retirement event that closes the window is the I/O instruction's own, so the window lasts L + 1 + r + D + 2 cycles, where L is the memory's latency from the first cycle the read is offered on AR to R and r is the core's delay from the response to the retirement.

Recovery
--------

These start a rollback, in the cycle after they are flagged:

.. list-table::
   :header-rows: 1

   * - Source
     - Code
     - Flagged when
   * - fetch mismatch
     - 1
     - fetch groups differ
   * - data mismatch
     - 2
     - data groups differ
   * - retirement mismatch
     - 3
     - retirement groups differ
   * - store order
     - 4
     - a store retirement event finds no confirmed entry
   * - path parity
     - 5
     - a parity error in the main core's request path or in a word offered to the main core (see Upset protection)
   * - forced
     - 6
     - in the cycle after software wrote 1 to ``CTRL.FORCE`` while the controller was running

The rollback runs these steps. Cycle m is the cycle in which the mismatch is flagged.

1. Stop, from cycle m + 1: ``ireq_ready_o`` and ``dreq_ready_o`` are low, the interrupt outputs are low, ``rs_restart_o`` is high, and every pending and confirmed store entry is gone. No read is offered on AR for the first time from cycle m + 1. Requests not yet offered are discarded, and so are responses not yet offered. A read already offered on AR stays offered until it is accepted, because ARVALID cannot be taken back, and is then dropped like the reads of step 2. A ``STATUS`` read in cycle m + 1 already shows the rollback in ``STATE`` and ``RETRY`` but still counts the discarded entries in ``STB_USED``.
2. Drain: every read already accepted on AR is counted and its R beat dropped when it arrives. Committed and sent stores keep draining.
3. Restore, alongside the drain: restore writes of x1 to x31 in increasing order, then mstatus, mie, mtvec, mscratch, mepc, mcause, mtval, minstret and minstreth, one a cycle in cycles m + 2 to m + 41, from the golden state.
4. Resume: in cycle m + 42, or in the cycle after the last dropped R beat is accepted if that is later, ``rs_resume_o`` is high with ``rs_pc_o`` the golden next pc. A rollback source or the fatal error flagged in that cycle holds the resume off and wins. The controller runs again from the next cycle, when the ports accept requests and the interrupt outputs follow the inputs.

With memory answering within 8 cycles, the main core's first fetch after the restore is presented at most 64 cycles after the mismatch is flagged. A mismatch in any step starts the sequence again from step 1 with a new epoch.

The retry count is the number of rollbacks since the last equal retirement event. A rollback source flagged when the count is equal to or above ``RETRY_LIMIT`` does not roll back, so lowering the limit below the count takes effect at the next source. Instead both cores stay in restart, the fatal error is raised with cause retry limit, and only a reset ends it. With the reset value 3, the fourth rollback in a row without progress is fatal.

The fatal error
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Cause
     - Code
     - Raised when
   * - retry limit
     - 1
     - a rollback source is flagged with the retry count at or above ``RETRY_LIMIT``
   * - golden word
     - 2
     - a golden word with an uncorrectable error is found by the scrub or a restore read
   * - store-buffer word
     - 3
     - a store-buffer word with an uncorrectable error is found by the scrub, by the send or in a forwarded word
   * - I/O read lost
     - 4
     - a rollback source is flagged while an I/O read is open

The fatal error is raised in the cycle in which its cause is found, and from the next cycle ``fatal_o`` is high, ``rs_restart_o`` is high to both cores, the core ports accept nothing and offer no response, and no store is sent. Stores already sent complete on AXI. A read already offered on AR, or taken for AR in the cycle in which the fatal error is raised (and so first offered in the next cycle), stays offered until it is accepted, and its R beat is dropped. ``FATAL_INFO`` holds the cause and ``IRQ_STATUS.FATAL`` is set. An uncorrectable word is never handed to AW, W or a core port: the send holds its entry, and a lookup counts it as a partial overlap.

Boot
~~~~

After reset the controller restores the reset checkpoint as in a rollback, starting in the first cycle after ``rst_ni`` rises (cycle 0): the cores are held in restart, the restore writes follow in cycles 1 to 40, and ``rs_resume_o`` starts both cores at ``boot_addr_i`` in cycle 41. The boot restore does not count as a rollback.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Load or fetch of a word with a pending, confirmed, committed or sent entry that covers it
     - forwarded from the youngest such entry
   * - Load or fetch of a word with a partial overlap
     - re-read once the overlapping entries are gone
   * - Load and a store to the same word accepted in one cycle on the same port
     - cannot happen (one request a cycle per port)
   * - Load accepted in the cycle a store to its word is sent
     - the lookup still sees the entry (sent state), so the load forwards
   * - Load accepted in the cycle the entry it hits is freed
     - the lookup in the next cycle no longer sees it, and the data comes from memory, which already holds the store
   * - I/O load with older stores in the buffer
     - waits until every entry allocated before it was accepted is freed, and for the cycle after its data event. Younger stores do not hold it
   * - Fetch and a store to its word accepted in one cycle on the two ports
     - the fetch does not see the store, whose entry was not allocated before it
   * - I/O load when a rollback starts before it is offered on AR
     - discarded with the other waiting requests, never performed
   * - Mismatch while an I/O read is open
     - fatal error, cause I/O read lost
   * - Mismatch flagged in the cycle of a store's confirm or commit
     - the confirm or commit does not take effect, and the entry is discarded
   * - Mismatch during stop, drain or restore
     - the sequence starts again from stop with a new epoch, and the retry count rises
   * - B response with a bus error
     - the entry is freed, the error reported, no rollback
   * - R response with a bus error on a dropped read
     - dropped, not reported
   * - Forced mismatch while not running
     - ignored
   * - Reset in mid-traffic
     - every accepted request and store entry is abandoned, both cores are reset, the golden state returns to the reset checkpoint. Transactions outstanding on AXI at reset are abandoned, so the memory system must be reset with the block

Registers
---------

Registers are 32 bits wide at word addresses. Fields not listed read as zero and ignore writes.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4C4B5301
     - block identifier
   * - 0x004
     - ``CTRL``
     - RW
     - 0
     - bit 0 ``FORCE``: write 1 to request a forced mismatch, reads 0. Bit 1 ``IO_EN``: the I/O window is enabled
   * - 0x008
     - ``STATUS``
     - RO
     - 0x00000001
     - bits 1:0 ``STATE`` (0 run, 1 stop, drain or restore, 2 fatal). Bits 7:4 ``RETRY`` (retry count). Bits 11:8 ``STB_USED`` (store-buffer entries in use, 0 to 8)
   * - 0x00C
     - ``RETRY_LIMIT``
     - RW
     - 3
     - bits 3:0
   * - 0x010
     - ``IO_BASE``
     - RW
     - 0
     - I/O window base, bits 31:2
   * - 0x014
     - ``IO_MASK``
     - RW
     - 0
     - I/O window mask, bits 31:2
   * - 0x018
     - ``IRQ_STATUS``
     - W1C
     - 0
     - bit 0 ``ROLLBACK``, bit 1 ``CORRECTED``, bit 2 ``BUS_ERROR``, bit 3 ``FATAL``
   * - 0x01C
     - ``IRQ_ENABLE``
     - RW
     - 0
     - bits 3:0, as ``IRQ_STATUS``
   * - 0x020
     - ``CNT_FETCH``
     - RW0
     - 0
     - fetch mismatches
   * - 0x024
     - ``CNT_DATA``
     - RW0
     - 0
     - data mismatches
   * - 0x028
     - ``CNT_RETIRE``
     - RW0
     - 0
     - retirement mismatches, store order included
   * - 0x02C
     - ``CNT_ROLLBACK``
     - RW0
     - 0
     - rollbacks started, every source included
   * - 0x030
     - ``CNT_CORRECTED``
     - RW0
     - 0
     - single-bit errors corrected in the golden state and the store buffer
   * - 0x034
     - ``CNT_BUS_ERROR``
     - RW0
     - 0
     - bus errors on B
   * - 0x038
     - ``MISMATCH_ADDR``
     - RO
     - 0
     - address of the last rollback source: for code 1 or 2 the fetch or data address that the main core presented in the compared cycle (also when its valid bit was low), for code 3 or 4 the retired pc, for code 5 or 6 the golden next pc
   * - 0x03C
     - ``MISMATCH_INFO``
     - RO
     - 0
     - bits 2:0 source code of the last rollback source
   * - 0x040
     - ``BUS_ERROR_ADDR``
     - RO
     - 0
     - address of the last store answered with a bus error
   * - 0x044
     - ``BUS_ERROR_INFO``
     - RO
     - 0
     - bits 1:0 its ``BRESP``
   * - 0x048
     - ``FATAL_INFO``
     - RO
     - 0
     - bits 2:0 fatal cause code

RW0 counters saturate at 0xFFFFFFFF, and a write of any value clears them. ``IRQ_STATUS`` bits are set by their events: ``ROLLBACK`` at each rollback start, ``CORRECTED`` at each corrected word, ``BUS_ERROR`` at each B bus error, ``FATAL`` with the fatal error. A write of 1 clears a bit, and an event in the same cycle wins over the clear. A counter event in the cycle of a write to its counter is lost. ``MISMATCH_ADDR`` and ``MISMATCH_INFO`` are written at every rollback start and with the I/O read lost and retry limit causes, and ``FATAL_INFO`` once, with the fatal error. When several rollback sources are flagged in one cycle, the lowest code is the one recorded, and only its counter counts. ``CNT_FETCH``, ``CNT_DATA`` and ``CNT_RETIRE`` count the recorded source at every write of ``MISMATCH_INFO``, so a source that raises the fatal error is counted too. Register reads show the effect of events up to the previous cycle. ``STATUS`` reads 0x00000001 out of reset, because the boot restore is then running.

Reset
-----

The block has one reset domain. While ``rst_ni`` is low every AXI valid output and ``RREADY`` and ``BREADY`` are low, ``PREADY`` is low, both cores are held in reset, and no core request is accepted. ``irq_o`` and ``fatal_o`` are low. After ``rst_ni`` rises the boot restore runs, and the core ports accept requests once the main core has resumed. Reset discards every accepted request, store entry and the golden state.

Upset protection
----------------

The golden state and the store buffer's data and address words carry SECDED check bits. The code is an extended Hamming code over a k-bit data word: positions of the Hamming codeword are numbered from 1, positions 1, 2, 4, 8, 16 and 32 hold check bits c0 to c5, data bits d0 to d(k-1) fill the other positions in increasing order, and check bit ci is the XOR of the data bits whose position has bit i set. The stored word holds the data in bits k-1:0, c5 to c0 in bits k+5:k and, in bit k+6, the XOR of all data and check bits. A golden word and a store-buffer data word have k = 32. A store-buffer address word has k = 34 and holds the word address (address bits 31:2) in bits 29:0 and the byte enables in bits 33:30.

A background scrub in each of the golden state and the store buffer reads one word in every cycle, corrects a single-bit error in place and counts it in ``CNT_CORRECTED``. A word written in the same cycle takes the new value instead. So every golden word is scrubbed at least once every 41 cycles and every store-buffer word once every 16, however busy the block is. A double-bit error raises the fatal error. The golden state's restore reads and the store buffer's send and forwarding correct a single-bit error on the way too. A restore read does not count the correction, because the scrub finds and counts the same word later, while the rewrite of minstret and minstreth described under Golden state counts it. The send also writes the corrected words back and counts the correction, while a forwarded word is corrected without a count. The store buffer's scrub passes over free entries, whose words are rewritten when they are next allocated.

The controller's control state whose upset could release a store early or twice, discard a committed store, or write the golden state from an unmatched record is held in three copies, each voted on every read and rewritten with the vote every cycle: the recovery sequencer's state with its restore position, the epoch, the retry count, the open I/O read, the fatal cause, the count of held-back minstret increments, the store buffer's entry states and pointers, and the AR, AW and W payload registers, which drive the port from their vote. A single upset of one copy is outvoted in the cycle it appears and repaired at the next edge.

Anything that reaches both cores alike before the delay line splits the shadow's copy off can never be caught by the compare, so it is protected:

- The main core's request path from its port to the AR payload and to the store buffer's check-bit encoder carries parity, checked at the far end.
- Every word offered to the main core carries parity from its source to the register that drives the port, and is checked there: response data from R, and a forwarded word that waits for an older response of its port, from the store buffer's corrected word. A parity error is flagged in the cycle the word is offered. A forwarded word offered in the cycle its lookup result arrives is driven from the store buffer's lookup register through the SECDED decoder, and the restore data and resume pc are driven from the golden state's read register in the same way, so such a register holds the word with its check bits and a flipped bit in it is corrected on the way to the port.
- The read path's control state (request slots, lookup results with their overlap masks, read tracking with its drop marks, and the response order) and the I/O window registers (``CTRL.IO_EN``, ``IO_BASE``, ``IO_MASK``) are held in three voted copies.
- The compare's output register is protected: its event bits, and the record's flags and register and CSR indexes, are held in three voted copies, and each value of the record (pc, next pc, GPR value, CSR value, cause, tval) carries its SECDED check bits, made from the main core's side of the compare's input register. The golden state stores the values with these check bits, so a flipped bit of the output register is corrected there like any golden word.

A parity error of any of these is a rollback source (code 5).

The delay lines and the compare's input registers carry no check, because an upset there can only cause a rollback that was not needed.

Test access
-----------

Tests reach internal state through the following hierarchical names below the instance of ``rgv_lks_top``. They are test access only: nothing in normal operation uses them.

.. list-table::
   :header-rows: 1

   * - Name
     - Meaning
   * - ``u_ckpt.g_word[W].word_q``
     - golden word W with its check bits (bits 38:0): W = 0 to 30 the GPRs x1 to x31, 31 to 39 the listed CSRs in restore order, 40 the next pc
   * - ``u_stb.g_entry[E].data_q``, ``u_stb.g_entry[E].addr_q``
     - store-buffer entry E (0 to 7): data word (39 bits) and address word (41 bits)
   * - ``u_stb.u_state.g_copy[C].copy_q``
     - copy C (0 to 2) of the store buffer's voted control state
   * - ``u_rec.u_state.g_copy[C].copy_q``
     - copy C of the recovery sequencer's voted state (sequencer state, restore position, epoch, retry count, fatal cause, open I/O read)
   * - ``u_ckpt.u_pend.g_copy[C].copy_q``
     - copy C of the count of held-back minstret increments (2 bits)
   * - ``u_cmp.u_event.g_copy[C].copy_q``
     - copy C of the compare's voted output (events, mismatch, record flags and indexes, epoch)
   * - ``u_regs.u_io.g_copy[C].copy_q``
     - copy C of the I/O window registers (61 bits: ``IO_EN``, then ``IO_BASE`` and ``IO_MASK`` bits 31:2)
   * - ``u_axi.u_ar.g_copy[C].copy_q``, ``u_axi.u_aw.g_copy[C].copy_q``, ``u_axi.u_w.g_copy[C].copy_q``
     - copy C of the AR, AW and W payload registers
   * - ``u_axi.u_fetch.u_slots.g_copy[C].copy_q``, ``u_axi.u_data.u_slots.g_copy[C].copy_q``
     - copy C of the fetch or data port's voted request slots and response order
   * - ``u_axi.u_track.g_copy[C].copy_q``
     - copy C of the voted read tracking (reads on AXI per ID with their drop marks, the lookup in flight and its result)
   * - ``u_stb.u_lookup.g_copy[C].copy_q``
     - copy C of the store buffer's voted lookup result (kind, overlapping entries, byte enables)
   * - ``u_axi.u_fetch.g_slot[S].rsp_q``, ``u_axi.u_data.g_slot[S].rsp_q``
     - response register of slot S (0 to 3) of the fetch or data port, which drives the core port: bit 33 parity, bit 32 error, bits 31:0 data. One flipped bit is a parity error in the cycle the word is offered
   * - ``u_stb.lu_word_q``
     - the store buffer's lookup data register: the youngest overlapping entry's data word with its check bits (39 bits), which drives a forwarded word offered in the cycle its lookup result arrives. One flipped bit is corrected on the way to the port

The bit layout of each voted register is given in the microarchitecture document. A test that deposits into one copy needs only its width.
