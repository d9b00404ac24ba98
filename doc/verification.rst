=================
Verification plan
=================

The block is checked against one transaction-level reference model of the
layer semantics and post-processing, written from the block specification.
Expected values come from the model, never from the design. The top-level
testbench drives the AXI4-Lite port, serves the AXI4 manager port from a
memory model with random latency and backpressure, and compares each
output tile, record and register read with the model. A flit scoreboard
bound into each PE counts each activation and weight flit it takes. The
hardest units also have testbenches of their own. All tests run on fixed
seeds, from a random initial state, with the bound assertions on, and end
by printing ``N passed, N failed``. The top-level testbench holds the
assertions off over the first clock edge, where the simulator gives
``$past`` a random value.

You run all tests with ``make test``, or one with ``make <test name>``.
Every test below is in ``make test``. The status column gives the result of
the last run of each target on this revision, or "not run" where the target
was not run on it.

Tests
=====

.. list-table:: Unit tests
   :header-rows: 1
   :widths: 18 58 24

   * - Test
     - What it checks
     - Status
   * - ``test-common``
     - FIFO, skid buffer, round-robin arbiter, clock gate and the memory
       wrappers with their sleep handshake and retention, under random
       valid and ready patterns. The single-port wrapper's awake and
       sleep_ack are compared in every cycle with a model of the
       handshake, under sleep requests that also change level during an
       entry or a wake, and each directed sleep and wake must take exactly
       3 and 5 cycles.
     - passes
   * - ``test-header``
     - The offsets, sizes, field positions and enumeration values of the C
       header ``include/hn_regs.h`` against the RTL package, through DPI-C.
       The header is also compiled as strict C99.
     - passes
   * - ``test-gen``
     - The layer generator of the random top-level tests without the design,
       on the 4x4 and 2x2 mesh, with and without channel folds, on two
       seeds. Each generated layer's mapping, run through the mapping
       interpreter, must agree with the reference model, the fallback layer
       must fit every result, at least one layer must be 14 or more pixels
       wide, and every layer kind and delivery mode must appear. The test
       only counts its layers and samples no covergroup.
     - passes
   * - ``test-cmd-scoreboard``
     - The hazard scoreboard against an independent model of its ordering
       rule, with random regions, out-of-order releases, the store and
       load memory-range rule, the spill region, and the oldest slot's move
       into its tail entry, with tail stores released in any order.
     - passes
   * - ``test-cmd-flow``
     - The whole command processor with a simple memory and unit model: a
       three-descriptor job, illegal descriptors with their field
       identifiers, a failing load, recovery, a doorbell into a full queue,
       the psum configuration handshake and the release of the spill region.
       Uncorrectable buffer words reported by the feeders, the psum unit
       and post-processing are charged as ``FAULT_GB_ECC`` to the descriptor
       whose layer has the reported parity: while the layer runs, in the
       cycle of the unit's layer end, a few cycles after it with the next
       layer already in the unit, and for the older and the younger of two
       layers in a unit. A report for a layer that has retired, reports with
       no layer in the units and reports during a fault sequence charge
       nothing. A store whose burst read an uncorrectable word is charged
       with its location, ahead of an SLVERR, DECERR or OKAY response.
       Stores and semaphore writes wait for the write response of every
       older record, with 300-cycle write responses and behind a record
       held by a full completion queue of one entry. A fault that needs a
       record entry behind two held records is recorded once entries are
       freed. A ring read paused before beat 56 and answered SLVERR or
       DECERR after the verdict of its garbage, on each of its four bursts,
       is recorded as the read fault, and so is one whose weight read also
       fails. An illegal verdict keeps its field before, in the cycle of
       and after its OKAY answer, and against an earlier weight read error.
       An abort is swept cycle by cycle across the retire of a job's first
       descriptor with a layer behind it, of a job's last descriptor with
       and without a job queued, across runs of three and four retires in
       consecutive cycles that end at, or short of, the job's last
       descriptor, and across a slot's move into its tail entry. Every
       offset is checked for the charged descriptor, its ring index and
       its descriptors count, counted from the cycle in which the abort is
       taken.
     - passes
   * - ``test-cmd-rules``
     - The decoder's validation against a model of the legality rules
       written from the specification: chains, spill and reload, several
       fmaps, the run limit, each way of breaking the route listener rule,
       the link rule and the feeder edge rule,
       output widths, every rule at its limit and one past it, 400
       random mappings, and 200 random feeder loop nests against the
       look-ahead rule. The cases take turns at five landing orders of the
       descriptor's four bursts: all at once, in order, routes and programs
       ahead of the layer sections, reversed, and interleaved at random.
       The decoder's checker asserts that no feeder program is read before
       the layer and mapping sections, and no route table before every
       program.
     - passes
   * - ``test-cmd-units``
     - The record writer, semaphore poller, fault sequence and write issue
       under held grants and failed writes, the route check of the 2x2
       build, 3,000 random feeder programs with negative strides against
       the feeder bound, and the look-ahead budget of wide depthwise
       windows, each unit on its own ports.
     - passes
   * - ``test-cmd-timestamp``
     - Completion records queued around the carry of the timestamp's low
       half carry the full 64-bit cycle count.
     - passes
   * - ``test-cmd-resize``
     - Descriptor and record addresses across writes of the ring size
       (1 to 32,768) and the completion queue size (1 to 16,384), with the
       ring enabled in the cycle after the write and with a write while
       the ring is enabled but idle.
     - passes
   * - ``test-cluster-seq``
     - The cluster sequencer's match keys of every PE against the tag rule
       for all 256 tag values, with match shifts of 8 and more and layers of
       four fmaps.
     - passes
   * - ``test-regs``
     - Reset values and access types of every register, SLVERR on unmapped
       addresses, write-one-to-clear interrupt status, the 64-bit counters
       with their atomic reads, and an access in the first cycle after
       reset, under random AXI4-Lite backpressure. Requests raised in the
       cycle after each handshake, with every response taken at once, are
       each taken exactly once. The buffer ECC registers:
       the enable, the capture of the first error, the count with its
       saturation, both clears, the injection with its take, the clear
       status bit and the two ECC interrupt causes. Each of the three ECC
       requests that meet is placed in the cycle in which the bus accepts
       the write, and in the cycles before and after it.
     - passes
   * - ``test-dma``
     - Tile loads with padding, stores, weight stream reservation, record
       and semaphore traffic, 4 KB boundaries, out-of-order and interleaved
       read data with up to 300 cycles of latency, error responses, cancel
       and reset under traffic, other reads passing five weight reads
       that wait for ring space, and a long store that sends a beat every
       cycle from its first beat to its last. The testbench writes buffer
       words with their check bits through the macro backdoor, from its own
       encoder. It waits out the clear after each reset and runs the buffer
       error cases: two uncorrectable words in two bursts of one store (no
       beat strobed from each word's beat to the end of its burst, and the
       answer carries ``ecc_error`` with the first word's location),
       single-bit errors in data and check bits (corrected and not
       reported), and an uncorrectable word read for a store that is
       cancelled before the word's beat leaves (not reported). Its last
       case stores 240 loaded words as 80 runs of 24 bytes at a 64-byte
       stride while the memory raises AWREADY in 10% of the cycles and
       keeps WREADY high, so write data runs up to two bursts ahead of its
       addresses. The bursts must arrive one per run in address order and
       the stored bytes must be exact. The DMA checker pairs the n-th write
       burst with the n-th accepted write address, whichever comes first,
       and checks WLAST against that address's AWLEN, at each beat once the
       address is taken, or when the address arrives for a burst that has
       already ended. Note that it sees burst lengths only, so a swap of two
       bursts of equal length is caught by the memory comparison instead.
     - passes
   * - ``test-gbuf``
     - Bank swizzle, per-bank arbitration of every requester port, read
       latency 4 on every port, bank sleep and wake. The error correction
       is checked against the testbench's own SECDED encoder: each of the
       72 stored bits flipped alone through the macro model is corrected
       and reported with its syndrome, the stored word is not rewritten,
       65 double flips are flagged, and errors on several banks in one
       cycle are all counted with the lowest bank captured. Injection of
       one and two bits, positions above 71 and equal positions, one
       arming taken by one write only, and an injection armed during the
       clear. With ECC disabled the stored data bits return unchanged and
       check bits are still written. The clear after reset takes 2,048
       cycles with requests waiting and grants none of them until the
       first cycle after it, a reset in its middle starts it again, and a
       bank asked to sleep at reset or during the clear only delays it.
       Every error report is compared each cycle with the model.
     - passes
   * - ``test-psum``
     - The spill writers and reload readers with the real buffer in the 2x2
       and the 4x4 build, against an independent model of the sums over
       channel passes and chain members: chained and self-reloading
       columns, passes of eight psums that race the reload of a word
       against its spill, random backpressure and bank contention, a flush
       and a reset in mid-stream with two layers open and a configuration
       offered in the first cycle after each, a layer with no reload, and a
       timed layer at one word a cycle. The configuration must be taken in
       that cycle after the flush and by the next after the reset, and the
       configuration port and the spill inputs must stay closed while the
       reset is held.
       Back-to-back spilling layers overlap (the second writes before the
       first is reported), a layer on the spill region of the one before
       waits for its report as the scoreboard makes it, and the cluster
       models run ahead to a layer whose
       configuration waits at the full port. The clusters are models, not
       the output stage. The buffer flags reload words at random, more
       often in the two layers that reload side by side, and flags every
       read that the flush catches in flight. Each error report must name
       a word flagged on a live read one or two cycles before, with its
       layer parity, bank and row, each flagged live word must be reported,
       and flushed reads must stay silent. The buffer of this revision
       returns data in three cycles, so the testbench adds the decode stage
       and the error flags itself and leaves out the buffer's checker, which
       expects ``GB_READ_LATENCY``.
     - passes
   * - ``test-noc``
     - Routers and meshes with random legal multicast trees, back-to-back
       layers and flush, feeders with zero padding and tags against an
       independent loop-nest model, the weight path parser. The feeder
       model also predicts which words come from the row buffer. Programs
       that reuse one to three rows fill the row buffer exactly, overfill
       it by one row, or leave it part empty, back to back with plain
       layers, under backpressure, source stops and a flush with rows held,
       with a stride-2 window over an odd width and a plane of 256 columns.
       The meshes, the feeders and the weight path are each reset under
       traffic, with their configuration ports (and the weight path's reserve
       port and the mesh edge inputs) checked closed while the reset is
       held, and then run fresh layers.
       Every feeder must read a 256-word program at one word a cycle. The
       buffer model flags feeder words at random and every read that a
       flush catches in flight. Each flagged live word must be reported in
       the next cycle by a report that names one such word, with its layer
       parity, bank and row, and no other cycle may carry a report.
     - passes
   * - ``test-pe``
     - PE products and psum order against an independent 1-D convolution
       model (random taps, strides, channels, groups, filters, passes, one,
       two or four fmaps, INT8 and INT4, convolution and depthwise, zero
       activations, chained input), and the longest runs of -128 x -128 and
       -8 x -128. The weight driver takes every preload that the PE offers,
       and the test fails unless full preloads start layers in both halves.
     - passes
   * - ``test-cluster``, ``test-cluster-folds``
     - Whole clusters with the switch, sequencer, PEs and output stage, with
       flush and reset while flits wait and every input port checked closed
       while the reset is held. The cases ``preload``, ``fallback``
       and ``disable`` cover the next-layer weight preload: full and partial
       preloads, layers starting in both halves after odd pass counts, the
       fallback into and out of layers over 48 bytes per pass (INT8 after
       INT4 and back), and a next layer that leaves out PEs the current one
       uses. The case ``preload_flush`` flushes while PEs hold preloaded
       words. The second target adds the cluster
       above, the reload reader, the cluster below and the spill writer as
       testbench models, with chained, reloaded, spilled and both-at-once
       pairs, several fmaps, and a flush in mid-stream, under random
       backpressure on every port.
     - passes
   * - ``test-post``
     - Post-processing arithmetic against an independent model, parameter
       cache, packing of whole words, 2x2 max and average pooling on odd and
       even shapes with ReLU, ReLU6 and residual, the gather table at its
       limit and one word past it, end-of-layer report, flush and reset
       under traffic with the configuration port and the psum inputs checked
       closed in reset.
       The write ports run with a buffer ready that is random in every
       cycle, on output regions of one to eight banks, and the write port's
       checker compares every bank queue with a model of it.
       The buffer model flags residual and parameter words.
       A report must name a word flagged on a live read of its parity, a
       flagged residual word must be reported within two cycles, and a
       layer of one channel block with a flagged parameter word must be
       reported before its release. A flush with flagged reads in flight
       must stay silent. A layer whose cluster 0 prefetches a block that it
       never uses, with every word of that prefetch flagged, runs with a
       slow and a fast read port in group 0: the prefetch that the release
       cancels must stay silent, and the one that completes first must be
       reported.
     - passes
   * - ``test-power``
     - Cluster clock hold, idle hysteresis, wake on doorbell into a fully
       gated block, a long memory stall in mid-layer, every enable low
       within 64 cycles of the last record, bank sleep and wake.
     - passes

.. list-table:: Top-level tests
   :header-rows: 1
   :widths: 22 54 24

   * - Test
     - What it checks
     - Status
   * - ``test-top-model``, ``test-top-mapping``
     - The reference model against worked values and against ConvInteger,
       and generated 1x1 and unfolded row-stationary mappings through the
       mapping interpreter.
     - passes
   * - ``test-top-fold-mapping``
     - Folded row-stationary mappings from the generator through the
       mapping interpreter, without the design. It also moves the reload
       of spilling chains of two and three clusters to the spilling
       cluster, to the top of the chain, to both and to neither. The
       mapping model and the rule model must accept the first two and
       refuse the others with ``FIELD_ROUTE``.
     - passes
   * - ``test-top-tiny``, ``test-top-tiny-pair``
     - One pixel through one PE, and one pixel through one PE in each of
       two clusters so that each weight packet reaches both.
     - passes
   * - ``test-top-1x1``
     - One 8x8, 64 to 64 channel 1x1 layer through all units and all 16
       clusters, bit-exact to the model, with the record, the interrupt, the
       flit scoreboard and MAC_ACTIVE. Also run on the 2x2 build as
       ``test-top-2x2-1x1``.
     - passes
   * - ``test-top-1x1-zero``, ``test-top-1x1-ones``,
       ``test-top-2x2-1x1-zero``, ``test-top-2x2-1x1-ones``
     - The 1x1 test on both builds with every variable starting at zero and
       at all ones instead of random values, so that a result that depends
       on an initial value fails.
     - passes
   * - ``test-top-2x2-gate``
     - One job of an 8x8x8 depthwise 3x3 layer and an 8x8, 3 to 16 channel
       3x3 layer, bit-exact, with every control output of the block checked
       to be known from the end of reset on. It is the test that ``make
       gate-sim`` runs on the synthesized 2x2 netlist, from unknown values
       and without the flit scoreboard, whose monitors sit inside the PEs.
     - passes in RTL and on the netlist
   * - ``test-top-random``
     - Random 1x1 layers (INT8 and INT4, q of 4 or 8, residual, multi-pass
       mappings, random regions and transfer shapes) under backpressure and
       up to 300 cycles of read latency. Also run on the 2x2 build as
       ``test-top-2x2-random``.
     - passes
   * - ``test-top-rs-random``
     - Random row-stationary layers from constrained-random layer choices
       (1x1, 2x2 and 3x3 convolution at stride 1 and 2, depthwise, fully
       connected, padding by the feeders and by the DMA, pooling, residual,
       INT8 and INT4, every delivery mode on both networks) with square
       tiles up to 28x28 pixels, and jobs of three to six chained layers
       that read each other's output in the buffer, under backpressure and
       up to 300 cycles of interleaved read latency. Up to three jobs are
       added when the first three leave a required kind out. Also run on the
       2x2 build as ``test-top-2x2-rs-random``.
     - passes
   * - ``test-top-folds-random``
     - The same generator with cluster chains of two to four rows, two to
       four channel passes with spill and reload, or both.
     - passes
   * - ``test-top-jobs``
     - Four queued jobs, a refused fifth doorbell with its overflow
       interrupt, clear and ring again, and the five records in order. The
       counters are compared over all five jobs.
     - passes
   * - ``test-top-reset``
     - A reset in mid-traffic followed by a read in the first cycle after
       it ends, a second reset followed by a write in the first cycle after
       it ends, the idle status with the buffer clear running (``STATUS``
       0x9) and the completion queue index after reset, then a clean job
       once the clear has finished.
     - passes
   * - ``test-top-faults``
     - A read SLVERR on the eleventh input burst under 300 cycles of read
       latency, a bad magic, and a spilling cluster in a layer of one
       channel pass. Each writes a fault record that is compared field by
       field, drains, and leaves the next job bit-exact, with the counters
       compared around every job.
     - passes
   * - ``test-top-faults-more``
     - A read SLVERR returned while at least 20 reads are outstanding (the
       memory model counts them), a read DECERR on the weight stream, SLVERR
       and DECERR on a store's write response, and an SLVERR on a younger
       descriptor's load while the older descriptor stores. The older one
       must complete and write its record. Each case is checked as in
       ``test-top-faults``.
     - passes
   * - ``test-top-faults-fields``
     - An illegal descriptor for each field identifier from
       ``FIELD_MAGIC`` to ``FIELD_LOOK_AHEAD`` except the reserved value 11
       (``FIELD_RUN_LIMIT``), which is never reported. The testbench's own rule model
       must find exactly that field broken, and the record must name it.
       Each case is checked as in ``test-top-faults``. The
       ``FIELD_UNSUPPORTED`` case enables a cluster outside the build, so
       it runs only on a build smaller than 4x4 (``test-top-2x2-faults-fields``).
       The ``FIELD_GATHER`` case is a pooled layer whose nine PEs of two
       fmaps each open nine pooled words for one pair of pixels. A last
       case breaks ``FIELD_LOOK_AHEAD`` with a program whose PE rows take
       their channel groups of every column before the next PE row takes
       any. A final case lets router (0, 0) drive its south output into a
       router that does not read it, and the rule model must find exactly
       ``FIELD_ROUTE`` broken. A last case reloads a two-cluster
       spilling chain at both clusters, and the record must name
       ``FIELD_ROUTE``. The mapping model must refuse the route and link
       cases with ``FIELD_ROUTE`` and accept every other case.
     - passes
   * - ``test-top-faults-abort``
     - An abort after 2,000 lanes of a 1x1 layer on every cluster, an abort
       when the feeders finish a layer chained down every mesh column, and
       an abort after the first four spill words of a layer of two channel
       passes. Each abort must be accepted before post-processing reports
       the layer. Each case is checked as in ``test-top-faults``.
     - passes
   * - ``test-top-idle``
     - Every one of the 16 cluster clock enables low from 64 cycles after
       the write response of the job's last record, on a layer that uses
       four clusters. Then a tensor is loaded, every bank sleeps for at least
       200 cycles, the tensor is overwritten in memory, and a layer that
       reads it from the buffer must be bit-exact without reading memory.
     - passes
   * - ``test-top-idle-unused``
     - A job of one layer and a job of two layers, each on four clusters.
       Every other cluster must be gated within 20 cycles of the accepted
       doorbell write, which covers the doorbell wake and the 16-cycle idle
       count, and an assertion in the power probe then holds its clock
       enable low until the interrupt.
     - passes
   * - ``test-top-wake``
     - Doorbell to the first active lane after sleep against the 200-cycle
       target, with the input and parameters resident and a fixed read
       latency of 64 cycles. The memory model's random stream restarts from
       the run's seed at the edge that accepts the doorbell write, so the
       order of the returned beats does not depend on the cycles before the
       doorbell. A doorbell into a block whose clusters are all
       gated and banks all asleep must raise every cluster clock enable
       by the third cycle after the accepted doorbell write. A memory stall
       of 400 cycles in the middle of a two-pass layer must not gate a used
       cluster. No case may hang. The test prints the cycle of every step
       from the doorbell to the first lane.
     - fails its figure (209 cycles, known issue); every other check passes
   * - ``test-top-host``
     - Three jobs into a completion queue of two entries, where the third
       record must wait until software advances ``CQ_HEAD``. A store and a
       younger load of the same memory range in one job, where the load's
       first read must follow the store's last write response. A semaphore
       wait polled at least 64 cycles apart while the weights change in
       memory, with no load, weight read or product before the semaphore is
       set, and a signal written after the store's last write response.
     - passes
   * - ``test-top-cmd-desc-order``
     - The memory model holds each of the four 256-byte fetch bursts of
       every descriptor until the burst before it in a set order has
       returned its last beat: first with the route tables ahead of the
       feeder programs (bytes 0x000, 0x100, 0x300, 0x200), then in reverse.
       In each order a job of four legal layers changes the enabled
       feeders, clusters and input region from one descriptor to the next,
       and every layer must be bit-exact with its record. Then a legal
       layer is followed by one that drops feeder program 1 while router
       (1, 0) still selects its west input, which must be refused with
       ``FIELD_ROUTE``, and a 4x4 layer by a one-cluster layer whose
       feeder reads one word past its own input region, which must be
       refused with ``FIELD_FEEDER``. The descriptor ahead would let each
       refused one pass, so a check against a stale field is caught. Each
       refusal must write the legal layer's record and then a fault record
       with the field in its detail, and the test checks the landing order
       of every fetched descriptor.
     - passes
   * - ``test-top-cmd-refused-wake``
     - A doorbell into a gated block for a descriptor that names four
       clusters and their banks and is refused with ``FIELD_ROUTE``, once
       with its route table returned 240 cycles after the request, after
       the doorbell wake has lapsed, and once after 40. From the 17th cycle
       after the fault record's write response every cluster clock enable
       must be low and every bank asleep, because the flush ends before
       the record is written, and ``POWER_STATUS`` must read 0. A bit-exact
       job on the same clusters follows each refusal.
     - passes
   * - ``test-top-cmd-unused-wake``
     - Three layers on clusters (0, 0) to (1, 1) fill both slots of those
       clusters, so the fourth layer of the job, on the whole of mesh row 0,
       can be validated only after the first layer has drained at cluster
       (0, 0), long after its descriptor has landed. Every cluster outside
       the first three layers must be gated within 20 cycles of the
       doorbell and stay gated until the feeders finish the first layer,
       and the clusters of no layer until the interrupt. All four layers
       must be bit-exact.
     - passes
   * - ``test-top-cmd-drain-doorbell``
     - A job of two layers whose last store has its write responses held
       for 300 cycles. The next job's doorbell arrives when the feeders
       finish that last layer, then at its store's first write, and then
       at the store's first write under backpressure. Both records must be
       in order, every output bit-exact, and the next job's first load must
       leave after the last write response of the job before.
     - passes
   * - ``test-top-cmd-younger-fault``
     - A read SLVERR on a younger descriptor's weight stream, then on its
       input load, held by the memory model until the older descriptor's
       store has issued its first write, while that store's write responses
       are held for 300 cycles. The error must return before the store's
       last write response, the older descriptor must complete bit-exact
       and write its record, and the fault record must name the younger
       descriptor, the burst address and one retired descriptor. A
       bit-exact job follows each case.
     - passes
   * - ``test-top-cmd-younger-abort``
     - The same pair of descriptors with an abort written at the older
       store's first write, while its write responses are held, and then
       with an abort written after the older record while the younger input
       load is held for 3,000 cycles. The first abort must be charged to
       the older descriptor with no completion record, and the second to
       the younger one after the older record. A bit-exact job follows
       each case.
     - passes
   * - ``test-top-cmd-weight-backlog``
     - A job of two layers more than the descriptors in flight (six on
       this revision), each of one pixel per mesh row on every cluster with
       three or four output passes, each with a weight stream of 13.5 or
       18 KiB against the 8 KiB weight ring, under 100 to 200 cycles of
       read latency and backpressure. Weight reads must wait for ring space
       (the reservation probe counts the stalls) while younger descriptor
       fetches and loads pass the first layer's weight read, and no read
       may hang. Every output must be bit-exact and every record correct.
     - passes
   * - ``test-top-cmd-abort-retire``, ``test-top-2x2-cmd-abort-retire``
     - An ``ABORT`` write whose accept edge is swept one cycle at a time
       from 16 cycles before to 6 cycles after the address of the record
       that retires a descriptor. The memory answers reads 6 cycles after
       the address and writes 4 cycles after the last beat, without
       backpressure, and restarts its random stream at each doorbell, so
       two runs without an abort must put that address at the same cycle
       after the doorbell. In a job of two transfer descriptors, where D0
       (256 bytes, ``record`` set) retires while D1 still loads 8 KiB,
       either D0 must end the job with a ``FAULT_ABORT`` record and no
       retired descriptor, or D0's completion record must be followed by a
       ``FAULT_ABORT`` record for D1 with one retired. With job A of one
       descriptor and job B queued behind it, either A is aborted and B
       completes, or A completes and B is aborted. A lone job is either
       aborted or completes with the abort ignored. In every case the
       outcome must change exactly once across the window, from the first
       to the second, and an abort accepted at or after the record address
       must take the second. Each trial checks the records,
       ``IRQ_STATUS``, ``CQ_TAIL``, the stored bytes, the write order and
       stray writes, and is followed by a job of four transfers and a
       layer, both bit-exact with no fault record.
     - passes
   * - ``test-top-mutate``
     - Thirty descriptors with one field changed at random. A change must
       break the rule of exactly one field in the testbench's rule model, and
       the record must name that field, after which a bit-exact job follows.
       Otherwise its legal change must be followed by the model, and the layer
       completes bit-exact. Because validation names any one of several broken
       fields, a change that breaks more than one is drawn again, and the test
       prints how many draws did.
     - passes
   * - ``test-top-pointwise-perf``
     - MAC-active on the 28x28, 64 to 128 pointwise layer with the input
       resident and the output in three ping-pong row tiles, against the
       75% target, from the first feeder read to the last output word
       written to the buffer (at most 16,725 cycles), as for the depthwise
       layer. The test also prints the figure from doorbell to interrupt,
       which adds the descriptor, the weight load and the store of the
       three tiles to memory.
     - passes
   * - ``test-top-depthwise-perf``
     - MAC-active on the 28x28x64 depthwise 3x3 layer (stride 1, padding 1)
       with its tensors resident, from the first feeder read to the last
       output word written, against the 40% target (2,205 cycles). The
       output is bit-exact, and ``MAC_ACTIVE`` and ``GB_ACCESS`` must equal
       the testbench's own counts at the PEs and at the buffer ports.
     - fails, listed as a known issue
   * - ``test-top-conv-access``
     - Buffer accesses per MAC on the 14x14, 64 to 64 3x3 convolution, folded
       over four channel passes with chains down each mesh column, spill and
       reload, against the 0.1 target (722,534 accesses). ``GB_ACCESS`` must
       equal the count taken at the buffer ports.
     - passes
   * - ``test-top-modes``, ``test-top-2x2-modes``
     - One job of seven layers whose consecutive layers change the delivery
       mode of both networks (grouped multicast, high reuse, high bandwidth
       and interleaved multicast activations, with addressed and broadcast
       weight packets). The feed of each layer must start before the layer
       ahead writes its last output word, and the flit scoreboard checks
       every flit at every PE.
     - ``test-top-2x2-modes`` passes. ``test-top-modes`` fails one check
       (layer 4 starts feeding 34 cycles after layer 3's last output word,
       known issue); its outputs are bit-exact and its flits all arrive
   * - ``test-top-corners``
     - Two column tiles of a stride-2 depthwise layer of odd width, the left
       tile padded by the DMA and the right tile's edge by the feeders, a
       first layer of three input channels, and a fully connected layer of
       128 input channels in two channel passes.
     - passes
   * - ``test-top-fold-corners``
     - The longest 24-bit run in a cluster (64 products) with -128 x -128
       and with -8 x -128, the same run chained down a mesh column followed
       at once by a layer with other routes, and a fully connected layer of
       two channel passes in which each cluster spills eight psums a pass,
       under 300 cycles of read latency.
     - passes
   * - ``test-top-pool``
     - A 2x2 max-pooled layer after ReLU and a 2x2 average-pooled layer
       without an activation, so that negative sums are rounded, each
       bit-exact to the model. The feeder sends every pixel of one PE
       before the next PE's, so each PE takes no more pixels than it holds
       ahead of the output stage (four with one fmap, two with two fmaps).
     - passes
   * - ``test-top-pool-limits``
     - A pooled layer with exactly 8 open pooled words for every two pixels,
       which must complete bit-exact, one with 9, which must be refused with
       ``FIELD_GATHER``, and one whose windows are split over two clusters,
       which must be refused with ``FIELD_POOL_WINDOW``. Each refusal is
       followed by a bit-exact pooled layer.
     - passes
   * - ``test-top-preload-tiles``
     - A 12x28, 64 to 128 pointwise layer in three row tiles of four rows
       with the input resident, followed in the same job by a 4x4, 32 to 64
       3x3 convolution over two channel passes at 48 weight bytes a pass.
       The flit scoreboard records when each PE takes each layer's flits,
       and at every layer change some weight flits of the next layer must
       reach a PE before its last activation flit of the layer ahead, so
       before it can have switched. Every output is bit-exact and every flit
       is counted at its PE.
     - passes
   * - ``test-top-preload-stall``
     - Two jobs of three 1x1 layers (grouped, interleaved and grouped
       multicast). In the first the memory holds the middle layer's input
       reads for 6,000 cycles, and in the second its store's write
       responses for 8,000 cycles. The last layer's weight read must return
       while the middle layer waits, and in the first job some of its
       weight flits must reach a PE before that PE's last activation flit of
       the middle layer. Every output is bit-exact and every flit is counted
       at its PE.
     - passes
   * - ``test-top-2x2-ecc-single``
     - A single-bit error at each of the 72 stored bits, one in each of 72
       words of a row-stationary layer folded over channel passes with a
       residual: input, residual and parameter words and spill words. Each
       flipped word must be read and corrected, every output bit-exact, the
       check bits of every flipped word as the SECDED model encodes its
       data, ``ECC_COUNT`` equal to the reads of the flipped words,
       ``ECC_CAPTURE`` the first of them with the model's syndrome,
       ``IRQ_STATUS`` bit 4 set and bit 5 clear, and ``GB_ACCESS`` equal to
       the same job's count without errors.
     - passes
   * - ``test-top-2x2-ecc-double``
     - A double-bit error on a feeder read, a residual read, a reload read
       and a store read of the same folded layer. Each must write one
       ``FAULT_GB_ECC`` record whose detail names the word's bank and row,
       set ``IRQ_STATUS`` bit 5 and capture the word as uncorrectable, and
       a bit-exact job follows. In the store case, no strobe may be set from
       the bad word to the end of its burst, and memory must keep its
       poison there.
     - passes
   * - ``test-top-2x2-ecc-review``
     - The cases of the ECC design review and the clear after reset:
       ``STATUS.gb_clear`` set from reset and clear 2,048 to 2,058 cycles
       later (the 10 cycles cover the two edges of the reset synchronizer
       and the register stages between the buffer and the ``STATUS``
       read), the reset values of ``STATUS`` (0x9) and the ECC registers,
       every bank awake through the clear and asleep after it, a reset in
       the middle of the clear that starts it again, a doorbell during the
       clear for a job on one bank that waits for the clear and completes
       bit-exact, and a store of every row of every bank that reads zero or
       the last word written. A job after the banks slept finds no error.
       With ``ECC_CTRL.enable`` clear, check bits are still written and a
       flipped bit reaches the output uncorrected and uncounted.
       ``ECC_CLEAR`` is written while a job corrects 24 words, and then
       bit by bit. Double-bit words in the unread part of a store that an
       abort cancels must not fault the job, and no cancelled store slot
       may read the buffer. ``ECC_INJECT`` is armed in the first cycle
       after reset and must survive the clear, and single, double, equal
       and out of range positions and a disarm are injected through the
       register.
     - passes
   * - ``test-top-2x2-ecc-prefetch``
     - Double-bit words in the parameter region of a layer that
       post-processing has released must not fault a job. The case runs
       only if post-processing reads a parameter word 16 or more cycles
       after the layer's last output word is written, and it fails when no
       such read is seen, because the testbench cannot reach a cancelled
       prefetch in any other way. No such read was seen.
     - fails, listed as a known issue
   * - ``test-top-2x2-cmd-record-hold``
     - A completion queue of one entry is filled by a first job's record and
       ``CQ_HEAD`` is left alone. The next job has two transfer
       descriptors: D0 loads a tile and stores it with ``record`` set, and
       D1 stores the region that the first job loaded, signals a semaphore
       and ends the job. Memory answers in 8 to 30 cycles. After D0's store
       is answered, 3,000 cycles must pass with no write address of D1
       (store, semaphore or record) and ``CQ_TAIL`` at 1. ``CQ_HEAD`` is
       then advanced twice, one record at a time, and both stores, the
       semaphore word and the three records must be exact and in order.
     - passes
   * - ``test-top-2x2-cmd-record-order``
     - One job of 14 descriptors, seven layers and seven transfers, nine of
       them with a record and five with a semaphore signal, with write
       responses 150 to 400 cycles after the last beat. The write order
       monitor must see no store, semaphore or record write address of a
       younger descriptor before the write response of an older
       descriptor's record. Every output, transfer, semaphore word and
       record must be exact.
     - passes
   * - ``test-top-2x2-cmd-fetch-error``
     - A ring of 16 entries above 4 GiB with one legal transfer
       descriptor per job. The memory answers one of the four fetch bursts
       with SLVERR and random data on all 16 beats, in 8 to 30 cycles,
       once for each burst with the bursts returned whole in address
       order, then in reverse and then interleaved, and once with DECERR
       on the first burst in address order. Each must write one fault
       record with ``FAULT_READ_SLVERR`` or ``FAULT_READ_DECERR``, the
       burst address in ``detail`` and ``detail_hi``, and no retired
       descriptor, and the descriptor must issue no load or store. A
       transfer job follows each fault, and a layer ends the test, all
       bit-exact without a reset.
     - passes
   * - ``test-top-2x2-dma-wdata-first``
     - One transfer descriptor loads 240 words and stores them as 80 runs
       of 24 bytes at a 64-byte stride, one two-beat burst per run, into a
       memory that raises ``AWREADY`` in 10% of cycles, keeps ``WREADY``
       high and takes write data ahead of its address. The stored bytes
       and the fill between the runs must be exact, the 80 bursts must be
       issued in address order, and some write data must have been taken
       ahead of its address. A layer under the same memory follows.
     - passes

The ECC tests need no change to the design to inject errors. They invert
stored bits through the macro model's ``flip_bit`` task, read the stored
word from the macro model, and follow the buffer's requester ports with a
monitor that logs the bank and row of every accepted request. A word of a
resident tensor is flipped while the block is idle between a load-only job
and the compute job that reads it. A spill or output word is flipped four
cycles after its write is accepted, and only when no request for it has
been accepted since, so the flip follows the macro write and precedes the
read. A word that a request reached in the cycle before a flip is left
alone, because that read may reach the macro on either side of it. The
expected count and capture come from the reads that the monitor sees after
each flip, and the syndromes from the SECDED model in
``dv/model/hn_ecc_model_pkg.sv``, which every ECC test first checks against
every single and a sample of double flips.

The write order monitor (``hn_tb_write_order`` in
``dv/tb/hn_tb_base_pkg.sv``, fed by ``hn_tb_write_order_monitor`` at the
manager port) checks the rule of the specification's section "Phases and
ordering" that stores, semaphore writes and records leave in descriptor
order. A test starts it with the completion queue's address range and names
each descriptor in ring order with its record flag and its store and
semaphore ranges. Each write to the completion queue is taken as the next
named record. A write address is checked in the first cycle its valid is
high, and it must not belong to a descriptor younger than one whose record
has not yet had its write response. The monitor is on in
``test-top-2x2-cmd-record-hold`` and ``test-top-2x2-cmd-record-order``.

The memory model can answer a chosen burst with a chosen response and
random data instead of memory (an error rule with ``random_data`` set), can
hold write responses for a least and a greatest latency, and can take write
data ahead of its address (``w_before_aw``). In that mode it keeps up to 64
beats and pairs them with write addresses in order. The bound AXI checker
pairs write data bursts with write addresses in order too, whichever comes
first, and checks ``WLAST`` once the burst length is known.

Each directed layer is written out field by field in
``dv/tb/hn_tb_directed_pkg.sv`` and is run through that package's own
mapping check before the design sees it. The check follows the feeders,
routes and identifiers to every PE, forms the products of convolution and
depthwise layers, adds the chains, spills and reloads of each pass, and
requires every output to appear once with the model's accumulator. A monitor
bound into the buffer counts the requests accepted at each port, which is
the testbench's own count of buffer accesses.

After every reset, the top-level testbench polls ``STATUS`` until
``gb_clear`` is 0 before the test goes on, so that no test measures the
2,048 cycles of the buffer clear. Only ``test-top-reset`` and
``test-top-2x2-ecc-review`` access the block during the clear.

Every top-level run dumps its layers, and ``dv/scripts/check_accumulators.py``
recomputes their 32-bit accumulators with onnxruntime's ConvInteger and with
NumPy before the run counts as passed.

Every job of the system tests (``test-top-tiny`` to ``test-top-mutate``
above, apart from the jobs cut short by ``test-top-reset``) ends with the
four counters (``CYCLES``, ``MAC_ACTIVE``, ``STALL`` and ``GB_ACCESS``)
compared exactly with the testbench's own counts. The counters are frozen
while the block is idle before the doorbell and after the record, and the
testbench counts the cycles between the two freeze writes, the lanes at the
PE monitors, the accepted requests at the buffer's requester ports, and the
cycles of the layer phase without an active lane. After a fault or an abort,
a cycle with the flush asserted, or any later cycle while the layer phase
stays active since that flush, is a drain cycle and is not counted as a
stall.

The testbench's rule model (``hn_tb_legality`` in
``dv/tb/hn_tb_env_pkg.sv``) is written from the validation table of the
specification and returns every field whose rule a descriptor breaks. Each
directed layer is run through it when it is submitted. A layer that a test
runs to completion must break no rule, and a layer that a test expects to
be refused must break exactly the rule it names. The rule model takes the
rules of ``FIELD_ROUTE`` from the mapping model (``route_rules`` in
``dv/model/hn_mapping_model_pkg.sv``), which checks them with the same
functions when it runs a layer, so the testbench has one set of route,
link, feeder edge, listener, chain, spill and reload rules. That set also
refuses an entry for a router outside the build, as validation does. The
feeder rule is the bound of the validation table, taken term by term, so the
rule model also refuses a program whose passes read different tile windows,
as validation does. When a
job hangs, the flit scoreboard prints one
line for each cluster and network port that still waits for flits, with the
count for each PE.

