==============================
Hutton-NPU block specification
==============================

Hutton-NPU is a row-stationary inference engine for signed INT8 activations
and INT8 or INT4 weights. It has 256 processing elements (PEs) in 16 clusters,
and each PE has two 8x8 multipliers that split into four 4x8 multipliers with
INT4 weights, so the array issues 512 products a cycle (1,024 with INT4
weights). A command processor walks a ring of layer descriptors in system
memory. A DMA engine moves tiles, weights, descriptors and records over one
128-bit AXI4 manager port, and the clusters compute each layer out of a
128 KiB global buffer. You program the block through a 32-bit AXI4-Lite
port and are told of progress through one interrupt line and a completion
queue in memory.

The ports, the register map and the byte layouts of the memory formats are
given in the interface specification. This document describes what the
block does with them.

Design overview
===============

The block has one clock, ``clk``, and one reset, ``rst_n``. Both AXI ports
and the array run on ``clk``, with a target of 425 MHz (2.353 ns). The
reset is active low, asserted asynchronously and released through a
two-stage synchronizer, so there is a single reset domain. Each cluster
runs on its own gated copy of ``clk``, switched by the power manager. The
other units run on the ungated clock.

.. list-table:: Units
   :header-rows: 1
   :widths: 22 78

   * - Unit
     - Function
   * - Registers
     - AXI4-Lite register file, interrupt, 64-bit counters for cycles,
       MAC-active lanes, stall cycles and buffer accesses.
   * - Command processor
     - Doorbell and four-entry job queue, descriptor fetch and validation,
       unit configuration, hazard scoreboard, semaphores,
       completion and fault records, abort and flush.
   * - DMA
     - AXI4 manager with 32 read and 16 write tags. Descriptor fetch, 4-D
       strided tile loads with edge padding, tile stores, the weight
       stream, semaphore reads and writes, record writes.
   * - Global buffer
     - 8 banks of 2,048 words of 64 bits, a crossbar from the requesters
       to the banks with round-robin arbitration per bank, and a sleep
       handshake per bank.
   * - Weight path
     - 8 KiB staging ring filled by the DMA and a parser that turns the
       weight stream into tagged flits for the weight network.
   * - Feeders
     - Eight activation feeders, one at the west and one at the east edge
       of each mesh row. Each walks a loop nest over the input region.
   * - Mesh networks
     - An activation network and a weight network, each a 4x4 mesh of
       circuit-switched routers with one router beside each cluster.
   * - Clusters
     - 4x4 PEs, a sequencer with active and shadow configuration, the
       all-to-all switch from the router's local ports to the PEs, the
       PE column psum links and the cluster output stage.
   * - Post-processing
     - 32 lanes, two per cluster. Bias, scale, rounding shift, residual
       add, saturation, activation and pooling, and one packer per cluster
       row that writes whole words to the buffer.
   * - Power manager
     - One clock gate per cluster, idle detection, and bank sleep and wake.

The mesh size is a parameter (``MESH_DIM``) of 2 or 4, and elaboration
stops on any other value. The full build has a 4x4 mesh of clusters. The 2x2 build has four clusters, four feeders and eight
post-processing lanes, and uses the same descriptor format with the 4x4
indexing (see `Descriptors and jobs`_).

Data formats
============

Activations are signed INT8 with zero point 0. Weights are signed INT8, or
signed INT4 packed two to a byte with the lower filter index in the low
nibble. Psums are 24-bit two's complement inside a cluster and 32-bit
everywhere else. All 32-bit arithmetic wraps modulo 2^32.

A tensor is stored as N, H, W, C with C padded up to a multiple of 8. One
64-bit word holds channels 8g to 8g+7 of one pixel, with channel 8g+i in
byte i. Memory and the global buffer use the same layout, and memory is
little-endian. A tensor tile with ``cgroups = ceil(channels / 8)`` is stored
densely in a buffer region, with pixel (y, x) and channel group g at word
index ``(y * width + x) * cgroups + g``.

Global buffer
=============

The buffer has 8 banks (``GB_BANKS``) of 2,048 rows (``GB_ROWS``), and each
row is one 64-bit word with eight check bits. Each bank performs at most
one access a cycle. A read returns its data 4 cycles (``GB_READ_LATENCY``)
after the cycle in which the request was accepted, and each requester
receives its read data in request order. Writes are whole words because the
macros have no byte mask.

Regions and the bank swizzle
----------------------------

Units address the buffer through a region and a word index. A region
(``hn_region_t``) covers 2^k banks (``k = bank_log2``, 0 to 3) starting at
``first_bank`` and the rows ``base_row`` to ``base_row + row_count - 1``.
It holds ``row_count << k`` words. Word i of a region lies in::

    bank = first_bank | (i[k-1:0] ^ i[2k-1:k])
    row  = base_row + (i >> k)

The XOR spreads the words of one channel group over all banks of the
region, so a layer that reads one channel group at a time still uses all of
its banks. The mapping stays one to one because the row carries the bits
that were XORed in. With k = 0 all words are in ``first_bank``.

A region is legal when ``first_bank`` is a multiple of 2^k, ``row_count``
is at least 1 and ``base_row + row_count`` is at most 2,048. Two regions
overlap when their bank sets intersect and their row ranges intersect.

Requesters and arbitration
--------------------------

The crossbar has one port per requester, in the order below. Each bank
grants one request a cycle among the ports that target it, in round-robin
order. A request to a bank that is not awake waits until the bank is awake.

.. list-table:: Buffer requester ports
   :header-rows: 1
   :widths: 35 65

   * - Port index
     - Requester
   * - 0, 1
     - DMA tile load writes (a 128-bit beat carries two words)
   * - 2, 3
     - DMA tile store reads
   * - 4 + g
     - Psum spill writer of cluster row g
   * - 4 + MESH_DIM + g
     - Psum reload reader of cluster row g
   * - 4 + 2*MESH_DIM + f
     - West feeder of mesh row f
   * - 4 + 3*MESH_DIM + f
     - East feeder of mesh row f
   * - 4 + 4*MESH_DIM + g
     - Post-processing write port of cluster row g
   * - 4 + 5*MESH_DIM + g
     - Post-processing read port of cluster row g (parameters, residual)

The grant is decided in the cycle of the request, from the requests of all
ports, and the port's ready is that grant. A ready therefore arrives late in
the cycle, after a path that starts at another unit's request registers. To
keep that path short, every requester drives its request from registers and
lets the ready move as little logic as possible. The feeders and
post-processing offer no request during a flush (`Faults and abort`_), and
they mask the valid with copies of the flush held in registers of their own.
The command processor gives them an early flush one cycle ahead of the flush
to load those copies, so no signal of another unit reaches a request. The
psum spill writers and reload readers, the post-processing read ports, the
DMA store reads and the DMA load writes hold their requests in a two-entry
queue. The ready advances only the queue's read pointer, and the room in the
queue is known from the start of the cycle. A post-processing write port
holds its request in one register, and the ready reaches only that
register's enables and the read pointers of the port's bank queues (see
`Write ports`_). The DMA queues whole load beats, so its two write ports
keep the beat order, and it answers a load a cycle after the buffer has
taken the load's last words.

Error correction
----------------

Every buffer word is stored with a (72,64) SECDED code, so a single flipped
bit is corrected and any two flipped bits are detected. The stored word has
the data in bits 63:0 and check bits c0 to c7 in bits 71:64. The two macros
of a bank hold stored bits 38:0 and 71:39.

Data bit d (0 to 63) has the Hamming position p(d), the (d+1)-th positive
integer that is not a power of two (3, 5, 6, 7, 9, ... 71). Check bit cj
(j from 0 to 6) is the XOR of the data bits whose position has bit j set,
and c7 is the XOR of the 64 data bits and c0 to c6. A zero word therefore
has zero check bits.

A read forms the 8-bit syndrome s. Bits 6:0 are the check bits c0 to c6
computed from the data read, XOR the stored c0 to c6, and s[7] is the XOR
of all 72 stored bits.

.. list-table:: Syndrome decode
   :header-rows: 1
   :widths: 40 60

   * - Syndrome
     - Outcome
   * - s = 0
     - No error
   * - s[7] = 1, s[6:0] = 0
     - c7 flipped, corrected
   * - s[7] = 1, s[6:0] = 2^j
     - cj flipped, corrected
   * - s[7] = 1, s[6:0] = p(d)
     - Data bit d flipped, corrected
   * - s[7] = 1, s[6:0] from 72 to 127
     - Uncorrectable
   * - s[7] = 0, s[6:0] not 0
     - Uncorrectable (two bits flipped)

The check bits are written with every word, in the cycle of the macro
write. The syndrome, the correction and the error flags are formed in a
stage of their own after the registered macro output, which is why a read
takes 4 cycles. A corrected word is returned in place of the stored word,
and the stored word is not rewritten.

Each error is counted and captured as the interface specification
describes (``ECC_CAPTURE``, ``ECC_COUNT`` and the interrupt causes). An
uncorrectable word is returned to its requester with an error flag and its
stored data bits unchanged. It becomes a fault only where the requester uses the word for a live layer,
and it is then charged to the descriptor that owns the layer, as an AXI
read error is (`Faults and abort`_). These reads are live:

* a feeder read of a layer that has not been flushed,
* a residual or parameter read of post-processing for a layer it has not
  released,
* a reload read of a layer that has not been flushed,
* a DMA store read for a store slot that has not been cancelled.

Every other read is discarded by design, and a flagged word among them
updates the capture and the interrupt cause only: a parameter prefetch
cancelled when post-processing releases its layer, a read flushed by a
drain, and a store read for a cancelled slot. A descriptor is never charged
by such a read, because the layer of its parity may by then be a younger,
healthy one. A flagged word on a live store read is sent with its write
strobes low, and so is every later beat of the same store burst, so a word
known to be bad never reaches memory as data. Data returned with the flag
may already have reached a PE, so the faulted job's outputs are undefined,
as after an AXI read error. The next job is unaffected.

With ``ECC_CTRL.enable`` cleared the check bits are still written, but a
read returns the stored data bits unchanged and reports no error. The
enable is meant for debug only.

Clear after reset
~~~~~~~~~~~~~~~~~

The check bits of a row are valid only once the row has been written. After
every reset the buffer writes zero to every row of every bank, all banks at
once, in 2,048 cycles (``GB_CLEAR_CYCLES``), and grants no port request
until the clear has finished. ``STATUS.gb_clear`` is set while it runs. A
doorbell during the clear is accepted, and the job's loads wait for the
buffer. A reset during the clear starts it again from row 0. The clear is
not counted in ``GB_ACCESS`` and never takes an armed injection.

The buffer writes a clear row only in a cycle in which every bank is
awake, so a clear write never meets a sleeping macro. The
power manager asks no bank to sleep during the clear, because the buffer
holds the demand of every bank high until it ends. A bank that is asked to
sleep all the same, for example by a unit testbench, delays the clear by
the cycles it takes to sleep and wake again.

Injection
~~~~~~~~~

``ECC_INJECT`` arms an error for the next port write granted to the chosen
bank. That write stores its word with bit ``bit0`` of the 72 stored bits
flipped, and also bit ``bit1`` when ``second`` is set, and the injection
then disarms itself. A position above 71 flips nothing, and two equal
positions cancel. The buffer takes a new arming only after ``arm`` has read
0 for at least one cycle, so one arming never flips two writes.

Descriptors and jobs
====================

Software writes 1 KiB descriptors into a ring in memory and then writes the
new tail index to the ``DOORBELL`` register. Descriptor i of the ring is at
``ring_base + (i mod ring_size) * 1024``, and ring indices count modulo
2^16. Each accepted doorbell queues one job, which is the run of
descriptors from the previous tail up to the new tail minus one. Four jobs
can be queued (``JOB_QUEUE_DEPTH``). A job counts among the four, and in
``STATUS.jobs``, from its doorbell until its last descriptor retires or its
fault sequence ends, so the running job is one of them.

A doorbell is refused when four jobs are queued or when ``T - previous
tail`` (modulo 2^16) exceeds ``ring_size``. A refused doorbell sets the
sticky overflow error and raises the ``IRQ_OVERFLOW`` event, and later
doorbells are refused until you write 1 to ``ERROR_CLEAR`` bit 0. Two jobs
can therefore never merge into one. A doorbell whose tail equals the
previous tail is ignored, also while the overflow error is set. The command
processor fetches descriptors only while ``CTRL.enable`` is set.

Each descriptor is one layer step over buffer-resident tiles: up to three
tile loads (input, residual, parameters), the weight stream, the compute,
and an optional tile store, each enabled by a flag. A layer that does not
fit in the buffer is split by software into one descriptor per tile. A
descriptor with ``compute = 0`` is a transfer-only step. Sections that a
descriptor does not use must be zero.

