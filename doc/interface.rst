Raglan-VPU interface specification
==================================

Raglan-VPU executes a subset of RVV 1.0 Zve32x for an RV32 scalar core. VLEN is 512 bits and ELEN is 32 bits. SEW 8, 16 and 32 and LMUL 1, 2, 4 and 8 are supported. The block has one clock, shared with the scalar core, and one active-low asynchronous reset.

This document specifies what is seen at the block's ports and vector CSRs. It is written so that a testbench and a reference model can be built from it alone. Instruction semantics are those of the RISC-V "V" Vector Extension, version 1.0, restricted to the subset below. Where RVV 1.0 leaves a choice to the implementation, the choice is given here.

Ports
-----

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
     - asynchronous reset, active low, released synchronously by the integrator
   * - ``issue_valid_i``
     - in
     - 1
     - an instruction is offered
   * - ``issue_ready_o``
     - out
     - 1
     - the block accepts the offered instruction
   * - ``issue_insn_i``
     - in
     - 32
     - instruction word
   * - ``issue_rs1_i``
     - in
     - 32
     - value of the instruction's rs1 register
   * - ``issue_rs2_i``
     - in
     - 32
     - value of the instruction's rs2 register
   * - ``issue_tag_i``
     - in
     - 3
     - tag chosen by the scalar core, echoed in the response
   * - ``resp_valid_o``
     - out
     - 1
     - a response is offered
   * - ``resp_ready_i``
     - in
     - 1
     - the scalar core takes the response
   * - ``resp_tag_o``
     - out
     - 3
     - tag of the instruction
   * - ``resp_trap_o``
     - out
     - 1
     - the instruction trapped
   * - ``resp_data_o``
     - out
     - 32
     - scalar result, or tval when ``resp_trap_o`` is set
   * - ``resp_cause_o``
     - out
     - 5
     - trap cause, zero when ``resp_trap_o`` is clear
   * - ``resp_vstart_o``
     - out
     - 9
     - vstart of the trap, zero when ``resp_trap_o`` is clear
   * - ``busy_o``
     - out
     - 1
     - an accepted instruction has not had its response taken (instructions that a trap discards do not count)
   * - ``m_axi_*``
     - 
     - 
     - AXI4 manager: 4-bit ID, 32-bit address, 128-bit data

An instruction is accepted in a cycle in which ``issue_valid_i`` and ``issue_ready_o`` are both high at the rising edge. A response is taken in a cycle in which ``resp_valid_o`` and ``resp_ready_i`` are both high. The usual valid/ready rules hold on both: once ``issue_valid_i`` is raised, the instruction and its operands stay stable until accepted, and once ``resp_valid_o`` is raised, the response stays stable until taken. ``issue_ready_o`` may depend on nothing but the block's own state, so the scalar core can wait for it before raising ``issue_valid_i``. ``resp_valid_o`` never depends on ``resp_ready_i``. The one exception to the stability rule: once a trap response is offered, the scalar core may withdraw an instruction that it offered and that was not accepted, because that instruction is younger than the trap.

The AXI4 manager uses the signal names of the AXI4 specification with the prefix ``m_axi_``: ``awid``, ``awaddr``, ``awlen``, ``awsize``, ``awburst``, ``awvalid``, ``awready``, ``wdata``, ``wstrb``, ``wlast``, ``wvalid``, ``wready``, ``bid``, ``bresp``, ``bvalid``, ``bready``, ``arid``, ``araddr``, ``arlen``, ``arsize``, ``arburst``, ``arvalid``, ``arready``, ``rid``, ``rdata``, ``rresp``, ``rlast``, ``rvalid`` and ``rready``. Every transaction is a single beat (``AxLEN`` 0, ``AxBURST`` INCR) with ID 0. Up to 8 reads and 8 writes are outstanding. ``SLVERR`` and ``DECERR`` both mark an access fault.

Instructions and operands
-------------------------

The scalar core sends every vector instruction and every Zicsr instruction whose CSR number is one of the vector CSRs. It sends an instruction only once the instruction is non-speculative in the scalar core, so the block has no kill input. ``issue_rs1_i`` and ``issue_rs2_i`` carry the values of the registers named by the instruction's rs1 and rs2 fields, with x0 reading as zero. They are used as follows, and ignored otherwise.

