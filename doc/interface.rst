===========================
Bowsprit endpoint interface
===========================

The block is the function layer of a PCIe Gen5 x8 SR-IOV endpoint. It serves one physical function (function 0, the PF) and 63 virtual functions (functions 1 to 63). Every function has 16 DMA copy queues, its own I/O address translation, its own window (the aperture) into the accelerator's on-chip memory and a weighted share of read tags, completion buffer and link time. Toward the host the block sits on the four transaction-layer streams of a PCIe controller, which owns the link and all configuration space. Toward the device it is a 512-bit AXI4 manager. The PF driver sets every mode through the PF's management BAR, and each function's driver runs its own queues through its own function BAR.

Figures are for the full-size build. A reduced build, selected by the ``BSP_SMALL`` define, shrinks the sizes in the package for proofs and layout only. It has 4 functions with 2 queues each, 32 tags (2 for table reads, 4 for fetches and 26 for data), 64 lines, 32 descriptor slots, 2 walkers, 8 sets in the 4 KiB leaf cache, 8 entries in each of the large-leaf and table-pointer caches and 16 staging lines. Its queue blocks 2 to 15 and the management blocks of functions 4 to 63 are unmapped, and the MAX fields reset to 26 tags and 64 lines.

::

                  +---------------------------------------------------------------+
     CQ  -------->| bsp_regs --- register bus ---> registers of every unit        |
     CC  <--------|    | doorbells                                                |
                  |    v                                                          |
                  | bsp_queue --- descriptors, fetches, records ---> bsp_sched    |---> RQ headers
                  |    | events                                      DRR, quotas, |---> RQ data
                  |    v                                             split, gate  |
                  | bsp_msix --- messages ---------------------------> bsp_sched  |
                  | bsp_xlat --- table reads ------------------------> bsp_sched  |
                  |    ^  lookups from bsp_queue, bsp_sched, bsp_msix             |
                  |                                                               |
     RC  -------->| bsp_cpl  tags, buffer, reassembly, drain                      |---> AXI AW, W
                  |          table data to bsp_xlat, descriptors to bsp_queue     |<--- AXI B
                  | bsp_wr   AXI reads, staging, write TLPs -------> bsp_sched    |---> AXI AR
                  |                                                               |<--- AXI R
   sideband <---->| bsp_func function state, teardown, apertures, faults          |
                  +---------------------------------------------------------------+

Clock and reset
===============

The block runs on one clock, ``clk_i``, at 480 MHz. The controller streams, the sideband and the AXI4 port are all synchronous to it, so there is no clock crossing inside the block.

``rst_ni`` is an active-low asynchronous reset, and it may rise at any time. While it is low, every valid output is low. Its release passes through a two-flop synchronizer (``bsp_rst_sync``), whose output falls with ``rst_ni`` and rises on the second rising edge of ``clk_i`` after ``rst_ni`` rises, and the rest of the block leaves reset there. Initialization ends in the cycle after that release, and never more than 2,048 cycles after ``rst_ni`` rises. It ends in the cycle in which ``cq_ready_o`` first rises. Before then no port accepts a transfer (``cq_ready_o`` and ``rc_ready_o`` stay low), the block issues no request on RQ or AXI and it pulses no FLR done. A request presented in the first cycle after initialization ends must be accepted and served. The sideband inputs are sampled from reset on, but the controller must not request an FLR before initialization ends.

The block must be reset together with the controller's transaction layer, which discards every completion still pending. A reset of the block alone, with the transaction layer left running, is not supported. Tags are reusable at once after reset, so a late completion of a read issued before the reset could otherwise match a new read. There is no other clock domain and no partial reset.

Every register returns to its reset value on reset, every queue is disabled and every fault log entry is lost.

Ports
=====

Widths are from the package ``bsp_pkg``. A function number is 6 bits wide and a function mask has one bit per function, with bit 0 for the PF.

.. list-table:: Clock and reset
   :header-rows: 1
   :widths: 22 8 10 60

   * - Signal
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - Clock, 480 MHz
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous reset, active low

.. list-table:: CQ, host requests in
   :header-rows: 1
   :widths: 22 8 10 60

   * - Signal
     - Dir
     - Width
     - Description
   * - ``cq_valid_i``
     - in
     - 1
     - Beat valid
   * - ``cq_ready_o``
     - out
     - 1
     - Beat accepted when both are high
   * - ``cq_sop_i``
     - in
     - 1
     - First beat of a TLP, which carries the header
   * - ``cq_eop_i``
     - in
     - 1
     - Last beat of a TLP
   * - ``cq_hdr_i``
     - in
     - 128
     - Request header (valid with ``cq_sop_i``)
   * - ``cq_func_i``
     - in
     - 6
     - Target function (valid with ``cq_sop_i``)
   * - ``cq_bar_i``
     - in
     - 3
     - BAR hit, 0 or 2 (valid with ``cq_sop_i``)
   * - ``cq_dw_en_i``
     - in
     - 16
     - Payload dword lanes in use
   * - ``cq_data_i``
     - in
     - 512
     - Payload, address-aligned
   * - ``cq_np_ok_o``
     - out
     - 1
     - The block can take one more non-posted request

.. list-table:: CC, completions out
   :header-rows: 1
   :widths: 22 8 10 60

   * - Signal
     - Dir
     - Width
     - Description
   * - ``cc_valid_o``
     - out
     - 1
     - Beat valid
   * - ``cc_ready_i``
     - in
     - 1
     - Beat accepted when both are high
   * - ``cc_sop_o``
     - out
     - 1
     - First beat, which carries the header
   * - ``cc_eop_o``
     - out
     - 1
     - Last beat
   * - ``cc_hdr_o``
     - out
     - 128
     - Completion header
   * - ``cc_func_o``
     - out
     - 6
     - Completing function, from which the controller fills the Completer ID
   * - ``cc_dw_en_o``
     - out
     - 16
     - Payload dword lanes in use
   * - ``cc_data_o``
     - out
     - 512
     - Payload, address-aligned

.. list-table:: RQ, requests out
   :header-rows: 1
   :widths: 22 8 10 60

   * - Signal
     - Dir
     - Width
     - Description
   * - ``rq_hdr_valid_o``
     - out
     - 1
     - Header valid
   * - ``rq_hdr_ready_i``
     - in
     - 1
     - Header accepted when both are high
   * - ``rq_hdr_o``
     - out
     - 128
     - Memory request header
   * - ``rq_hdr_func_o``
     - out
     - 6
     - Requesting function, from which the controller fills the Requester ID
   * - ``rq_data_valid_o``
     - out
     - 1
     - Payload beat valid
   * - ``rq_data_ready_i``
     - in
     - 1
     - Payload beat accepted when both are high
   * - ``rq_data_o``
     - out
     - 512
     - Payload, address-aligned
   * - ``rq_data_dw_en_o``
     - out
     - 16
     - Payload dword lanes in use
   * - ``rq_data_last_o``
     - out
     - 1
     - Last payload beat of a write

.. list-table:: RC, completions in
   :header-rows: 1
   :widths: 22 8 10 60

   * - Signal
     - Dir
     - Width
     - Description
   * - ``rc_valid_i``
     - in
     - 1
     - Beat valid
   * - ``rc_ready_o``
     - out
     - 1
     - Beat accepted when both are high
   * - ``rc_sop_i``
     - in
     - 1
     - First beat, which carries the header
   * - ``rc_eop_i``
     - in
     - 1
     - Last beat
   * - ``rc_hdr_i``
     - in
     - 128
     - Completion header (valid with ``rc_sop_i``)
   * - ``rc_func_i``
     - in
     - 6
     - Function that owns the completion (valid with ``rc_sop_i``)
   * - ``rc_dw_en_i``
     - in
     - 16
     - Payload dword lanes in use
   * - ``rc_data_i``
     - in
     - 512
     - Payload, address-aligned