.. list-table:: Descriptor flags
   :header-rows: 1
   :widths: 22 78

   * - Flag
     - Effect when set
   * - ``sem_wait``
     - Poll the semaphore wait address before the loads and the weight read.
   * - ``sem_signal``
     - Write the semaphore signal value after the store's last write response.
   * - ``record``
     - Write a completion record when this descriptor retires.
   * - ``load_input``
     - Perform the input tile load.
   * - ``load_residual``
     - Perform the residual tile load.
   * - ``load_param``
     - Perform the parameter tile load.
   * - ``store``
     - Perform the tile store after the compute.
   * - ``compute``
     - Run the layer.
   * - ``weights``
     - Read the weight stream into the weight path.
   * - ``magic``
     - Bits 31:24 must hold 0xA5.

In a 2x2 build, clusters and routers (0,0), (0,1), (1,0) and (1,1) are used,
at indices 0, 1, 4 and 5, and feeder programs 0, 1, 4 and 5. The other
placement, route and feeder entries must be zero.

Tile transfers
==============

A tile transfer (``hn_xfer_t``) moves a 4-D tile between memory and a
buffer region. A load writes region words in order from word index 0::

    for i3 in [0, count3):
      for i2 in [-pad_before2, count2 + pad_after2):
        for i1 in [-pad_before1, count1 + pad_after1):
          if 0 <= i2 < count2 and 0 <= i1 < count1:
            copy run_bytes bytes from address + i3*stride3 + i2*stride2 + i1*stride1
          else:
            write run_bytes / 8 zero words

The padded words are produced by the DMA without a memory read. A store
reads region words in order from index 0 and writes each run of
``run_bytes / 8`` words to ``address + i3*stride3 + i2*stride2 +
i1*stride1``, in the order i3, i2, i1, with no padding.

A transfer is legal when ``address`` and ``run_bytes`` are multiples of 8,
``run_bytes`` is at least 8, the counts are at least 1, the highest byte
touched lies below 2^40, and its region is legal and holds at least the
words transferred.

DMA
===

The DMA has a read engine and a write engine, which work independently.
The read engine holds up to 8 commands (tile loads, descriptor fetches,
weight reads and semaphore reads) and the write engine up to 4 (tile
stores, records and semaphore writes). Each engine cuts its runs into
bursts that end on a 256-byte boundary for reads and a 512-byte boundary
for writes. A command is answered when its last beat has landed in the
buffer, the weight ring or the command processor, or when its last write
response has arrived. Answers of different commands can come in any order.

A store whose slot is cancelled reads no more buffer words. Its remaining
beats are sent with zero data and WSTRB = 0, and a word read for it before
the cancel is discarded without a report.

Read order
----------

Reads leave in command order, with one exception for the weight stream.
Each weight burst reserves its beats in the weight ring before its address
is issued. While the ring has no room for the burst, the weight read waits,
and the reads that need no ring space (tile loads, descriptor fetches and
semaphore reads) pass it in their own command order. Weight reads never
pass each other, so the ring fills in stream order. Five weight reads can
wait in this way, one being cut into bursts and four queued
(``DESC_SLOTS``). That is every weight read that can exist, because a
descriptor issues its weight read only while it holds a descriptor slot and
gives the slot up only after the read's last beat has landed. No weight read
therefore waits at the command port.

Layer semantics
===============

The layer section gives the shape of the input tile held in the buffer
(``in_height``, ``in_width``, ``in_channels``), the output shape before
pooling (``out_channels``, ``out_height``, ``out_width``), the kind
(``LAYER_CONV`` or ``LAYER_DEPTHWISE``), the filter size R x S
(``filter_rows``, ``filter_cols``, each 1 to 3), the stride U (1 or 2), the
top and left padding, ``int4``, the activation (none, ReLU, ReLU6 with
``act_max``), the pooling (none, 2x2 max, 2x2 average, stride 2),
``residual_enable``, and five regions (input, output, residual, parameters,
spill). A fully connected layer is a 1x1 convolution of a 1x1 tile.
Input coordinates start at ``-pad_top`` and ``-pad_left``, and any input
outside the tile reads as 0.

The result of a layer is defined by the following reference. The model and
the tests check this. For a convolution::

    acc[y][x][m] = sum over r < R, s < S, c < Cin of
                   w[m][r][s][c] * in[y*U + r - pad_top][x*U + s - pad_left][c]

For a depthwise layer (``out_channels = in_channels``)::

    acc[y][x][c] = sum over r < R, s < S of
                   w[c][r][s] * in[y*U + r - pad_top][x*U + s - pad_left][c]

Accumulation wraps at 32 bits. Each output channel m then has a bias b, a
scale k and a shift sh from the parameter region, and these steps are
applied in order:

1. ``t = acc + b``, with 32-bit wrap.
2. ``p = t * k``, signed 32 x 32 to 64 bits.
3. ``v = p`` when ``sh = 0``, otherwise ``v = (p + (1 << (sh - 1))) >>> sh``,
   in 64-bit arithmetic.
4. If ``residual_enable`` is set, add to v the residual tensor's INT8 value
   at the same output position and channel.
5. Saturate to [-128, 127].
6. ReLU gives ``max(0, v)``. ReLU6 gives ``min(max(0, v), act_max)``.
7. Pool 2x2 with stride 2, giving ``floor(out_height / 2)`` by
   ``floor(out_width / 2)`` outputs. Max pooling takes the largest of the
   four values. Average pooling gives ``(sum + 2) >>> 2``.
8. Write the INT8 result. Channels at or above ``out_channels`` in the last
   word of a pixel are written as 0.

The residual tensor has the layout of the output tile before pooling. The
output tile is written densely to the output region at word index
``(row * out_w_eff + col) * out_cgroups + channel / 8``, where
``out_w_eff`` is ``out_width``, or ``out_width / 2`` when pooled. In the
long-row mapping of a 1x1 layer the output stage produces row 0 and column
``y * out_width + x``, which gives the same index.

The parameter region holds 16 words for each group of 8 output channels
(see the interface specification). You load it with ``load_param`` like any
other tile.

Mapping
=======

The mapping section folds the layer onto the physical PEs. It gives:

* ``filters`` P, the filters per PE in a convolution. In a depthwise layer
  P is ``q * G`` and the field is ignored.
* ``channels_per_flit`` q, 4 or 8. With 4, the PE takes the byte half of the
  flit selected by its ``act_half`` identifier.
* ``group_log2``, with G = 2^group_log2 channel groups accumulated locally
  per tap.
* ``fmaps`` n, 1, 2 or 4, the fmap rows that each PE convolves with its
  filter row (see `Processing element`_).
* ``outputs_per_pass`` F and ``passes``.
* ``chain_start_rows`` and ``chain_end_rows``, 4-bit masks of the PE rows
  at which a vertical psum chain starts and ends.
* ``cluster_enable`` (bit ``r*4 + c``), ``pe_row_enable`` and
  ``pe_col_enable``. A disabled PE does nothing and switches layers at
  once.
* ``channel_passes`` C, the channel passes of each output pass (0 counts
  as 1), and ``spill_words``, the 64-bit words that one spilling cluster
  writes per channel pass (see `Psum spill and reload`_).
* Nine identifier formulas, the match shifts and the per-pass steps.

Identifier formulas
-------------------

Each cluster's placement gives the logical position (``lrow``, ``lcol``) of
its PE (0,0). The PE at physical position (pr, pc) of the cluster has the
logical position ``LR = lrow + pr`` and ``LC = lcol + pc``. A formula
(``hn_formula_t``) turns that position into an identifier::

    id = ((LR >> row_shift) & row_mask) * row_mult
       + ((LC >> col_shift) & col_mask) * col_mult + offset

The sum wraps at 16 bits, and tag comparisons use its low 8 bits. The
formulas are ``act_row``, ``act_col``, ``act_half`` (bit 0 selects the
high byte half), ``act_port`` (bit 0 selects which of the two activation
local ports the PE listens to), ``w_row``, ``w_col``, ``out_ch``,
``out_row`` and ``out_col``.

A PE accepts an activation flit on its port when::

    (tag.row_all or (tag.row >> act_row_match_shift) == act_row_id) and
    (tag.col_all or (tag.col >> act_col_match_shift) == act_col_id)

and the flit's layer parity and pass parity equal the PE's current ones.
Weight flits match the same way with the ``w_`` identifiers and shifts. A
weight flit of the next pass is also accepted, into the other weight half,
when the PE double-buffers its weights and that half is free. A pass-0
weight flit of the PE's next layer is accepted early in the same way, as a
preload (see `Layer and pass parity`_), with the next layer's identifiers
and layer parity.

The pass index k of a layer runs from 0 to ``passes - 1`` and splits into
``k = ko * C + kc``, where C is ``channel_passes`` (0 counts as 1) and the
channel pass kc runs from 0 to C-1. Weights, activation reads and the pass
parity follow k, while the output coordinates follow ko alone, so every
channel pass of one ko produces the same outputs. The chain-end PE at
(pr, pc) produces, for output pixel x, fmap f and filter m::

    channel = out_ch  + ko * out_ch_pass_step + m
    row     = out_row + ko * out_row_pass_step + f * fmap_out_row_step
    col     = out_col + ko * out_col_pass_step + x

``passes`` must be a multiple of C. The cluster keeps ko and kc as
counters and never divides.

Placement
---------

The placement of a cluster gives ``lrow``, ``lcol``, the psum destination
and two input flags. The destination is ``PSUM_DEST_POST`` (its own pair of
post-processing lanes), ``PSUM_DEST_CHAIN`` (the cluster below),
``PSUM_DEST_SPILL`` (the spill writer) or ``PSUM_DEST_NONE``. With
``chain_in`` set, the output stage adds the 32-bit psum stream from the
cluster above, and with ``reload_in`` set it adds the reload stream.

A chain runs down one mesh column. A cluster whose destination is
``PSUM_DEST_CHAIN`` must have an enabled cluster directly below it with
``chain_in`` set, and a cluster with ``chain_in`` set must have an enabled
cluster directly above it whose destination is ``PSUM_DEST_CHAIN``. The
reload stream of a cluster with ``reload_in`` set comes from the end of its
own chain, the first cluster at or below it in its mesh column whose
destination is not ``PSUM_DEST_CHAIN``, and that cluster must be enabled and
spill. Spill and reload need at least two channel passes.

The clusters of a chain add their psums pair by pair, so they must produce
the same outputs. Every chain-end PE of a cluster whose destination is
``PSUM_DEST_CHAIN`` must have the same ``out_ch``, ``out_row`` and
``out_col`` identifiers as the PE at the same position in the cluster below.
A spilled stream must be reloaded exactly once, so exactly one cluster of
a spilling chain has ``reload_in`` set, either the spilling cluster itself
or a cluster above it in its chain. A second reloading cluster would add
every spilled psum twice at the chain end. A descriptor that breaks a rule
of this section is refused with ``FIELD_ROUTE``.

Feeder programs
===============

Feeder program r drives the west edge of mesh row r and program 4+r the
east edge. A program with ``enable`` set walks this loop nest, innermost
last::

    for l3 < count3 (pass), l2 < count2 (row), l1 < count1 (column),
        l0 < count0 (channel group):
      x = x_start + l1 + l3 * x_pass_step
      y = y_start + l2 + l3 * y_pass_step

Coordinates and strides are signed 16-bit. When ``0 <= x < in_width`` and
``0 <= y < in_height``, the feeder reads input-region word ``base +
l0*stride0 + l1*stride1 + l2*stride2 + l3*stride3``, summed modulo 2^16.
Otherwise it sends a zero word without a buffer read. Because the index
wraps, a program that reads a padded tensor from word 0 can start at a
negative ``base`` written in two's complement (for example ``-(pad_top *
in_width + pad_left) * in_groups``). Padding is thus applied in two places. The
DMA pads tile loads, and the feeders pad inputs that are already resident in
the buffer.

Every flit carries a tag. Its row is ``tag_row_base`` plus the sum of the
``l_k`` whose bit k is set in ``tag_row_select`` (8-bit wrap), and its
column is formed likewise from ``tag_col_base`` and ``tag_col_select``.
``row_all`` and ``col_all`` come from the program, ``pass_parity`` is bit 0
of l3, ``layer_parity`` is the layer's, and ``last`` is set on the final
flit of the program. Flits leave in loop order at up to one a cycle. A
feeder issues a read only when it has room for the data.

Row buffer
----------

Consecutive passes of a row-stationary program often read some of the same
window rows. A 3x3 depthwise pass over four output rows reads six input
rows, and the next pass starts two rows further down with the last two of
them. Each feeder therefore keeps those rows in a row buffer of 128 words
(``FEEDER_ROW_WORDS``) and sends them from there in the next pass, so each
input row is read from the global buffer once per layer. The flits are the
same as without the row buffer. Only the buffer reads change.

At the start of a layer the feeder takes the reuse count R as the largest
value from 1 to 3 (``FEEDER_REUSE_MAX``) for which all of these hold, and
as 0 when none does:

* ``count3`` is at least 2.
* ``x_pass_step`` and ``y_pass_step`` are 0.
* R is at most ``count0 - 1``.
* ``stride3`` equals ``(count0 - R) * stride0`` modulo 2^16.
* ``R * count1 * count2`` is at most 128.

In every pass after the first, an iteration with ``l0 < R`` takes its word
from the row buffer and reads nothing from the global buffer, whether it
is inside the tile or padding. In every pass but the last, an iteration
with ``l0 >= count0 - R`` also writes the word it sends (read data, row
buffer data or a zero) into the row buffer. Under these rules iteration
(l0, l1, l2, l3 + 1) with ``l0 < R`` has the word index and the padding of
iteration (l0 + count0 - R, l1, l2, l3). The scoreboard keeps other
phases from writing the input region while its layer feeds (see `Hazard
scoreboard`_), so the word is the one the loop nest names, unless the
layer's own output region overlaps its input region. No descriptor field
selects the row buffer, and the validation rules are unchanged.

A feeder reads the global buffer exactly for the iterations inside the
tile that do not take their word from the row buffer, in loop order. The
row buffer is empty at the start of every layer, because the last pass
keeps nothing and reuses all that the pass before it kept, and a flush
empties it. The words of a layer are therefore never seen by another.

A word that is taken from the row buffer waits at the head of the feeder
until the word it reuses has left the read latency line, at most
``GB_READ_LATENCY`` cycles after that word's issue.

Route tables
============

Each router has four inputs (west, east, north, south) and six outputs
(north, south, east, west and two local ports). The route table gives each
output at most one input: ``ROUTE_NONE``, ``ROUTE_FROM_WEST``,
``ROUTE_FROM_EAST``, ``ROUTE_FROM_NORTH`` or ``ROUTE_FROM_SOUTH``. An input
selected by several outputs is multicast, and it advances only when all
selecting outputs are ready. Row 0 is the north edge, and router (r, c)'s
north output drives router (r-1, c)'s south input.

A route table is legal only when all selections obey these rules:

* The east output takes only the west input, and the west output only the
  east input.
* The north output takes the west, east or south input. The south output
  takes the west, east or north input.
* The local outputs take any input.
* No output that would leave the mesh is used (north on row 0, south on the
  last row, west on column 0, east on the last column).
* No input without a source is selected. The north input of row 0 and the
  south input of the last row have none. At column 0 the west input is the
  west feeder of that row, and at the last column the east input is the east
  feeder. In the weight network only the west input of router (0,0) has a
  source, the weight path.
* In the weight network ``local1`` is ``ROUTE_NONE``.
* Each selector value is one of the five above.
* Both ends of every link inside the build agree. A router uses its east,
  west, north or south output exactly when the router that this output
  drives selects the matching input (west, east, south or north) for at
  least one of its outputs.
* In the activation network, router (r, 0) selects its west input exactly
  when feeder program r is enabled, and router (r, last column) selects its
  east input exactly when program 4+r is enabled.

These rules make each route a tree in which a flit moves away from its
source, so no route can form a cycle. The last two rules make every flit
that enters a router leave it. A link output whose next router does not
read that input would leave flits in the input register, and an input or
edge that no stream feeds would never pass the flit with ``last`` set that
the router waits for before it switches tables. Either way the layer would
stop, which only a reset could clear.

A route table is also checked against the PEs that listen in the layer. A
PE listens on activation port ``local0`` or ``local1`` as bit 0 of its
``act_port`` identifier selects, and on weight port ``local0``. Only enabled
PEs of enabled clusters listen. A route table must deliver to a local port
exactly when at least one PE of that cluster listens on it, so no stream
reaches a port that no PE would drain, and no listening PE waits for a
stream that never comes.

Delivery modes
==============

The networks deliver data in the four modes of a hierarchical mesh (high
bandwidth, high reuse, grouped multicast and interleaved multicast). A mode is
not a descriptor field. The route tables decide which clusters a stream
reaches, and the flit tags and identifier formulas decide which PEs inside
each cluster take a flit. The all-to-all switch of a cluster unicasts a flit
when its tag matches one PE and multicasts it when the tag matches several,
and it consumes a flit that matches no PE. One route table can therefore
carry several modes, one per stream.

.. list-table:: Delivery modes
   :header-rows: 1
   :widths: 22 30 48

   * - Mode
     - Clusters that take a flit
     - How it is built
   * - High bandwidth
     - One
     - Short routes from each source to few clusters, and a tag that names
       one cluster.
   * - High reuse
     - Every enabled cluster
     - A route tree that reaches every enabled cluster, and a tag that every
       PE matches.
   * - Grouped multicast
     - A block of neighbouring clusters
     - A route per group, or one tree and a tag that names the group.
   * - Interleaved multicast
     - Every second (or fourth) cluster of a row or column
     - One tree, and identifiers that keep only the low bits of the cluster
       position.

In the formulas below a cluster at mesh position (r, c) is placed with
``lrow = 4*r`` and ``lcol = 4*c``, so bits 1:0 of ``LR`` and ``LC`` give the
PE inside the cluster and the bits above give the cluster. A formula with
``col_shift = 2`` and ``col_mask = 3`` thus yields the cluster column c,
and one with ``col_shift = 2`` and ``col_mask = 1`` yields the parity of c.

Activation network
------------------

Each mesh row r has two sources, feeder program r at the west edge and
program 4+r at the east edge. A stream runs along its row through the east or
west outputs and can turn north or south at any router.

High bandwidth
   The west feeder of row r serves clusters (r, 0) and (r, 1), and the east
   feeder serves (r, 3) and (r, 2). Router (r, 0) selects ``ROUTE_FROM_WEST``
   for ``local0`` and ``east``, router (r, 1) for ``local0``, and routers
   (r, 3) and (r, 2) mirror this with ``ROUTE_FROM_EAST`` and ``west``. The
   ``act_col`` formula yields the cluster column, and each feeder sets the
   tag column to the cluster a flit is meant for, through
   ``tag_col_base`` and a loop index in ``tag_col_select``. All eight
   feeders run at once, so the array takes eight flits a cycle, each used by
   one cluster.
High reuse
   Feeder program 0 drives a tree: routers (0, c) select ``ROUTE_FROM_WEST``
   for ``local0``, ``east`` (c < 3) and ``south``, and routers (r, c) with
   r > 0 select ``ROUTE_FROM_NORTH`` for ``local0`` and ``south`` (r < 3).
   The activation formulas leave out the cluster position (masks of 3 or
   less on ``LR`` and ``LC``), or the feeder sets ``row_all`` and
   ``col_all``, so every cluster takes every flit.
Grouped multicast
   Each mesh row is a group. The west feeder of row r selects
   ``ROUTE_FROM_WEST`` for ``local0`` at every router of the row and for
   ``east`` at columns 0 to 2. A group of two columns uses the west feeder for
   columns 0 and 1 and the east feeder for columns 2 and 3, as in high
   bandwidth, with tags that every cluster of the group matches. A group of a
   mesh column turns the stream south at column c and selects
   ``ROUTE_FROM_NORTH`` below it.
Interleaved multicast
   The west feeder of row r reaches every cluster of the row on ``local0``
   and the east feeder reaches every cluster on ``local1``. An ``act_port``
   formula with ``col_shift = 2``, ``col_mask = 1`` and ``col_mult = 1``
   makes the PEs of clusters 0 and 2 listen on ``local0`` and those of
   clusters 1 and 3 on ``local1``, so each feeder feeds every second cluster.
   The same result can be had on one port with an ``act_col`` formula that
   yields the parity of c and a tag column of 0 or 1.

The diagonal reuse of the row-stationary dataflow rides on top of each mode.
Inside a cluster the ``act_row`` identifier of a PE is normally
``LR + LC`` (scaled by the stride), so one flit reaches every PE on a
diagonal of the cluster, which is a multicast of its own.

Weight network
--------------

The weight network has one source, the weight path, at the west input of
router (0, 0), so it carries one flit a cycle whatever the mode. Its route
table is the high-reuse tree above, restricted to the enabled clusters. A
weight flit goes to ``local0`` only. The modes differ in the packet tags
of the weight stream:

* A unicast packet names one cluster, or one PE group of it. The ``w_row``
  and ``w_col`` formulas include the cluster position, so only PEs of that
  cluster match. This is the high-bandwidth mode of the weight network, in
  which every cluster receives its own filters.
* A broadcast packet sets ``row_all`` and ``col_all``, and every listening
  PE of every enabled cluster takes its payload once. This is the
  high-reuse mode.
* A packet with ``row_all`` set and a column tag, against a ``w_col``
  formula that yields the cluster column c, reaches the clusters of one mesh
  column (grouped multicast). A ``w_col`` formula that yields the parity of
  c instead reaches every second column (interleaved multicast).

Weight reuse inside a cluster follows the same scheme. A ``w_row``
identifier equal to the PE row sends one filter row to all PEs of that row.

Choosing a mode
---------------

.. list-table:: Usual modes by layer kind
   :header-rows: 1
   :widths: 34 33 33

   * - Layer
     - Activations
     - Weights
   * - Convolution with many output channels
     - Grouped multicast by mesh row, the clusters of a row splitting the
       filters
     - Unicast
   * - Convolution with few output channels and a large image (first layer)
     - High bandwidth, each cluster taking its own output rows
     - Broadcast
   * - 1x1 convolution and fully connected
     - High reuse
     - Unicast
   * - Depthwise
     - High bandwidth, each cluster taking its own channels
     - Unicast
   * - Layers split by output row parity (stride 2, pooled)
     - Interleaved multicast
     - Broadcast or unicast

A mode that sends more flits than its clusters use costs cycles, because a
switch consumes a flit that matches no PE at the rate of one a cycle. High
reuse of activations with unicast weights keeps both networks busy with
useful flits, and high-bandwidth activations need the most feeder reads.

Networks, flits and psums
=========================

Links carry one flit a cycle under ready/valid flow control, with one
register stage per router hop. A flit (``hn_flit_t``) is 64 bits of data
and a 21-bit tag.

.. list-table:: Flit tag (``hn_tag_t``)
   :header-rows: 1
   :widths: 20 15 65

   * - Field
     - Bits
     - Meaning
   * - ``col``
     - 7:0
     - Column tag
   * - ``row``
     - 15:8
     - Row tag
   * - ``col_all``
     - 16
     - Match any column identifier
   * - ``row_all``
     - 17
     - Match any row identifier
   * - ``last``
     - 18
     - Last flit of the layer on this route
   * - ``pass_parity``
     - 19
     - Bit 0 of the pass index
   * - ``layer_parity``
     - 20
     - Parity of the layer

The cluster switch delivers a flit on a local port to all PEs that
listen on that port and whose identifiers match, and the flit moves only
when all of them are ready.

Inside a cluster, psums pass down each PE column as ``hn_pe_psum_t``: two
24-bit values (bits 23:0 and 47:24), ``lane_valid`` (49:48),
``end_marker`` (50) and ``layer_parity`` (51). The output stage sends
``hn_psum_pair_t``: two 32-bit values (bits 31:0 and 63:32), ``channel`` of
lane 0 (75:64, lane 1 is channel + 1), ``col`` (91:76), ``row`` (101:92),
``lane_valid`` (103:102), ``end_marker`` (104) and ``layer_parity`` (105).

Layer and pass parity
=====================

At most two layers are in the array at once, one draining and one
starting. The command processor gives consecutive compute layers
alternating layer parities, and each flit and psum carries its layer's
parity. Each stage keeps an active configuration and a shadow for the next
layer, and switches only when the end of its own layer has left it. The
psum spill and reload unit keeps two equal entries instead, and each of its
streams switches on its own (see `Psum spill and reload`_).

* A router switches to its shadow table once all inputs used by its active
  table have passed a flit with ``last`` set. Until then it holds flits whose
  layer parity differs from the active one.
* A cluster holds at most two layers, the older one in its active
  configuration and the newer one in its shadow. Each switch port follows
  the published layers in order. It skips a layer in which no enabled PE
  listens on it, because the routes send it no flits in that layer, and it
  leaves a layer when that layer's flit with ``last`` set has passed. A flit
  of the port's layer goes to the matching PEs that are still on that layer.
  PEs that have already finished it are passed over, and a flit that
  matches no PE is consumed, up to and including the flit with ``last``. A
  flit that arrives when no published layer is open on its port waits until
  the sequencer publishes the next layer. The sequencer does not reuse a
  configuration slot until every port has left that slot's layer and every
  PE has issued its last product of it. A PE therefore always runs on a
  slot that it still owes, and a port whose slot differs from the PE's slot
  is on the PE's next layer exactly when the PE's pending bit is set in the
  port's slot. Holding a
  flit until every PE reaches its layer would deadlock as soon as one PE
  finishes its share of a layer early, which the layer-change model in
  ``model/`` shows.
* Routes must not deliver flits to a cluster port on which no enabled PE
  listens in that layer, and must deliver the layer's last flit to every
  port that has a listener. The command processor checks the route tables
  against this rule (see `Route tables`_).