.. list-table::
   :header-rows: 1

   * - Instruction
     - ``issue_rs1_i``
     - ``issue_rs2_i``
   * - ``.vx`` arithmetic, ``vmv.v.x``, ``vmv.s.x``, ``vslideup.vx``, ``vslidedown.vx``
     - scalar operand
     - 
   * - ``vsetvli``, ``vsetvl``
     - AVL
     - new vtype (``vsetvl``)
   * - loads and stores
     - base address
     - byte stride (strided forms)
   * - ``csrrw``, ``csrrs``, ``csrrc``
     - source value
     - 

The scalar core writes the response data to rd for instructions that have a scalar destination (``vset{i}vl{i}``, ``vmv.x.s`` and the CSR instructions). Whether rd is x0 is seen by the block only through the instruction word, which matters for the AVL rules of ``vsetvli`` and ``vsetvl``.

Responses
---------

Every accepted instruction gets exactly one response, and responses come in the order in which instructions were accepted. The one exception is a trap: every instruction accepted after a trapping instruction is discarded and gets no response. ``issue_ready_o`` is low in every cycle in which a trap response is offered, so a trap discards exactly the instructions accepted after the trapping instruction and before its trap response. The scalar core must send those instructions again after it has handled the trap. A response carries the tag that came with its instruction.

.. list-table::
   :header-rows: 1

   * - Instruction
     - ``resp_data_o``
   * - ``vsetvli``, ``vsetivli``, ``vsetvl``
     - the new vl
   * - CSR instruction
     - the CSR's value before the instruction
   * - ``vmv.x.s``
     - element 0 of vs2, sign-extended from SEW to 32 bits (also when vl is 0)
   * - any trap
     - tval, as given under Traps
   * - every other instruction
     - zero

A response is sent only after every effect of the instruction on the register file, the CSRs and memory is complete. For a store, this means every write response has been received.

Traps
-----

A trap is precise. When the response with ``resp_trap_o`` set is offered, every older instruction has completed, the trapping instruction has written exactly its elements below ``resp_vstart_o``, and no younger instruction has left any visible effect. The vstart CSR then holds ``resp_vstart_o``, and vtype, vl, vxrm and vxsat hold the values they had before the trapping instruction, except that vxsat includes saturation by the elements written below vstart.

.. list-table::
   :header-rows: 1

   * - Cause
     - Name
     - tval (``resp_data_o``)
     - vstart
   * - 2
     - illegal instruction
     - the instruction word
     - unchanged
   * - 4
     - load address misaligned
     - the element's address
     - the element's index
   * - 5
     - load access fault
     - the element's address
     - the element's index
   * - 6
     - store address misaligned
     - the element's address
     - the element's index
   * - 7
     - store access fault
     - the element's address
     - the element's index
   * - 24
     - register file uncorrectable error
     - the bad word: bits 11:5 the element group address (register times 4 plus element group e, which holds bytes 16e to 16e+15 of the register), bits 1:0 the lane (lane L holds bytes 4L to 4L+3 of the element group)
     - first unwritten element of the oldest instruction
   * - 25
     - control state uncorrectable error
     - zero
     - first unwritten element of the oldest instruction

A reduction that traps with cause 24 or 25 reports vstart 0 and has written nothing.

When a load or store meets both an access fault and an uncorrectable register-file error, the trap names the lower of two elements: the faulting element (cause 4 to 7) or the first unwritten element (cause 24). On a tie the access fault is named. An access fault is met only by an access that is made. An element is not accessed when an element group that holds its store data, index or mask has an uncorrectable word, and a unit-stride beat is not sent when any data element group it touches has one, so the register-file error is then named. A store that has sent and finished every write before the error is found has no unwritten element, so its access fault is named, or it completes and the error is taken at the next instruction.

An uncorrectable error that a trap does not name is not dropped. It is taken at the next instruction accepted after the trap, whatever that instruction is (a CSR access included), with cause 24 or 25 and that instruction's vstart.

An illegal instruction is any encoding outside the subset, any encoding that RVV 1.0 reserves (misaligned register groups, forbidden overlaps, EEW or EMUL out of range), any vector instruction other than ``vset{i}vl{i}`` while vtype.vill is set, a reduction with vstart not zero, a write to a read-only CSR, and a CSR number that is not a vector CSR.

Subset
------

