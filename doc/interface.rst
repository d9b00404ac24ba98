==================================
Hutton-NPU interface specification
==================================

The block is seen through three interfaces: the clock, reset and interrupt
pins, a 32-bit AXI4-Lite subordinate port for the registers, and a 128-bit
AXI4 manager port through which it reads and writes system memory. Software
drives it through descriptors, weight streams, semaphores and a completion
queue in memory. This document gives everything that is visible at these
ports. The C header ``include/hn_regs.h`` holds the same offsets, fields and
layouts, and a test in ``make test`` compares it with the RTL package.

Ports
=====

All ports are synchronous to ``clk``. Widths are those of the package
(``AXIL_ADDR_W`` = 12, ``AXIL_DATA_W`` = 32, ``AXI_ADDR_W`` = 40,
``AXI_DATA_W`` = 128, ``AXI_ID_W`` = 5).

.. list-table:: Clock, reset and interrupt
   :header-rows: 1
   :widths: 20 10 10 60

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - The one clock, 425 MHz target.
   * - ``rst_n``
     - in
     - 1
     - Reset, active low, asserted asynchronously and released through a
       two-stage synchronizer.
   * - ``irq``
     - out
     - 1
     - Level interrupt, ``|(IRQ_STATUS & IRQ_ENABLE)``, registered.

.. list-table:: AXI4-Lite subordinate
   :header-rows: 1
   :widths: 20 10 10 60

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_axil_awvalid``, ``s_axil_awready``
     - in, out
     - 1, 1
     - Write address handshake
   * - ``s_axil_awaddr``
     - in
     - 12
     - Write byte address
   * - ``s_axil_awprot``
     - in
     - 3
     - Ignored
   * - ``s_axil_wvalid``, ``s_axil_wready``
     - in, out
     - 1, 1
     - Write data handshake
   * - ``s_axil_wdata``
     - in
     - 32
     - Write data
   * - ``s_axil_wstrb``
     - in
     - 4
     - Byte strobes, where a low strobe keeps that byte
   * - ``s_axil_bvalid``, ``s_axil_bready``
     - out, in
     - 1, 1
     - Write response handshake
   * - ``s_axil_bresp``
     - out
     - 2
     - OKAY, or SLVERR for an unmapped address
   * - ``s_axil_arvalid``, ``s_axil_arready``
     - in, out
     - 1, 1
     - Read address handshake
   * - ``s_axil_araddr``
     - in
     - 12
     - Read byte address
   * - ``s_axil_arprot``
     - in
     - 3
     - Ignored
   * - ``s_axil_rvalid``, ``s_axil_rready``
     - out, in
     - 1, 1
     - Read data handshake
   * - ``s_axil_rdata``
     - out
     - 32
     - Read data, 0 for an unmapped address
   * - ``s_axil_rresp``
     - out
     - 2
     - OKAY, or SLVERR for an unmapped address

.. list-table:: AXI4 manager
   :header-rows: 1
   :widths: 20 10 10 60

   * - Port
     - Dir
     - Width
     - Description
   * - ``m_axi_awvalid``, ``m_axi_awready``
     - out, in
     - 1, 1
     - Write address handshake
   * - ``m_axi_awid``
     - out
     - 5
     - Write tag, 0 to 15
   * - ``m_axi_awaddr``
     - out
     - 40
     - Burst address, 16-byte aligned
   * - ``m_axi_awlen``
     - out
     - 8
     - Beats minus 1, at most 31
   * - ``m_axi_awsize``
     - out
     - 3
     - Always 4 (16 bytes)
   * - ``m_axi_awburst``
     - out
     - 2
     - Always INCR (1)
   * - ``m_axi_awlock``
     - out
     - 1
     - Always 0
   * - ``m_axi_awcache``
     - out
     - 4
     - Always 4'b0011
   * - ``m_axi_awprot``
     - out
     - 3
     - Always 0
   * - ``m_axi_awqos``
     - out
     - 4
     - Always 0
   * - ``m_axi_wvalid``, ``m_axi_wready``
     - out, in
     - 1, 1
     - Write data handshake
   * - ``m_axi_wdata``
     - out
     - 128
     - Write data
   * - ``m_axi_wstrb``
     - out
     - 16
     - Byte strobes
   * - ``m_axi_wlast``
     - out
     - 1
     - Last beat of a burst
   * - ``m_axi_bvalid``, ``m_axi_bready``
     - in, out
     - 1, 1
     - Write response handshake
   * - ``m_axi_bid``
     - in
     - 5
     - Write response tag
   * - ``m_axi_bresp``
     - in
     - 2
     - Write response
   * - ``m_axi_arvalid``, ``m_axi_arready``
     - out, in
     - 1, 1
     - Read address handshake
   * - ``m_axi_arid``
     - out
     - 5
     - Read tag, 0 to 31
   * - ``m_axi_araddr``
     - out
     - 40
     - Burst address, 16-byte aligned
   * - ``m_axi_arlen``
     - out
     - 8
     - Beats minus 1, at most 15
   * - ``m_axi_arsize``
     - out
     - 3
     - Always 4 (16 bytes)
   * - ``m_axi_arburst``
     - out
     - 2
     - Always INCR (1)
   * - ``m_axi_arlock``
     - out
     - 1
     - Always 0
   * - ``m_axi_arcache``
     - out
     - 4
     - Always 4'b0011
   * - ``m_axi_arprot``
     - out
     - 3
     - Always 0
   * - ``m_axi_arqos``
     - out
     - 4
     - Always 0
   * - ``m_axi_rvalid``, ``m_axi_rready``
     - in, out
     - 1, 1
     - Read data handshake
   * - ``m_axi_rid``
     - in
     - 5
     - Read data tag
   * - ``m_axi_rdata``
     - in
     - 128
     - Read data
   * - ``m_axi_rresp``
     - in
     - 2
     - Read response
   * - ``m_axi_rlast``
     - in
     - 1
     - Last beat of a burst