Cover points
============

The cover points are covergroups in the testbench packages. Only the
top-level tests that run the design sample them, and you read the result
from the coverage database, because the simulator reports no coverage while
it runs. Every declared bin is meant to be hit by ``make test``.

.. list-table:: Covergroups
   :header-rows: 1
   :widths: 22 48 30

   * - Covergroup
     - Bins
     - Sampled by
   * - ``cg_rs_kind``
     - The six required layer kinds (1x1, 3x3 at stride 1 and 2, depthwise
       3x3 at stride 1 and 2, fully connected) crossed with INT8 and INT4
       weights, 12 bins. Other kinds (2x2 filters) are not sampled.
     - Every layer of the three random row-stationary targets
   * - ``cg_rs_mode``
     - The delivery mode of the activation and of the weight network, four
       bins each
     - As above
   * - ``cg_rs_mode_change``
     - The mode of each network crossed with the mode of the previous layer
       of the same job, 16 bins per network. The first layer of a job is not
       sampled, because a job starts only after the previous one retired.
     - As above
   * - ``cg_rs_layer``
     - Fold kind (none, chain, channel passes, both), pooling (none, max,
       average), activation (none, ReLU, ReLU6), stride, padding (none, by
       the feeders, by the DMA), residual, input loaded or resident, and
       input width parity
     - As above. Only ``test-top-folds-random`` generates folded layers.
   * - ``cg_layer``
     - Weight width, q and memory stress (none, backpressure, 300 cycles of
       latency)
     - ``test-top-1x1``, ``test-top-random`` and the random row-stationary
       targets
   * - ``cg_fault``
     - The six fault codes
     - Every fault record that matches its expected fields, in any test
   * - ``cg_field``
     - Every field identifier that validation can report, 18 bins.
       ``FIELD_RUN_LIMIT`` has none, because no descriptor that passes the
       scratchpad rule breaks it.
     - Illegal-descriptor records whose detail the test checks:
       ``test-top-faults-fields``, ``test-top-2x2-faults-fields`` (for
       ``FIELD_UNSUPPORTED``), ``test-top-pool-limits`` and every other test
       that checks a record's detail
   * - ``cg_reset``
     - Reset with no job open, and reset after a job's first product and
       before its interrupt
     - Every reset of the top-level testbench. ``test-top-reset`` resets
       the block after the first products of a layer.