.. list-table::
   :header-rows: 1

   * - Group
     - Instructions
   * - integer
     - ``vadd``, ``vsub``, ``vrsub``, ``vand``, ``vor``, ``vxor``, ``vsll``, ``vsrl``, ``vsra``, ``vminu``, ``vmin``, ``vmaxu``, ``vmax``, ``vmerge``, ``vmv.v.v``, ``vmv.v.x``, ``vmv.v.i``
   * - compares
     - ``vmseq``, ``vmsne``, ``vmsltu``, ``vmslt``, ``vmsleu``, ``vmsle``, ``vmsgtu``, ``vmsgt``
   * - fixed point
     - ``vsaddu``, ``vsadd``, ``vssubu``, ``vssub``, ``vaaddu``, ``vaadd``, ``vasubu``, ``vasub``, ``vnclipu``, ``vnclip``, ``vsmul``
   * - widening and narrowing
     - ``vwaddu``, ``vwadd``, ``vwsubu``, ``vwsub`` (``.vv``, ``.vx``, ``.wv``, ``.wx``), ``vnsrl``, ``vnsra``
   * - multiply
     - ``vmul``, ``vmulh``, ``vmulhu``, ``vmulhsu``, ``vwmul``, ``vwmulu``, ``vwmulsu``, ``vmacc``, ``vnmsac``
   * - reduction and permute
     - ``vredsum``, ``vredmax``, ``vredmaxu``, ``vredmin``, ``vredminu``, ``vwredsum``, ``vwredsumu``, ``vslideup`` and ``vslidedown`` (``.vx``, ``.vi``), ``vmv.x.s``, ``vmv.s.x``
   * - memory
     - ``vle``, ``vse``, ``vlse``, ``vsse``, ``vluxei``, ``vsuxei`` with EEW 8, 16 and 32
   * - configuration
     - ``vsetvli``, ``vsetivli``, ``vsetvl``, and ``csrrw``, ``csrrs``, ``csrrc``, ``csrrwi``, ``csrrsi``, ``csrrci`` on the vector CSRs

Each instruction is supported in every operand form (``.vv``, ``.vx``, ``.vi``, ``.wv``, ``.wx``, ``.wi``) and masking that RVV 1.0 defines for it. Widening and narrowing arithmetic needs SEW 8 or 16 and LMUL 4 or less. Widening reductions need SEW 8 or 16 and allow LMUL 8, because their wide operands are single elements. Indexed accesses need a data EEW equal to SEW. A load or store whose EEW gives an EMUL below 1 is legal and occupies one register, and one whose EMUL would exceed 8 is illegal. The same holds for the index group of an indexed access. An index group with EMUL below 1 still counts as a source of EMUL below 1 for the overlap rules, so the data group of an indexed load with a data EEW wider than the index EEW may not overlap it at all.

Implementation choices
~~~~~~~~~~~~~~~~~~~~~~

- Inactive elements (prestart, masked-off and tail elements) are left undisturbed under both the agnostic and the undisturbed policies, which RVV 1.0 allows. The same holds for the tail bits of a mask result.
- vtype.vma and vtype.vta are stored and read back as written.
- An instruction with vl equal to 0, or with vstart not below vl, writes no element and still gets a response. It resets vstart to 0.
- ``vmv.s.x`` writes element 0 when vstart is below vl, also when vstart is not 0, and writes nothing otherwise.
- ``vslidedown`` reads zero for source elements at or above VLMAX.

Vector CSRs
-----------

.. list-table::
   :header-rows: 1

   * - CSR
     - Number
     - Access
     - Reset value
     - Contents
   * - vstart
     - 0x008
     - read/write
     - 0
     - bits 8:0, higher bits read as zero and are ignored on write
   * - vxsat
     - 0x009
     - read/write
     - 0
     - bit 0
   * - vxrm
     - 0x00A
     - read/write
     - 0
     - bits 1:0
   * - vcsr
     - 0x00F
     - read/write
     - 0
     - bits 2:1 vxrm, bit 0 vxsat
   * - vl
     - 0xC20
     - read only
     - 0
     - bits 9:0
   * - vtype
     - 0xC21
     - read only
     - 0x80000000 (vill)
     - bit 31 vill, bit 7 vma, bit 6 vta, bits 5:3 vsew, bits 2:0 vlmul
   * - vlenb
     - 0xC22
     - read only
     - 64
     - VLEN in bytes

CSR instructions follow the Zicsr rules: ``csrrs`` and ``csrrc`` with rs1 = x0 (or a zero immediate in the ``i`` forms) do not write, and a read-only CSR is illegal only when the instruction writes it. A CSR instruction takes effect after every older instruction has taken effect, and every younger instruction sees its effect. In particular a read of vxsat or vcsr includes the saturation of every older instruction, and a write of vstart applies to the next vector instruction.