Reset at the ports
------------------

While ``rst_n`` is low, and until the synchronized reset is released two
clock edges after ``rst_n`` rises, ``s_axil_awready``, ``s_axil_wready``
and ``s_axil_arready`` are low, ``s_axil_bvalid`` and ``s_axil_rvalid`` are
low, and the AXI4 manager valids (``m_axi_awvalid``, ``m_axi_wvalid``,
``m_axi_arvalid``) are low. ``irq`` is low. The memory interconnect must be
reset with the block, because transfers in flight at the reset are
abandoned.

AXI4-Lite subordinate
---------------------

Reads and writes are handled one at a time, and a ready rises no earlier
than the cycle after its valid. Address bits 1:0 are ignored, so each
access addresses a whole 32-bit register. A write updates only the
bytes whose strobe is set. An unmapped address answers SLVERR, and a read of
it returns 0. A write to a read-only register is ignored and answered OKAY.
A read of a write-only register returns 0 with OKAY.

AXI4 manager
------------

Bursts are INCR with 16-byte beats and do not cross a 4 KB boundary.
Read bursts are at most 16 beats and write bursts at most 32 beats. Up to 32
reads (ARID 0 to 31) and 16 writes (AWID 0 to 15) are outstanding, and no
two outstanding bursts of one direction share an ID. Read data is accepted
in any order and interleaved between IDs. Write data follows the order of
the write addresses, and the block can present a burst's write data before
its address, so a subordinate must either take it or hold
``m_axi_wready`` low until the address arrives. ``m_axi_rready`` and ``m_axi_bready`` may be held low
while the block has no room for the data.

Write strobes cover the bytes written. A tile store whose run starts or ends
in the middle of a beat leaves the other eight bytes of that beat
unstrobed, and a semaphore write strobes only its four bytes. When a fault
cancels a write burst whose address was already issued, its remaining beats
carry WSTRB = 0. A response of SLVERR or DECERR faults the descriptor that
issued the burst (see `Records`_). An error on a burst of a descriptor's
ring read is recorded as that read fault even when the data read also
breaks a legality rule. The block issues no exclusive access.

Registers
=========

Offsets are byte offsets on the AXI4-Lite port. Registers are 32 bits,
and bits not listed read as 0 and ignore writes.