The random targets steer their layers toward what their own run has not
had yet. Each layer asks for a kind that no layer has had, and once every
kind has appeared, for a kind and weight width that no layer has had. It
asks, on each network, for a mode whose change from the previous layer has
not occurred, preferring modes from which changes remain open. The three
targets start this choice at different points, so their runs differ, and
each favours its own third of the 16 changes of a network (the change from
mode a to mode b when ``(4a + b) mod 3`` equals 0 for
``test-top-rs-random``, 1 for ``test-top-folds-random`` and 2 for
``test-top-2x2-rs-random``). ``test-top-folds-random`` also asks for a fold
kind that no layer has had, channel passes first. These
requests are soft, so a layer whose input rules out the request takes
another choice.

Every run must hold each of the six required kinds, and fails otherwise
(``rs: every required layer kind generated``). When the steered jobs
leave a kind out, the run adds a job for the missing kinds, up to three
jobs. A 3x3 convolution takes at most four input channels without folds and
a fully connected layer a 1x1 input, so one of them opens the added job,
and the 1x1 and depthwise kinds, which take any input, are its next layers.
Each planned kind is required. The generator keeps it wanted through its
retries and solves again when a layer of another kind comes back, so only
the shape-keeping fallback of a chained layer can replace it, which the run
prints. The added jobs draw from the random stream only after the steered
jobs, so a run whose steered jobs hold every kind is left unchanged by them.

