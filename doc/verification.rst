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
by printing ``N passed, N failed``.

You run all tests with ``make test``, or one with ``make <test name>``.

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
       wrappers, under random valid and ready patterns.
     - in ``make test``
   * - ``test-header``
     - The offsets, sizes, field positions and enumeration values of the C
       header ``include/hn_regs.h`` against the RTL package, through DPI-C.
       The header is also compiled as strict C99.
     - in ``make test``
   * - ``test-cmd``
     - Doorbell and job queue, overflow, validation with each field
       identifier, scoreboard ordering and releases, the store and load
       memory-range rule, records and the completion queue, abort timing.
     - not written yet
   * - ``test-dma``
     - Tile loads with padding, stores, weight stream reservation, record
       and semaphore traffic, 4 KB boundaries, out-of-order and interleaved
       read data, error responses and cancel.
     - in ``make test``
   * - ``test-noc``
     - Routers, mesh multicast and layer switch, feeders with zero padding
       and tags, the weight path parser.
     - in ``make test``
   * - ``test-pe``
     - PE products, psum order, INT4 convolution and depthwise lanes, pass
       parity and weight double-buffering, zero-activation gating.
     - not written yet
   * - ``test-post``
     - Post-processing arithmetic against the reference steps, parameter
       cache, packing of whole words, end-of-layer report.
     - in ``make test``
   * - ``test-power``
     - Cluster clock hold, idle hysteresis, wake on doorbell, bank sleep and
       wake.
     - in ``make test``

.. list-table:: Top-level tests
   :header-rows: 1
   :widths: 22 54 24

   * - Test
     - What it checks
     - Status
   * - ``test-top-1x1``
     - One 1x1 layer through all units and clusters, bit-exact to the
       model.
     - not written yet
   * - ``test-top-random``
     - Constrained-random descriptor chains: 1x1, 3x3 at stride 1 and 2,
       depthwise, fully connected and residual layers, INT8 and INT4
       weights, random legal mappings, under memory backpressure. The
       outputs are bit-exact and the flit scoreboard shows no flit lost,
       duplicated or misrouted.
     - not written yet
   * - ``test-top-jobs``
     - Four queued jobs, a refused doorbell, clear and ring again, record
       count and order, completion queue full, semaphores, a doorbell while
       every cluster is gated and every bank asleep.
     - not written yet
   * - ``test-top-reset``
     - Reset in mid-traffic, no port accepting during reset, and an access
       in the first cycle after reset ends.
     - not written yet
   * - ``test-top-faults``
     - SLVERR among 20 outstanding reads with an older descriptor storing,
       an illegal descriptor for each field identifier, an abort mid-layer.
       Each writes a fault record, drains, and leaves the next job bit-exact.
     - not written yet
   * - ``test-top-pointwise-perf``
     - MAC-active on the 28x28, 64 to 128 pointwise layer with the tiling
       of the specification, against the 75% target.
     - not written yet

The other performance targets of the specification (depthwise MAC-active,
buffer accesses per MAC, doorbell to first MAC, cluster clocks after the
last record) have no test yet.

Cover points
============

The top-level tests collect these cover points:

* layer kind (convolution, depthwise), filter size (1x1, 3x3), stride (1, 2),
  fully connected, residual on and off
* weight width (INT8, INT4), activation (none, ReLU, ReLU6), pooling (none,
  max, average)
* delivery mode (high bandwidth, high reuse, grouped multicast, interleaved
  multicast), and a mode change with no idle gap
* padding at a tile edge, by the DMA and by the feeders
* stride-2 depthwise on an odd width with padding
* -8 weights against -128 activations over the longest legal 24-bit run
* a layer with fewer channels than the array
* multi-pass mappings with weight double-buffering
* each fault code and each field identifier
* job queue full, completion queue full, overflow refused and cleared
* abort in the cycle a job retires
* doorbell while gated and asleep
* counter clear in a cycle with an increment, and a read and write of one
  register arriving together

Other checks
============

``make lint`` runs Verilator with ``-Wall`` and slang on both builds, and
``make elab`` runs the synthesis linter on the whole design. Coverage,
formal proofs and mutant runs join once all units run at the top level.
None of them is in place yet.