vsetvli, vsetivli and vsetvl follow RVV 1.0. VLMAX is LMUL times 512 divided by SEW. With rs1 not x0 the AVL is ``issue_rs1_i`` (the uimm field for ``vsetivli``) and vl becomes the smaller of AVL and VLMAX. With rs1 = x0 and rd not x0, vl becomes VLMAX. With rs1 = x0 and rd = x0, vl is kept, and a new vtype whose VLMAX differs from the current one sets vill. While vill is set the current VLMAX counts as different from every new one. A vtype with fractional LMUL, SEW 64, a reserved vsew or vlmul value, or any nonzero bit in 30:8 sets vill, and so does bit 31 of the ``vsetvl`` source. vill sets vl to 0 and reads back as vtype 0x80000000. ``vsetivli`` always takes its uimm field as the AVL, zero included, so the rs1 = x0 rules do not apply to it. The encodings with bits 31:30 equal to 10 and bits 29:25 not zero are reserved and illegal.

Every vector instruction that completes without a trap sets vstart to 0. Zicsr instructions do not change vstart unless they write it.

Ordering
--------

The results of a sequence of accepted instructions are those of executing them one at a time in the order accepted. The block overlaps them internally, but no overlap is visible at the ports, except in the following points, where the order is free:

- Loads may read memory before older instructions have completed, and before older loads have returned. A load reads nothing until every older store has sent each of its writes once. After that a younger load may read while the store's write responses, and the resolution of its failed writes, are still due. A read is never offered while an older store has an unanswered write, or a failed write not yet resolved, to any byte of the same aligned 16-byte block. A failed write is resolved once its bytes have been written again and answered OKAY, or once the store has met its faulting element (a retry, or a strided or indexed write, answered with an error), because the store will then trap and discard every younger load.
- A store and a younger memory instruction complete in either order.
- A read that is offered on AR when a trap discards its instruction, or when its own instruction traps, stays offered until it is accepted, as AXI4 requires. It can therefore be accepted after the trap response, and its data is dropped. A read of such an instruction is offered for the first time no later than the cycle of the trap response.
- The writes of one store may complete in any order. A store that takes an access fault at element i may already have written some elements above i. A store that traps at element i, for an access fault or an uncorrectable register-file error, may already have written some bytes of element i itself when the element lies at an address that is not a multiple of its width (a unit-stride store at an unaligned base), because its bytes in the earlier beat may have been sent. Restarting at vstart i writes them again with the same data, which RVV 1.0 allows.

Memory accesses
~~~~~~~~~~~~~~~

Unit-stride accesses use aligned 16-byte beats, with ``AxSIZE`` 4 and ``WSTRB`` set for the bytes of active elements. Their base may have any alignment, and an element may then span two beats. Strided and indexed accesses use one transaction per active element, with ``AxSIZE`` equal to the element width. A strided or indexed element whose address is not a multiple of its width raises an address-misaligned trap (cause 4 or 6) before any access for it is issued.

An error response on a unit-stride beat is resolved to the element:

- Once the error response has arrived, a store issues no further transaction of the access until every transaction of it already on the bus has been answered, and a write that has not been offered on AW is withdrawn. A load sees the error response one cycle late, so it can still offer up to two reads, formed in the cycle of the error response and the next. They are answered like the reads on the bus, before anything else of the load is issued.
- Then the active elements with bytes in the failed beat are retried alone, in increasing element order, each over its bytes in that beat only. An element whose address is a multiple of its width lies in one beat and is retried with one transaction of its width (``AxSIZE`` the element width, the element's address). An element at an address that is not a multiple of its width (the base is not a multiple of the EEW) is retried with one transaction per byte (``AxSIZE`` 0), over its bytes in the failed beat. No retry reads or writes a byte outside its element. Bytes of an element in other beats are not retried, and a store writes each retried byte with the element's data.
- The first retry that ends in an error names the faulting element: cause 5 (load) or 7 (store), tval the element's address (the address of its first byte, which may lie in the beat before the failed one) and vstart its index. A retry of a later element that was already on the bus may still be performed. A load can still offer up to two more reads after such a retry, formed in the cycle of its error response and the next.
- If no retry ends in an error (the failed bytes belong to no active element), the access continues with the next beat. A beat that was on the bus when the error arrived and was answered OKAY is not sent again. A load reads such a beat again only if its data could not be held while the failed beat was resolved (the load buffer holds 8 element groups). A beat that was answered with an error is sent again and resolved in the same way.
- A store whose error response arrives after its last write was sent is resolved by the same rules. Every write of it on the bus is answered first. Its failed beats are then taken in the order they were sent, each resolved by element retries as above, and a failed beat after the first is sent again whole before its elements are retried. Strided and indexed elements are single transactions, so the first failed one is the faulting element. Nothing else of the store is sent again, and nothing is sent once a retry has been answered with an error.

Reset
-----

The block has one reset domain. While ``rst_ni`` is low, ``issue_ready_o``, ``resp_valid_o``, ``busy_o`` and every AXI valid and ready output are low. Reset discards every accepted instruction without a response. Transactions outstanding on the AXI port at reset are abandoned. The memory system must be reset together with the block, because a response that arrives after reset is not expected.

``rst_ni`` may fall at any time, without a clock. Its rise must come from a register clocked by ``clk_i``, the last stage of the integrator's reset synchronizer, with no logic between that register and the port. That register must hang on the same clock tree as the block, with its clock edge no earlier than the earliest and no later than the latest edge at the block's own registers. The block's layout times recovery and removal at its registers for a rise that reaches ``rst_ni`` between 42 ps and 132 ps after that register's clock edge.

After ``rst_ni`` rises, the block clears the register file to zero with valid check bits. Counting the cycle in which ``rst_ni`` rises as cycle 0, the clear takes cycles 0 to 63 and ``issue_ready_o`` is high from cycle 64. The CSRs take their reset values. An instruction offered in the first cycle in which ``issue_ready_o`` is high is accepted.

Radiation
---------

Each 32-bit register-file word is stored with 7 check bits of an extended Hamming code. The scoreboard and the WAR records of the ALUs and the multiply unit are held in three voted copies, and the issue unit's dependency tables (the generation table, the in-flight table and the last instruction sent to each unit) carry parity.

The code numbers the positions of a Hamming codeword from 1 to 38. Positions 1, 2, 4, 8, 16 and 32 hold check bits c0 to c5, and data bits d0 to d31 fill the other positions in increasing order (d0 at position 3, d1 at 5, d2 at 6, and so on up to d31 at 38). Check bit ci is the XOR of the data bits whose position has bit i set. The stored word holds d31 to d0 in bits 31:0, c5 to c0 in bits 37:32 and, in bit 38, the XOR of all data and check bits, so that the 39 stored bits have even parity. A word of all zeros is a valid codeword. A single-bit error in a word read by an instruction is corrected, the word in the register file is rewritten, and the instruction continues, at a cost of at most 14 cycles. A double-bit error in a word read by an instruction raises cause 24.

Cause 25 is raised in two cases:

- two scoreboard copies fail parity on one register in the same cycle;
- a single upset in the issue unit's dependency tables, found in the cycle after it lands.

The trap is taken at the oldest instruction that has not finished its writes, with vstart at its first unwritten element, and no younger instruction leaves a visible effect. If no instruction is in flight, it is taken at the next instruction accepted. A single upset in one scoreboard copy or in one copy of a WAR record is outvoted and repaired, and software sees nothing of it.

Test access
-----------

Tests reach internal state through the following hierarchical names below the instance of ``rgv_top``. They are test access only: nothing in normal operation uses them.

.. list-table::
   :header-rows: 1

   * - Name
     - Meaning
   * - ``u_vrf.g_lane[L].u_lane.g_word[A].word_q``
     - register-file word of lane L (0 to 3) at element group address A (0 to 127): bits 31:0 data (the lane's four bytes of the element group, as given for cause 24 under Traps, the lowest in bits 7:0), bits 38:32 check bits
   * - ``u_vrf.wp_valid_wb``
     - bit p is set in a cycle in which an instruction's write falls due on write port p. This includes a write suppressed for an uncorrectable old word, which leaves the element group unchanged. The post-reset clear, scrub writes and undo-log write-back are not shown
   * - ``u_vrf.wp_addr_wb``
     - element group address written by write port p, bits 7p+6 to 7p
   * - ``u_vrf.rp_squash_o``
     - set in the cycle after a correctable error, a failed guard vote or an uncorrectable error was found in a word read by an instruction
   * - ``u_vrf.err_valid_o``
     - set in the cycle after an uncorrectable register-file word was found
   * - ``u_sb.g_copy[C].u_copy.entry_q``
     - scoreboard copy C (0 to 2): for register r, bits 9r+2e+1 to 9r+2e hold the 2-bit pending-write count of element group e (0 to 3), and bit 9r+8 holds parity. The parity bit makes the nine bits of an entry even