These cover points are planned and not yet written:

* stride-2 depthwise on an odd width with padding
* -8 weights against -128 activations over the longest legal 24-bit run
* a layer with fewer channels than the array
* job queue full, completion queue full, overflow refused and cleared
* doorbell while gated and asleep
* counter clear in a cycle with an increment, and a read and write of one
  register arriving together

An abort taken in the cycle in which a job's last descriptor retires is
counted by the phase checker's cover property ``c_abort_held_at_last_retire``
instead of a covergroup bin, and ``test-cmd-flow`` hits it.

Coverage
========

Every testbench that ``make test`` builds counts line coverage, branch
coverage and covergroup bins (the simulator's ``--coverage-line`` and
``--coverage-user``). Toggle coverage is off. Each run writes its own
coverage file beside its log (``build/<test>/coverage_<seed>.dat``, and
``build/top/<test>/coverage.dat`` for a top-level test) and adds its name to
``build/results/coverage/<target>.list``, so runs that go side by side never
share a file. You run ``make coverage`` after ``make test``. It fails when a
test target left no result, or when a listed run wrote no coverage file or an
empty one. It merges the files with ``verilator_coverage`` into
``build/coverage/merged.dat`` and runs ``dv/coverage/summary.py``, which
prints the figures for each folder of ``rtl/`` and for the block, and lists
every line and branch that no test reached in
``build/coverage/uncovered.txt``.