.. list-table:: Register map
   :header-rows: 1
   :widths: 9 20 9 12 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x484E5055
     - Block identifier
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010001
     - Release, major in bits 31:16 and minor in bits 15:0 (1.1)
   * - 0x008
     - ``CTRL``
     - RW
     - 0
     - Bit 0 ``enable``: descriptors are fetched only while set
   * - 0x00C
     - ``STATUS``
     - RO
     - 0x9
     - Bit 0 ``idle``, bit 1 ``overflow`` (sticky), bit 2
       ``record_error`` (sticky), bit 3 ``gb_clear`` (buffer clear after
       reset in progress), bits 10:8 ``jobs`` queued
   * - 0x010
     - ``IRQ_STATUS``
     - RW1C
     - 0
     - Bit 0 completion, bit 1 fault, bit 2 overflow, bit 3 record error,
       bit 4 ECC corrected, bit 5 ECC uncorrectable
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Same bits as ``IRQ_STATUS``
   * - 0x018
     - ``DOORBELL``
     - WO
     - n/a
     - Bits 15:0 new ring tail
   * - 0x01C
     - ``ERROR_CLEAR``
     - WO
     - n/a
     - Bit 0 clears the overflow error, bit 1 clears the record error
   * - 0x020
     - ``RING_BASE_LO``
     - RW
     - 0
     - Bits 31:10 ring base address bits 31:10, bits 9:0 read 0
   * - 0x024
     - ``RING_BASE_HI``
     - RW
     - 0
     - Bits 7:0 ring base address bits 39:32
   * - 0x028
     - ``RING_SIZE``
     - RW
     - 1
     - Bits 15:0 ring entries, a power of two from 1 to 32,768
   * - 0x02C
     - ``RING_HEAD``
     - RO
     - 0
     - Bits 15:0 index of the next descriptor to fetch
   * - 0x030
     - ``RING_TAIL``
     - RO
     - 0
     - Bits 15:0 last accepted doorbell tail
   * - 0x040
     - ``CQ_BASE_LO``
     - RW
     - 0
     - Bits 31:5 completion queue base bits 31:5, bits 4:0 read 0
   * - 0x044
     - ``CQ_BASE_HI``
     - RW
     - 0
     - Bits 7:0 completion queue base bits 39:32
   * - 0x048
     - ``CQ_SIZE``
     - RW
     - 1
     - Bits 15:0 queue entries, a power of two from 1 to 32,768
   * - 0x04C
     - ``CQ_HEAD``
     - RW
     - 0
     - Bits 15:0 consumer index, written by software
   * - 0x050
     - ``CQ_TAIL``
     - RO
     - 0
     - Bits 15:0 producer index
   * - 0x060
     - ``ABORT``
     - WO
     - n/a
     - Write 1 to bit 0 to abort the oldest unretired job
   * - 0x080
     - ``COUNTER_CTRL``
     - RW
     - 0
     - Bit 0 ``clear`` (self-clearing, reads 0), bit 1 ``freeze``
   * - 0x090, 0x094
     - ``CYCLES_LO``, ``CYCLES_HI``
     - RO
     - 0
     - Clock cycles
   * - 0x098, 0x09C
     - ``MAC_ACTIVE_LO``, ``MAC_ACTIVE_HI``
     - RO
     - 0
     - Multiplier lanes issued a product, summed over cycles
   * - 0x0A0, 0x0A4
     - ``STALL_LO``, ``STALL_HI``
     - RO
     - 0
     - Cycles in a feed or drain phase with no lane active
   * - 0x0A8, 0x0AC
     - ``GB_ACCESS_LO``, ``GB_ACCESS_HI``
     - RO
     - 0
     - Buffer bank accesses, summed over cycles
   * - 0x0C0
     - ``POWER_STATUS``
     - RO
     - see text
     - Bits 15:0 cluster clock on (bit ``r*4 + c``), bits 23:16 bank awake
   * - 0x0D0
     - ``ECC_CTRL``
     - RW
     - 0x1
     - Bit 0 ``enable``: buffer reads correct and report errors
   * - 0x0D4
     - ``ECC_CAPTURE``
     - RO
     - 0
     - Bit 0 ``valid``, bit 1 ``uncorrectable``, bits 6:4 ``bank``, bits
       18:8 ``row``, bits 31:24 ``syndrome``, of the first error since the
       capture was last cleared
   * - 0x0D8
     - ``ECC_COUNT``
     - RO
     - 0
     - Bits 15:0 corrected errors, saturating at 0xFFFF
   * - 0x0DC
     - ``ECC_CLEAR``
     - WO
     - n/a
     - Bit 0 clears ``ECC_CAPTURE``, bit 1 clears ``ECC_COUNT``
   * - 0x0E0
     - ``ECC_INJECT``
     - RW
     - 0
     - Bit 0 ``arm``, bits 6:4 ``bank``, bits 14:8 ``bit0``, bit 15
       ``second``, bits 22:16 ``bit1``

The ring and completion queue registers must be written only while
``CTRL.enable`` is 0 and ``STATUS.idle`` is 1, except ``CQ_HEAD``, which
you advance at any time as you consume records. ``STATUS.idle`` is set when
no job is queued or in flight and no record is waiting to be written.
After reset every cluster clock is off. The banks start awake and
sleep after 16 idle cycles, as at any other time. A 2x2 build reports
clusters 0, 1, 4 and 5 only.

Interrupt
---------