.. list-table:: Sideband
   :header-rows: 1
   :widths: 22 8 10 60

   * - Signal
     - Dir
     - Width
     - Description
   * - ``sb_vf_enable_i``
     - in
     - 1
     - VF Enable of the PF's SR-IOV capability
   * - ``sb_num_vfs_i``
     - in
     - 16
     - NumVFs of the PF's SR-IOV capability
   * - ``sb_bme_i``
     - in
     - 64
     - Bus Master Enable, per function
   * - ``sb_mse_i``
     - in
     - 64
     - Memory Space Enable, per function
   * - ``sb_mps_i``
     - in
     - 64 x 3
     - Max Payload Size code, per function
   * - ``sb_mrrs_i``
     - in
     - 64 x 3
     - Max Read Request Size code, per function
   * - ``sb_msix_en_i``
     - in
     - 64
     - MSI-X Enable, per function
   * - ``sb_msix_mask_i``
     - in
     - 64
     - MSI-X Function Mask, per function
   * - ``sb_flr_i``
     - in
     - 64
     - FLR request, per function
   * - ``sb_flr_done_o``
     - out
     - 64
     - FLR done, a one-cycle pulse per function

.. list-table:: AXI4 manager
   :header-rows: 1
   :widths: 22 8 10 60

   * - Signal
     - Dir
     - Width
     - Description
   * - ``m_axi_awvalid_o``, ``m_axi_awready_i``
     - out, in
     - 1
     - Write address handshake
   * - ``m_axi_awid_o``
     - out
     - 4
     - Write ID, always 0
   * - ``m_axi_awaddr_o``
     - out
     - 48
     - Write address, a multiple of 64
   * - ``m_axi_awlen_o``
     - out
     - 8
     - Beats minus one, at most 8
   * - ``m_axi_awsize_o``
     - out
     - 3
     - Always 6 (64 bytes)
   * - ``m_axi_awburst_o``
     - out
     - 2
     - Always INCR (1)
   * - ``m_axi_wvalid_o``, ``m_axi_wready_i``
     - out, in
     - 1
     - Write data handshake
   * - ``m_axi_wdata_o``
     - out
     - 512
     - Write data
   * - ``m_axi_wstrb_o``
     - out
     - 64
     - Byte strobes, set only for bytes of the copy
   * - ``m_axi_wlast_o``
     - out
     - 1
     - Last beat of a burst
   * - ``m_axi_bvalid_i``, ``m_axi_bready_o``
     - in, out
     - 1
     - Write response handshake
   * - ``m_axi_bid_i``
     - in
     - 4
     - Write response ID
   * - ``m_axi_bresp_i``
     - in
     - 2
     - Write response, OKAY (0) or an error
   * - ``m_axi_arvalid_o``, ``m_axi_arready_i``
     - out, in
     - 1
     - Read address handshake
   * - ``m_axi_arid_o``
     - out
     - 4
     - Read ID, always 0
   * - ``m_axi_araddr_o``
     - out
     - 48
     - Read address, a multiple of 64
   * - ``m_axi_arlen_o``
     - out
     - 8
     - Beats minus one, at most 8
   * - ``m_axi_arsize_o``
     - out
     - 3
     - Always 6 (64 bytes)
   * - ``m_axi_arburst_o``
     - out
     - 2
     - Always INCR (1)
   * - ``m_axi_rvalid_i``, ``m_axi_rready_o``
     - in, out
     - 1
     - Read data handshake
   * - ``m_axi_rid_i``
     - in
     - 4
     - Read data ID
   * - ``m_axi_rdata_i``
     - in
     - 512
     - Read data
   * - ``m_axi_rresp_i``
     - in
     - 2
     - Read response, OKAY (0) or an error
   * - ``m_axi_rlast_i``
     - in
     - 1
     - Last beat of a burst

Controller streams
==================

Handshakes
----------

Each stream channel is a valid/ready channel. A beat moves in a cycle in which valid and ready are both high, and a source holds valid and every payload signal stable until the beat is taken. The block follows this rule on its outputs and you must follow it on its inputs.

Lanes
-----

Payload travels in 16 dword lanes of 32 bits, and the dword at a byte address with bits [5:2] equal to k always sits on lane k (``data[32k+31:32k]``). For a request the address is the request address. For a completion it is the Lower Address field, continued dword by dword. The first beat of a TLP therefore carries payload from lane A[5:2] upward, and every later beat starts at lane 0. The dword enable marks the lanes that hold payload. Within a dword, byte 0 is in bits [7:0]. Partial first and last dwords are described by the header's byte enables (requests) or by Lower Address and Byte Count (completions).

Headers
-------

Headers use the layout of the PCIe Base Specification and travel in a 128-bit field beside the data. DW0 is in bits [31:0], DW1 in [63:32], DW2 in [95:64] and DW3 in [127:96]. Each dword keeps the bit numbering of the specification's drawings, so Fmt is in bits [31:29] of DW0. A memory request uses the 3DW format when its address is below 4 GiB and the 4DW format otherwise, and bits [127:96] of a 3DW header are zero.

.. list-table:: Memory request header (RQ and CQ)
   :header-rows: 1
   :widths: 25 75

   * - Bits
     - Field
   * - [31:29]
     - Fmt (000 read 3DW, 001 read 4DW, 010 write 3DW, 011 write 4DW)
   * - [28:24]
     - Type (00000 memory)
   * - [23], [19]
     - T9, T8
   * - [22:20]
     - TC
   * - [18], [13:12]
     - Attr[2], Attr[1:0]
   * - [17], [16], [15], [14]
     - LN, TH, TD, EP
   * - [11:10]
     - AT
   * - [9:0]
     - Length in dwords
   * - [63:48]
     - Requester ID
   * - [47:40]
     - Tag
   * - [39:36], [35:32]
     - Last DW BE, First DW BE
   * - [95:66]
     - Address[31:2] (3DW)
   * - [95:64], [127:98]
     - Address[63:32], Address[31:2] (4DW)

.. list-table:: Completion header (RC and CC)
   :header-rows: 1
   :widths: 25 75

   * - Bits
     - Field
   * - [31:0]
     - DW0 as above (Fmt 000 Cpl or 010 CplD, Type 01010)
   * - [63:48]
     - Completer ID
   * - [47:45]
     - Completion status (000 SC, 001 UR, 010 CRS, 100 CA)
   * - [44]
     - BCM
   * - [43:32]
     - Byte Count (0 means 4,096)
   * - [95:80]
     - Requester ID
   * - [79:72]
     - Tag
   * - [70:64]
     - Lower Address
   * - [127:96]
     - Unused

In RQ headers the block sets TC, Attr, TH, TD, EP, AT, LN, T8, T9 and PH to zero. The Requester ID bits are not specified, because the controller fills them from ``rq_hdr_func_o``. The tag of a read is its tag number, and the tag of a write is not specified. The controller fills the Completer ID of CC headers from ``cc_func_o``, and you should ignore those bits of ``cc_hdr_o``.

CQ
--

A TLP on CQ is one or more beats from ``cq_sop_i`` to ``cq_eop_i``, and a single-beat TLP has both set. The header, ``cq_func_i`` and ``cq_bar_i`` are valid on the first beat. Payload is address-aligned, so a write of up to 8 bytes is one beat. The block consumes every beat of a TLP, including those of a request it refuses.

The block applies CQ requests in arrival order, and a read returns the state after every earlier write. Posted requests are never held back by CC, RQ, RC or AXI. ``cq_ready_o`` can be low for a few cycles while an earlier request is applied, but never waits on another port.

Non-posted credits
------------------

The block reserves CC space for every non-posted request it accepts, and it holds ``NpCredits`` (8) such reservations. ``cq_np_ok_o`` is high while a reservation is free. The controller may begin a non-posted TLP on CQ (its first beat accepted) only in a cycle in which ``cq_np_ok_o`` is high. While it is low the controller must hold non-posted requests back and keep passing posted requests, as PCIe ordering allows. A reservation is released when the last beat of its completion is accepted on CC, and ``cq_np_ok_o`` rises in the next cycle. If a non-posted request is presented while ``cq_np_ok_o`` is low, the block holds ``cq_ready_o`` low until a reservation frees, which also holds back the posted requests behind it. This is how a doorbell never waits behind a stalled CC.

CC
--

Each completion is one TLP from ``cc_sop_o`` to ``cc_eop_o``. A successful read is answered with CplD carrying 1 or 2 dwords on lanes from the Lower Address, and a refused read with Cpl status UR and no data. Requester ID, Tag, TC and Attr are copied from the request, and Lower Address and Byte Count follow the Base Specification's rules for memory reads. Completions leave in the order of their requests.

RQ
--