* A PE switches after its last product of the layer. It marks its last psum
  pair with ``end_marker`` and takes its shadow configuration.
* The end marker travels down the column links, through the output stage
  and the post-processing lanes to the packer, and each of these switches
  when the marker passes.

Passes within a layer are kept apart the same way, by the pass parity bit.
Activation flits of the next pass wait in the cluster switch until the
target PE has switched to that pass. Weight flits of the next pass go into
the free half of the weight scratchpad when the PE double-buffers its
weights, and wait in the switch otherwise. Flits of two layers or two
passes therefore do not mix, and a route change cannot redirect a draining
psum.

Weights of the next layer's pass 0 may reach a PE before it switches. The
PE preloads them into its free weight half when all of these hold:

* The current layer and the offered next layer both double-buffer their
  weights (at most 48 bytes per pass), and the next layer enables the PE.
* Every pass of the current layer has been loaded, and at most one half
  holds weights that are not used up. That half is the one being read.
* Fewer than the next layer's ``weight_flits`` words have been preloaded,
  and the flit has pass parity 0.

Later passes of the next layer, and every flit of a layer over 48 bytes per
pass or of a layer that follows one, wait in the switch until the PE has
switched (the fallback). At the switch the PE starts in the half that its
preload wrote. A full preload counts as one loaded pass, and a partial one
continues from the next word. A layer with no preload starts empty in half
0. The start half is taken from the preload count, not from the PE's run
state, because the configuration can be taken several cycles after the last
product.

The weight port holds a flit only for the PEs that it matches and that can
take it neither on their own layer nor as a preload. A PE that the next
layer leaves out, or that the flit does not address, never holds another
PE's preload. A flush clears the preload counts. Preloaded scratchpad words
are not cleared, but they are never read, because a layer reads only halves
that its own fill or preload has marked loaded.

Weights
=======

The weight stream is a sequence of packets of 64-bit words (the layout is in
the interface specification). Each packet is a header word followed by
``words`` payload words. The parser turns each payload word into one flit
with the header's tag, and the last payload word of a packet with
``last_packet`` set carries ``last``. The stream is as long as the
descriptor's weight stream length.

A PE fills its weight half for a pass from byte 0, in arrival order. With
``qw = q`` and ``Pp`` = P rounded up to 2 (INT8) or 4 (INT4), the weight of
filter f, tap s, channel c of local group gi is at:

* convolution: byte (INT8) or nibble (INT4) ``((gi*S + s)*qw + c)*Pp + f``
* depthwise: byte or nibble ``(gi*S + s)*qw + c``, for channel ``gi*q + c``
  and filter equal to the channel.

Processing element
==================

Each PE holds, in flops, 16 activation bytes, 96 weight bytes (two 48-byte
halves when the weights of one pass fit in 48 bytes) and 16 psums of 24
bits. The halves carry over from one layer to the next, and a layer that
was preloaded starts in the half that was free.

A PE convolves one filter row with n fmap rows (``fmaps``, 1, 2 or 4), as
in the row-stationary dataflow. The n fmap rows share the weights of the
filter row. Each has its own sliding window in the activation scratchpad and
its own psums, so one weight read serves every fmap in turn.

Activation order
----------------

For each input position, starting at position 0, a PE takes n*G flits: for
fmap f = 0 to n-1, the channel groups gi = 0 to G-1 of that fmap. The PE
tells the fmap and the channel group of a flit from its place in this order
alone, so the flits that a PE accepts must arrive in exactly this order. A
feeder program produces it for G = 1 by walking the fmap rows in ``l0``
(``count0 = n`` and ``stride0`` the word distance between two fmap rows).
The feeder pads by the row of ``l2`` only, so every fmap row reached through
``l0`` must lie inside the input tile.

In each pass a feeder program must also give every PE that listens to it
exactly the flits of its F outputs, which are the positions 0 to
``(F-1)*U + S - 1``. Validation does not check this. A PE that is given too
few flits in a pass, or a surplus flit in any pass but its last, waits for
flits that never arrive, and the layer then never ends until you abort the
job.

The activation scratchpad holds S positions of ``n*q*G`` bytes, so
``n*S*q*G`` must be at most 16. Output pixel x uses positions ``x*U`` to
``x*U + S - 1`` of every fmap.

A PE starts a pixel as soon as the first window group that it reads has
landed, and it pauses before any later read whose group has not landed yet.
A flit may overwrite a slot group once the pixel being read has finished
with it. The window of the next pixel therefore fills while the current
pixel is multiplied.

Products and psums
------------------

For each output pixel a PE runs its fmaps in order, and for each fmap it
performs ``P*q*G*S`` products in a convolution and ``q*G*S`` in a
depthwise layer, so a pixel takes n times as many. In a convolution with
INT8 weights the two multipliers take filters m and m+1 against one shared
activation, and with INT4 weights four lanes take filters m to m+3. In a
depthwise layer the two multipliers take channels c and c+1 with their own
activations. With INT4 weights in a depthwise layer each multiplier uses its
own channel's nibble and the other half idles, so depthwise runs at the INT8
rate.

Fmap f owns the psum entries from ``f*Pp`` to ``f*Pp + P - 1``, where Pp is
P rounded up to 2 with INT8 weights and to 4 with INT4 weights (in a
depthwise layer P is ``q*G`` and already even). ``n*P`` must be at most 16.
When ``n*Pp`` is at most 8 the psums are double-buffered, so the drain of
one pixel overlaps the accumulation of the next.

A zero activation holds the multiplier operand registers and skips the psum
write, and the slot still counts as MAC-active. The PE reports the lanes
issued a product each cycle (0 to 4). The pipeline is operand read,
multiply and accumulate, with forwarding for back-to-back writes to one
psum. After F outputs the pass ends, and after ``passes`` passes the layer
ends.

Psum order
----------

Each PE emits, for each output pixel x and for each fmap f = 0 to n-1, the
pairs (m, m+1) for m = 0, 2, up to P-1, with ``lane_valid[1] = 0`` when
m+1 = P. A pixel therefore gives ``n * ceil(P/2)`` pairs. A PE row that is
not a chain start adds the pair arriving from the PE above, lane by lane,
before passing it on, so every PE of a chain must use the same n and P.

The psum of one output stays exact in 24 bits, because the scratchpad rule
of `Validation`_ bounds its run. A PE adds at most 16 products to a psum
(``q*G*S`` in a convolution and S in a depthwise layer, with the activation
window in 16 bytes), and a chain has at most four PE rows, so a psum sums
at most 64 products before it leaves the cluster. The largest products are
-128 by -128 (16,384) with INT8 weights and -8 by -128 (1,024) with INT4
weights, so the longest legal run reaches 1,048,576 and 65,536, well inside
the 24-bit range of -8,388,608 to 8,388,607. A fold adds the psums of
several clusters and channel passes, and it does so only after the psum has
widened to 32 bits, on the chain, the spill and reload path and in
post-processing.

Psum network and post-processing
================================

The cluster output stage takes chain-end pairs in a fixed order: for each
output pixel x, for each chain-end PE in ascending (pr, pc) order, and for
each fmap f, the pairs of that PE and fmap. It widens each pair to 32 bits
and tags it with its output coordinates (see `Identifier formulas`_), its
lane valid bits and the layer parity. With ``chain_in`` set it adds the
next pair from the cluster above in every pass. With ``reload_in`` set it
adds the next reload pair in every channel pass kc > 0, and nothing from
the reload stream in kc = 0. Both can be added to one pair. A chained pair
must carry the same channel, row, column, lane valid bits and layer parity
as the local pair, so the cluster above must produce its pairs in the same
order. A reload pair carries only its values and the layer parity, which
must equal the local pair's, and the stage keeps its own coordinates.

The stage sends at most one pair a cycle, fully pipelined and with
ready/valid flow control on every port. The destination follows the
placement and the channel pass:

.. list-table:: Output stage destinations
   :header-rows: 1
   :widths: 30 70

   * - ``dest``
     - Destination of the pairs
   * - ``PSUM_DEST_POST``
     - The cluster's own post-processing lanes, in every pass.
   * - ``PSUM_DEST_CHAIN``
     - The cluster below (``chain_out``), in every pass.
   * - ``PSUM_DEST_SPILL``
     - The spill writer in channel passes kc < C-1, and the cluster's own
       post-processing lanes in kc = C-1.
   * - ``PSUM_DEST_NONE``
     - None. The pairs are dropped.

The j-th pair that the stage sends to the spill writer in a channel pass is
the j-th pair of that pass in the order above. The end marker rides on the
last pair of the layer. A pair of the next layer is never added to a pair
of the current one, because the stage takes an added pair only for a local
pair of its own layer, and the cluster above and the reload stream deliver
their pairs in layer order.

Post-processing lanes 2k and 2k+1 take cluster k's pairs. Each lane performs
the bias add, the scale multiply (three stages of 16x16 partial products),
the rounding shift, the residual add, saturation, activation and pooling.
Each lane pair keeps a double-buffered copy of the parameters of the aligned
block of 16 output channels that its cluster produces in the current pass,
filled from the parameter region through its cluster row's read port. Each
lane pair gathers its finished bytes into whole words, and the packer of
each cluster row writes them through the row's write port. A lane pair
takes one pair a cycle. The post-processing unit reports the end of a layer
once all clusters that send to it have delivered their end markers and all
words of the layer are written.

Look-ahead between PEs
----------------------

Because the output stage takes pixel x of every chain-end PE before pixel
x + 1 of any, and a PE in a chain passes a pair down only with the pair of
the PE below, a PE can run only a short way ahead of the others. Count the
input positions of a PE (groups of n*G flits, see `Activation order`_) from
the first position of the first pixel that has not yet left it. The PE takes
at least L positions before it can stall its port, with W = 16 / (n*q*G)
window positions:

.. list-table:: Look-ahead of a PE
   :header-rows: 1
   :widths: 40 60

   * - Psums
     - L
   * - Double-buffered (``n*Pp`` at most 8)
     - 2*U + W, two pixels in the drain queue and a full window
   * - Single-buffered
     - U + W, one pixel in the drain queue and a full window

The activations must therefore reach the PEs in nearly the order in which
the output stage takes their pixels. Among the PEs that take flits from one
feeder program, a flit that one PE takes for its position p in a pass must
not come before a flit that another PE needs for pixel x of the same pass
when p >= x*U + L, and no flit of pass k + 1 may come before a flit of pass
k. A PE that runs further ahead fills its drain queue and its window, and
the stream stops with the other PE's flits behind the head.

A feeder program meets the rule when the PEs that it serves are selected by
a loop inside the loop that advances the position, so that position p
reaches every PE before position p + 1 reaches any. For example, a 1x1
layer with q = 8, G = 1, n = 1 and P = 8 has L = 2 + 2 = 4. A program that
sends the 8 positions of PE 0 before the first position of PE 1 breaks the
rule, because position 7 of PE 0 comes before pixel 0 of PE 1 and 7 >= 4.
A program whose innermost loop walks the PEs meets it. A 3x3 layer whose
PE rows take different input rows likewise needs the rows walked inside
the columns (the fmap or window rows in ``l0``), not one whole row after
another.

The command processor enforces a sufficient form of this rule on every
enabled feeder program and refuses a program that breaks it with
``FIELD_LOOK_AHEAD``. The form is stated in terms of the loop nest of
`Feeder programs`_:

1. A loop drives the row tag when its bit is set in ``tag_row_select``, its
   count is above 1 and ``row_all`` is clear, and likewise for the column
   tag. At most one loop may drive each tag.
2. A loop among ``l0``, ``l1`` and ``l2`` that drives a tag is a selecting
   loop, and its count must be at most 256. The pass loop ``l3`` selects no
   PE within a pass. A program without a selecting loop meets the rule.
3. Let ``lk`` be the outermost selecting loop. The selection repeats when
   ``l1`` or ``l2`` lies outside ``lk`` with a count above 1.
4. A PE matches 2^w consecutive values of a tag, where w is the tag's match
   shift (``act_row_match_shift`` or ``act_col_match_shift``) capped at 8.
   T is the product, over the loops ``l0`` to ``lk``, of the count of each
   loop that selects nothing and of min(count, 2^w) of each selecting loop,
   with the smaller w when one loop drives both tags. No PE takes more than
   T flits in one iteration of the loops outside ``lk``.
5. T must be at most ``n*G*L`` when the selection does not repeat, because
   each PE then takes its whole pass in one block. It must be at most
   ``n*G*(L - S)`` when the selection repeats, because the PEs then move
   together and drift apart by at most one block.
6. When the selection repeats, every PE that a selecting loop serves must
   take the same number of its values. For a tag with w above 0, either the
   tag base and the loop count are both multiples of 2^w, or the values from
   the base to base + count - 1 lie in one aligned block of 2^w. A loop that
   drives both tags needs one of the two shifts to be 0.