Lines and branches are counted in the files under ``rtl/``, less the files
named in the exclusion file. A module that has several instances, or runs in
several testbenches, is counted once: a line or branch is covered when any
instance in any run reached it. The lines are the source lines that the
simulator names as statements of a block (the ``S`` field of its line and
branch points). A branch is one arm of a decision, and the arms are:

* the body of every ``if``, ``else if`` and ``else``
* the missing ``else`` of an ``if`` without one
* every ``case`` item, ``default`` included
* both results of the conditional operator ``?:``

A ``case`` without a ``default`` has no arm for the values that no item
matches. The summary reads the arms from the points of the merged file
(every ``branch`` point, and every ``line`` point of an ``if``, ``else if``,
``else`` or ``case`` arm). The branch records of ``verilator_coverage
--write-info`` are not used, because they also hold the covergroup bins and
miscount the hit branches.

Every exclusion stands in ``dv/coverage/exclusions.txt``, one a line, as a
kind, a pattern and a reason separated by tabs. A ``file`` pattern is a glob
on the path, a ``lines`` pattern names a file and a line or a range of lines,
and a ``bin`` pattern names a covergroup bin, or a prefix of names when it
ends in ``*``. A line without a reason fails the step. The file excludes the
bound checkers in ``rtl/*/sva/``, the macro models and stubs in ``rtl/mem/``
and the lint waivers. Of the design itself it excludes only constant
functions that run at elaboration, a ``default`` arm that makes a case full,
and two arms that the simulator cannot count (see `Uncovered lines and
branches`_). Other logic that no test can reach is removed from the RTL, not
excluded.

Each covergroup declared in a source under ``dv/`` must appear in the
merged file, and each of its bins, crosses included, must be hit in at least
one run. ``get_coverage()`` returns 0 in this simulator, so the bins are
read from the coverage file instead. An ``ignore_bins`` bin is not counted,
and a hit ``illegal_bins`` bin fails the step. A covergroup that no run
constructs leaves no bins in the file, so it fails as a covergroup that was
never recorded. The summary prints every bin that no test hit. The
``cover property`` statements of the bound checkers are counted and their
misses listed in ``uncovered.txt``, but they set no target.

The targets are 90% of the lines and 90% of the branches of the block. The
step prints each figure against its target and fails when one is missed,
when a bin is not hit, or when a figure cannot be computed. A missed target
or an unhit bin is a known issue only while ``dv/known_failing.txt`` has a
line for it with the key ``coverage-lines``, ``coverage-branches`` or
``coverage-bins``, the miss line that the step prints (for example
``coverage: lines below the 90% target`` or ``coverage: bins not hit``) and
its reason.

Coverage figures
----------------

These figures come from the coverage run of ``.ci/run`` whose times the
README gives, one ``make test`` of every target followed by ``make
coverage``. The block reaches 100.0% of its lines (5,491 of 5,492) and
100.0% of its branches (2,326 of 2,327). The line and the branch left are
the ``default`` arm of the record writer's state case
(``hn_cmd_records.sv`` line 145), whose exclusion still named line 139, where
the arm stood before the queue mask gained its load enable. The exclusion
now names line 145. The branch has no exclusion, because the exclusion file
takes lines only. The per-unit table is in the README. All 130 covergroup
bins are hit, and 76 of the 77 cover properties of the bound checkers.
``c_wrap`` of the residual word FIFO of post-processing (a full FIFO that
is popped) is not hit. The cover properties are counted but are not a
target.

Uncovered lines and branches
----------------------------

The table sorts every line and branch that a coverage run left
uncovered into three classes. A "test" row names the test that now reaches
it. An "excluded" row stands in the exclusion file with the same reason. A
"removed" row is logic that no stimulus could reach, which has been taken
out of the RTL. Line numbers are those of the coverage run, before the
removals.
A branch is written as its line and arm (``?:`` for the first result of a
conditional operator).

.. list-table:: Uncovered lines and branches
   :header-rows: 1
   :widths: 28 12 10 50

   * - File
     - Lines
     - Class
     - Test or reason
   * - ``cluster/hn_cluster_seq.sv``
     - 125 ``?:``
     - test
     - ``test-cluster-seq``, layers of four fmaps.
   * - ``cluster/hn_cluster_seq.sv``
     - 272-274
     - test
     - ``test-cluster-seq``, match shifts from 8 to 255. The match keys of
       every PE are compared with the tag rule for all 256 tag values.
   * - ``cmd/hn_cmd_cluster_walk.sv``
     - 55
     - removed
     - ``default`` of a case that lists both values of a 1-bit state.
   * - ``cmd/hn_cmd_decode.sv``
     - 84-97
     - excluded
     - ``in_build`` and ``build_clusters`` ran only at elaboration. They
       are now one package function, ``build_clusters`` in
       ``rtl/hn_pkg.sv`` (lines 14-23), which is excluded.
   * - ``cmd/hn_cmd_decode.sv``
     - 190
     - removed
     - ``default`` of a case that lists all four values of a 2-bit state.
   * - ``cmd/hn_cmd_fault.sv``
     - 78 ``else``
     - test
     - ``test-cmd-units``, a fault whose flush ends while the issue stage
       holds a command and the record writer is busy. The cancel waits
       until both are idle.
   * - ``cmd/hn_cmd_fault.sv``
     - 97 ``else``
     - test
     - ``test-cmd-units``, a fault record that waits while the record
       writer is busy.
   * - ``cmd/hn_cmd_fault.sv``
     - 101
     - removed
     - ``default`` of a case that lists all eight values of a 3-bit state.
   * - ``cmd/hn_cmd_feeder_check.sv``
     - 79-80
     - test
     - ``test-cmd-units``, feeder programs whose pass walk reaches the
       capped shift product. The arm ended in a ``return``, for which the
       simulator generates no counter. The capped shift is now chosen by a
       ``?:`` in the stage of the bounds, which the simulator counts.
   * - ``cmd/hn_cmd_feeder_check.sv``
     - 279, 386 and 411 ``?:``
     - test
     - ``test-cmd-units``, 3,000 random feeder programs with negative
       channel and pass strides, each judged against the feeder bound of
       the validation rules.
   * - ``cmd/hn_cmd_fold_check.sv``
     - 33-42
     - excluded
     - ``build_clusters`` ran only at elaboration; now the package
       function.
   * - ``cmd/hn_cmd_issue.sv``
     - 142
     - removed
     - ``default`` of a case that lists all four values of a 2-bit state.
   * - ``cmd/hn_cmd_issue.sv``
     - 244 and 250 ``else``
     - test
     - ``test-cmd-units``, a semaphore write and a record write while the
       DMA holds its write command port.
   * - ``cmd/hn_cmd_layer_check.sv``
     - 35 ``?:``
     - test
     - ``test-cmd-units``, the parameter region rule for 8 to 65,528 output
       channels, at exact fits and one group past them. From 32,761
       channels the word count reaches its cap. Those counts also break the
       shape rule, which the decoder reports first.
   * - ``cmd/hn_cmd_layer_check.sv``
     - 39-48
     - excluded
     - ``build_clusters`` ran only at elaboration; now the package
       function.
   * - ``cmd/hn_cmd_lookahead_check.sv``
     - 297 ``?:``
     - test
     - ``test-cmd-rules``, a ``group_log2`` of 5 and of 255, refused with
       ``FIELD_SCRATCHPAD``. The capped group count changes only the
       look-ahead verdict of a descriptor that the scratchpad rule refuses
       first, so only the reported field is checked.
   * - ``cmd/hn_cmd_lookahead_check.sv``
     - 300 ``?:``
     - test
     - ``test-cmd-units``, depthwise layers whose window passes 16 bytes,
       at their flit budget and one flit above it.
   * - ``cmd/hn_cmd_lookahead_check.sv``
     - 302 ``?:``
     - test
     - ``test-cmd-units``, convolutions of 17, 20 and 255 filters at their
       flit budget and one flit above it, and ``test-cmd-rules``, 17 and
       255 filters refused with ``FIELD_SCRATCHPAD``.
   * - ``cmd/hn_cmd_pool_check.sv``
     - 110 ``?:``
     - test
     - ``test-cmd-rules``, a legal pooled layer of 16 filters, and the
       layers of 17 and 255 filters.
   * - ``cmd/hn_cmd_records.sv``
     - 69-70
     - test
     - ``test-cmd-timestamp``, records queued around the carry of the
       timestamp's low half.
   * - ``cmd/hn_cmd_records.sv``
     - 130 ``else``
     - test
     - ``test-cmd-units``, a record whose write grant is held back.
   * - ``cmd/hn_cmd_records.sv``
     - 139
     - excluded
     - ``default`` of a case over three states in a 2-bit register, which
       makes the case full.
   * - ``cmd/hn_cmd_records.sv``
     - 190-193
     - test
     - ``test-cmd-units``, a failed record write, the clear of the record
       error, and a failure and a clear in one cycle.
   * - ``cmd/hn_cmd_route_check.sv``
     - 48-49
     - excluded
     - Reached by ``test-cmd-units`` (route entries of routers outside the
       2x2 build). The simulator generates no counter for an ``if`` arm that
       ends in a ``return``.
   * - ``cmd/hn_cmd_slots.sv``
     - 109 ``?:``, 112-113 and 132-137
     - test
     - ``test-cmd-flow``, a store answered with SLVERR and with DECERR, a
       semaphore write with DECERR and an input load with DECERR, each at
       a burst address above 4 GiB. Each writes a fault record with the
       code of its response and the 40-bit burst address, and the next job
       completes.
   * - ``cmd/hn_cmd_sem.sv``
     - 84 ``else``
     - test
     - ``test-cmd-units``, a semaphore read whose grant is held back.
   * - ``cmd/hn_cmd_sem.sv``
     - 107
     - removed
     - ``default`` of a case that lists all four values of a 2-bit state.
   * - ``post/hn_post_multiply.sv``
     - 17-46
     - excluded
     - ``rows_after``, ``level_count`` and ``level_base`` run only at
       elaboration.
   * - ``post/hn_post_param_cache.sv``
     - 257
     - removed
     - ``default`` of a case that lists both values of a 1-bit state.
   * - ``regs/hn_regs.sv``
     - 123
     - removed
     - ``default`` of a case that lists all four values of a 2-bit state.
   * - ``regs/hn_regs.sv``
     - 474 ``else``
     - removed
     - Every build has 4 or 16 clusters, so each group of four lanes is
       full and the guard is always true.

The tests added for these rows are ``test-cmd-units``,
``test-cmd-timestamp``, ``test-cluster-seq``, ``test-cmd-rules`` and
``test-cmd-flow``. ``test-cmd-units`` drives the record writer, the
semaphore poller, the fault sequence, the write issue, the route check of a
2x2 build, the feeder bound and the look-ahead check on their own ports. The
expected verdicts of the feeder bound and the look-ahead budget are worked
out in the testbench from the validation rules of the specification.
``test-cmd-timestamp`` forces the low half of the record timestamp to just
below its wrap and expects each record to carry the 64-bit count. It found a
record queued in the cycle in which the low half wraps stamped 2^32 cycles
early, because the high half took the carry a cycle late. The carry is now
registered a cycle ahead, and the test passes. The arms in the table were
seen hit in coverage builds of these tests alone, with
``verilator_coverage`` reading their coverage files. ``make coverage`` has
not been run with them.

The cover property ``c_handover_in_copy`` of the configuration checker (a
compute start in the cycle after a commit, in which the committed layer is
due to be copied into the feeder queue) is hit by ``test-cmd-flow``. The
committed layer's own compute start cannot come in that cycle. Its slot
registers the verdict in the commit cycle, enters its load phase two cycles
after the commit at the earliest, and starts only on the scoreboard's
answer, two cycles after its query. The start that meets the copy is
therefore one of an older layer. The test rings jobs of six layers, each
reading the rows that the layer before it wrote, so that each compute
start waits for the drain of the layer before it. It sweeps the drain time from 20 cycles until a
compute start falls in the cycle after a younger layer's commit, and checks
that every layer reaches the feeders once and in order and that the job
completes. With drains of 20 cycles the starts of the fourth and fifth
layers come one cycle after the commits of the fifth and sixth, in the
first job of the sweep.

A layer can start in the cycle in which it is itself copied only when its
copy has waited for a free queue entry. The sweep of feeder releases in
``test-cmd-flow`` reaches that cycle twice, and the testbench checks that
it is reached at least once. No cover property of the checker names it.

Other checks
============

The rule of the specification's Reset section is asserted inside the
block in two places. Each unit's bound checker holds ``a_reset_closed``,
which requires every input ready of the unit to be low at each edge of a
reset after its first. It covers the configuration ports of both networks,
the feeders, the weight path, post-processing, the psum unit and the
clusters, the weight path's reserve port, the edge inputs of both networks,
each cluster's flit, chain and reload inputs, the psum inputs of
post-processing and the spill inputs of the psum unit. The checkers of the
DMA, the buffer and the registers hold the same check for their own ports.
The first edge is left out because the simulator clears a flop only on an
edge of the reset net, so a flop that starts from a random value with the
reset already low holds that value until the first clock. These assertions
run in the unit tests and in every top-level test. The cluster's checker
samples on the cluster's gated clock, which is stopped through a reset of
the whole block, so at the top level it sees no reset edge and the top-level
binds below check the cluster boundary instead.

``hn_reset_ready_checker`` is bound into the top level from
``rtl/common/sva/hn_reset_ready_bind.sv``. It covers the same ports between
units, the DMA's two command ports and every request port of the buffer.
Each port is sampled on the ungated clock against the synchronized reset,
and the cluster readies include the clock enable. ``a_closed_in_reset``
requires the ready to be low at every edge while the reset is asserted.
``a_first_access`` requires an access offered in the first cycle after the
release to be taken within 4 cycles, unless its source withdraws it or the
reset returns. The buffer ports have 2,048 cycles plus twice their port
count instead, for the clear after reset and a round of arbitration.

Ports whose ready does not wait for a valid are bound with the valid tied
high, so ``a_first_access`` runs at every reset of the top-level tests. The
readies of the clusters, the buffer and the data streams follow their
offers, and no top-level test offers them anything in that first cycle, so
for them the second assertion is not exercised. The unit tests of the psum
unit, the networks, the feeders, the weight path, post-processing and the
cluster also check the closed ports directly while the reset is held, and
``test-psum`` offers a configuration in the first cycle after it.

Each new ``a_reset_closed`` was seen to fail on a copy of the RTL with one
data-stream ready left without its reset gate: the west edge of the mesh
(``test-noc``), the spill inputs of the psum unit (``test-psum``), the psum
inputs of post-processing (``test-post``) and the activation inputs of the
cluster (``test-cluster``). Each failed at the testbench's first reset.
The four faults together in one copy, with the cluster clock enable also
taken off the activation readies at the top level, made every new top-level
bind and every new unit check fail in the reset at the start of
``test-top-2x2-1x1``.

The feeders and post-processing mask their buffer requests with copies of
the flush that they load a cycle ahead from the command processor's early
flush (Requesters and arbitration in the block specification). The command
processor's port checker asserts ``a_flush_next``, that the flush equals
the early flush of the cycle before, and ``a_flush_reset``, that both are
low at each edge of a reset after its first. The checkers of the feeders
and post-processing assert ``a_request_flush``, that every copy equals the
flush in every cycle out of reset. These run in the unit tests and in every
top-level test, and ``test-cmd-units`` also compares the two signals of the
fault sequence in every cycle.

``make lint`` runs Verilator with ``-Wall`` and slang on both builds, and
``make elab`` runs the synthesis linter on the whole design. Both run their
passes side by side, one per core.

``make mutants`` runs the rows of ``mutants/table.tsv`` for the units whose
own tests pass. Each row plants one fault in a copy of the tree, builds the
mutated testbench once and runs the narrowest test that was seen to kill the
row, which can be one case of a testbench (``test-cluster
CLUSTER_CASES=stride``). A failed check or the testbench's cycle watchdog is a
kill. A build failure or a wall-clock time-out is not. Every row compiles
through the compiler cache that ``make test`` fills, so it recompiles only
the generated C++ files that its fault changed. A row of ``test-cmd-flow``
takes about 15 s of CPU time with the cache filled and about 100 s without
it. A row of ``test-cluster`` takes about 190 s with the cache filled, where
the cluster build alone takes about 550 s without it.

Formal proofs
=============

``make formal`` runs SymbiYosys on the harnesses in ``dv/formal``. Each
harness instantiates a small build of a unit, drives its inputs freely or
under the assumptions given below, and states its property as immediate
assertions. A proof uses one of two engines. ``abc pdr`` proves the
property in every reachable state or returns a counterexample. K-induction
(``smtbmc`` with yices or bitwuzla) checks the property from reset up to
the stated depth and then shows that any run of that many cycles in which
the assertions hold is followed by a cycle in which they hold again, which
also proves them in every reachable state. The k-induction harnesses add
strengthening invariants, written as further assertions over the unit's
registers, so that the induction step closes. The invariants are proved
along with the property. Both engines give unbounded proofs. No proof in
the table is bounded.

A proof that fails, ends undecided, stops on an error or runs past
``FORMAL_TIMEOUT`` seconds (600 by default) fails the target. The one
exception is a proof that ended undecided or ran past the limit while
``dv/known_failing.txt`` lists it as ``formal-NAME`` with the failure
``undecided`` and its reason. Such a proof is still run and reported. A
proof with several tasks shares its limit among them and passes only when
every task passes. The runner prints one line per proof and ends with ``N
passed, N failed, N failed as known issues``. You run one proof with ``bash dv/formal/run.sh NAME``.

.. list-table:: Proofs
   :header-rows: 1
   :widths: 16 22 14 48

   * - Proof
     - Harness
     - Engine
     - Property
   * - ``mesh_delivery``
     - ``hn_formal_router`` at each of the four router positions of the
       2x2 mesh (tasks ``r00`` to ``r11``)
     - k-induction, depth 3
     - Every flit that an output takes comes from the input that the route
       table of its layer parity selects for that output. A symbolic flit
       of a symbolic input reaches each output of its layer's set once, no
       earlier flit of that input reaches the output after it, and no later
       flit reaches an output of its set before it.
   * - ``router_progress``
     - ``hn_formal_router`` with ``PROGRESS = 1`` at each of the four router
       positions of the 2x2 mesh (tasks ``r00`` to ``r11``)
     - k-induction, depth 3
     - With every output of the router ready at least once in every 2
       cycles (K = 2), a head that may pass (its parity is that of the active
       table, its input has not passed its last flit and the table selects the
       input) leaves its input stage within 2 cycles of becoming free to pass.
       Sources, configuration and route tables take any timing, as in the
       delivery proof.
   * - ``mesh_progress``
     - ``hn_formal_mesh`` on the 2x2 mesh, with ``PROGRESS = 1`` (tasks
       ``invariants`` and ``bound``)
     - k-induction (bitwuzla), depth 2 for the invariants and depth 12
       for the bound under them
     - With every local port ready at least once every 2 cycles (K = 2),
       feeders and configuration in the layer order of the specification
       and layers of at most 2 flits per feeder, a symbolic flit reaches
       every port of its set within 30 cycles of entering the mesh (see
       `Mesh progress`_).
   * - ``pe_fill``
     - ``hn_formal_pe_fill`` on one PE
     - ``abc pdr``
     - The PE takes no weight flit and runs no layer between a reset and
       its first configuration or flush.
   * - ``scoreboard``
     - ``hn_formal_scoreboard`` on the hazard scoreboard
     - k-induction, depth 4
     - No phase of a descriptor is granted while a region of an older
       descriptor, or of an earlier phase of the same descriptor, that
       overlaps one of its own regions is unreleased, where one of the two
       accesses writes. No load is granted while an older store to an
       overlapping memory range is unfinished.
   * - ``dma_slots``
     - ``hn_formal_dma_slots`` on the read engine's slot table (8 slots)
     - k-induction, depth 3
     - A slot is not given to a second command while the items of the
       command that holds it are outstanding or its last item is unissued.
       The command's answer comes once, only after all its own items have
       retired, and carries its own sequence number. Its pending count
       moves only by events that name its slot.
   * - ``psum_order``
     - ``hn_formal_psum_order`` on the 2x2 psum unit
     - k-induction, depth 1
     - The reload reads of a symbolic buffer word accepted since the last
       flush, those of the current cycle included, never outnumber the spill
       writes of that word accepted in earlier cycles. Two rows may read the
       word in one cycle.
   * - ``gbuf_ecc``
     - ``hn_formal_gbuf_ecc`` on the buffer's encoder and decoder
     - ``abc pdr``
     - For any 64-bit data word and any two distinct stored bit positions
       from 0 to 71, the decoder returns the code word of the encoder
       unchanged with no flag, returns the data with the corrected flag
       and no uncorrectable flag when one bit is flipped, and raises the
       uncorrectable flag when both bits are flipped.

Mesh delivery by composition
----------------------------

The delivery proof runs on one router at a time, at each of the four
positions of the 2x2 mesh, because a proof of the whole mesh did not close.
The router harness holds two symbolic route tables, one for each layer
parity, which obey the route rules of the block specification for that
position, and loads them alternately into the shadow table whenever it is
free. Each input is fed by a source that sends its layers in order, with
``last`` on the final flit of each layer, and skips every layer in which the
router's table does not select the input. Sources and outputs take any
timing.

The result carries over to the mesh. In the 2x2 mesh each input is fed by a
feeder or by one output of a neighbouring router, and a flit crosses at most
three routers, because an east or west output passes only the flits that
came in on the far side and a north or south output never takes flits from
its own side. The harness assumes two route rules that the specification
does not state:

- link rule: a link output is selected exactly when the router behind it
  selects the matching input, and the reverse;
- feeder rule: a feeder sends in a layer exactly when its edge input is
  selected.

Under both rules the flits that reach any router input are a prefix of a
stream that the harness sources can send. For an edge input this follows
from the feeder rule. For a link input it follows from the proof of the
router upstream and the link rule, taken along the path of the flit. The
router reads only the parity and ``last`` bits of a flit, so the marks that
the harness writes into the data bits stand for any data. The mesh loads
every shadow table in the same cycle once all are empty, which is one of the
load times that the harness allows. Every local port therefore receives the
flits of the source that its layer's tables connect to it, in source order,
each once, across layer switches. The two tables repeat with period two,
so the proof covers every pair of consecutive tables but not every longer
sequence. The wiring of ``hn_mesh`` was read, not proved. The flush input is held low. Delivery is a safety property. That
every flit arrives is the progress property below.

Router progress
---------------

The ``router_progress`` proof runs router by router, in the delivery
harness and with its strengthening invariants. Every output that has a
neighbour or a sink must be ready at least once in every K = 2 cycles,
and nothing else is assumed. The proved step is that a head that may pass
leaves its input stage within K cycles. Each output that selects the head
offers it until it takes it, and takes it in its first ready cycle, and the
stage pops the head in the cycle in which its last branch takes it. The
proof holds for any source and configuration timing and any legal pair of
route tables.

The step does not give a bound on the time a flit spends in the mesh,
because a flit also waits while its layer is not the active one at a
router, and that wait depends on the other routers, the feeders and the
configuration, which the router harness leaves free. A link output, in
turn, is ready at least once every K cycles only while the router behind it
takes flits of its active layer, so the K assumption holds at the local
ports but is not shown for the links. The mesh bound is the
``mesh_progress`` proof below.

Mesh progress
-------------

The sinks of the mesh are its local ports. The ready of a local port is the
ready of the cluster switch's input skid buffer for that port, gated by the
cluster's clock enable. While the switch holds a flit of a layer that the
sequencer has not yet published, its head register does not move, the skid
buffer fills and the ready stays low until the layer is published. The wait
of a flit for its cluster's layer is therefore time in which the sink is not
ready, and the assumption that every local port is ready at least once every
K cycles covers it. The ``mesh_progress`` harness drives each local ready
freely under that assumption with K = 2.

The feeders and the configuration follow the layer order that the block
specification gives under phases and ordering, and nothing else is assumed
about their timing:

- A feeder starts layer n only after the commit of layer n, and the commit
  waits until the mesh has taken layer n-1. The harness lets a source start
  layer n only once the mesh has loaded the configuration of layer n-1.
- The mesh and the feeders keep their configuration ports closed in the
  first cycle after reset, so no feeder starts a layer in that cycle. The
  harness lets no source start before the mesh's port opens, and an
  invariant ties every loaded configuration to an open port.
- A committed layer is offered to the mesh until the mesh takes it. The
  harness offers configuration n whenever a source has started or finished
  layer n, and at any other time as it likes.
- The feed phase of layer n+1 starts when the feeders finish layer n.
  ``hn_feeders`` starts it once every feeder has queued the last flit of
  layer n, and a feeder's output queue offers its head in every cycle. A
  harness source may therefore pause only while no source has started a
  later layer.
- A feeder sends its layers in order and skips a layer in which its edge
  input is unused. Each layer has at most F = 2 flits per source.

The harness keeps two route tables, one per layer parity, so the proof
covers every pair of consecutive tables but not every longer sequence.

Inside the mesh a flit waits for its layer at each router. A router holds a
flit whose layer parity differs from its active table, switches only when
every input of its active table has passed its last flit, and the mesh loads
the next table into all routers at once only when every shadow table is
empty. A flit of layer m can enter the mesh only after the mesh has loaded
the table of layer m-1, which it did when every router had switched to
layer m-2. The flit therefore waits for at most two switches of the whole
mesh, and once every router holds layer m it crosses at most H = 3 routers
behind at most F-1 flits of its own stream. The earlier version of the
harness let the sources run ahead of the configuration, so a flit could
enter four layers ahead of its first router's table, which the
specification does not allow.

The bound follows from that structure. Each switch takes at most
S = K(H+F-1) + 3 = 11 cycles from the later of the previous switch and the
flit's entry. In that time every feeder of the draining layer offers a flit
in every cycle, because the tracked flit's feeder has started a later
layer. A feeder that skips a layer reaches the next one within a cycle, a
head that may pass leaves within K cycles (``router_progress``), and a
link output is ready for a flit of its stream, because the input stage
that it feeds holds 2 flits and a stream has at most 2 flits in a layer. The
last flit of a stream therefore leaves the last router of its tree within
1 + K(H+F-1) cycles, the router switches in the cycle after, and the mesh
loads the next table in the cycle after the last switch. From the cycle in
which every router holds layer m, the tracked flit reaches its last port
within P = K(H+F-1) = 8 cycles. The bound is B = 2S + P = 30 cycles from
entering the mesh.

The harness checks the bound through a phase timer, which restarts when
the tracked flit enters and whenever the lowest active layer of the routers
moves. While that layer is below the flit's layer the timer stays below S,
once it has reached the flit's layer the timer stays below P, and the age of
the flit is at most S(2 - L) plus the timer, where L is the number of
switches still ahead of the flit. The age then stays below B. The flit
data carries ghost marks (the tracked flit, the layer modulo 4 and the
index of the flit in its layer), which the routers do not read.

The proof has two tasks. The ``invariants`` task (``CHECK_BOUND = 0``)
proves by k-induction at depth 2 that every reachable state meets a set of
invariants that tie every queued flit to its router's table and to the flit
streams upstream: levels and pointers of the input stages, active and
shadow tables against the count of loaded configurations, the layer, order
and index of each queued flit, counts of the flits that each input passed
and each output took in the active layer, the link and edge streams, and
the place of the tracked flit in its tree. The ``bound`` task
(``CHECK_BOUND = 1``) assumes these invariants in every cycle and proves the
phase and bound assertions by k-induction at depth 12. The depth exceeds
the longest phase (S = 11 cycles), so every run that the induction step
considers contains the start of a phase. Both tasks use ``smtbmc`` with
bitwuzla, and both are unbounded proofs. The bound holds for flits that
enter at any time, not only in the first cycles after reset.

With ``abc pdr`` the bound task ran for 13 minutes without a result, so the
proof uses k-induction.

Psum spill before reload
------------------------

The ``psum_order`` proof runs on the 2x2 build of ``hn_psum``. The harness
takes a symbolic buffer index in reset and counts the spill writes of that
index that no reload read has matched yet. Each cycle the count falls by
the reads of the index that the buffer accepts and rises by the writes. It
saturates at its top, which can only make the check stricter. The assertion
is that the reads accepted in a cycle never exceed the count, so every read
finds a write of its index that was accepted in an earlier cycle. Indices
are compared, not regions, so words of different layers or clusters that
share an index are counted together.

The harness assumes the following of the unit's inputs:

- A layer has at most 3 spill words and at most 4 passes and 4 channel
  passes.
- Only the four built clusters spill or reload, and each cluster reloads
  its own spill (its ``reload_source`` names the cluster itself).
- Read data returns three cycles after each accepted read.

Cluster pairs, buffer ready signals, configurations and flushes take any
timing, and any number of layers may run between flushes. The size limits
keep the proof small. With 6 spill words (harness parameter ``MAX_WORDS``)
the same proof passed in 274 s of CPU time, too long for the CI limit. The
specification also allows a cluster to reload the
spill of the chain end below it, which this proof does not cover.

The proof is by k-induction with bitwuzla at depth 1, and it is unbounded.
The induction step closes with these invariants, which the harness states
as assertions and which are proved along with the property:

- An entry that is free has no queued request, and no stream walks it or
  waits to start it. A walk runs only in a loaded entry that its stream has
  started, whose layer is usable and enables the stream.
- The skid of each row fills from its read pointer, and the per-entry
  request counts of the spill writer and the reload reader (``count_q`` of
  their shared count module) equal the requests of that entry in the skid.
- For every stream and entry, the words that the walk has stepped through,
  computed from its word, pass and remaining-pass counters, equal the
  accepted words plus the queued requests. The accepted words include the
  accept that the spill writer holds in its register for one cycle before
  its count takes it. A queued request carries word ``base + n mod W``,
  where n is its place in the stream.
- While a reload stream walks, its issued-read count is at most the
  registered count that it compares, and that count is at most the spill
  writer's count of its source, without the accept that is still held. The reads of an entry accepted and queued never
  exceed the source's accepted writes of that entry.
- The saturating count is at least the sum, over streams and entries, of
  the writes of the watched index not yet matched by reads.

The harness counts the reads accepted per stream and entry itself, because
the reader clears its issued-read count when a stream starts its next
layer. The invariants name registers inside the spill writer, the reload
reader, the walk, the stream switch and the skid, so a change to those
names needs the same change in the harness. Because the depth is 1, a
fault in the unit shows as a failed induction step (an undecided result)
rather than as a trace from reset. A fault planted in a copy of the reload
reader, which moved each walk's first word up by one, ended that way, as
did a copy whose reload reader issued every read without waiting for the
spill count.

Without the invariants ``abc pdr`` stopped at frame 6 after 240 s and at
frame 7 after 20 minutes, and a bounded check from reset took about 3
minutes for cycle 11 and had not finished cycle 12 after 10 more. An
earlier form of the assertion allowed one read of the
word per cycle. The base case of a k-induction run found two rows that read
the same word in one cycle after two clusters of the 4x4 indexing had each
written it, which is correct, so the assertion was widened to the form
above.

Other harnesses and results
---------------------------

The scoreboard harness models the slot ring and the tail entries:
descriptors are inserted behind the youngest slot, the oldest slot moves
into the free tail entry of its index only once every region but its store
is released and no query named it in that or the previous cycle, tail
entries release their store in any order, queries name only slots in
flight, and a load query names only a region that is not yet released. The
producer of the proof is a symbolic region of a slot or the store of a tail
entry, and the consumer a region of a slot. The proof closes by k-induction
at depth 4. A copy of the scoreboard with the load's region compare against
tail entries removed fails it at depth 7 with a counterexample of 6 steps
(run by hand, not part of the repository). Regions of used entries are legal, as validation
ensures. The DMA harness tracks the only command that carries a symbolic
sequence number and assumes of the item events what the slot checker
asserts of them in every DMA test. The DMA read engine's AXI tag table
(``hn_dma_read``) is not covered.

Each proved property also runs in simulation as concurrent SVA in the
unit's checker: ``a_out_in_step`` in the router checker (every output takes
each head of its selected input once and in order), ``a_load_after_producer``,
``a_compute_after_producer`` and ``a_store_after_producer`` in the
scoreboard checker, ``a_slot_held``, ``a_retire_own`` and ``a_done_own`` in
the DMA slot checker, ``a_reload_after_spill`` in the psum checker, and
``a_fill_written`` in the PE checker. The buffer checker keeps a copy of
every word written through a bank port and compares the stored bits of each
read with its code word: ``a_read_corrected`` (at most one bit differs, and
the read returns the written data) and ``a_read_double`` (exactly two
differ, and the read is flagged uncorrectable) hold the ``gbuf_ecc``
property on every read of every test that includes the buffer. The router checker's
``a_head_progress`` holds the step of the router progress proof: a head
that may pass leaves in any cycle in which every branch that selects it
has taken it or is ready. The psum checker's ``a_reload_after_spill``
counts, like the proof, the reads of one word by several rows in the same
cycle, and a read must find an unmatched write after the rows ahead of it
have taken theirs. The invariants of the psum proof that concern the unit
alone run in its checkers too: ``a_free_drained`` (a free entry is drained
in every row), ``a_outstanding_queued`` in the outstanding-count checker, bound to the
spill writer and the reload reader (each per-entry request count equals the
skid's requests of that entry)
and ``a_requested_written`` (a walking reload stream has not issued more
reads than its source has written). The PE checker's
``a_preload_clear_unwritten`` holds the miter invariant that the preload
count stays zero until the first configuration or flush. The scoreboard
assertions judge only the phase starts that the phase engine takes, and no answer to a slot that
was refilled since its query.

.. list-table:: Results on this revision
   :header-rows: 1
   :widths: 20 80

   * - Proof
     - Result
   * - ``mesh_delivery``
     - Passed in 55 s of wall time for the four tasks, by k-induction at
       depth 3.
   * - ``router_progress``
     - Passed in 63 s of wall time for the four tasks, by k-induction at
       depth 3.
   * - ``mesh_progress``
     - Passed in 217 s of wall time for the two tasks (45 s for the
       invariants by k-induction at depth 2 and 170 s for the bound at
       depth 12), on one core (``taskset -c 3``) of the shared machine.
       It runs close to the 240 s limit that every proof had before, so the
       limit is now 600 s.
   * - ``pe_fill``
     - Passed in 15 s.
   * - ``scoreboard``
     - Passed in 128 s, by k-induction at depth 4.
   * - ``dma_slots``
     - Passed in 20 s, by k-induction at depth 3.
   * - ``psum_order``
     - Passed in 88 s, by k-induction at depth 1 (68 s of CPU time), in a
       run of this proof alone pinned to one core of the same loaded
       machine.
   * - ``gbuf_ecc``
     - Passed in 39 s to 49 s, in runs of this proof alone.

The other times come from one ``make formal`` pinned to six cores of an 8-core
machine on which several simulator builds and other proofs ran at the same
time, so the wall times are long. That run was made before the psum proof
had its invariants. It took 12 min 41 s of wall time and ended with 5
passed and 2 failed as known issues. It counted 102 s of user
and system CPU time, of which the new ``router_progress`` proof took 15 s.
The count leaves out most of the time of the two engines that were stopped
at their limit, so the whole run uses about 10 CPU minutes.

Two mutant rows are settled by proofs. ``make formal-equiv-router`` builds a
miter of the mutated router against the router of the unmutated tree,
starts both from reset with all storage at zero, and proves every output
equal in every cycle. Flit data is one bit wide in that miter, because the
router reads only the parity and ``last`` bits of a flit.

Row 27 runs its table target, ``make formal-pe-fill``, and then
``dv/formal/equiv.sh pe``, a miter of the mutated PE against the original
PE from reset. Every output is compared in every cycle. The script lists
the registers of the original PE and writes an assertion that each of them
but ``fill_half_q`` is equal in both copies, so the miter follows renamed or
added registers without change. ``fill_half_q`` must be equal once a
configuration or flush has come since reset. Before that, the PE must not
be running and its preload count (``preload_word_q``) must be zero. The
harness names only these two registers and the PE ports. Before the proof,
``dv/formal/miter_merge.py`` makes every cell of the mutated copy read the
original copy's register in place of its own compared register. The mutated
registers are still computed and compared, so the first cycle in which the
plain miter would fail is a cycle in which this one fails too. The logic
that both copies share then merges, and k-induction at depth 3 passes in
about 12 s of CPU time. Without that step the solver had not finished the
induction step after 10 minutes. The copy is mutated by the mutants runner,
never by a switch in the design.

Continuous integration
======================

``.ci/run`` installs the packages that the flow needs and then runs ``make
lint``, ``make test``, ``make elab`` and ``make mutants``. It runs every
step even when an earlier one fails, and fails when any step fails. Each
step, test target and mutant row prints the CPU time that its processes
used, so you can judge the run time on a machine with fewer cores.

Every testbench build compiles its generated C++ through ``ccache``, which
``.ci/run`` installs. The cache is kept in ``build/ccache``, so it works with
an empty home folder, and the files that all testbenches share are compiled
once per run. Each unit testbench compiles its C++ files one by one, so that
a mutant row misses the cache only for the files that its fault changed. The
two top-level builds keep the simulator's grouping of files, because no row
rebuilds them. ``test-cluster`` and ``test-cluster-folds`` run one shared
cluster build, which ``make test`` makes before both start. Set ``CCACHE=``
on the make command line to build without the cache.

``make test`` starts the longest targets first, beginning with the two
top-level simulator builds. A target that runs longer than ``TEST_TIMEOUT``
is stopped and counts as failed, never as passed. The limit is 1,800 s, and
300 s for ``test-top-rs-random``, ``test-top-folds-random`` and
``test-top-2x2-rs-random``, because their generator's constraint solving can
hold simulation time still, so the cycle watchdog cannot end them.