RQ has two channels. The header channel carries one header per TLP, with ``rq_hdr_func_o`` beside it. The data channel carries the payload beats of write requests only, ending each write with ``rq_data_last_o``. The payload groups on the data channel are in the same order as the write headers on the header channel. A write's first data beat is never presented before its header is accepted, but later headers may be accepted before earlier payload has gone, so the controller must accept headers without waiting for data. Read requests use the header channel only.

A write of n bytes at address A carries one beat for each 64-byte aligned block of host addresses that its dwords touch, at most 9. The controller must keep PCIe ordering among the TLPs it has accepted on RQ and CC, so a completion or a later posted write never passes an earlier posted write.

The block sends these requests, each as a memory read (MRd) or memory write (MWr):

.. list-table:: Requests on RQ
   :header-rows: 1
   :widths: 22 14 14 22 28

   * - Request
     - Function
     - Tag
     - Length
     - Address
   * - Table read
     - PF
     - 0 to 7
     - 64 bytes, aligned
     - Physical, not translated
   * - Descriptor fetch
     - Queue's own
     - 8 to 39
     - 32 to 256 bytes
     - Translated, read permission
   * - H2D data read
     - Queue's own
     - 40 to 255
     - 1 to 512 bytes
     - Translated, read permission
   * - D2H data write
     - Queue's own
     - 
     - 1 to 512 bytes
     - Translated, write permission
   * - Completion record
     - Queue's own
     - 
     - 16 bytes
     - Translated, write permission
   * - MSI-X message
     - Vector's own
     - 
     - 4 bytes
     - Translated, write permission

Every header passes a gate before it reaches RQ. Its function must have bus mastering and must not be in teardown, and a translated request must carry a translation of its own function with the permission it needs. A header that fails is not sent, its payload is discarded, and FK_GATE_DROP is raised. The gate judges a header when it is offered, and it applies a sideband change to every header offered from the second cycle after the input changes. An offered header stays on RQ until it is accepted, so a header offered before its function lost bus mastering, entered teardown or left the enabled set can still be accepted after that change.

RC
--

A completion TLP is one or more beats from ``rc_sop_i`` to ``rc_eop_i``, with the header and ``rc_func_i`` on the first beat. Payload dwords are address-aligned from the Lower Address. Because an endpoint must have room for every completion of its own requests, the block reserves buffer space when it issues a read. ``rc_ready_o`` can drop for a few cycles, but it never waits on RQ, CQ, CC or AXI.

Sideband and function state
===========================

The block registers each sideband input once, and every rule below uses the registered value, one cycle after the input changes. A CQ write accepted before a sideband input changes takes effect before the change. An event raised within a few cycles of a mask or enable change, the PF's invalidation and fault events included, may be handled under either state.

.. list-table:: Function state
   :header-rows: 1
   :widths: 25 75

   * - State
     - Rule
   * - Enabled
     - The PF is always enabled. VF f is enabled while ``sb_vf_enable_i`` is set and f is at most ``sb_num_vfs_i``. NumVFs values above 63 act as 63.
   * - Bus master
     - ``sb_bme_i[f]``. No request of f reaches RQ while it is low.
   * - Memory space
     - ``sb_mse_i[f]``. MMIO to f gets UR or is dropped while it is low.
   * - MPS, MRRS
     - Size in bytes is 128 shifted left by the code. Codes 6 and 7 act as 4,096. Writes are split at the smaller of MPS and 512 bytes, and reads and descriptor fetches are never longer than the smaller of MRRS and 512 bytes.
   * - MSI-X
     - ``sb_msix_en_i[f]`` and ``sb_msix_mask_i[f]`` (function mask) gate message delivery as described under MSI-X.
   * - Teardown
     - Starts on a rising edge of ``sb_flr_i[f]``, a falling edge of ``sb_bme_i[f]``, or VF f leaving the enabled set. An FLR of the PF tears down every function.

``sb_flr_i[f]`` is edge-triggered. The controller may pulse it for one cycle or hold it until FLR done, and a new FLR needs a new rising edge. A rising edge of ``sb_flr_i[f]`` during the FLR of f joins it, and one FLR done answers both. ``sb_flr_done_o[f]`` pulses for one cycle when the FLR of f has finished (see Function teardown). A VF FLR requested while the VF is not enabled still gets its FLR done.

Program the controller's MSI-X capability of every function with a table of 16 entries in BAR 0 at offset 0x2000 and the PBA in BAR 0 at offset 0x3000. Enable 8-bit tags in the PF, because the block uses tags up to 255.

Device port
===========

The AXI4 manager addresses the accelerator's on-chip memory with 48-bit byte addresses. Every burst uses INCR, 64-byte beats (``AxSIZE`` 6), at most 9 beats and an address that is a multiple of 64, and no burst crosses a 4 KiB boundary. Writes carry ``m_axi_awid_o`` 0 and reads ``m_axi_arid_o`` 0, so responses return in issue order on each channel. Write strobes are set only for bytes that a copy writes, and a read burst may fetch bytes of its first and last beats that the copy does not need. A write burst is issued in the first cycle its address is presented on AW, and its W beats are never presented before that cycle. The block asserts ``m_axi_bready_o`` and ``m_axi_rready_o`` without waiting on any other port. While ``m_axi_rvalid_i`` is high, ``m_axi_rready_o`` is low for at most 8 cycles in a row. The block takes the read data of a burst whose address has been accepted without waiting for ``m_axi_arready_i`` of a later burst, so a subordinate that accepts no read address while it returns read data never stops the D2H path. Any response other than OKAY is an error.

An access of function f is an offset into f's aperture, and the AXI address is the aperture base plus the offset. Every burst must lie wholly inside the aperture, that is, every byte it touches has an offset below the aperture size. Each request is checked against the aperture just before its first burst is issued. A D2H request with any byte outside reads nothing, and an H2D request writes its first burst only if it lies inside and its second only if both do. Each copy request maps to one burst, or to two where its device range crosses a 4 KiB boundary.

Registers
=========

Access rules
------------

Every function has a function BAR (BAR 0), and the PF also has a management BAR (BAR 2). Both BARs must be 64 KiB, because the block takes the offset from address bits [15:0]. Registers are little-endian.

An MMIO access must be a memory read or write of 1 or 2 dwords that lies inside one aligned 8-byte word. Byte enables select the bytes written, and a 2-dword access of two 32-bit registers reaches both. Within a mapped 8-byte word, a dword or field with no register reads as zero and ignores writes, and so does a write to a read-only field. The block refuses an access in these cases:

* the function is not enabled, is in teardown, or has memory space disabled,
* the BAR is not 0 (or 2 for the PF),
* the offset is not mapped,
* the access is longer than 2 dwords or crosses an 8-byte boundary,
* the request is not a memory read or write (for example an atomic or a locked read).

