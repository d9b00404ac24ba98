=============
Design review
=============

The plan was reviewed before any design work by reviewers who had no part
in it and were given only the requirements and the plan. They worked
concrete cases through it step by step and recomputed its budgets. A second
review of the revised plan found five more cases. The fixes below are part of
the block specification.

The last column names the test or run that covers each case. The
verification plan says which of these tests exist. Where no test covers a
case, the row says so.

.. list-table:: Review findings
   :header-rows: 1
   :widths: 34 10 32 24

   * - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - A doorbell wakes the clusters, they idle 16 cycles while the
       descriptor and weights are fetched, and gate again. The first weight
       flit then waits at a gated cluster and the block hangs. Any memory
       stall longer than 16 cycles in mid-layer does the same.
     - high (hang)
     - A cluster clock runs while an unretired layer that includes the
       cluster has not drained there, or while anything waits at its ports.
       The idle count starts only when neither holds. A doorbell wakes every
       cluster and bank.
     - The power manager's checker asserts in every simulation that a
       cluster with anything waiting at its ports runs in the next cycle.
       ``test-top-random`` runs layers with up to 300 cycles of read
       latency. A directed doorbell with every cluster gated and every bank
       asleep: test not written yet.
   * - A depthwise layer is followed by a chained 1x1 layer. The cluster
       switches its psum routing when the last activation flit arrives, so
       the depthwise layer's last psums go down the chain. The weight
       router switches early, and next-layer weights reach PEs that still
       hold the old identifiers.
     - high (wrong data, hang)
     - A layer parity bit on every flit and psum. Each stage switches when
       the end of its own layer leaves it. The cluster switch holds
       next-layer flits until the target PEs have finished. An end marker
       follows the last psum pair to the packer.
     - ``test-noc`` (back-to-back layers with different route tables and
       parities, flits checked at every local port), ``test-pe``, and
       ``test-top-random`` (back-to-back 1x1 layers with a flit scoreboard
       at every PE). ``test-top-modes`` and ``test-top-2x2-modes`` run seven
       back-to-back layers that change the delivery mode of both networks,
       with the flit scoreboard at every PE, and fail (known issue).
       ``test-top-fold-corners`` changes the routes while a chain drains,
       and fails while chaining is refused.
   * - A residual layer's feeders finish and the residual region is marked
       free. The next descriptor's load lands there, and the last output
       rows add the wrong residual. Reload regions have the same problem.
     - high (silent corruption)
     - Each region is released by its own last access. Residual and
       parameter reads are released at the layer's last output word, input
       reads at the feeders' last word.
     - ``test-cmd`` (scoreboard against an independent model),
       ``test-top-random`` (residual layers), and the scoreboard model in
       ``model/``. Formal proof of the scoreboard ordering: not written
       yet.
   * - An SLVERR on a younger descriptor's load drains the whole block while
       an older descriptor is storing, so the older output is cut off and
       its job gets no record. Stale weight flits survive the drain into the
       next job.
     - high (lost job, wrong data)
     - Requests carry job and descriptor sequence numbers, and a fault is
       charged to the issuing descriptor. Older descriptors finish and
       retire, only the oldest descriptor writes memory, and a job starts
       loading only after the previous job retired. The drain stops the
       feeders and weight parser first, then flushes and clears all
       configurations.
     - ``test-top-faults`` (a read SLVERR among outstanding reads, an
       illegal descriptor and an abort mid-layer, each followed by a job
       that must be bit-exact), ``test-dma`` (cancel with reads and writes
       in flight), ``test-cmd``. An SLVERR while an older descriptor
       stores: test not written yet.
   * - With four jobs queued a fifth doorbell is dropped. A later doorbell
       is accepted and its job spans both tails, losing a record and a fault
       boundary.
     - medium (lost record)
     - A refused doorbell sets a sticky error, and doorbells are refused
       until software clears it.
     - ``test-top-jobs`` (full queue, clear, ring again, count records),
       ``test-cmd``.
   * - With the bank taken as word index mod 8, channel group g of each
       pixel sits in bank g. A 64-channel depthwise layer then loads only a
       few banks, and its MAC-active ceiling falls to about 46%, which
       leaves no room for fill and drain within the 2,205 allowed cycles.
     - high (target missed)
     - An XOR bank swizzle inside each region. A PE takes a whole flit or
       one 4-channel half. The stated ceilings include the 56% lane limit.
     - ``test-top-depthwise-perf`` measures the layer at 3,429 cycles
       (25.7%) from the first flit to the last output word, against 2,205
       allowed, so the target is missed (known issue).
   * - The pointwise 28x28, 64 to 128 layer does not fit. Input (50,176 B)
       and output (100,352 B) together exceed 128 KiB, so a single resident
       phase cannot exist.
     - high (target undefined)
     - The input stays resident and the output leaves in ping-pong row tiles
       of at most 11 rows, with stores overlapped and next-pass weights
       preloaded (at most 48 bytes per PE per pass).
     - ``test-top-pointwise-perf``
   * - Two 64-cycle memory round trips and 72 cycles of the block's own
       latency leave no margin on the 200-cycle doorbell target. The weight
       read waited for validation, and the clusters to wake were unknown
       before the descriptor arrived.
     - medium (target missed)
     - The weight read is issued from the descriptor's first beat, the
       doorbell wakes everything, and the parser reads each beat as it
       lands. The stage budget is 153 cycles, leaving 47.
     - Doorbell-to-first-MAC measurement after sleep: test not written yet.
   * - A depthwise mapping with 4 channels per cluster sends channels 0 to 3
       of a pixel through one lane pair and 4 to 7 through another, so no
       packer can write the whole word.
     - high (hang or corruption)
     - Each cluster that feeds post-processing must produce complete
       aligned 8-channel groups for each pixel. The command processor
       rejects other mappings with ``FIELD_OUTPUT_GROUP``.
     - ``test-cmd`` (the rule, with legal and rejected channel steps).
       Depthwise mappings at the top level: test not written yet.
   * - In INT4 mode two multiplier halves share one activation. In a
       depthwise layer the two filters belong to different channels, so the
       product a[c] x w[c+1] was formed and a[c+1] x w[c+1] never was.
     - high (wrong data)
     - In an INT4 depthwise layer each multiplier takes its own channel's
       nibble and the other half idles.
     - ``test-pe`` (random depthwise layers with INT4 weights). Depthwise
       layers at the top level: test not written yet.
   * - Two figures in the plan were wrong. Two 24-bit psums need a 48-bit
       link, and the write round trip is 332 cycles, not 316.
     - low
     - Text corrected.
     - None needed.
   * - A store of descriptor n writes a tile to memory, and descriptor n+1
       loads the same memory. The scoreboard tracks only buffer regions, so
       the load can read memory before the store's writes have landed.
     - high (silent corruption)
     - A younger descriptor's load waits for an older unfinished store whose
       memory range overlaps its own, until that store's last write
       response.
     - ``test-cmd`` (scoreboard). Top-level case: test not written yet.
   * - In a multi-pass mapping the feeders start the next pass while a PE
       still works on the current one. The PE takes next-pass activations as
       current data, and next-pass weights overwrite the weights in use.
     - high (wrong data)
     - A pass parity bit in each tag. Next-pass activation flits wait in
       the cluster switch until the target PE has switched pass. Next-pass
       weights go into the free half of the weight scratchpad.
     - ``test-pe``, ``test-top-random`` (multi-pass mappings).
   * - A psum spilled in pass k is reloaded in pass k+1. The reload read of a
       word can reach its bank before the spill write of that word, which
       still waits at another port, and the stale psum is added.
     - high (silent corruption)
     - The spill writer counts, per spill stream and pass, the words the
       buffer has accepted. The reload reader requests a word only after
       the previous pass's write of it is counted.
     - ``test-psum`` (passes of eight psums that race reload against
       spill), ``test-top-fold-corners`` (the same race through the whole
       block under 300 cycles of read latency).
   * - The weight read is issued from the descriptor's first beat, before
       the semaphore wait. When the semaphore guards weights written by
       another agent, the old weights are read.
     - high (wrong data)
     - The ``sem_wait`` flag is in the first beat. When it is set, the weight
       read waits until the wait succeeds.
     - ``test-cmd-flow``, ``test-top-host`` (the weights change in memory
       while the descriptor waits, and the new weights are used).
   * - A padded layer runs on a buffer-resident input. Coordinates outside
       the tensor read neighbouring words (the previous row's last pixel,
       or words outside the region) instead of zeros.
     - high (silent corruption)
     - Feeders send zero flits without a buffer read for coordinates outside
       the tensor. The DMA pads tile loads, and the feeders pad
       buffer-resident inputs.
     - ``test-noc`` (feeder padding against an independent model of the
       loop nest), ``test-top-corners`` (the right tile of a stride-2
       depthwise layer padded by the feeders) and ``test-top-depthwise-perf``
       (padding 1 on a resident tensor).
   * - An abort while a weight read of the aborted layer waits for staging
       ring space. The read reserves its slots in the cycles between the
       end of the flush and the DMA cancel, the cancel drops its data, and
       the ring waits forever at the first of those slots, so the next job
       hangs with its weights unsent.
     - high (hang)
     - The feeders and the weight parser stay stopped until the cancel, and
       the weight path grants no ring slots while they are stopped. The
       weight path checker asserts it.
     - ``test-top-faults-abort`` (abort while a spill drains, followed by
       a clean job)
   * - A feeder program sends every position of one PE before the first
       position of the next, for example a pooled layer whose PE rows take
       whole rows of eight outputs. The first PE fills its window and drain
       queue while the output stage waits for the second PE's first pixel,
       and the layer stops with flits waiting at a cluster port until an
       abort. Validation passed such a descriptor, so bad input cost an
       abort.
     - high (hang)
     - Validation refuses every feeder program that can break the
       look-ahead rule with ``FIELD_LOOK_AHEAD``, by a sufficient condition
       on the loop that selects the PEs and the flits a PE takes per
       iteration of the loops outside it.
     - ``test-cmd-rules`` (each part of the condition at its limit and one
       past it, and 200 random loop nests against the rule model),
       ``test-top-faults-fields`` (a refused program, then a bit-exact job).

   * - Doorbell to first MAC after sleep: the memory interleaves the four
       bursts of the ring read, each completes near the end of the 64-beat
       window, and the decoder, reading one stream, leaves the feeder
       programs and route tables until the last burst has landed. The
       verdict then comes near cycle 166, and with 34 cycles to the first
       lane the 200-cycle target has no margin.
     - medium (target)
     - The decoder reads four in-order streams (front, layer sections,
       feeder programs, route tables) side by side, the programs once the
       mapping is read and the route tables three cycles after the
       placements. The mapping and pool walks run as two halves. The
       first lane is then bound by the weight stream (see the
       performance section of the specification), and the target is not
       met.
     - ``test-top-wake`` prints the cycle of every step. It fails (known
       issue).
   * - A descriptor decoded while a layer runs names a cluster that the
       running layer leaves gated. An early wake from its mapping section
       runs that cluster before any layer is offered to it, against the
       rule that an unused cluster stays gated.
     - medium (specified rule)
     - A decoded descriptor raises its early cluster hold only while no
       validated layer holds any cluster. The specification's idle rule
       lists the early hold.
     - ``test-top-idle-unused`` (unchanged), ``test-top-idle``.
   * - Compute descriptor A is legal and descriptor B starts decode in the
       next cycle. An assertion that ties the early hold to the descriptor
       in decode fires, because A's hold is still up.
     - low (false assertion)
     - The hold drops four cycles after its own verdict whatever the next
       decode does, and the checker compares each held cluster with the
       mapping register that raised it.
     - The early wake checker, in every top-level test.
   * - Two halves of the mapping walk fail different fields in the same
       cycle, or burst 1 lands before burst 0, and the reported field
       depends on which rule was seen first.
     - low (reported field)
     - None needed. The field is the lowest failing identifier over every
       rule, taken at the verdict from sticky failure bits, so the time of
       detection never enters.
     - ``test-cmd-rules`` (field against the rule model).
   * - A 1x1 layer without residual or spill has zero residual and spill
       regions, which decode as bank 0, so the early bank hold wakes bank 0
       for every such descriptor.
     - low (energy)
     - The early bank hold covers the input, output and parameter regions,
       the residual region only with ``residual_enable``, never the spill
       region, and no region with a row count of 0.
     - ``test-top-idle`` (banks asleep after the layer).
   * - A doorbell into a gated block raises the cluster clock enables in
       the third cycle after the accepted write, where the specification
       gives the next cycle.
     - medium (specified figure)
     - The specification is corrected to the third cycle, because the
       register file, the job queue and the power manager each register
       the doorbell once.
     - ``test-top-wake`` checks the rise. It still expects it by the second
       cycle and fails (known issue).
   * - A refused doorbell into a gated block. The interface's list of
       requests that meet does not say whether it wakes anything.
     - low (unspecified outcome)
     - Only a doorbell that the job queue accepts wakes the block. The
       interface states it with the doorbell cycle.
     - No test yet.
   * - A refused descriptor with an early hold. The plan had the clusters
       gate 17 cycles after the hold drops, but the fault sequence's flush
       runs every cluster for 32 cycles first.
     - low (plan text)
     - The enables fall 17 cycles after the flush ends.
     - ``test-top-faults-fields``, ``test-top-faults-abort``.
   * - The halves of the walks in the 2x2 build named clusters 0 to 3 in
       the 4x4 indexing, which misses clusters 4 and 5.
     - low (wrong clusters)
     - The walk index is compact and mapped to the 4x4 indexing, so the
       halves are clusters 0 and 1, and 4 and 5.
     - ``test-top-2x2-random`` (not run on this change).

Protocol models
===============

The two Murphi models in ``model/`` found two more faults before the RTL
was written. The cluster switch first held a flit until every PE on its
port had reached the flit's layer, which deadlocks once a PE finishes its
share of a layer early. It now passes over PEs that have finished. The
scoreboard model showed that a younger descriptor could store to a memory
range that an older one was still storing to, which the rule that only the
oldest descriptor writes memory prevents. The fixes are in the
specification, and ``model/README.rst`` describes both models.