The check is sufficient but not exact, so it also refuses some programs
that meet the rule: a tag that sums two loops with counts above 1, a
selecting loop of more than 256 iterations, a repeated selection that gives
some PEs part of a match window, and a repeated selection whose PEs drift
exactly ``L - S + 1`` positions apart.

Gathering and pooling
---------------------

Each lane pair has a gather table of 9 entries (``GATHER_ENTRIES``). The
first value of an output word allocates an entry, which holds the word
index, the bytes and a count of the values taken. A word is complete when
it has taken one value for every channel below ``out_channels``, or four in
a pooled layer, and it then leaves for the packer. Bytes of channels at or
above ``out_channels`` stay 0.

In a pooled layer the lane pair computes the word index from the pooled
pixel (``row / 2``, ``col / 2``) and ``out_w_eff``, so the four pixels of a
window share one entry. Max pooling keeps the largest value of each byte.
Average pooling keeps a 10-bit sum and rounds it as ``(sum + 2) >>> 2``
when the word leaves, so the result does not depend on the order in which
the values arrive. The residual is read at the pixel's own position, in the
layout before pooling. A pair in the last row or column of a tile with an
odd ``out_height`` or ``out_width`` belongs to no window and is dropped as
it enters the lane pair, before any parameter or residual read.

A word is open from its first value to its last. A pair that would open a
tenth word waits, and because the values that would complete the open
words are behind it in the same stream, the lane pair stalls until a flush.
The output stage delivers pixel x of every chain-end PE before pixel x + 1
(see above), so a mapping keeps the open words within the table when it
obeys these rules:

* In a layer without pooling, at most 8 distinct output words (row, column
  and channel group) of one output pixel x of a pass are shared by two or
  more chain-end PEs, counting every fmap. A word that one chain-end PE
  produces alone does not count, because it is complete before that PE's
  next word opens, and it takes the ninth entry.
* In a pooled layer, the four values of each window come from one cluster
  in one pass, every output row and column lies inside the output tile
  before pooling, each chain-end PE produces an even column at x = 0, and
  the chain-end PEs of a cluster produce at most 8 distinct pooled words
  for each two output pixels x = 2j and x = 2j + 1 of a pass, counting
  every fmap.

A window is then complete once pixel 2j + 1 has been delivered, so the
table holds no partial rows and the width of a pooled row is not limited.
A mapping that delivers the two rows of a window in different passes, or
the long-row mapping of a 1x1 layer, cannot be pooled. The command
processor refuses a mapping that breaks the first rule with
``FIELD_OUTPUT_GROUP``. In a pooled layer it refuses a window that does not
come from one cluster in one pass with ``FIELD_POOL_WINDOW``, and more than
8 pooled words for two pixels with ``FIELD_GATHER`` (see `Validation`_).

Write ports
-----------

Each cluster row writes its output words through one buffer port, which
the packers of its lane pairs share. The port keeps a queue of two words
for each buffer bank. It takes at most one finished word a cycle, and it
considers only the packers whose next word belongs to a bank queue with
room, so a word for a busy bank does not hold back the words for other
banks. The banks with room and a waiting word take turns in round-robin
order, and the packers that wait for one bank take turns in round-robin
order of their own. A single turn over all packers would skip a packer
whenever its bank queue is full and give every freed entry to the packer
after it.

The port offers one word a cycle from a request register, which it loads
in the cycle before the offer. It loads the oldest word of its slot bank,
or, when that queue is empty, the oldest word of the first non-empty queue
after the slot bank in ascending bank order, wrapping after bank 7. For a
load in cycle t, the slot bank of cluster row g is::

    slot = first_bank | ((g + t + 1) mod 2^k)

Here t is a 3-bit cycle counter that every row shares, and ``first_bank``
and 2^k belong to the output region of the layer of the port's newest word.
Row g therefore owns bank ``first_bank | ((g + t) mod 2^k)`` in cycle t,
and no two rows own the same bank of a region of four or eight banks. In a
region of one or two banks, rows share their slot banks.

A refused request stays in the register unchanged and is offered again in
every following cycle until the buffer takes it. Because the bank arbiters
decide afresh in every cycle in round-robin order, a request held at an
awake bank is refused in at most P - 1 consecutive cycles, where P is the
number of buffer ports (28 in the 4x4 build and 16 in the 2x2 build). The
buffer's checker asserts this bound for every port.

A queued word carries its layer parity, its index and its data. The buffer
forms the check bits at the bank write. The port reports every accepted
word to the lane pair that made it, with its layer parity, and a layer ends
only once every word of it has been accepted. Words of one lane pair can reach the buffer out of order,
because they wait in different bank queues. A flush empties every queue
and the request register in one cycle.

The read port of a cluster row serves the parameter fills and the residual
reads of its lane pairs in round-robin order, at most one request a cycle,
through a two-entry queue. Writes have their own port, so a parameter fill
never waits for a write and a write never waits for a read.

Psum spill and reload
---------------------

Spill and reload carry 32-bit psums through the buffer from one channel pass
to the next. Each cluster row has one spill writer and one reload reader,
and each of them has its own buffer port. A writer or reader moves at most
one 64-bit word (two psums) a cycle, and it reaches that rate when its port
meets no contention. The buffer serves at most 8 words a cycle, so the 16
clusters of the full build cannot all spill at two psums a cycle.

With ``C = channel_passes`` and ``W = spill_words``, the layer's passes run
as C channel passes for each output pass. A cluster whose destination is
``PSUM_DEST_SPILL`` sends its pairs to its row's spill writer in channel
passes kc < C-1. The writer puts the j-th pair of a pass from cluster i (in
the 4x4 indexing) into word ``i*W + j`` of the layer's spill region, with
``value[0]`` in bits 31:0 and ``value[1]`` in bits 63:32. Pairs whose
``lane_valid[1]`` is 0 take a word like any other. The writer queues up to
two pairs per cluster, takes the clusters of its row in round-robin
order, and holds up to two writes for its port.

The reload reader of a row serves every cluster of that row that has
``reload_in`` set. For channel passes kc = 1 to C-1 of every output pass it
reads words ``s*W`` to ``s*W + W - 1`` in order, where s is the cluster's
``reload_source``, and sends them to the cluster's reload input. The reader
keeps eight word slots per cluster and issues a read only when a slot is
free for its data, so returning data never waits. The reload pair carries
these fields:

.. list-table:: Reload pair fields
   :header-rows: 1
   :widths: 30 70

   * - Field
     - Value
   * - ``value[0]``, ``value[1]``
     - Bits 31:0 and 63:32 of the word
   * - ``layer_parity``
     - Parity of the layer
   * - ``end_marker``
     - 1 on the cluster's last reload pair of the layer
   * - ``lane_valid``
     - 2'b11
   * - ``channel``, ``row``, ``col``
     - 0, because a spill word holds only values

The output stage therefore adds only the values of a reload pair and keeps
its own coordinates and lane valid bits.

Ordering
~~~~~~~~

The spill writer counts, per spilling cluster, the words of the layer that
the buffer has accepted. The reload reader counts, per reloading cluster,
the reads it has issued. It issues read n of a cluster only when the count
of the cluster's source has passed n, so a reload never reads a word whose
spill write still waits at a bank port. The writer registers each accept
before its count, and the reader registers the count that it compares, so
a word accepted in cycle a is counted by the reader at the end of cycle
a+2, and its reload read can be requested in cycle a+3 at the earliest.
Both counts are 16 bits wide and are compared for equality only. This
is exact because the writer is never more than W words ahead of the
reader: the pair that pass kc writes into word j already contains the pass
kc reload of word j. For the same reason
the write of word j in pass kc can reach the buffer only after the read of
word j in pass kc has returned, so a reload never sees a value that is one
pass too new. Both arguments need the reloading cluster to lie in the chain
that ends at its source, which the command processor checks.

Layers and completion
~~~~~~~~~~~~~~~~~~~~~

The unit holds two configuration entries, so that one layer can drain
while the next one starts. It takes a configuration whenever the entry
that follows the last one taken is free, and the two entries are used in
turn. A layer with ``channel_passes`` below 2, ``spill_words`` of 0 or
fewer passes than channel passes neither spills nor reloads.

Every spill writer stream and every reload reader stream (one of each per
cluster) switches layers on its own. A stream starts each taken layer once
and in order, as soon as its walk of the layer before has ended, and a
stream that a layer does not enable passes through that layer at once. A
walk ends after its last write or read has entered the row's request
queue, and each write or read carries the region, the parity and the
entry of its own layer. The accepted-word counts of the `Ordering`_ rule
are kept per entry, cleared when a configuration is taken into the entry,
and a reload stream's issued-read count is cleared when the stream starts
a layer. Pairs that a cluster sends for a later layer wait in its queue
until its stream has started that layer.

A layer ends when every spilling cluster has written ``(C-1) * W * passes
/ C`` words, every reloading cluster has read as many, and the buffer has
accepted them. Its entry is then freed, once its completion has been
reported. Entries are reported and freed in the order they were taken.

The unit pulses ``psum_cmd_done`` exactly once for every configuration it
takes, in order. For a layer with at least one reloading cluster the pulse
follows the buffer's acceptance of the last reload read of the layer. For
any other layer it comes two cycles after the configuration is taken, or
in the cycle after the pulse of the layer before it if that comes later.
The command processor releases the spill region at the pulse.

The overlap pays only when consecutive spilling layers use spill regions
that do not overlap. Overlapping regions remain legal. The hazard
scoreboard then holds the next layer until the spill region of the layer
before is released, so no pair of it reaches the unit before the last
reload read of that layer has been accepted.

A flush empties both entries, every stream, queue, count and slot, and
discards the data of reads that are still in flight. The first
configuration after a flush or reset is taken into the first entry. A
reload pair waiting at a cluster keeps that cluster's clock running.

Command processor
=================

Phases and ordering
-------------------

A descriptor moves through these phases: fetch, validate, semaphore wait
(if ``sem_wait``), load (input, residual and parameter transfers, each if
its flag is set), feed (if ``compute``), drain, store (if ``store``),
semaphore signal (if ``sem_signal``) and retire. They retire in order.
Several of them can be in the same phase, for example two layers that have
loaded their inputs and wait for their compute start.

A descriptor holds one of four slots (``DESC_SLOTS``) from its fetch until
its layer has drained. The slot holds the descriptor's copy in the
descriptor store, its validated fields, its scoreboard regions and its
progress. The oldest slot then moves into a tail entry, which keeps only
what the store, the semaphore write, the record and a fault still need. The
slot is freed in that cycle, and the next descriptor is fetched into it
while the store runs. Up to eight descriptors are therefore in flight
(``DESC_IN_FLIGHT``), four in slots and four in tail entries.

Slots and tail entries are used in the order of the descriptors fetched in
a job, and a descriptor takes the slot and the tail entry whose index is its
fetch count modulo four. A slot moves into its tail entry when all of these
hold:

* It is the oldest slot.
* Its layer has drained, which means that the feeders, the psum unit and
  post-processing have reported it (a descriptor without ``compute`` needs
  only its loads).
* Every read it issued has landed.
* No fault blocks it and no fault sequence runs.
* The tail entry of the same index is free in that cycle's state, so its
  last descriptor retired at least a cycle earlier.

A fault charged to the slot in the cycle of the move is carried into the
tail entry. Every tail entry is older than every slot. The store transfer
stays in the descriptor's reserved bytes 0x380 to 0x3FF of the descriptor
store, in one of two places chosen by the next bit of the fetch count, so
the descriptor fetched into the slot next does not overwrite it.

The command processor captures the configuration of one compute descriptor
at a time while it validates it. At the verdict of a legal compute
descriptor (its commit) the clusters, both networks, the weight path and
the psum unit are given the layer, and each takes it into its shadow as
soon as it has taken the previous one. The feeders and post-processing can
take a layer much later: the feeders at its compute start, post-processing
once the layer two ahead of it has drained. Their parts of the layer
therefore move out of the capture in the cycle after commit, into queues of
their own:

.. list-table:: Configuration queues
   :header-rows: 1
   :widths: 25 15 60

   * - Unit
     - Entries
     - Contents
   * - Feeders
     - 2
     - Feeder programs, input height, width and region, layer parity
   * - Post-processing
     - 1
     - Layer, clusters that send to post-processing, layer parity

The next compute or weights descriptor is validated once every other unit
has taken the layer and both parts have moved. A part that finds its queue
full waits in the capture, and so does the next validation.

A compute phase starts only for the oldest legal compute descriptor that
has not started yet, and only once the scoreboard allows it. Compute
starts therefore follow descriptor order, even when a younger layer has no
loads and its regions are free. Transfer-only descriptors do not take part
in this order. The command processor counts compute starts that have not
yet reached the feeders, and gives the oldest entry of the feeder queue to
the feeders while the count is above zero. Each layer reaches the feeders
exactly once, in descriptor order, whether its compute start comes before
or after its part has entered the queue. The feed phase of layer n+1 starts
when the feeders finish layer n, while layer n still drains through the PEs
and post-processing.