A refused write is dropped and raises FK_MMIO for the target function (``cq_func_i``, also for a VF's access to BAR 2) with the BAR offset of its first byte as its address, and it names the queue whose registers that byte falls in. A refused request other than a memory write raises no fault, and a refused read gets a UR completion. The refusal rules come first, so a zero-length read of a refused target gets UR and a zero-length write to one raises FK_MMIO. Otherwise a zero-length read (Length 1, all byte enables clear) completes with one dword of zero and has no side effect, and a zero-length write does nothing.

The access types in the tables are: RO read-only, RW read and write, RW1C write 1 to clear, WO write-only (reads return zero), POP a read returns the oldest entry and removes it, RWC any write clears.

Function BAR
------------

.. list-table:: Function BAR map
   :header-rows: 1
   :widths: 22 22 8 48

   * - Offset
     - Name
     - Size
     - Description
   * - 0x0000 + q x 0x40
     - Queue q registers
     - 32 B
     - QR_DESC_BASE to QR_TAIL below, q from 0 to 15. Offsets 0x20 to 0x3F of each block are unmapped.
   * - 0x1000 + q x 8
     - FN_DOORBELL(q)
     - 4 B
     - Doorbell of queue q
   * - 0x2000 + v x 16
     - MSI-X entry v
     - 16 B
     - v from 0 to 15
   * - 0x3000
     - FN_MSIX_PBA
     - 8 B
     - Pending bits
   * - 0x4000
     - FN_FAULT
     - 4 B
     - Fault status of this function
   * - 0x4008
     - FN_INFO
     - 4 B
     - Function identification

Every other offset is unmapped.

.. list-table:: Queue registers (offset within the queue block)
   :header-rows: 1
   :widths: 10 20 10 10 12 38

   * - Offset
     - Name
     - Bits
     - Access
     - Reset
     - Description
   * - 0x00
     - QR_DESC_BASE
     - [63:8]
     - RW
     - 0
     - IOVA of descriptor ring entry 0. Bits [7:0] read as zero, so rings are 256-byte aligned.
   * - 0x08
     - QR_CPL_BASE
     - [63:8]
     - RW
     - 0
     - IOVA of completion ring entry 0. Bits [7:0] read as zero, so rings are 256-byte aligned.
   * - 0x10
     - QR_CTRL
     - 
     - 
     - 0x30
     - Control, fields below
   * - 0x14
     - QR_STATUS
     - 
     - RO
     - 0
     - Status, fields below
   * - 0x18
     - QR_HEAD
     - [15:0]
     - RO
     - 0
     - Ring position after the last descriptor that got its record. A restart resumes here.
   * - 0x1C
     - QR_TAIL
     - [15:0]
     - RO
     - 0
     - Tail of the last doorbell taken

.. list-table:: QR_CTRL fields
   :header-rows: 1
   :widths: 12 18 10 10 50

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - [0]
     - ENABLE
     - RW
     - 0
     - Queue enabled. A rising edge sets HEAD and TAIL to 0, the record phase to 1 and clears HALTED and ERROR. QR_HEAD and QR_TAIL keep their values until ENABLE rises.
   * - [7:4]
     - LOG2_SIZE
     - RW
     - 3
     - Both rings hold 2^LOG2_SIZE entries, with LOG2_SIZE from 3 to 15. Enabling a queue with another value halts it with ST_DESC_ERR and raises FK_DESC.
   * - [11:8]
     - VECTOR
     - RW
     - 0
     - MSI-X vector of this queue
   * - [16]
     - RESTART
     - WO
     - 0
     - Writing 1 restarts a halted queue (see Queue halt and restart)

.. list-table:: QR_STATUS fields
   :header-rows: 1
   :widths: 12 18 10 10 50

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - [0]
     - HALTED
     - RO
     - 0
     - The queue stopped on an error
   * - [1]
     - BUSY
     - RO
     - 0
     - The queue holds descriptors, kept or discarded, whose requests are still in flight
   * - [15:8]
     - ERROR
     - RO
     - 0
     - Status code that halted the queue, zero while not halted

A doorbell write carries the new tail in bits [15:0] of FN_DOORBELL(q), and the write must include bytes 0 and 1. The tail is the ring position after the last valid descriptor. The block takes a doorbell when the queue is enabled and the tail is below the ring size, halted or not. A doorbell to a disabled queue, with a tail outside the ring, or without both low bytes is dropped and raises FK_DOORBELL with the written value as its address. Reads of FN_DOORBELL return zero.

.. list-table:: MSI-X entry v (offset within the entry)
   :header-rows: 1
   :widths: 10 22 10 10 12 36

   * - Offset
     - Name
     - Bits
     - Access
     - Reset
     - Description
   * - 0x0
     - MSIX_ADDR_LO
     - [31:2]
     - RW
     - 0
     - Message address, low. Bits [1:0] read as zero.
   * - 0x4
     - MSIX_ADDR_HI
     - [31:0]
     - RW
     - 0
     - Message address, high
   * - 0x8
     - MSIX_DATA
     - [31:0]
     - RW
     - 0
     - Message data
   * - 0xC
     - MSIX_VECTOR_CTRL
     - [0]
     - RW
     - 1
     - Vector mask

Write MSI-X entries in whole dwords or quadwords, as PCIe requires. A dword written with other byte enables is ignored.

.. list-table:: Other function registers
   :header-rows: 1
   :widths: 10 18 10 10 12 40

   * - Offset
     - Name
     - Bits
     - Access
     - Reset
     - Description
   * - 0x3000
     - FN_MSIX_PBA
     - [15:0]
     - RO
     - 0
     - Pending bit of each vector. Writes are ignored.
   * - 0x4000
     - FN_FAULT
     - [14:0]
     - RW1C
     - 0
     - Bit k is set by every fault of kind k raised for this function
   * - 0x4008
     - FN_INFO
     - [7:0]
     - RO
     - f
     - Function number
   * -
     -
     - [8]
     - RO
     - 
     - 1 for a VF, 0 for the PF

Management BAR
--------------

The management BAR exists for the PF only. Its global registers sit at the bottom, and the PF sets each function's sharing, aperture and translation in a 64-byte block at 0x1000 + f x 0x40, f from 0 to 63. The blocks of VFs that are not enabled can be written, so you should program a VF before enabling it. No FLR changes the management registers.

.. list-table:: Management BAR, global registers
   :header-rows: 1
   :widths: 10 22 10 10 12 36

   * - Offset
     - Name
     - Bits
     - Access
     - Reset
     - Description
   * - 0x0000
     - MG_ID
     - [31:0]
     - RO
     - 0x42535001
     - Block identifier
   * - 0x0004
     - MG_STATUS
     - [0]
     - RO
     - 0
     - QUOTA_OVERCOMMIT. The tag minimums of all functions sum past 216, or their line minimums past 1,024. The sums, and the shared pool, use the MIN fields as written.
   * - 0x0008
     - MG_CPL_TIMEOUT
     - [15:0]
     - RW
     - 0x4000
     - Completion timeout in ticks of 256 cycles. 0 acts as 1, and a written 0 reads back as 0.
   * - 0x0010
     - MG_INV_ADDR
     - [63:12]
     - RW
     - 0
     - First IOVA of a range invalidation. Bits [11:0] read as zero.
   * - 0x0018
     - MG_INV_CMD
     - [31:0]
     - WO
     - 0
     - Invalidation command, fields below. A write queues the command.
   * - 0x001C
     - MG_INV_STATUS
     - [31:0]
     - 
     - 0x8
     - Invalidation status, fields below
   * - 0x0020
     - MG_FAULT_LOG
     - [63:0]
     - POP
     - 0
     - Oldest fault log entry. A read of either dword removes it.
   * - 0x0028
     - MG_FAULT_OVERFLOW
     - [31:0]
     - RWC
     - 0
     - Faults not logged because the log was full, saturating
   * - 0x0030
     - MG_PF_VECTOR
     - [15:0]
     - RW
     - 0
     - PF vectors for invalidation and fault events, fields below. Other bits read as zero.

.. list-table:: MG_INV_CMD, MG_INV_STATUS and MG_PF_VECTOR fields
   :header-rows: 1
   :widths: 18 12 16 10 8 36

   * - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - MG_INV_CMD
     - [1:0]
     - SCOPE
     - WO
     - 0
     - 0 range, 1 function, 2 all. Scope 3 acts as 2.
   * - MG_INV_CMD
     - [13:8]
     - FUNC
     - WO
     - 0
     - Function, for range and function scope
   * - MG_INV_CMD
     - [31:16]
     - PAGES
     - WO
     - 0
     - Number of 4 KiB pages in the range, less one
   * - MG_INV_STATUS
     - [3:0]
     - CREDITS
     - RO
     - 8
     - Free places in the command queue
   * - MG_INV_STATUS
     - [15:8]
     - DONE
     - RO
     - 0
     - PF commands completed since reset, modulo 256
   * - MG_INV_STATUS
     - [16]
     - OVERFLOW
     - RW1C
     - 0
     - A command was written with no credit and refused
   * - MG_PF_VECTOR
     - [3:0]
     - INV_VECTOR
     - RW
     - 0
     - PF vector raised when a PF command completes
   * - MG_PF_VECTOR
     - [4]
     - INV_ENABLE
     - RW
     - 0
     - Enables the invalidation event
   * - MG_PF_VECTOR
     - [11:8]
     - FAULT_VECTOR
     - RW
     - 0
     - PF vector raised when an entry goes into an empty fault log
   * - MG_PF_VECTOR
     - [12]
     - FAULT_ENABLE
     - RW
     - 0
     - Enables the fault event

.. list-table:: Management BAR, function f block at 0x1000 + f x 0x40
   :header-rows: 1
   :widths: 8 18 10 8 12 44

   * - Offset
     - Name
     - Bits
     - Access
     - Reset
     - Description
   * - 0x00
     - MF_WEIGHT
     - [7:0]
     - RW
     - 1
     - DRR weight, 1 to 255. A written 0 is stored as 1.
   * - 0x04
     - MF_TAG_QUOTA
     - [7:0]
     - RW
     - 2
     - MIN, guaranteed data tags
   * - 
     - 
     - [23:16]
     - RW
     - 216
     - MAX, most data tags held at once
   * - 0x08
     - MF_LINE_QUOTA
     - [10:0]
     - RW
     - 8
     - MIN, guaranteed buffer lines
   * - 
     - 
     - [26:16]
     - RW
     - 1024
     - MAX, most buffer lines held at once
   * - 0x10
     - MF_APER_BASE
     - [47:12]
     - RW
     - 0
     - AXI address of aperture offset 0. Other bits read as zero.
   * - 0x18
     - MF_APER_SIZE
     - [47:12]
     - RW
     - 0
     - Aperture size in bytes. Other bits read as zero.
   * - 0x20
     - MF_XLAT_ROOT
     - [51:12]
     - RW
     - 0
     - Physical address of the level 2 table. Other bits read as zero.
   * - 0x28
     - MF_XLAT_CTRL
     - [0]
     - RW
     - 0
     - BYPASS: 1 passes addresses through with read and write allowed, 0 translates
   * - 
     - 
     - [15:8]
     - RW
     - 0
     - LEAF_CAP, most 4 KiB leaf cache entries held by f, 0 for no cap
   * - 
     - 
     - [23:16]
     - RW
     - 0
     - LARGE_CAP, most large-leaf cache entries held by f, 0 for no cap
   * - 
     - 
     - [31:24]
     - RW
     - 0
     - UPPER_CAP, most upper-level cache entries held by f, 0 for no cap
   * - 0x30
     - MF_FAULT
     - [14:0]
     - RW1C
     - 0
     - Fault status of f, the same bits as f's FN_FAULT

Offset 0x38 of each block and every offset above 0x1FFF are unmapped. Keep the aperture base plus size at or below 2^48. A write to any of these registers takes effect for the next decision that uses it, and work already admitted is never revoked.

Memory formats
==============

All structures in host memory are little-endian.

.. list-table:: Descriptor, 32 bytes
   :header-rows: 1
   :widths: 12 18 70

   * - Bytes
     - Field
     - Description
   * - 0 to 7
     - host_iova
     - Host address of the first byte, an IOVA of the function
   * - 8 to 15
     - dev_off
     - Aperture offset of the first byte
   * - 16 to 19
     - length
     - Bytes to copy, 0 to 2^32 - 1
   * - 20 to 23
     - control
     - Bits [1:0] dir (0 host to device, 1 device to host), bit 2 irq, bit 3 fence, bits [31:4] reserved
   * - 24 to 27
     - cookie
     - Returned in the record
   * - 28 to 31
     - reserved
     - Ignored

A descriptor whose direction is 2 or 3 or whose reserved control bits are not zero is a descriptor error.

.. list-table:: Completion record, 16 bytes
   :header-rows: 1
   :widths: 12 18 70

   * - Bytes
     - Field
     - Description
   * - 0 to 3
     - cookie
     - The descriptor's cookie
   * - 4 to 5
     - index
     - Ring position of the descriptor
   * - 6
     - status
     - Status code
   * - 7
     - flags
     - Bit 0 phase, other bits zero
   * - 8 to 15
     - reserved
     - Zero

The record of the descriptor at ring position p is written at QR_CPL_BASE + p x 16 as one 16-byte write. Its phase bit is 1 while the queue makes its first pass through the ring after ENABLE rises, and it toggles each time the position wraps from the last entry to 0. You find new records by comparing the phase bit with the pass you expect.

Translation tables
------------------

A function in translate mode has three levels of tables in host memory. Each table is 4 KiB, aligned, and holds 512 entries of 8 bytes. The level 2 table is at MF_XLAT_ROOT and is indexed by IOVA bits [38:30]. The level 1 table is indexed by bits [29:21] and the level 0 table by bits [20:12].

.. list-table:: Table entry, 8 bytes
   :header-rows: 1
   :widths: 12 14 74

   * - Bits
     - Field
     - Description
   * - [0]
     - valid
     - The entry is valid. When clear, every other bit is ignored.
   * - [1]
     - read
     - Reads allowed (leaf only)
   * - [2]
     - write
     - Writes allowed (leaf only)
   * - [3]
     - leaf
     - At level 2 a 1 GiB leaf, at level 1 a 2 MiB leaf. Ignored at level 0, where every valid entry is a 4 KiB leaf.
   * - [11:4]
     - reserved
     - Must be zero
   * - [51:12]
     - ppn
     - Physical address bits [51:12] of the next table or of the leaf's first byte
   * - [63:52]
     - reserved
     - Must be zero

The physical address is the leaf's address plus the IOVA bits below the leaf size. A 2 MiB leaf must have ppn bits [8:0] zero and a 1 GiB leaf ppn bits [17:0] zero. Permission bits of a non-leaf entry are ignored. A lookup faults when the IOVA is 2^39 or above, an entry on the path is not valid, has a reserved bit set or is a misaligned leaf, the leaf lacks the permission needed, or a table read fails.

Each table read is one 64-byte aligned memory read of the PF (function 0) on RQ with a tag from 0 to 7. It returns the eight entries around the one needed, and the block may keep all eight leaves. Table reads are not translated and need the PF's bus mastering. While the PF's bus mastering is off or the PF is in teardown, a lookup that needs a table read waits, as described under Fault kinds.

The block caches 4 KiB leaves in 1,024 entries of 128 sets, and large leaves and table pointers in two caches of 64 entries each. A lookup that misses both leaf caches joins a walk already reading its page or takes one of eight walkers, and the walk starts at the deepest table that the table-pointer cache holds for the IOVA. One of the eight walkers is kept for the lookups of MSI-X messages, so a message never waits for a walker behind the table reads of copies. The other seven are shared by weight between flows, where a flow is one function's reads (data reads and descriptor fetches) or its writes (data writes, records and messages). Each flow has a walk tag, and every walk that a flow starts on these walkers raises its tag by 3,360 / MF_WEIGHT, rounded to the nearest integer. The virtual time is the tag at which the latest such walk started, and a tag below it counts as equal to it. While lookups wait for a walker, a free walker goes to the waiting flow with the lowest tag, and among equal tags a flow that was below the virtual time goes first. Flows with equal tags otherwise take turns in the order of function number, each function's reads before its writes, starting after the flow of the latest walk, so reads and writes alternate. With all flows waiting, each flow therefore gets walks in proportion to its function's weight. Once a lookup of flow f waits, every other flow g starts at most ⌊s_f / s_g⌋ + 1 walks before f gets a walker, where s is the rise of a flow's tag per walk, so with equal weights that is two walks of each other flow. The waiting lookups of one flow take that flow's walkers in rotation, and a message that finds its own walker busy waits like any other lookup. A lookup that misses holds one of 31 places while it waits. When a miss finds no place, its flow is owed one. While any flow is owed a place, a free place goes only to a flow whose tag ranks no lower than the best ranked owed flow, and the others retry. Owed flows that leave a place unclaimed for 255 cycles lose their claim. When a level 0 read returns, the needed leaf and those of the next three entries that are valid leaves are placed in the 4 KiB cache, so a copy that moves up through consecutive pages needs one table read for every 16 KiB. The other leaves of the read are not placed. A sequential copy has already used those before the needed one, and with 64 functions sharing the cache, those further on would mostly be replaced before the copy reaches them. A pointer to that level 0 table is placed in the 4 KiB cache as well, under the first page of its 2 MiB region, so the next walk in the region reads only level 0 even when the table-pointer cache no longer holds it.

No walk starts for a function in teardown. Its lookups, including those already waiting for a walker, are answered with a retry, and the requesting unit discards the descriptor fetch, data request, record or message that made them. A walk that started before the teardown is left to the function's invalidation, which marks it stale.

A leaf's set is chosen from its whole page number and its function, and a pointer's from its region number and its function. When function f uses IOVA B + f x S, with S a power of two of at least 4 KiB and B a multiple of 64 x S, or when every function uses the same IOVA, the 64 leaves of that IOVA take 64 different sets. Their pointers do as well when S is at least 2 MiB. A pointer never takes the set of the first leaf of its own region. A new entry goes into a free way of its set, else into a leaf used once, else into a leaf used more than once, and only last into an entry still waiting for its first use. Among the leaves used once, and among those used more than once, a leaf not used since the set last aged goes first. A fill that has to replace a recently used leaf ages the set. An entry that stays unused through two ages is then replaced like a leaf used once, and a leaf that is not used between two ages counts as used once again. A hit on a pointer does not count as a use, so a pointer stays as long as the walks in its region keep finding it. Every entry placed, pointers included, counts against the function's LEAF_CAP, and a function at its cap replaces one of its own entries in that set or places nothing. Nothing read by a walk that an invalidation of its function has overtaken is placed. A range invalidation also removes the pointers of the 2 MiB and 1 GiB regions it overlaps.

In bypass mode the IOVA is the physical address, any 64-bit value, with read and write allowed. After reset a function translates with MF_XLAT_ROOT at 0, so you must program the root or set BYPASS before the function's first copy.

Changes to MF_XLAT_ROOT, MF_XLAT_CTRL and the tables themselves are seen by the block only after an invalidation that covers them completes. Until then, cached leaves and translations held by requests in progress can still be used.

Copies
======

Queue operation
---------------

You set a queue up with QR_DESC_BASE, QR_CPL_BASE and QR_CTRL (ENABLE, LOG2_SIZE, VECTOR), then write descriptors into the ring and write the new tail to the queue's doorbell. The ring positions from the block's fetch position up to the tail, less one and modulo the ring size, hold new descriptors, so a ring of 2^n entries holds at most 2^n - 1 outstanding descriptors. A doorbell must never move the tail back over descriptors already handed over, and you should change QR_DESC_BASE, QR_CPL_BASE or LOG2_SIZE only while the queue is disabled and BUSY is clear.

The block reads descriptors through the function's translation with read permission, in reads of 32 to 256 bytes that start on a descriptor boundary. A fetch never crosses a 256-byte host boundary or the end of the ring and is never longer than the function's MRRS. A function has at most 4 fetches outstanding and holds at most 64 descriptors at once, and every function is guaranteed room for 4. The remaining 256 slots are divided evenly between the functions that have work (a doorbell pending on an enabled queue, a fetch in flight or descriptors held), so with all 64 functions busy each can hold 8. When one more function starts work, every function's limit drops to 8 descriptors at once and then grows by one every 16 cycles toward 4 plus its even part, so functions that fetch first cannot take the slots of those that ring later. A function that holds more than its part keeps those descriptors and fetches again only when it is below its part. The block may read a ring position more than once, for example after a restart.

Each descriptor runs as one copy. Descriptors of one function and direction start in queue order, and the H2D and D2H descriptors of one function run side by side, even from one queue. When a descriptor is done, its record is written through the translation with write permission. An H2D descriptor is done when every AXI write response of its requests has returned. A D2H descriptor is done when every one of its write TLPs has been accepted on RQ. A write TLP counts as accepted when its header is, and its payload may still be on the data channel. Because the controller keeps PCIe ordering, a read issued after that header still sees the written bytes. Records of one queue are written in ring order, and after a record's header has been accepted on RQ, the queue's vector gets an MSI-X event if the descriptor's irq bit is set. QR_HEAD advances past a descriptor when its record header is accepted.

A descriptor with length 0 does no copy and gets a record with status OK in its turn. A fenced descriptor issues no request (no RQ read for H2D, no AXI read for D2H) until every earlier descriptor of its queue is done.

Clearing ENABLE stops fetching. Descriptors already fetched run to the end and get their records, and BUSY stays set until they do. Set ENABLE again only after BUSY reads 0.

Copy semantics
--------------

An H2D copy reads ``length`` bytes of host memory from ``host_iova`` and writes them at aperture offsets from ``dev_off``. A D2H copy reads the aperture and writes host memory. Addresses and lengths are byte-granular, and no byte outside a copy's source and destination ranges is read on RQ or written on either side, except that AXI read bursts fetch whole beats. The copy is split into requests, each translated on its own:

* a read request never crosses a host address that is a multiple of the smaller of MRRS and 512 bytes, and every read is as long as that rule and the end of the copy allow,
* a D2H write request follows the same rule with the smaller of MPS and 512 bytes.

Because leaves are 4 KiB or larger and aligned, these cuts also stop every request at 4 KiB and leaf boundaries. The host address of each request is its translated address (bypass: the IOVA). H2D reads are charged to the function's tag and line quotas, where a read holds one data tag and one line per 64-byte aligned block of host addresses it touches. Each request's device range becomes AXI bursts as described under Device port.

Scheduling
----------

Reads and writes each get a weighted deficit round robin over functions, with a quantum of MF_WEIGHT x 64 bytes. A function that has a descriptor to run but no request ready, for example while the translation of its next request is looked up, still gets its quantum in every round and can bank up to four quanta above 512 bytes, so the rounds it waits through do not lower its share. Completion records and MSI-X messages are charged to their function's write share. Of the 216 data tags and 1,024 lines, each function always gets up to its MIN and can take from the shared pool, which is the total less the sum of every function's MIN (zero when the minimums sum past the total), up to its MAX. A read holds its tag and its lines from the cycle its header is accepted on RQ until the read has ended and its data has been used. A MIN above MAX acts as MAX. The block never holds more data reads in flight than 216 or more lines than 1,024 in total, nor more than MAX of either for one function. When minimums sum past the total, QUOTA_OVERCOMMIT is set and minimums become best effort. A function waits while its next read needs more lines or tags than its MAX, or than its MIN and the shared pool can give, and the other functions go on. While a function waits for room in the shared pool or in the block and that room keeps being returned, it keeps its turn in the read round, so no other function reads past it from the shared pool and no deficit is raised. When no read has returned the room it lacks (shared tags, shared lines, or tags or lines of the block) for 256 cycles, the round goes on without it until such room is returned again. Table reads, descriptor fetches, records and MSI-X messages take precedence on RQ and are not charged to quotas.

Tags
----

Tags 0 to 7 serve table reads, 8 to 39 descriptor fetches and 40 to 255 data reads. A tag belongs to one read from the cycle its header is accepted on RQ until the read has ended and its data has been used, and only then can it be reused. A read ends at its last byte, on a UR or CA completion, or on timeout.

A completion is accepted when its tag is in use, ``rc_func_i`` is the read's function, its Lower Address equals bits [6:0] of the address of the next byte expected and its Byte Count equals the bytes still expected. Completions of one tag arrive in address order. A descriptor fetch is split only at multiples of 64 bytes, as the Base Specification's RCB rule requires, and other reads may be split at any dword. Completions of different tags interleave freely. A UR, CRS or CA completion is matched on tag and function only. Any other completion is unexpected. An unexpected completion is dropped, never delivered, and raises FK_CPL_UNEXPECTED, and the read it may belong to keeps waiting.

A poisoned completion marks its read failed and still advances it, so the tag stays in use and its data is discarded until the last byte arrives or the read times out. The host must answer every read within 2 x T x 256 cycles (T is MG_CPL_TIMEOUT). A completion that arrives later than that can match a new read that reused the tag after quarantine, which the block cannot tell apart. FLR done does not wait for quarantined tags, because no completion of the function is accepted for them.

Completion timeout
------------------

With MG_CPL_TIMEOUT set to T, a read times out no earlier than T x 256 cycles and no later than (T + 2) x 256 cycles after its header was accepted on RQ. A timed-out tag is held in quarantine for at least T x 256 more cycles, and completions arriving for it meanwhile are unexpected. A change of T applies to reads already in flight. A table read that times out keeps its walker until its tag leaves quarantine.

Completion and error handling
=============================

Status codes
------------

.. list-table:: Record status
   :header-rows: 1
   :widths: 8 20 72

   * - Code
     - Name
     - Meaning
   * - 0x00
     - ST_OK
     - Copy done
   * - 0x01
     - ST_DESC_ERR
     - Bad direction or reserved control bits
   * - 0x02
     - ST_XLAT_FAULT
     - A lookup for the descriptor faulted
   * - 0x03
     - ST_APERTURE
     - A device access fell outside the aperture
   * - 0x04
     - ST_CPL_UR
     - A read got a UR or CRS completion
   * - 0x05
     - ST_CPL_CA
     - A read got a CA completion
   * - 0x06
     - ST_POISON
     - A read got a poisoned completion
   * - 0x07
     - ST_TIMEOUT
     - A read timed out
   * - 0x08
     - ST_AXI_ERR
     - An AXI response was not OKAY
   * - 0x09
     - ST_GATE_DROP
     - A request was dropped at the RQ gate

Fault kinds
-----------

Every fault sets bit k of its function's FN_FAULT (and MF_FAULT) and goes into the PF fault log. A fault entry carries the function, the queue, the kind and an address. The queue is the one whose request or register failed: the descriptor's queue for a fetch, a record, a data read or write and any lookup made for them. It is 0 for faults that belong to no queue (FK_MMIO anywhere but QR_DESC_BASE to QR_TAIL of an existing queue, FK_CPL_UNEXPECTED, table reads and FK_MSIX_XLAT, because a message belongs to a vector).

.. list-table:: Fault kinds
   :header-rows: 1
   :widths: 6 22 42 30

   * - Kind
     - Name
     - Raised once per
     - Address
   * - 0
     - FK_MMIO
     - Refused MMIO write
     - BAR offset
   * - 1
     - FK_DOORBELL
     - Dropped doorbell
     - Value written, the whole dword as it arrived
   * - 2
     - FK_DESC
     - Descriptor error
     - IOVA of the descriptor
   * - 3
     - FK_XLAT
     - Faulting lookup
     - IOVA
   * - 4
     - FK_APERTURE
     - Request outside the aperture
     - Aperture offset of the request
   * - 5
     - FK_CPL_UNEXPECTED
     - Unexpected completion (function from ``rc_func_i``)
     - Tag
   * - 6 to 9
     - FK_CPL_UR, FK_CPL_CA, FK_CPL_POISON, FK_CPL_TIMEOUT
     - Read that ended with UR or CRS, CA, poison or timeout
     - Host address of the read
   * - 10, 11
     - FK_AXI_RD, FK_AXI_WR
     - Request with an AXI error response
     - Aperture offset of the request
   * - 12
     - FK_GATE_DROP
     - Header dropped at the RQ gate
     - Host address
   * - 13
     - FK_QUEUE_HALT
     - Queue halt
     - Ring position of the failing descriptor
   * - 14
     - FK_MSIX_XLAT
     - Message dropped on a failed lookup
     - Message address

A request's fault carries the address of its first byte, also when only its second burst fails. A table read that fails raises the matching FK_CPL kind for the PF (queue 0), and every lookup that was waiting on it faults with FK_XLAT for its own function and queue.

Table reads are the PF's own requests. While the PF has no bus mastering or is in teardown they wait, and so do the lookups that miss. A descriptor fetch that reaches the RQ gate after its function lost bus mastering or entered teardown is dropped with FK_GATE_DROP, and the fetch ends as a failed fetch with ST_GATE_DROP.

Descriptor errors
-----------------

When a request of a descriptor fails, the block issues no further request for it, waits until every request already issued has finished, and writes its record with the failing status. A request counts as issued once the scheduler has passed it toward RQ, so up to 8 reads or 4 writes of the descriptor that were already queued for RQ can still be sent after the failure is known. A read's failure is known when its first UR, CA or poisoned completion is taken, before its tag is returned, and a timeout is known when the read times out. If several requests fail, the record carries the status of one of them. An H2D request whose read fails issues no AXI write, so it never raises FK_AXI_WR. The queue then halts. The destination bytes of a failed descriptor are not specified, but no byte outside its destination range and no byte outside the aperture is written.

.. list-table:: Error cases
   :header-rows: 1
   :widths: 34 14 26 26

   * - Case
     - Record status
     - Faults
     - Other effects
   * - Bad direction or reserved control bit
     - ST_DESC_ERR
     - FK_DESC, FK_QUEUE_HALT
     - No request issued
   * - Data lookup faults
     - ST_XLAT_FAULT
     - FK_XLAT, FK_QUEUE_HALT
     - Requests before the fault complete
   * - Device range outside the aperture
     - ST_APERTURE
     - FK_APERTURE, FK_QUEUE_HALT
     - H2D: the host read still happens, the failing burst is not written. D2H: no AXI read and no TLP for the request.
   * - UR or CRS completion
     - ST_CPL_UR
     - FK_CPL_UR, FK_QUEUE_HALT
     - Tag freed
   * - CA completion
     - ST_CPL_CA
     - FK_CPL_CA, FK_QUEUE_HALT
     - Tag freed
   * - Poisoned completion
     - ST_POISON
     - FK_CPL_POISON, FK_QUEUE_HALT
     - The read keeps its tag and discards its data until every byte has arrived or it times out. Nothing of it is written.
   * - Read timeout
     - ST_TIMEOUT
     - FK_CPL_TIMEOUT, FK_QUEUE_HALT
     - Tag quarantined
   * - AXI write error (H2D)
     - ST_AXI_ERR
     - FK_AXI_WR, FK_QUEUE_HALT
     - 
   * - AXI read error (D2H)
     - ST_AXI_ERR
     - FK_AXI_RD, FK_QUEUE_HALT
     - No TLP for the request
   * - Data request dropped at the gate
     - ST_GATE_DROP
     - FK_GATE_DROP, FK_QUEUE_HALT
     - 
   * - Descriptor fetch fails (lookup, UR, CA, poison, timeout)
     - as above
     - as above, FK_QUEUE_HALT
     - The record goes to the fetch's first descriptor with cookie 0
   * - Record lookup faults or record dropped at the gate
     - none
     - FK_XLAT or FK_GATE_DROP, FK_QUEUE_HALT
     - ERROR shows ST_XLAT_FAULT or ST_GATE_DROP. No MSI-X event.
   * - Unexpected completion
     - none
     - FK_CPL_UNEXPECTED
     - Dropped

Queue halt and restart
----------------------

A halted queue shows HALTED with ERROR holding the status. QR_HEAD points after the failing descriptor when its record was written, and at it when the record itself could not be written (translation fault or gate drop), so a restart runs that descriptor again. The queue starts no new fetch. A fetch already started may still reach RQ, and its descriptors are discarded. Descriptors fetched after the failing one are discarded without records. Those that copy in the failing descriptor's direction issue no new request once the failure is known, like the failing descriptor itself, and those of the other direction issue none once the queue has halted. Requests already queued for RQ may still be sent. Each discarded descriptor keeps its place until its requests in flight have finished, and BUSY shows that. A doorbell to a halted queue is still taken.

To restart, write RESTART. If BUSY is clear, the restart takes effect when the write is applied. If BUSY is set, the restart waits and takes effect in the cycle that BUSY clears, so a halted queue never reads BUSY clear while a restart waits. The restart clears HALTED and ERROR and fetching resumes at QR_HEAD, so the discarded descriptors run again. A restart of a queue that is not halted does nothing. The record phase follows the ring position as before.

Bus-master clear halts every enabled queue of the function with ERROR ST_GATE_DROP and one FK_QUEUE_HALT each. Its records cannot be written, so QR_HEAD stays after the last descriptor that got one.

A queue that is already halted when bus mastering is cleared keeps its ERROR and logs no FK_QUEUE_HALT. This holds for a queue halted by an earlier clear too, so it keeps ST_GATE_DROP. A restart that has taken effect counts as a running queue. A RESTART accepted at or before the rising edge that registers the clear is applied before it (see Function teardown), so with BUSY clear the queue is halted again with ST_GATE_DROP and one FK_QUEUE_HALT. A restart that is still waiting for BUSY when the clear takes effect is cancelled, and the queue stays halted with its earlier ERROR. You restart such a queue once bus mastering is set again.

MSI-X
=====

Each function has 16 MSI-X vectors. An event for vector v of function f is delivered as follows:

* MSI-X disabled for f: the event is dropped,
* MSI-X enabled, function mask clear and vector unmasked: one message,
* MSI-X enabled and f or v masked: the pending bit of v is set.

Each event on an unmasked vector sends its own message. When a vector is unmasked (its mask bit cleared or the function mask cleared) with its pending bit set, exactly one message is sent and the bit is cleared, even when an event for that vector arrives in the same cycle. Clearing MSI-X Enable keeps the pending bits, and setting it again sends one message for each unmasked vector whose pending bit is set. A message whose vector is masked before it is sent returns to its pending bit, and one whose function disables MSI-X or is torn down first is dropped. A message already formed when its vector is masked may still be sent.

A message is a 4-byte memory write of MSIX_DATA with all byte enables set. The block reads the entry when it forms the message, so a write to the entry that is applied before then is used. You should change an entry only while it is masked, as PCIe requires, and the outcome of changing an unmasked entry while a message forms is not specified. The message address is an IOVA of the function. It is translated through f's own translation with write permission, like any other write of f. If that lookup faults, no message is sent, FK_MSIX_XLAT is raised and the pending bit stays clear. A message also passes the RQ gate like every other request.

Queue events come from records as described under Queue operation. When the matching enable is set, the PF also gets an invalidation event on INV_VECTOR for every command that completes, and a fault event on FAULT_VECTOR each time an entry goes into an empty fault log. Exactly one invalidation event is raised per command, so two commands that complete in the same cycle raise two events and DONE advances by two. Up to 255 invalidation events and 255 fault events of the PF can wait for a message slot, and an event beyond that merges with those waiting.

Translation invalidation
========================

The PF invalidates cached translations through a command queue of 8 places. Check CREDITS, write MG_INV_ADDR for a range command, then write MG_INV_CMD. A command written with no credit is refused and sets OVERFLOW, and it is not run. Scope 3 acts as scope 2. The register bus never waits.

.. list-table:: Scopes
   :header-rows: 1
   :widths: 15 85

   * - Scope
     - Covers
   * - 0, range
     - Leaves of function FUNC that overlap IOVA pages MG_INV_ADDR to MG_INV_ADDR + (PAGES + 1) x 4 KiB
   * - 1, function
     - Every cached translation of function FUNC
   * - 2, all
     - Every cached translation of every function

A command completes when no cached translation in its scope is left and no request that used a translation from before the command started is still in flight for a function in its scope. A read is in flight until its last completion or its timeout, and a write (data, record or message) until it is accepted on RQ. After completion, every later request of those functions uses table contents read after the command began. DONE advances by one as each command completes. Commands may complete out of order, because a slow drain of one function never delays another function's invalidation or FLR. To wait for one command, wait until DONE has advanced by the number of commands written so far, or keep one command in the queue at a time.

Function teardown
=================

Teardown of a function starts on an FLR request, a bus-master clear, or the VF leaving the enabled set. While it lasts:

* MMIO to the function is refused (UR or dropped with FK_MMIO),
* no new request of the function reaches RQ, and queued work not yet on RQ is discarded,
* reads in flight run to their last completion or timeout, and their data is discarded (no AXI write, no descriptor used, no record),
* AXI writes already issued run to their responses, and no new AXI access starts,
* no record and no message is sent,
* an invalidation of the whole function runs.

A CQ request accepted before a teardown starts is applied as if the teardown came after it. A request accepted at or before the rising edge that first registers the sideband change counts as accepted before it, and the teardown waits until the request has been applied, so the scrub acts on its result and its faults.

Requests of the function that were already queued may reach the RQ gate and be dropped there with FK_GATE_DROP, and the number of such entries is not specified.

A write burst of the function that was issued before the teardown still gets all of its W beats. Beats whose data had not yet been taken from the completion buffer when the teardown started are sent with ``m_axi_wstrb_o`` all zero, so the bytes they would have written keep their old values. Earlier beats of such a burst may already have written their bytes.

For an FLR or a VF removal, the function is then scrubbed. Its queue registers, descriptors, MSI-X table and PBA and fault status return to reset values. Its management block keeps its values. After an FLR, ``sb_flr_done_o[f]`` pulses once, within 600 cycles of the later of the FLR request and the last completion or timeout of a read of f (data or descriptor fetch). Cycles in which the subordinate holds off the address, a data beat or the response of an AXI write of f issued before the FLR are added to that bound. Cycles in which its beats wait behind the beats of earlier bursts of other functions are not added. Nothing else delays it: data of other functions waiting for the device port never holds a torn-down function's lines, and a table read for f, which the function's invalidation has marked stale, is not waited for. Such a table read keeps its walker and tag until its completion, or until its tag leaves quarantine after a timeout, counted against no function. An FLR of the PF tears down and scrubs every function and pulses ``sb_flr_done_o[0]`` after the last of them, within the same bound counted from the later of the request and the last completion or timeout of a read of any function.

For a bus-master clear, the queues halt as described under Queue halt and restart and nothing is scrubbed. The function keeps its pending bits, and while bus mastering is off every vector acts as masked, so a pending message is sent once bus mastering returns and its vector is unmasked. Messages already formed when the teardown starts are discarded. Teardown ends when the drain is over, within the FLR bound counted from the later of the clear and the last completion or timeout of a read of f. When bus mastering is set again, you restart the queues.

A VF that leaves the enabled set is scrubbed without an FLR done. A VF that joins it starts from reset values. Other functions, and the PF in particular, keep running through any change of VF Enable or NumVFs.

Fault log
=========

The PF fault log holds 32 entries, oldest first. Faults go in the order they are raised, and the order among faults raised in the same cycle is not specified. Read MG_FAULT_LOG as one 8-byte access, because a read of either dword removes the entry. An empty log reads as zero.

.. list-table:: Fault log entry
   :header-rows: 1
   :widths: 12 14 74

   * - Bits
     - Field
     - Description
   * - [3:0]
     - KIND
     - Fault kind
   * - [9:4]
     - FUNC
     - Function
   * - [13:10]
     - QUEUE
     - Queue number
   * - [15]
     - VALID
     - 1 for an entry, 0 when the log was empty
   * - [63:16]
     - ADDR
     - Bits [47:0] of the fault's address

When the log is full, a fault still sets its status bit and MG_FAULT_OVERFLOW counts it, so no source ever waits.

Concurrent requests
===================

.. list-table:: Requests that meet
   :header-rows: 1
   :widths: 35 65

   * - Requests
     - Outcome
   * - Doorbell and RESTART write to one queue
     - Applied in arrival order. Because a halted queue takes doorbells, either order ends with the queue running to the new tail.
   * - MMIO read after a write to the same register
     - The read returns the value written, as changed by any side effect of the write.
   * - Two copies writing one device or host address
     - Order is free, between queues and between descriptors of one queue. Use a fence to order them.
   * - A copy reading what another copy writes
     - Order is free unless the reader is fenced behind the writer in one queue.
   * - Records of different queues
     - Order is free. Within one queue, records follow ring order.
   * - A record and its data, an MSI-X message and its record
     - The record never passes its data (D2H write TLPs on RQ, H2D AXI write responses), and the message never passes its record on RQ.
   * - Invalidation and a walk for the same page
     - The walk's result is discarded and the requester looks up again, so the table read may repeat. No request after the command completes uses the old entry.
   * - Completion for a free or quarantined tag
     - Dropped and logged as FK_CPL_UNEXPECTED. A read that now owns a reused tag is not disturbed.
   * - Unmask and an event for the same vector
     - Exactly one message for the pending bit and any event in the same cycle. Events after the unmask send their own messages.
   * - MSI-X entry rewrite and pending delivery
     - The entry as written before the message forms is used.
   * - Teardown and reads in flight
     - Completions are accepted and their data discarded.
   * - Quota or weight change in mid-traffic
     - Takes effect at once. The totals in use never exceed the data tags and lines that exist, and nothing already admitted is revoked.
   * - Aperture change in mid-traffic
     - Each request is checked against the aperture just before its first burst is issued.
   * - Fault while the PF log is full
     - The status bit is set and the overflow counter counts it.
   * - FN_FAULT clear and a new fault of the same kind
     - The bit stays set.
   * - Fault log read and a new fault in the same cycle
     - The read returns the oldest entry and the new fault is appended.
   * - NumVFs or VF Enable change under PF traffic
     - The PF and the VFs that stay enabled are unaffected.
   * - FLR of one VF while another function's invalidation drains
     - Each proceeds on its own.
   * - MPS or MRRS change in mid-traffic
     - Requests split after the registered value changes use the new size.
   * - Read timeout and its late completion at the same time
     - The read ends exactly once, either way, and the tag is freed exactly once.