The command processor raises four events: completion (a completion record's
write response was OKAY), fault (a fault record's write response was OKAY),
overflow (a doorbell was refused) and record error (a record write failed).
The buffer raises two more: ECC corrected (a read corrected a single-bit
error) and ECC uncorrectable (a read found an uncorrectable word, whether
or not a requester used it). Each event sets its bit in ``IRQ_STATUS``, and you clear a bit by writing 1
to it. ``irq`` is high while any bit is set in both ``IRQ_STATUS`` and
``IRQ_ENABLE``.

Buffer errors
-------------

The buffer's SECDED code, its syndrome and the reads that count as live
are given in the block specification, section Error correction. Every read
that the buffer performs with ``ECC_CTRL.enable`` set is checked, including
reads whose data is then discarded. Each corrected error adds 1 to
``ECC_COUNT``, which stops at 0xFFFF. When several banks return an error in
one cycle, all corrected ones are counted, and the capture takes the one in
the lowest-numbered bank.

``ECC_CAPTURE`` holds the first error, corrected or uncorrectable, since
reset or since software last wrote 1 to ``ECC_CLEAR`` bit 0. While
``valid`` is set the capture holds its value. ``bank`` and ``row`` give
the stored word's bank and row, and ``syndrome`` the 8-bit syndrome.

``ECC_INJECT`` arms one injected error. Write ``arm`` = 1 with the bank and
the stored bit positions (0 to 71, data in 63:0 and check bits in 71:64).
The next port write granted to that bank stores its word with those bits
flipped, and ``arm`` then reads 0. Writing ``arm`` = 0 disarms it. The
clear after reset never takes the injection, so an injection armed during
the clear waits for the first port write.

After reset the buffer is cleared (``STATUS.gb_clear``, 2,048 cycles), and
the banks stay awake until the clear has finished. Loads wait for the
clear, and a doorbell during it is accepted.

Counters
--------

The four 64-bit counters count while ``COUNTER_CTRL.freeze`` is 0 and hold
while it is 1. Writing 1 to ``COUNTER_CTRL.clear`` sets all four to 0.
Reading a ``_LO`` register latches the upper half of the same counter, and
the next read of its ``_HI`` register returns the latched value, so a LO
read followed by a HI read gives one consistent 64-bit value.

``MAC_ACTIVE`` adds the multiplier lanes issued a product in each cycle, at
most 512 with INT8 weights and 1,024 with INT4 weights. ``STALL`` counts the
cycles in which a layer is in its feed or drain phase and no lane issued a
product in that same cycle. ``GB_ACCESS`` adds the bank accesses of each cycle, 0 to 8. The
record timestamp is a separate count of cycles since reset and is not
affected by ``clear`` or ``freeze``.

After a fault or an abort the counters show what the array did up to the
flush and nothing of the drain. ``MAC_ACTIVE`` includes every product
issued before the flush, including those still in the lane-count pipeline
when the flush starts, and no product is issued during the flush.
``STALL`` counts no cycle from the first flush cycle until the aborted
layers have left the feed and drain phases. The next layer is counted as
usual.

Requests that meet
==================

.. list-table:: Outcomes of concurrent requests
   :header-rows: 1
   :widths: 35 65

   * - Requests
     - Outcome
   * - Doorbell and overflow clear
     - They cannot meet in one cycle, because AXI4-Lite writes are handled
       one at a time. Bus order decides. A doorbell handled before the
       clear is refused, and one handled after it is treated normally.
   * - Abort and a descriptor retiring in the same cycle
     - The abort is taken in the second cycle after the edge that accepts
       the write. A descriptor that retires in that cycle is not charged.
       The abort goes to the next descriptor of the same job, or, after
       the job's last descriptor, to the next queued job's first
       descriptor, and it is ignored when no job is queued.
   * - Abort and another fault charged to one descriptor in the same cycle
     - The other fault is kept and recorded.
   * - Abort and a fault sequence
     - An abort taken while a fault sequence runs, up to and including the
       cycle in which its fault record is accepted, is ignored.
   * - Abort or a fault charged to the oldest slot in the cycle in which it
       moves into its tail entry
     - The fault moves into the tail entry with the descriptor, and the
       slot is freed without it.
   * - Counter clear and an increment in one cycle
     - The clear wins, and the counter holds 0 after that cycle.
   * - AXI4-Lite read and write of one register arriving together, with
       the write address, the write data and the read address valid in
       one cycle
     - The write is performed first, and the read returns the new value.
       A read whose address is valid before the write data is performed
       first and returns the old value.
   * - Interrupt event and a write-1-to-clear of its ``IRQ_STATUS`` bit in
       one cycle
     - The event wins, and the bit stays set.
   * - Record write failure and ``ERROR_CLEAR`` bit 1 in one cycle
     - The failure wins, and the record error stays set.
   * - DMA load landing and a feeder read on one bank
     - The order is free. The hazard scoreboard does not let a load and a
       read of overlapping regions be in flight together.
   * - Two requesters on one bank
     - Round-robin per bank, one access a cycle. The order is free.
   * - Record write while the completion queue is full
     - The command processor waits until a ``CQ_HEAD`` write frees an
       entry, and then writes the record. No store or semaphore write of a
       younger descriptor is issued meanwhile.
   * - Record of a descriptor and a store or semaphore write of a younger
       one
     - The store or semaphore write is issued only after the record's
       write response.
   * - ``CQ_HEAD`` write and a record write in one cycle
     - The order is free. A record is written only when the queue is not
       full by the ``CQ_HEAD`` value the command processor sees.
   * - Load of a younger descriptor and an unfinished store of an older
       one to an overlapping memory range
     - The load waits for the store's last write response.
   * - Doorbell while clusters are gated and banks asleep
     - All clusters and banks wake if the job queue accepts the doorbell,
       with the cluster clock enables high from the third cycle after the
       write is accepted. A refused or ignored doorbell wakes nothing. The
       doorbell is handled normally.
   * - ``ECC_CLEAR`` bit 0 and a new buffer error in one cycle
     - The error wins, and the capture holds it.
   * - ``ECC_CLEAR`` bit 1 and a corrected error in one cycle
     - The clear wins, and the count holds 0 after that cycle.
   * - ``ECC_INJECT`` write and a port write to its bank in one cycle
     - The injection applies from the next granted port write after the
       register write has taken effect.
   * - ``ECC_INJECT`` write and the buffer taking the armed injection in
       one cycle
     - The write wins. ``arm`` holds the written value, so a new arming
       waits for the next port write to its bank.
   * - Abort while the next layer's weights are preloaded
     - The flush discards the preloaded weights with the rest of the job.
       The next job loads its own weights and is not affected by them.

Memory formats
==============

Memory formats are little-endian. Byte offsets count from the start of
the structure, and reserved fields must be zero.

Tensor layout
-------------

A tensor is stored as N, H, W, C with C padded to a multiple of 8. Each
64-bit word holds channels 8g to 8g+7 of one pixel, channel 8g+i in byte i.
A dense tile of W pixels a row and ``cgroups = ceil(C / 8)`` holds pixel
(y, x), group g at word ``(y * W + x) * cgroups + g``. Channels beyond C in
the last word of an output pixel are written as 0.

Descriptor ring
---------------

Descriptor i is the 1 KiB at ``ring_base + (i mod ring_size) * 1024``. The
block reads it as 64 beats, and beat b holds bytes 16b to 16b+15.

.. list-table:: Descriptor
   :header-rows: 1
   :widths: 14 12 74

   * - Offset
     - Size
     - Field
   * - 0x000
     - 8
     - Weight stream address, 16-byte aligned
   * - 0x008
     - 4
     - Weight stream length in bytes, a multiple of 16
   * - 0x00C
     - 4
     - Flags
   * - 0x010
     - 8
     - Semaphore wait address, 4-byte aligned
   * - 0x018
     - 4
     - Semaphore wait value
   * - 0x01C
     - 4
     - Semaphore signal value
   * - 0x020
     - 8
     - Semaphore signal address, 4-byte aligned
   * - 0x028
     - 8
     - Reserved
   * - 0x030
     - 48
     - Input load transfer
   * - 0x060
     - 48
     - Residual load transfer
   * - 0x090
     - 48
     - Parameter load transfer
   * - 0x0C0
     - 48
     - Store transfer
   * - 0x0F0
     - 16
     - Reserved
   * - 0x100
     - 64
     - Layer
   * - 0x140
     - 128
     - Mapping
   * - 0x1C0
     - 16 x 4
     - Placement of cluster (r, c) at index ``r*4 + c``
   * - 0x200
     - 8 x 32
     - Feeder programs: index r is the west feeder of mesh row r, index 4+r
       the east feeder
   * - 0x300
     - 16 x 4
     - Activation route entry of router (r, c) at index ``r*4 + c``
   * - 0x340
     - 16 x 4
     - Weight route entry of router (r, c) at index ``r*4 + c``
   * - 0x380
     - 128
     - Reserved

.. list-table:: Flags word (offset 0x00C)
   :header-rows: 1
   :widths: 15 85

   * - Bit
     - Field
   * - 0
     - ``sem_wait``
   * - 1
     - ``sem_signal``
   * - 2
     - ``record``
   * - 3
     - ``load_input``
   * - 4
     - ``load_residual``
   * - 5
     - ``load_param``
   * - 6
     - ``store``
   * - 7
     - ``compute``
   * - 8
     - ``weights``
   * - 23:9
     - Reserved
   * - 31:24
     - ``magic``, must be 0xA5

.. list-table:: Region word (4 bytes)
   :header-rows: 1
   :widths: 15 85

   * - Bits
     - Field
   * - 2:0
     - ``first_bank``
   * - 4:3
     - ``bank_log2`` (k)
   * - 15:5
     - ``base_row``
   * - 27:16
     - ``row_count``
   * - 31:28
     - Reserved

.. list-table:: Tile transfer (48 bytes)
   :header-rows: 1
   :widths: 14 10 76

   * - Offset
     - Size
     - Field
   * - 0x00
     - 8
     - ``address``, byte address in memory, a multiple of 8
   * - 0x08
     - 4
     - ``region``, the buffer region
   * - 0x0C
     - 2
     - ``run_bytes``, bytes per run, a multiple of 8
   * - 0x0E
     - 2
     - ``count1``
   * - 0x10
     - 2
     - ``count2``
   * - 0x12
     - 2
     - ``count3``
   * - 0x14
     - 4
     - ``stride1``, bytes
   * - 0x18
     - 4
     - ``stride2``, bytes
   * - 0x1C
     - 4
     - ``stride3``, bytes
   * - 0x20
     - 1
     - ``pad_before1``
   * - 0x21
     - 1
     - ``pad_after1``
   * - 0x22
     - 1
     - ``pad_before2``
   * - 0x23
     - 1
     - ``pad_after2``
   * - 0x24
     - 12
     - Reserved

.. list-table:: Layer (64 bytes at 0x100)
   :header-rows: 1
   :widths: 14 10 76

   * - Offset
     - Size
     - Field
   * - 0x00
     - 2
     - ``in_height``
   * - 0x02
     - 2
     - ``in_width``
   * - 0x04
     - 2
     - ``in_channels``
   * - 0x06
     - 2
     - ``out_channels``
   * - 0x08
     - 2
     - ``out_height``, before pooling
   * - 0x0A
     - 2
     - ``out_width``, before pooling
   * - 0x0C
     - 1
     - ``kind``: 0 convolution, 1 depthwise
   * - 0x0D
     - 1
     - ``filter_rows`` R
   * - 0x0E
     - 1
     - ``filter_cols`` S
   * - 0x0F
     - 1
     - ``stride`` U
   * - 0x10
     - 1
     - ``pad_top``
   * - 0x11
     - 1
     - ``pad_left``
   * - 0x12
     - 1
     - ``int4``: 1 for INT4 weights
   * - 0x13
     - 1
     - ``act_mode``: 0 none, 1 ReLU, 2 ReLU6
   * - 0x14
     - 1
     - ``act_max``, signed upper clamp for ReLU6
   * - 0x15
     - 1
     - ``pool_mode``: 0 none, 1 max, 2 average
   * - 0x16
     - 1
     - ``residual_enable``
   * - 0x17
     - 1
     - Reserved
   * - 0x18
     - 4
     - ``input_region``
   * - 0x1C
     - 4
     - ``output_region``
   * - 0x20
     - 4
     - ``residual_region``
   * - 0x24
     - 4
     - ``param_region``
   * - 0x28
     - 4
     - ``spill_region``
   * - 0x2C
     - 20
     - Reserved

.. list-table:: Mapping (128 bytes at 0x140)
   :header-rows: 1
   :widths: 14 10 76

   * - Offset
     - Size
     - Field
   * - 0x00
     - 1
     - ``filters`` P
   * - 0x01
     - 1
     - ``channels_per_flit`` q, 4 or 8
   * - 0x02
     - 1
     - ``group_log2``
   * - 0x03
     - 1
     - ``fmaps`` n, 1, 2 or 4
   * - 0x04
     - 2
     - ``outputs_per_pass`` F
   * - 0x06
     - 2
     - ``passes``
   * - 0x08
     - 1
     - ``chain_start_rows``, PE-row mask
   * - 0x09
     - 1
     - ``chain_end_rows``, PE-row mask
   * - 0x0A
     - 2
     - ``cluster_enable``, bit ``r*4 + c``
   * - 0x0C
     - 1
     - ``pe_row_enable``
   * - 0x0D
     - 1
     - ``pe_col_enable``
   * - 0x0E
     - 2
     - ``channel_passes`` C, 0 counts as 1
   * - 0x10
     - 8
     - ``act_row`` formula
   * - 0x18
     - 8
     - ``act_col`` formula
   * - 0x20
     - 8
     - ``act_half`` formula
   * - 0x28
     - 8
     - ``w_row`` formula
   * - 0x30
     - 8
     - ``w_col`` formula
   * - 0x38
     - 8
     - ``out_ch`` formula
   * - 0x40
     - 8
     - ``out_row`` formula
   * - 0x48
     - 8
     - ``out_col`` formula
   * - 0x50
     - 1
     - ``act_row_match_shift``
   * - 0x51
     - 1
     - ``act_col_match_shift``
   * - 0x52
     - 1
     - ``w_row_match_shift``
   * - 0x53
     - 1
     - ``w_col_match_shift``
   * - 0x54
     - 2
     - ``out_ch_pass_step``
   * - 0x56
     - 2
     - ``out_row_pass_step``
   * - 0x58
     - 2
     - ``out_col_pass_step``
   * - 0x5A
     - 2
     - ``spill_words``, words per spilling cluster and channel pass
   * - 0x5C
     - 8
     - ``act_port`` formula
   * - 0x64
     - 2
     - ``fmap_out_row_step``
   * - 0x66
     - 26
     - Reserved

.. list-table:: Identifier formula (8 bytes)
   :header-rows: 1
   :widths: 14 10 76

   * - Offset
     - Size
     - Field
   * - 0
     - 1
     - ``row_shift`` (bits 2:0 used)
   * - 1
     - 1
     - ``row_mask``
   * - 2
     - 1
     - ``row_mult``
   * - 3
     - 1
     - ``col_shift`` (bits 2:0 used)
   * - 4
     - 1
     - ``col_mask``
   * - 5
     - 1
     - ``col_mult``
   * - 6
     - 2
     - ``offset``

.. list-table:: Placement (4 bytes)
   :header-rows: 1
   :widths: 14 10 76

   * - Offset
     - Size
     - Field
   * - 0
     - 1
     - ``lrow``
   * - 1
     - 1
     - ``lcol``
   * - 2
     - 1
     - ``dest``: 0 post-processing, 1 chain, 2 spill, 3 none
   * - 3
     - 1
     - Bit 0 ``chain_in``, bit 1 ``reload_in``, bits 7:2 reserved

.. list-table:: Feeder program (32 bytes)
   :header-rows: 1
   :widths: 14 10 76

   * - Offset
     - Size
     - Field
   * - 0x00
     - 2
     - ``base``, input-region word index
   * - 0x02
     - 1
     - Bit 0 ``enable``, bit 1 ``row_all``, bit 2 ``col_all``, bits 7:3
       reserved
   * - 0x03
     - 1
     - Reserved
   * - 0x04
     - 2 each
     - ``count0``, ``count1``, ``count2``, ``count3``
   * - 0x0C
     - 2 each
     - ``stride0``, ``stride1``, ``stride2``, ``stride3``, signed words
   * - 0x14
     - 2
     - ``x_start``, signed
   * - 0x16
     - 2
     - ``y_start``, signed
   * - 0x18
     - 2
     - ``y_pass_step``, signed
   * - 0x1A
     - 2
     - ``x_pass_step``, signed
   * - 0x1C
     - 1
     - ``tag_row_base``
   * - 0x1D
     - 1
     - ``tag_col_base``
   * - 0x1E
     - 1
     - ``tag_row_select``, bit k adds loop index l_k
   * - 0x1F
     - 1
     - ``tag_col_select``, bit k adds loop index l_k

Note that ``y_pass_step`` comes before ``x_pass_step``, unlike the start
coordinates.

.. list-table:: Route entry (4 bytes)
   :header-rows: 1
   :widths: 15 85

   * - Bits
     - Output
   * - 2:0
     - ``north``
   * - 5:3
     - ``south``
   * - 8:6
     - ``east``
   * - 11:9
     - ``west``
   * - 14:12
     - ``local0``
   * - 17:15
     - ``local1``
   * - 31:18
     - Reserved

Each 3-bit selector is 0 (none), 1 (from west), 2 (from east), 3 (from
north) or 4 (from south).

Weight stream
-------------

The weight stream is ``weight stream length`` bytes at the weight stream
address, read as 128-bit beats. Each beat holds two 64-bit words, the lower
word in bytes 0 to 7. The stream is a sequence of packets, each a header
word followed by ``words`` payload words, and each payload word holds 8
weight bytes in the PE weight layout.

.. list-table:: Weight packet header word
   :header-rows: 1
   :widths: 15 85

   * - Bits
     - Field
   * - 15:0
     - ``words``, payload words that follow
   * - 23:16
     - ``row`` tag
   * - 31:24
     - ``col`` tag
   * - 32
     - ``row_all``
   * - 33
     - ``col_all``
   * - 34
     - ``pass_parity``
   * - 35
     - ``last_packet``: the last payload word carries the layer's last flag
   * - 63:36
     - Reserved

Parameter region
----------------

The parameter tile holds 16 words for each group g of 8 output channels,
starting at word ``16 * g``.

.. list-table:: Parameter words of group g
   :header-rows: 1
   :widths: 15 85

   * - Word
     - Content
   * - 0 to 7
     - Word j: bits 31:0 bias and bits 63:32 scale of channel 8g+j, both
       signed 32-bit
   * - 8
     - Byte j: shift of channel 8g+j, 0 to 63
   * - 9 to 15
     - Reserved

Semaphores
----------

A semaphore is a 32-bit word at a 4-byte aligned address. The block reads it
with a one-beat burst and writes it with a one-beat burst whose strobes
cover only its four bytes.

Records
-------

The completion queue holds ``CQ_SIZE`` records of 32 bytes from
``cq_base``. The block writes record number ``CQ_TAIL`` at ``cq_base +
(CQ_TAIL mod CQ_SIZE) * 32`` and increments ``CQ_TAIL`` when the write
response is OKAY. A record whose write is answered with an error is
dropped, so ``CQ_TAIL`` does not advance and the next record is written to
the same entry. You consume records and advance ``CQ_HEAD``. The queue is
full when ``CQ_TAIL - CQ_HEAD`` (modulo 2^16) equals ``CQ_SIZE``.

.. list-table:: Record (32 bytes)
   :header-rows: 1
   :widths: 14 10 76

   * - Offset
     - Size
     - Field
   * - 0x00
     - 1
     - ``kind``: 1 completion, 2 fault
   * - 0x01
     - 1
     - ``code``: fault code, 0 in a completion record
   * - 0x02
     - 2
     - ``job``, the job sequence number, 0 for the first job after reset
   * - 0x04
     - 2
     - ``ring_index`` of the descriptor
   * - 0x06
     - 2
     - Reserved
   * - 0x08
     - 4
     - ``detail``: field identifier, or failing burst address bits 31:0
   * - 0x0C
     - 4
     - ``detail_hi``: failing burst address bits 39:32
   * - 0x10
     - 8
     - ``timestamp``, clock cycles since reset
   * - 0x18
     - 4
     - ``descriptors`` retired in this job so far
   * - 0x1C
     - 4
     - Reserved

.. list-table:: Fault codes
   :header-rows: 1
   :widths: 10 30 60

   * - Code
     - Name
     - Detail
   * - 0
     - ``FAULT_NONE``
     - Completion record
   * - 1
     - ``FAULT_READ_SLVERR``
     - Burst address
   * - 2
     - ``FAULT_READ_DECERR``
     - Burst address
   * - 3
     - ``FAULT_WRITE_SLVERR``
     - Burst address
   * - 4
     - ``FAULT_WRITE_DECERR``
     - Burst address
   * - 5
     - ``FAULT_ILLEGAL_DESC``
     - Field identifier
   * - 6
     - ``FAULT_ABORT``
     - 0
   * - 7
     - ``FAULT_GB_ECC``
     - Bits 10:0 the buffer row and bits 18:16 the bank of the
       uncorrectable word

.. list-table:: Field identifiers
   :header-rows: 1
   :widths: 10 30 60

   * - Value
     - Name
     - Section or rule
   * - 1
     - ``FIELD_MAGIC``
     - Flags magic
   * - 2
     - ``FIELD_WEIGHT_STREAM``
     - Weight stream address and length
   * - 3
     - ``FIELD_SEMAPHORE``
     - Semaphore addresses
   * - 4
     - ``FIELD_XFER_INPUT``
     - Input load transfer
   * - 5
     - ``FIELD_XFER_RESIDUAL``
     - Residual load transfer
   * - 6
     - ``FIELD_XFER_PARAM``
     - Parameter load transfer
   * - 7
     - ``FIELD_XFER_STORE``
     - Store transfer
   * - 8
     - ``FIELD_LAYER_SHAPE``
     - Layer shape and modes
   * - 9
     - ``FIELD_REGION``
     - Layer regions
   * - 10
     - ``FIELD_SCRATCHPAD``
     - PE scratchpad capacity
   * - 11
     - ``FIELD_RUN_LIMIT``
     - Reserved, never reported
   * - 12
     - ``FIELD_ROUTE``
     - Route tables, their links and feeder edges, listeners and placements
   * - 13
     - ``FIELD_CHANNEL_BLOCK``
     - Aligned 16-channel blocks
   * - 14
     - ``FIELD_OUTPUT_GROUP``
     - Complete 8-channel output groups and shared output words
   * - 15
     - ``FIELD_POOL_WINDOW``
     - Pooling windows in one cluster
   * - 16
     - ``FIELD_FEEDER``
     - Feeder programs
   * - 17
     - ``FIELD_UNSUPPORTED``
     - Features not in this version
   * - 18
     - ``FIELD_GATHER``
     - Pooled words per gather table
   * - 19
     - ``FIELD_LOOK_AHEAD``
     - Feeder order against the PE look-ahead

The rule behind each field identifier is given in the block specification,
section Validation.