Layer n+1 is thus validated and loaded while layer n waits for its loads,
and so is layer n+2. The validation of layer n+2 still waits for these:

* The routers have passed the last flits of layer n-1, because each router
  holds one active and one shadow table.
* The psum unit has reported layer n-1 if that layer spills, which follows
  its last reload read.
* Layer n-2 has drained and moved into its tail entry, because layer n+2
  is fetched into its slot, and layer n-6 has retired, because layer n-2
  moves into its tail entry.

Flits of up to three compute layers can therefore be in the activation
network at once. No flit meets the wrong table, because a router forwards a
flit only from an input that its active table uses and that has not yet
passed the active layer's flit with ``last`` set.

A cluster that layer n+1 leaves out holds layers n and n+2 in its two
slots, and both have the same parity. With the queues, layer n+2 can be
published there while a switch port still delivers the last flits of
layer n to other PEs, and a PE that has finished layer n can already run
layer n+2. The port's own layer, not the parity, decides which PEs a flit
reaches, so such a PE takes none of layer n's flits.

A flush empties both queues and clears the count of compute starts. No
layer commits and no compute phase starts while the fault sequence runs,
and the next job is fetched and validated again from its first descriptor,
so the first layer after a flush has parity 0.

The weight stream read is issued as soon as beat 0 of the descriptor has
arrived, before validation ends, because reads have no side effects. When
the ``sem_wait`` flag (also in beat 0) is set, the weight read waits until
the semaphore wait succeeds, so that weights guarded by the semaphore are
not read early. If the descriptor turns out to be illegal, or its ring
read fails, the weight data is dropped. Beat 0 carries no response of its
own, so the weight read can also be issued from the data of an errored
beat.

Only the oldest descriptor, which is the oldest tail entry, writes memory.
A store or semaphore write also starts only after every older record has
been written and its write response has arrived. Stores, semaphore writes
and records therefore leave in descriptor order, and a record that waits
for room in the completion queue holds every younger write. A descriptor
retires when its record is queued, and the record writer queues two
records. A job's first descriptor is fetched only after the previous job's
last descriptor has retired, so a fault or abort cannot involve a second
job.

Validation
----------

The command processor checks each descriptor before any of its phases
that have effects. A descriptor that breaks a rule is faulted with
``FAULT_ILLEGAL_DESC`` and the field identifier below in the record's detail
word. When a descriptor breaks several rules, the record names one of them.

The decoder starts on a descriptor once its beat 0 has landed and, for a
compute or weights descriptor, once the configuration capture is free. It
then reads the beats from the descriptor store, one a cycle, in four
streams that each keep beat order: the front (beats 0 to 14), the layer
sections (16 to 31), the feeder programs (32 to 47) and the route tables
(48 to 55). A beat is read once it has landed, so the bursts of the ring
read can land in any order or interleaved. A stream opens only when every
beat it is compared with has been read:

.. list-table:: Decoder streams
   :header-rows: 1
   :widths: 22 18 60

   * - Stream
     - Beats
     - Opens when these beats have been read
   * - Front
     - 0 to 14
     - at once
   * - Layer sections
     - 16 to 31
     - at once
   * - Feeder programs
     - 32 to 47
     - 16 to 27 (layer and mapping)
   * - Route tables
     - 48 to 55
     - 16 to 47 (placements and every program's enable), and 3 cycles
       after beat 31 for the listener stages

The layer, mapping, fold, pool and chain checks start when beat 31 has been
read. When two streams are ready in one cycle, the layer sections go first,
then the feeder programs, the front and the route tables. The verdict comes
once every stream is read and every check is done. A slot leaves its fetch
phase only once the ring read has been answered OKAY, so no phase with
effects starts before that. The configuration of a legal compute descriptor
is still committed at its verdict, and a later read error flushes it with
the rest of the job.

A read error on any beat of the ring read faults the descriptor with
``FAULT_READ_SLVERR`` or ``FAULT_READ_DECERR`` and the burst address,
whatever the verdict, because the verdict may have been computed from
errored data. An illegal verdict or a weight read error that comes earlier
is held until the slot has both its verdict and an OKAY answer, and the
illegal field then wins over the weight read error. An abort charged to the
descriptor before that stays its fault.

.. list-table:: Legality rules
   :header-rows: 1
   :widths: 24 8 68

   * - Field identifier
     - Value
     - Rule
   * - ``FIELD_MAGIC``
     - 1
     - Flags bits 31:24 hold 0xA5.
   * - ``FIELD_WEIGHT_STREAM``
     - 2
     - ``weights`` is set exactly when ``compute`` is set. The stream
       address is then 16-byte aligned, the length is a nonzero multiple of
       16, and the stream lies below 2^40.
   * - ``FIELD_SEMAPHORE``
     - 3
     - Each semaphore address in use is 4-byte aligned and below 2^40.
   * - ``FIELD_XFER_INPUT``
     - 4
     - The input load, when enabled, is a legal tile transfer.
   * - ``FIELD_XFER_RESIDUAL``
     - 5
     - The residual load, when enabled, is a legal tile transfer.
   * - ``FIELD_XFER_PARAM``
     - 6
     - The parameter load, when enabled, is a legal tile transfer.
   * - ``FIELD_XFER_STORE``
     - 7
     - The store, when enabled, is a legal tile transfer.
   * - ``FIELD_LAYER_SHAPE``
     - 8
     - Kind, activation and pooling modes are defined values. R and S are 1
       to 3, U is 1 or 2, ``int4`` is 0 or 1, and a depthwise layer has
       ``out_channels = in_channels``.
   * - ``FIELD_REGION``
     - 9
     - Each region the layer uses is legal and holds its tile: the input
       region ``in_height * in_width * in_cgroups`` words, the output
       region the output tile, the residual region the output tile before
       pooling, and the parameter region 16 words per output group. When a
       cluster spills or reloads, ``spill_words`` equals the pairs one
       cluster emits per channel pass (F times the chain-end PEs times
       ``n * ceil(P/2)``), and the spill region holds ``(i + 1) *
       spill_words`` words, where i is the highest index of a spilling
       cluster.
   * - ``FIELD_SCRATCHPAD``
     - 10
     - q is 4 or 8, n is 1, 2 or 4, the activation window (S positions of
       ``n*q*G`` bytes) fits in 16 bytes, the weights of one pass fit in 96
       bytes, and the psums of one pixel (``n*P``) fit in 16 entries.
   * - ``FIELD_ROUTE``
     - 12
     - Both route tables obey the route rules of `Route tables`_, including the
       link and feeder edge rules, and the listener rule.
       The placements obey the chain, spill and reload rules of
       `Placement`_, with exactly one reloading cluster in each spilling
       chain, and ``passes`` is a multiple of C.
   * - ``FIELD_CHANNEL_BLOCK``
     - 13
     - In each output pass, the output channels of each cluster that sends
       to post-processing lie in one aligned block of 16 channels.
   * - ``FIELD_OUTPUT_GROUP``
     - 14
     - In each output pass, each cluster that sends to post-processing
       produces, for each pixel, every channel below ``out_channels`` of
       each aligned group of 8 channels it touches. In a layer without
       pooling, the values below ``out_channels`` that such a cluster
       produces for one pixel x of one output pass fall in at most 8 words
       (row, column, channel / 8) that two or more chain-end PEs or fmaps
       share.
   * - ``FIELD_POOL_WINDOW``
     - 15
     - In a pooled layer, for each output pass and each cluster that sends to
       post-processing: every row and column that a chain-end PE produces
       lies inside the output tile before pooling, taken without wrap. Every
       chain-end PE produces an even column at pixel x = 0, and when F is odd
       its pixel F-1 lies in the last column of a tile with an odd
       ``out_width``. For every kept value at row r, column c and a channel
       below ``out_channels``, the value at row ``r xor 1``, column c and the
       same channel is produced at the same pixel x by the same cluster in
       the same pass. With more than one output pass, ``out_row_pass_step``
       and ``out_col_pass_step`` are even.
   * - ``FIELD_FEEDER``
     - 16
     - Each enabled feeder exists in the build, has nonzero counts, and
       reads only words inside the input region, as bounded below.
   * - ``FIELD_UNSUPPORTED``
     - 17
     - No enabled cluster lies outside the build.
   * - ``FIELD_GATHER``
     - 18
     - In a pooled layer, the kept values below ``out_channels`` that one
       cluster produces for pixels x = 2j and x = 2j + 1 of one output pass
       fall in at most 8 pooled words (row / 2, column / 2, channel / 8).
   * - ``FIELD_LOOK_AHEAD``
     - 19
     - Each enabled feeder program meets the look-ahead rule in the form
       given in `Look-ahead between PEs`_.

A value of a pooled layer is kept when its row is below ``2 * floor(out_height
/ 2)`` and its column below ``2 * floor(out_width / 2)``. Post-processing
drops every other value before it reaches the gather table.

The feeder bound counts only the taps that read the buffer, so a padded walk
from a negative ``base`` is legal. With ``L = count3 - 1`` and every sum
taken without wrap, the columns read lie from ``x_first = max(0, x_start +
min(0, L * x_pass_step))`` to ``x_last = min(in_width - 1, x_start + count1 -
1 + max(0, L * x_pass_step))``, and the rows from ``y_first`` to ``y_last``
likewise with ``y_start``, ``y_pass_step``, ``count2`` and ``in_height``. A
program with ``x_first > x_last`` or ``y_first > y_last`` reads nothing and
passes. Otherwise the word index is written as::

    base - x_start*stride1 - y_start*stride2 + l0*stride0 + x*stride1
         + y*stride2 + l3*(stride3 - x_pass_step*stride1 - y_pass_step*stride2)

Its smallest value ``lo`` and largest value ``hi`` are taken over ``l0 <
count0``, ``x_first <= x <= x_last``, ``y_first <= y <= y_last`` and ``l3 <
count3``, each term at one end of its range. The program is legal when ``hi
- lo`` is below 2^16 and ``(lo mod 2^16) + hi - lo`` is below the words of
the input region. The bound treats the columns, rows and passes as
independent, so it can refuse a program whose passes read different tile
windows and whose address does not follow them, even when every read lies
inside the region.

Field identifier 11 is reserved. It named a limit on the 24-bit psum run,
which no descriptor that passes ``FIELD_SCRATCHPAD`` can exceed (see `Psum
order`_), so the rule was dropped and the value is never reported.

Hazard scoreboard
-----------------

The scoreboard holds the buffer read and write regions of each in-flight
phase. A phase starts only when none of its read regions overlaps an
unfinished write of an older phase, and none of its write regions overlaps
an unfinished read or write of an older phase. Each region is released by
its own last access:

.. list-table:: Region releases
   :header-rows: 1
   :widths: 45 55

   * - Region
     - Released when
   * - Load writes
     - The last beat of the load has landed in the buffer.
   * - Compute output writes, residual and parameter reads
     - Post-processing reports the end of the layer.
   * - Compute spill region, written and read
     - The psum spill and reload unit reports the layer, after its last
       reload read.
   * - Compute input reads
     - The feeders have read their last word.
   * - Store reads, and the store's memory range
     - The store's last write response has arrived.

A phase's regions enter the scoreboard at the descriptor's verdict, so a
phase that has not started yet counts as unfinished. A load into the input
region of a layer that still waits for its compute start thus waits until
the feeders have read that layer's last word. No layer reads a tile before
its producer's writes are complete, and no write lands in a region that a
draining layer still reads. The next layer's
loads may overwrite the input of a layer that is still draining.

The scoreboard also orders memory. A load of a younger descriptor whose
memory range overlaps the memory range of an unfinished store of an older
descriptor waits for that store's last write response. A layer chain that
passes a tile through memory thus reads the stored data and not what was
there before.

When a slot moves into its tail entry, its store region and memory range
move with it, and every other region of the slot has been released. A
store in a tail entry counts as older than every slot. A load waits for it
when the load's region meets the store's region or the load's memory range
meets the store's range, and a compute phase waits for it when its output
or spill region meets the store's region. A store starts without a query,
because every older access has ended and the descriptor's own earlier
phases were released before it left its slot.

Semaphores
----------

A semaphore wait reads the 32-bit word at the wait address every 64 cycles
(``SEM_POLL_INTERVAL``) until it equals the wait value. A semaphore signal
writes the signal value to the signal address after the store's last write
response, or at the end of the descriptor when there is no store.

Completion records
------------------

Records are 32 bytes and go to ``cq_base + (cq_tail mod cq_size) * 32``.
The completion queue is full when ``cq_tail - cq_head = cq_size``, and the
command processor then waits until you advance ``CQ_HEAD``. No younger store
or semaphore write leaves while a record waits, and records leave in
descriptor order, so nothing of a younger descriptor reaches memory before
an older record has been written and answered. A fault sequence that finds
both entries of the record writer taken waits in its record step until you
free an entry. A completion record is written when the last descriptor of a
job retires, and when any descriptor with ``record`` set retires. The last
descriptor writes one record, whether or not its ``record`` flag is set. Its
``job`` is the job sequence number (0 for the first job after reset),
``ring_index`` the descriptor's ring index, ``descriptors`` the number
retired in this job so far, and ``timestamp`` the clock cycles since reset.
``detail`` and ``detail_hi`` are 0. When the record's write response is OKAY
the ``IRQ_COMPLETION`` event is raised (``IRQ_FAULT`` for a fault record). A
record write that fails sets the sticky record error and raises
``IRQ_RECORD_ERROR``.

Faults and abort
----------------

.. list-table:: Fault codes
   :header-rows: 1
   :widths: 30 8 62

   * - Code
     - Value
     - Cause and detail
   * - ``FAULT_READ_SLVERR``
     - 1
     - SLVERR on a read. Detail holds the burst address bits 31:0 and
       ``detail_hi`` bits 39:32.
   * - ``FAULT_READ_DECERR``
     - 2
     - DECERR on a read, detail as above.
   * - ``FAULT_WRITE_SLVERR``
     - 3
     - SLVERR on a write, detail as above.
   * - ``FAULT_WRITE_DECERR``
     - 4
     - DECERR on a write, detail as above.
   * - ``FAULT_ILLEGAL_DESC``
     - 5
     - The descriptor broke a legality rule. Detail holds the field
       identifier.
   * - ``FAULT_ABORT``
     - 6
     - 1 was written to ``ABORT``. Detail is 0.
   * - ``FAULT_GB_ECC``
     - 7
     - A live buffer read returned an uncorrectable word. Detail holds the
       row in bits 10:0 and the bank in bits 18:16. The job's outputs are
       undefined.

A fault is charged to the descriptor that issued the failing request.
Issue stops at that descriptor, and the older descriptors finish and
retire. A descriptor keeps the first fault charged to it. A read error is
charged when the DMA answers the whole command, after its last beat, so an
abort written a few cycles after an erroring beat can be charged first and
take the record. A descriptor in a tail entry keeps its layer's buffer
errors: an uncorrectable word that a unit reports after the layer has left its slot is
charged to the tail entry, up to the descriptor's retire. A tile load or store that was already requested when the fault is
seen can still be handed to the DMA until the sequence below starts, and
its data is then discarded. The start of the sequence withdraws a request
that has not yet been taken for issue. The command processor then drains
the block without a reset:

1. It stops the feeders and the weight parser.
2. It asserts the flush for 32 cycles (``FLUSH_CYCLES``). Each unit
   downstream of the command processor drops its flits, psums, buffered
   beats and pending requests, and clears its active and shadow
   configuration and its layer parity. All cluster clocks run during the
   flush.
3. The DMA drains the outstanding read beats of the faulted and younger
   descriptors and discards them, and completes the issued write bursts of
   those descriptors with WSTRB = 0.
4. The scoreboard is cleared and the fault record is written.
5. The ring head moves past the faulted job, and the next queued job starts.
   It reissues any weight read of its own that the flush dropped.

The feeders and the weight parser stay stopped from step 1 until the DMA
has been told which descriptors are cancelled in step 3, and the weight
path grants no staging ring slots while they are stopped. A weight read of
the faulted descriptors that waits for ring space at the flush is therefore
withdrawn by the cancel and never holds ring slots that no data will fill.

Writing 1 to ``ABORT`` raises a fault for the oldest unretired job, charged
to its oldest unretired descriptor. The command processor takes the abort
in the second cycle after the clock edge that accepts the write, and the
abort applies to the job that is oldest in that cycle. A descriptor that
retires in that cycle is not charged. The abort then goes to the next
descriptor of its job, or, if the retiring descriptor is its job's last, to
the first descriptor of the next job if one is queued, and it is ignored
otherwise. An abort with no active job is ignored, and so is an abort taken
while a fault sequence runs, up to the cycle in which its fault record is
accepted, because the oldest job already has its fault. When an abort and
another fault are charged to one descriptor in the same cycle, the other
fault is kept.

A retire is not seen at the ports. A descriptor with a record retires
before its record's write address is issued, so an abort accepted after
that address is never charged to it.

Power
=====

A cluster clock runs while any of these holds, and for 16 idle cycles after
the last of them:

* An unretired, validated layer includes the cluster and has not drained
  there.
* The compute descriptor in decode includes the cluster and is the oldest
  descriptor in flight (the early wake below).
* The cluster reports itself busy.
* A valid is waiting at one of its activation, weight, chain or reload
  inputs, or a configuration is offered to it.
* The flush is asserted.

A gated cluster neither accepts nor offers anything, because each
handshake that crosses its boundary is gated by its clock enable. An
accepted doorbell wakes all clusters and banks, because what the first descriptor needs is
not known until it arrives. The idle rule gates the unused ones again.

The idle rule is exact. If none of the conditions above has held for 16
consecutive cycles, the cluster clock enable is low in the next cycle and
in every later cycle until a condition holds again. The clock enable
therefore falls in the 17th cycle after the last cycle with a condition.

A layer's configuration is offered only to the clusters that its
``cluster_enable`` mask includes. For every other cluster the top level
completes the handshake itself, without waking the cluster. A cluster that
the mapping leaves out is never held by its layer, is never busy, is sent no
flit and is offered no configuration. Once its clock enable is low, it
stays low from the offer of the layer's configuration until the offer of a
later layer that includes the cluster, unless a doorbell wake, a flush or
the early wake of a later descriptor that is the oldest in flight comes
first. The cluster then takes exactly that later layer's
configuration. Its switch ports follow the layers in the order the
sequencer publishes them, so the skipped layer does not disturb the layer
order, although the cluster may see two layers of the same parity in a row.

Memory stalls cannot gate a cluster in mid-layer. Its layer holds it from
validation until the layer has drained there, however long the feeders or
the weight path wait for memory. A doorbell that arrives while every cluster
is gated and every bank asleep wakes them. The cluster clock enables rise
in the third cycle after the cycle in which the doorbell write is accepted,
because the register file, the job queue and the power manager each
register it once, and only a doorbell that the job queue accepts wakes the
block. A wake in the next cycle would gain nothing, because the first
descriptor beat arrives a full memory round trip later, after the doorbell
wake has already lapsed under the idle rule, and it would wake the block on
refused and ignored doorbells. The doorbell wake is therefore not what meets
the doorbell-to-first-MAC target. The hold of the validated descriptor is.

A bank sleeps after 16 idle cycles in which no in-flight region uses it and
no request targets it. The clear after reset is an exception: every bank is
held awake until its clear has finished, and the 16 idle cycles count from
then. The buffer does not let an access reach a sleeping
macro, and a request to a bank that is not awake waits. Buffer contents
survive sleep. When the block is idle all clusters are gated and all banks
sleep. ``POWER_STATUS`` shows the clock-on bit of each cluster and the
awake bit of each bank.

The descriptor in decode wakes what it names before its verdict, but only
while it is the oldest descriptor in flight, so that no validated layer is
unretired. Its clusters (``cluster_enable`` of a compute descriptor) are
held from the cycle after its beat 0 and its layer sections have been read.
Each region it uses holds its banks from the cycle after its section has
been read: the transfer regions once the front has been read, each only if
its load or store flag is set, and the layer's regions once beat 0 and the
layer sections have been read, the residual region only with
``residual_enable`` and the spill region only when a cluster spills or
reloads. A region with a row count of 0 holds no bank. The early holds end
in the second cycle after the verdict, and a legal descriptor's own layer
and regions hold the same clusters and banks from that cycle. After a
refused descriptor the clusters and banks fall to the idle rule, which
counts from the end of the fault sequence's flush. The early holds are low
while the fault sequence runs and while the slot in decode is blocked by a
fault, so a flush or a fetch fault ends them. While an older descriptor is
in flight, even one whose layer has drained, nothing is woken early, and a
cluster that the running layer leaves out stays gated until the offer of a
later layer.

Reset
=====

A reset of the single domain resets the whole block. While ``rst_n`` is
low, and until the synchronized reset is released two clock edges after
``rst_n`` rises, no port accepts a transfer. The AXI4-Lite ready signals
are low and the AXI4 manager drives no valid. Because in-flight AXI
transfers are abandoned, the memory interconnect must be reset with the
block.

Inside the block, no port between units accepts a transfer while the
synchronized reset of the unit behind it is asserted. This holds for the
configuration and request ports and for the data streams: the edge inputs
of both networks, the flit, chain and reload inputs of each cluster, the
psum inputs of post-processing and the spill inputs of the psum unit. Each
data-stream ready, and the valid beside it, is qualified by a register that
the reset clears and the first clock edge after the release sets, so no
path runs from the reset to a ready. A port may refuse the first cycle
after the release but must then take an access offered in that cycle. A
cluster's register runs on the cluster's gated clock, which is stopped
after a reset, so its inputs open one cycle after the power manager first
starts that clock. Bound assertions check both rules at every such port.

A reset returns the registers to their reset values, empties the job queue,
clears the sticky errors, the interrupt status and the counters, restarts
the job sequence number and the record timestamp at 0, and returns the ring
and completion queue indices to 0. All flits, psums, configurations and
outstanding requests are dropped. The global buffer is cleared to zero
after every reset (`Clear after reset`_). The first AXI4-Lite transfer after reset is accepted
normally.

Performance targets
===================

The block must meet the targets below. MAC-active is the sum over cycles of
the multiplier lanes issued a product, as a fraction of 512 a cycle (1,024
with INT4 weights), over the whole layer from its first descriptor's first
flit to its last descriptor's last output word, with weights streaming from
memory. The ``MAC_ACTIVE`` counter gives the sum. Read latency is counted
from the cycle in which the memory accepts a burst's address to the cycle in
which it offers the burst's first beat.

.. list-table:: Performance targets
   :header-rows: 1
   :widths: 28 12 40 20

   * - Figure
     - Target
     - How it is measured
     - Make target and status
   * - MAC-active, pointwise 28x28, 64 to 128 channels, INT8
     - at least 75%
     - Input resident in the buffer, and a memory model of 2- to 5-cycle
       read latency, drawn per burst. The output leaves in row tiles of at
       most 11 rows, ping-ponged between two regions and stored while the
       next tile computes. Next-pass weights preload, using at most 48 bytes
       of each weight scratchpad per pass. The layer has 6,422,528 products
       (12,544 cycles at full rate), so it must finish in 16,725 cycles.
     - ``make test-top-pointwise-perf``, part of ``make test``. The README
       gives the measured figure.
   * - MAC-active, depthwise 28x28x64, 3x3, INT8
     - at least 40%
     - Tensors resident in the buffer, and a memory model of 2- to 5-cycle
       read latency, drawn per burst. The layer has 451,584 products (882
       cycles at full rate), so it must finish in 2,205 cycles.
     - ``make test-top-depthwise-perf``, part of ``make test``. The README
       gives the measured figure.
   * - Buffer accesses per MAC, 14x14, 64 to 64, 3x3
     - at most 0.1
     - ``GB_ACCESS`` over the layer's products (7,225,344), so at most
       722,534 accesses. Weights do not pass through the buffer.
     - ``make test-top-conv-access``, part of ``make test``. The README
       gives the measured figure.
   * - Doorbell to first MAC
     - at most 200 cycles
     - From the cycle the doorbell write is accepted to the first cycle with a
       lane active, after sleep, with the first input resident and a memory
       model of 64-cycle read latency that returns the beats of concurrent
       bursts interleaved at random (seed 1).
     - ``make test-top-wake``, part of ``make test``. The README gives the
       measured figure.
   * - Cluster clock enables low after the last completion record
     - within 64 cycles
     - From the write response of the job's last record to the cycle in which
       all cluster clock enables are low.
     - ``make test-power`` checks the power manager alone (the enables fall
       17 cycles after the last hold ends), and ``make test-top-idle``
       checks every enable at the top level.
   * - Clock
     - 425 MHz
     - Setup and hold at the slow and fast ASAP7 corners after synthesis and
       layout, with separate minimum and maximum delays on every port. A
       unit layout counts the minimum and maximum delays of its ports from
       the clock at one of its own registers, because a register of a
       neighbouring unit on the same clock tree drives or reads every unit
       port. The maximum delays of the two ends of every net between units
       add up to at least one period (the unit table of the constraints).
       The layout
       also times the release of the asynchronous reset (recovery and
       removal) at both corners from placement on, and every driven reset
       pin must be reached by a check.
     - ``make synth`` (full array, slow corner; the README gives the
       result) and ``make pnr-units`` (the units of the 2x2 build, laid
       out one at a time; the README gives the table)

Where the pointwise cycles go
-----------------------------

The measured pointwise run takes 17,694 cycles from the doorbell to the
interrupt, 70.9% MAC-active, so it misses the target by 969 cycles. The
mapping uses every PE with eight input channels per flit, two channel groups
and two filters, so each PE spends 16 cycles on a pixel and runs 784
pixel-passes (three row tiles of 10, 10 and 8 rows, four passes each). The
routers, feeders and weight path move one flit a cycle and are not the
limit. The table splits the 5,150 cycles above the ideal 12,544. The figures
are computed from the mapping and the pipeline rules of this specification,
and the per-pixel share is the remainder of the measured total.

.. list-table:: Pointwise cycles above the ideal
   :header-rows: 1
   :widths: 30 12 58

   * - Cause
     - Cycles
     - Basis
   * - Store of the last tile
     - 1,810
     - 28,672 bytes (1,792 write beats at one a cycle) start only after
       post-processing has written the tile's last word, then the record.
       Nothing overlaps them.
   * - Weights at each tile start
     - 840
     - Each tile is a layer. When this run was measured a PE took weights
       only for its current layer, so the 256 pass-0 weight flits (64 PE
       positions of four flits each, on one weight link) loaded after the
       previous tile had finished, three times at about 280 cycles.
   * - Descriptor fetch and weight read
     - 100
     - Doorbell to the first descriptor beat, the weight read it starts, and
       the ring and parser.
   * - Pass changes and final drain
     - 120
     - Nine pass changes, each a window refill and a psum bank drain, and
       the last tile's drain through the lanes. Next-pass weights preload
       into the free half (32 of 48 bytes).
   * - Per-pixel window refill
     - 2,280
     - A PE starts a pixel only when every channel group of it has landed,
       and the last group can be written only after the previous pixel's
       last read, so each 16-cycle pixel waits about 3 cycles.

Two changes in the processing element address this. A PE now starts a
pixel when the group about to be read has landed, rather than the whole
position (see `Activation order`_), which removes the per-pixel wait. The
measured total above does not yet include that change. A PE also preloads
the next layer's pass-0 weights into its free weight half before the layer
switch (see `Layer and pass parity`_), which can hide the weight load at the
second and third tile starts but not at the first, which follows the
doorbell. The table has not been measured again with either change.


Where the depthwise cycles go
-----------------------------

The depthwise run maps one channel group to each of the eight feeders.
Feeder program r (west) or 4 + r (east) of mesh row r serves the two
clusters on its side of the row, so cluster row r computes channel groups
2r and 2r + 1. In each cluster, PE rows 0 to 2 hold the filter rows and the
four PE columns take two output rows and the two 4-channel halves of the
word. A pass covers four output rows and reads six input rows, with the
window row in ``l0`` and the tag row equal to it, so one flit reaches every
PE on its diagonal in both clusters. Seven passes cover the 28 rows. Each PE
spends 6 cycles on a pixel (12 products on two multipliers). The DMA writes
the zero rows above and below the tile and the zero column at its left, and
the feeders pad the right column.

Every unit of the path has a floor of its own, computed from the mapping and
the rules of this specification:

.. list-table:: Depthwise floors by unit
   :header-rows: 1
   :widths: 30 16 54

   * - Unit
     - Cycles
     - Basis
   * - Processing elements
     - 1,176
     - 28 pixels in each of 7 passes, 6 cycles a pixel.
   * - Feeders and activation links
     - 1,260
     - 6 window rows of 30 positions in each of 7 passes, one flit a
       cycle per feeder.
   * - Cluster output stages
     - 1,568
     - Each pixel of a cluster gives 8 pairs (4 chain-end PEs of 2 pairs
       each) at one pair a cycle, for 196 pixels.
   * - Post-processing write ports
     - 1,568
     - 6,272 output words on four ports.
   * - Buffer banks without the row buffer
     - 2,002
     - 9,744 feeder reads (the two rows that consecutive passes share are
       read twice) and 6,272 writes on eight banks.
   * - Buffer banks with the row buffer
     - 1,740
     - 6,960 feeder reads on the four input banks 0 to 3, with the output
       and its writes on banks 4 to 7.

Without the row buffer the measured layer took 3,376 cycles (26.1%
MAC-active), so the banks served their 16,016 feeder and packer accesses at
59% of their peak. The row buffer removes the 2,784 repeated reads, and the
placement keeps feeder reads and packer writes on separate banks, so the
feeders contend only with each other. The eight feeders share the four
input banks in pairs, so the 1,740-cycle floor needs every input bank busy
in every cycle. It is a floor, not an estimate.

With the row buffer the layer took 3,013 cycles from the first feeder read
to the last output word (29.3% MAC-active) on the RTL before the buffer's
decode stage added a cycle to every buffer read, and 3,351 cycles (26.3%)
with it, both measured on seed 1 by ``make test-top-depthwise-perf``. On
that RTL each write port held one two-entry queue and offered its words in
the order in which the packers finished them. Two or three ports often
asked for one output bank while another idled, and of the 1,445 cycles
above the 1,568-cycle floor of the output stages (3,013-cycle run), 1,046
went to pairs held by the write ports.

The write ports now queue their words per bank and own a slot bank in every
cycle (see `Write ports`_). With them the same test measures 2,742 cycles
(32.2% MAC-active), still above the 2,205 cycles of the target. That figure
was measured with the first version of the bank queues, in which one
round-robin turn over the four packers of a row decided which packer's
word entered a bank queue. The tables below come from that run. The
packers now take turns per bank queue, and with that change the test
measures 2,716 cycles (32.5%). A cluster then spends on average 643 cycles
(254 to 868) held by the write ports, 57 at pass changes and 70 without a
pair inside passes, with the fill, the lane stalls and the drain unchanged.

The test sorts every cycle of the window at each cluster's port into
post-processing. In a cycle the cluster hands a pair to its lane pair, has
no pair, or has a pair that is held back. A held pair is put on the write
ports when the lane pair's packer has a word waiting for its row's write
port, and on the lanes otherwise. The test also marks the last pair of
each pass and the first pair of the next, and it records the products,
flits and weights of every PE by pass.

.. list-table:: Measured depthwise cycles of one cluster
   :header-rows: 1
   :widths: 28 12 14 46

   * - Share
     - Mean
     - Range
     - Cycles counted
   * - Pairs handed to the lanes
     - 1,568
     - 1,568
     - 224 pairs in each of the 7 passes, one a cycle.
   * - Fill
     - 139
     - 111 to 159
     - From the first feeder read to the cluster's first pair.
   * - Pass changes
     - 178
     - 0 to 413
     - Cycles without a pair between the last pair of a pass and the
       first pair of the next.
   * - Gaps inside a pass
     - 240
     - 0 to 686
     - Other cycles without a pair.
   * - Held by the write ports
     - 376
     - 0 to 886
     - A pair held while the packer has a word waiting.
   * - Held by the lanes
     - 115
     - 50 to 154
     - A pair held while the packer has no word waiting. All of them fall
       in pass 0.
   * - Drain
     - 126
     - 19 to 283
     - From the cluster's last pair to the last output word of the layer.

Each cluster's shares add up to the 2,742 cycles. The write-port share
fell from 1,046 to 376 cycles on average, but it falls almost entirely on
the clusters in columns 1 and 3 (493 to 886 cycles each), while the
clusters in columns 0 and 2 are held by the write ports for 0 to 101
cycles and instead have no pair for 608 to 850 cycles. The two clusters
of one side of a row take the same flits from one feeder, and their words
of one pixel go to the same output bank. With one turn over all four
packers, the packer of column 1 or 3 found its bank queue full whenever
its turn came, and the packer before it took every freed entry. Its
cluster then held its pairs, and the feeder that it shares with its
neighbour stopped both. The per-bank turns of `Write ports`_ address this.

.. list-table:: Measured write ports of the depthwise layer
   :header-rows: 1
   :widths: 16 14 14 42 14

   * - Cluster row
     - Words
     - Refused
     - Refused cycles in which another row's port asked for the same bank
     - Refused by another requester
   * - 0
     - 1,568
     - 903
     - row 1 354, row 2 536, row 3 513
     - 16
   * - 1
     - 1,568
     - 701
     - row 0 443, row 2 288, row 3 364
     - 42
   * - 2
     - 1,568
     - 892
     - row 0 561, row 1 494, row 3 360
     - 13
   * - 3
     - 1,568
     - 721
     - row 0 353, row 1 345, row 2 468
     - 1

A refused cycle counts once for each other port on the same bank, so a row
can add up to more than its refused cycles. Each port is still refused in
701 to 903 cycles, against 1,137 to 1,208 on the old write path. A port
falls back to another bank's word when its slot bank's queue is empty, and
in the depthwise layer a row's words of one pixel go to only two of the
four output banks, so fallback words meet the slot words of other rows.
The output banks 4 to 7 were busy in 1,680 to 1,736 cycles each, and each
input bank 0 to 3 in exactly its 1,740 floor cycles, out of 3,214 counted
cycles.

The pass changes now cost 178 cycles per cluster on average, against none
before, because the PEs no longer run far ahead of the output stage. The
change from pass 2 to pass 3 is the longest (86 cycles on average, 271 at
most): the last weight flit of pass 3 reaches a PE 99 cycles after its last
product of pass 2 on average, so the weight load of that pass is not hidden.
The other pass changes take 16 to 22 cycles on average.

The fill is the load of the first pass's weights. A cluster's first product
comes 29 cycles after the first feeder read, and its last pass-0 weight
flit 129 cycles after that read. The cluster's first pair follows 110
cycles after its first product.

The lane stalls are the parameter fills at the start of the layer. A lane
pair reads its 16-channel block (18 words) only when its first pair
arrives, and no parameter read happens before the first pair. The four lane
pairs of a cluster row read their 72 words, and the predicted blocks,
through the row's one read port at one word a cycle. The parameters are
read once per layer, not once per pass. Of the 504 parameter reads, 288 are the blocks that the
layer uses, and 216 are the next block, which the lane pairs of cluster
rows 0 to 2 predict and the layer never uses. The read port serves the
parameter fills and residual reads in round-robin order and has no writes
to share with, so its order was kept.

The drain holds the lane latency and the words still queued for the write
ports. The cluster that hands over the layer's last pair (cluster 11) does
so 19 cycles before the last word is written.

The 338 cycles that the decode stage added to the old write path cannot be
told apart in this measurement. The fill (139 cycles) and the drain (126)
are no longer than on the RTL before the decode stage (165 and 125), so
those cycles were not spent there. Once the write ports stop limiting, the
four input banks' floor of 1,740 cycles plus the fill and the drain come to
about 2,000 cycles, so the target leaves little margin.


Where the doorbell-to-first-MAC cycles go
-----------------------------------------

``make test-top-wake`` prints the cycle of each step of the wake path,
counted from the edge at which the doorbell write is accepted. The run
below is seed 1, with every cluster gated and every bank asleep before the
doorbell and a memory of 64-cycle read latency that interleaves the beats
of concurrent bursts.

.. list-table:: Doorbell to first MAC, decoder reading in beat order
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Step
   * - 3
     - The ring read is handed to the DMA.
   * - 8
     - The first of the four 256-byte descriptor bursts is accepted on AXI.
   * - 74
     - Beat 0 reaches the command processor. The last of the 64 beats
       arrives at 137.
   * - 77
     - The weight read, started from beat 0, is handed to the DMA.
   * - 149
     - The first weight beat reaches the weight path.
   * - 172
     - Verdict and commit.
   * - 174
     - The layer's cluster clock enables are high, and the clusters take
       their configuration.
   * - 178
     - The feeders take their configuration, after the scoreboard's
       compute query.
   * - 180
     - Every bank of the layer's regions is awake.
   * - 181
     - The first feeder read is granted.
   * - 188
     - The first flit reaches a PE.
   * - 205
     - The first lane is active.

The verdict came 35 cycles after the last beat, because that decoder read
the beats in beat order and the interleaved bursts delivered beats 16 to 55
late. With the bursts returned one after another (``+axi_no_interleave``)
the same run gave the verdict at 141 and the first lane at 177.

The decoder now reads its four streams as the beats land (see
`Validation`_), and the descriptor in decode wakes its clusters and banks
early (see `Power`_). The memory model now restarts its random stream at
the edge that accepts the doorbell write, so the order in which it returns
the beats no longer depends on the cycles before the doorbell. Seed 1 then
gives:

.. list-table:: Doorbell to first MAC, streams and early wake
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Step
   * - 3 to 149
     - As above, up to the first weight beat. The last descriptor beat
       lands at 137.
   * - 144
     - Every bank of the layer's regions is awake.
   * - 146
     - The early wake raises the layer's cluster clock enables, once the
       layer sections have been read.
   * - 172
     - Verdict and commit.
   * - 173
     - The clusters take their configuration.
   * - 178
     - The feeders take their configuration.
   * - 181
     - The first feeder read is granted.
   * - 187
     - The first flit reaches a PE.
   * - 209
     - The first lane is active.

The target is missed by 9 cycles. The verdict follows the last beat by 35
cycles, and the first lane follows the first flit by 22. Before the restart,
the same design gave 199 cycles on a beat order that the cycles before the
doorbell happened to leave, with the verdict 30 cycles after the last beat.
With the bursts returned one after another (``+axi_no_interleave``) the
first lane is active at 176.
