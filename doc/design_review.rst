=============
Design review
=============

The plan was reviewed before any design work by reviewers who had no part
in it and were given only the requirements and the plan. They worked
concrete cases through it step by step and recomputed its budgets. A second
review of the revised plan found five more cases. The change that lets the
next layers validate and load while a layer waits for its compute start
(the configuration queues of Phases and ordering) was reviewed the same way,
twice. The later changes to the register and AXI4 manager ports and to the
abort rule at a retire were reviewed in the same way, and their rows come
last, in that order. The abort rows also hold the cases that a reading of
the command processor's RTL found for the abort change. The fixes below are
part of the block specification.

The last column names the test or run that covers each case, with its
result in the last run of that target on this revision, or "not run" where
the target was not run on it. Where no test covers a case, the row says so.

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
       ``test-top-random`` (passes) runs layers with up to 300
       cycles of read latency. ``test-power`` (passes) wakes a fully
       gated block by a doorbell and stalls memory in mid-layer.
       ``test-top-wake`` (209 cycles, missed; its other checks pass) rings a doorbell with every
       cluster gated and every bank asleep, and stalls memory for 400
       cycles in a two-pass layer.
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
       and fails while chaining is refused. ``make formal`` proves, at
       every router of the 2x2 mesh, that each output passes the flits of
       its selected input once and in order across a switch on the parity
       bit (``mesh_delivery``, unbounded, by k-induction).
   * - A residual layer's feeders finish and the residual region is marked
       free. The next descriptor's load lands there, and the last output
       rows add the wrong residual. Reload regions have the same problem.
     - high (silent corruption)
     - Each region is released by its own last access. Residual and
       parameter reads are released at the layer's last output word, input
       reads at the feeders' last word.
     - ``test-cmd`` (scoreboard against an independent model),
       ``test-top-random`` (residual layers), and the scoreboard model in
       ``model/``. ``make formal`` proves the scoreboard ordering
       (``scoreboard``, unbounded, by k-induction).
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
     - ``test-top-faults`` (passes, a read SLVERR among
       outstanding reads and illegal descriptors, each followed by a job
       that must be bit-exact), ``test-top-faults-more``
       (passes, an SLVERR on a younger load while an older
       descriptor stores), ``test-top-faults-abort``
       (passes), ``test-dma`` (passes, cancel with
       reads and writes in flight), ``test-cmd-flow`` (passes).
   * - With four jobs queued a fifth doorbell is dropped. A later doorbell
       is accepted and its job spans both tails, losing a record and a fault
       boundary.
     - medium (lost record)
     - A refused doorbell sets a sticky error, and doorbells are refused
       until software clears it.
     - ``test-top-jobs`` (passes, full queue, clear, ring again,
       count records), ``test-cmd-flow`` (passes).
   * - With the bank taken as word index mod 8, channel group g of each
       pixel sits in bank g. A 64-channel depthwise layer then loads only a
       few banks, and its MAC-active ceiling falls to about 46%, which
       leaves no room for fill and drain within the 2,205 allowed cycles.
     - high (target missed)
     - An XOR bank swizzle inside each region. A PE takes a whole flit or
       one 4-channel half. The stated ceilings include the 56% lane limit.
     - ``test-top-depthwise-perf`` (fails, listed as a known issue).
   * - The pointwise 28x28, 64 to 128 layer does not fit. Input (50,176 B)
       and output (100,352 B) together exceed 128 KiB, so a single resident
       phase cannot exist.
     - high (target undefined)
     - The input stays resident and the output leaves in ping-pong row tiles
       of at most 11 rows, with stores overlapped and next-pass weights
       preloaded (at most 48 bytes per PE per pass).
     - ``test-top-pointwise-perf`` (passes)
   * - Two 64-cycle memory round trips and 72 cycles of the block's own
       latency leave no margin on the 200-cycle doorbell target. The weight
       read waited for validation, and the clusters to wake were unknown
       before the descriptor arrived.
     - medium (target missed)
     - The weight read is issued from the descriptor's first beat, the
       doorbell wakes everything, and the parser reads each beat as it
       lands. The stage budget is 153 cycles, leaving 47.
     - ``test-top-wake`` (209 cycles, missed; its other checks pass) measures the doorbell to the
       first active lane after sleep.
   * - A depthwise mapping with 4 channels per cluster sends channels 0 to 3
       of a pixel through one lane pair and 4 to 7 through another, so no
       packer can write the whole word.
     - high (hang or corruption)
     - Each cluster that feeds post-processing must produce complete
       aligned 8-channel groups for each pixel. The command processor
       rejects other mappings with ``FIELD_OUTPUT_GROUP``.
     - ``test-cmd-rules`` (passes, the rule, with legal and
       rejected channel steps). Depthwise mappings at the top level:
       ``test-top-corners`` (passes),
       ``test-top-depthwise-perf`` (fails, listed as a known issue) and
       ``test-top-rs-random`` (passes).
   * - In INT4 mode two multiplier halves share one activation. In a
       depthwise layer the two filters belong to different channels, so the
       product a[c] x w[c+1] was formed and a[c+1] x w[c+1] never was.
     - high (wrong data)
     - In an INT4 depthwise layer each multiplier takes its own channel's
       nibble and the other half idles.
     - ``test-pe`` (passes, random depthwise layers with INT4 weights).
       At the top level ``test-top-rs-random`` (passes) and
       ``test-top-2x2-rs-random`` (passes) must generate
       depthwise layers, and the covergroup ``cg_rs_kind`` crosses them
       with INT4 weights.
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
     - ``test-cmd-scoreboard`` (passes), ``test-top-host``
       (passes, a store and a younger load of the same memory
       range in one job).
   * - In a multi-pass mapping the feeders start the next pass while a PE
       still works on the current one. The PE takes next-pass activations as
       current data, and next-pass weights overwrite the weights in use.
     - high (wrong data)
     - A pass parity bit in each tag. Next-pass activation flits wait in
       the cluster switch until the target PE has switched pass. Next-pass
       weights go into the free half of the weight scratchpad.
     - ``test-pe`` (passes), ``test-top-random`` (passes,
       multi-pass mappings).
   * - A psum spilled in pass k is reloaded in pass k+1. The reload read of a
       word can reach its bank before the spill write of that word, which
       still waits at another port, and the stale psum is added.
     - high (silent corruption)
     - The spill writer counts, per spill stream and pass, the words the
       buffer has accepted. The reload reader requests a word only after
       the previous pass's write of it is counted.
     - ``test-psum`` (passes of eight psums that race reload against
       spill), ``test-top-fold-corners`` (the same race through the whole
       block under 300 cycles of read latency). The psum checker asserts
       the order per buffer word in every test. Its formal proof
       (``psum_order``, k-induction on the 2x2 psum unit with layers of at
       most three spill words and four passes) passes.
   * - The weight read is issued from the descriptor's first beat, before
       the semaphore wait. When the semaphore guards weights written by
       another agent, the old weights are read.
     - high (wrong data)
     - The ``sem_wait`` flag is in the first beat. When it is set, the weight
       read waits until the wait succeeds.
     - ``test-cmd-flow`` (passes), ``test-top-host``
       (passes, the weights change in memory while the descriptor
       waits, and the new weights are used).
   * - A padded layer runs on a buffer-resident input. Coordinates outside
       the tensor read neighbouring words (the previous row's last pixel,
       or words outside the region) instead of zeros.
     - high (silent corruption)
     - Feeders send zero flits without a buffer read for coordinates outside
       the tensor. The DMA pads tile loads, and the feeders pad
       buffer-resident inputs.
     - ``test-noc`` (passes, feeder padding against an independent
       model of the loop nest), ``test-top-corners`` (passes,
       the right tile of a stride-2 depthwise layer padded by the feeders)
       and ``test-top-depthwise-perf`` (fails, listed as a known issue, padding
       1 on a resident tensor).
   * - An abort while a weight read of the aborted layer waits for staging
       ring space. The read reserves its slots in the cycles between the
       end of the flush and the DMA cancel, the cancel drops its data, and
       the ring waits forever at the first of those slots, so the next job
       hangs with its weights unsent.
     - high (hang)
     - The feeders and the weight parser stay stopped until the cancel, and
       the weight path grants no ring slots while they are stopped. The
       weight path checker asserts it.
     - ``test-top-faults-abort`` (passes, abort while a
       spill drains, followed by a clean job)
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
   * - A route table in which router (0, 0) sends its west input to its
       south output while router (1, 0) reads no north input. The south
       link fills and is never read, and the multicast at router (0, 0)
       stops the feeder after three flits. An input that no link
       or feeder feeds stops the layer too, because its router waits for
       the flit with ``last`` set before it switches tables. Validation
       passed both, so bad input cost a reset.
     - high (hang)
     - Validation refuses with ``FIELD_ROUTE`` every table in which the
       two ends of a link disagree, and every activation table that selects
       an edge input whose feeder program is not enabled, or leaves the edge
       input of an enabled program unselected.
     - ``test-cmd-rules`` (each way of breaking both rules on both
       networks), ``test-top-faults-fields`` (the south link above, then
       a bit-exact job).
   * - Clusters 0 and 4 of one mesh column are chained, cluster 4 spills,
       and both set ``reload_in``. Both read the spilled words of cluster 4,
       so every spilled psum is added twice at the chain end. Validation
       accepted the descriptor, so it gave wrong output data.
     - high (wrong data)
     - Exactly one cluster of a spilling chain may set ``reload_in``, and
       validation refuses any other count with ``FIELD_ROUTE``. The fold
       check counts the reloaders while it walks up from each spilling
       cluster, in the same stage as the rule that a spill is reloaded.
     - ``test-cmd-rules`` (passes, two reloaders in chains of two and
       three clusters, and two legal spilling chains in one column and
       side by side).

Next-layer weight preload
=========================

A later plan added three changes: the next layer's pass-0 weights preloaded
into the free weight half, psum spill and reload streams that follow two
layers at once, and a cluster wake from the descriptor's mapping beat before
its verdict. It was reviewed in the same way. The preload is built, and the
psum overlap was built later from a plan of its own (see `Psum overlap`_).
The early wake is not built, so its rows give the fix that the plan now
carries and name no test.

.. list-table:: Review findings on the preload plan
   :header-rows: 1
   :widths: 34 10 32 24

   * - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - The start half of a preloaded layer is chosen from a flag registered
       from the PE's run state. If the PE takes the next configuration two
       or more cycles after its last product, the flag is low, the layer
       computes pass 0 from the old layer's weights, and pass 1 overwrites
       the preloaded half.
     - high (silent corruption)
     - The start half is the fill half whenever any preload word was taken,
       whatever the run state. An assertion checks that a preloaded layer
       starts computing in the half its preload wrote, and another that a
       layer with no preload starts empty in half 0.
     - ``test-pe`` (passes, random layers, the switch model takes
       every preload it can), ``test-cluster`` (passes) case
       ``preload``, ``test-top-preload-tiles`` (passes).
   * - Every planned preload follows a four-pass tile, so the next layer
       always starts in half 0 and a start half forced to 0 passes every
       test.
     - medium (test gap)
     - Layers of 3, 1, 2, 1, 3 and 2 passes in a row, so that layers start
       in both halves. The test fails unless some layer starts in half 1.
     - ``test-cluster`` (passes) case ``preload``, ``test-pe``
       (passes).
   * - A fully preloaded one-pass layer lets the weight port leave it before
       a PE has finished the layer before it. If the sequencer then reused
       that PE's slot, the port would be on the PE's own slot two layers
       ahead and feed it the wrong layer's weights.
     - high (silent corruption)
     - None needed in the sequencer. It already reuses a slot only once
       every PE has issued its last product there, so a PE always runs on a
       slot that it owes. The switch treats a PE as one layer behind the
       port only when the PE's pending bit is set in the port's slot. Both
       rules are stated in the specification, and the switch checker
       asserts that an active PE owes its slot.
     - ``test-cluster`` (passes) cases ``preload`` (one-pass layers
       after three-pass layers) and ``random``, ``test-top-preload-stall``
       (passes, one-pass layers preloaded while the layer
       ahead waits for memory). The layer-change model has not been rerun
       with the preload.
   * - Overlapped psum layers. A reload stream moves to the next layer while
       its last read of the current one is in flight, and the returning pair
       takes the next layer's parity and loses its end marker. The output
       stage waits for it forever.
     - high (hang)
     - The parity and the end flag are stored with each read when it is
       issued.
     - ``test-psum`` (passes, parity and end marker of every reload
       pair checked against the model, with layers overlapping).
   * - Overlapped psum layers. A reload stream leaves its layer while its
       last read still waits for a bank, so the done pulse releases the
       spill region too early.
     - medium (ordering)
     - Each request queue counts the requests of each entry that it still
       holds, and a layer is reported only when its count is zero.
     - ``test-psum`` (passes, each done pulse is checked against the
       accepted reads of its own layer).
   * - Overlapped psum layers gain nothing when two layers share one spill
       region, because the scoreboard holds the region until the done pulse.
     - low (performance)
     - The specification states that the overlap needs spill regions that
       do not overlap.
     - ``test-psum`` (passes, a layer on the region of the layer
       before it is held until that layer's done pulse).
   * - The planned memory stall in the middle of a tile cannot stall the
       feeders of a resident input, and a correct design preloads only in
       the last pass, so the check would fail against correct RTL.
     - medium (test gap)
     - The stall is to be placed in the last pass and produced at the
       feeders.
     - Not built. The cluster case ``preload`` holds the next layer's
       weights instead, which cuts two preloads short.
       ``test-top-preload-stall`` (passes) holds a
       layer's input load and its store in memory, not its feeders.
   * - Early wake. The enables of a refused descriptor's clusters were to
       fall 17 cycles after the verdict, but the fault flush that follows
       keeps them on.
     - medium (test gap)
     - The check is to run from the later of the verdict and the end of the
       flush.
     - Not built.
   * - Early wake. A fetch fault or flush during decode leaves the wake
       level set with no verdict, so the clusters never gate. Unused region
       words decode as bank 0 and wake it.
     - high (power)
     - The level is to clear on a flush and a fetch fault, and each region
       is to be masked by its section flag.
     - Not built.
   * - Waking the clusters in the cycle after a doorbell gains nothing,
       because the wake lapses before the first descriptor beat arrives,
       and it wakes the block on refused doorbells.
     - low (energy)
     - The RTL is kept. The specification now gives the third cycle after
       the accepted write, and only an accepted doorbell wakes the block.
     - ``test-top-wake`` (209 cycles, missed; its other checks pass) and ``test-top-idle``
       (passes).
   * - The abort case with a preload was to go into a test that already
       hangs after an abort in a spill drain, so its verdict could not be
       told apart.
     - medium (test gap)
     - The flush with preloaded words is tested in the cluster testbench on
       its own. No top-level abort case was added.
     - ``test-cluster-folds`` (passes) case
       ``preload_flush``.
   * - The expected pointwise gain used older figures. The result is about
       16,630 to 16,650 cycles from doorbell to interrupt, 70 to 110 cycles
       inside the 16,725 limit, not 75.5%.
     - low (performance)
     - Only the measured figure counts, and the breakdown must be measured
       again rather than adjusted.
     - ``test-top-pointwise-perf`` (passes).

Psum overlap
============

The psum spill and reload unit was changed to hold two layers, so that the
next layer spills and reloads while the last one drains. Its plan was
reviewed in the same way before the RTL was written.

.. list-table:: Review findings on the psum overlap plan
   :header-rows: 1
   :widths: 34 10 32 24

   * - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - A layer without reloads is taken behind a layer whose reads still
       run. Its done was to fire in the second cycle after its load if it
       was then the oldest unreported layer, which it is not, so it is never
       reported and the command processor waits forever.
     - high (hang)
     - The done rule is a level. The oldest unreported entry is reported
       once it is two cycles old, or once its reads are accepted if it
       reloads.
     - ``test-psum`` (passes, a layer that does not spill right after
       a spilling layer, reported after it).
   * - The reported flag of an entry is never cleared. The entry's next
       layer is then either never reported (hang) or freed without a
       report, which charges every later report to the wrong layer and
       releases a spill region early.
     - high (hang or wrong data)
     - The flag is cleared when the entry is freed. The checker asserts
       that an entry is freed only after its report, and that every report
       is for the oldest unreported entry.
     - ``test-psum`` (passes, 20 layers through the two entries, with
       the checker).
   * - The reload stream's issued-read count had no clear point once the
       common layer start was gone. Counted across layers, the first read of
       the next layer is issued before its spill write. Cleared at the load
       of an entry, a stream still on the other entry loses its count.
     - high (wrong data)
     - The count and the walk counters are cleared when the stream starts a
       layer. The checker asserts a zero count after each start.
     - ``test-psum`` (passes, every reloaded value checked against the
       model).
   * - A stream's last read loses the row arbitration for a cycle. If its
       walk already counted as ended, the layer was reported before the read
       was accepted, or the read took the next layer's region and parity.
     - high (wrong data)
     - A walk ends only in the cycle after its last request enters the
       request queue, and each request takes its entry, region and parity
       from the stream's layer in that cycle.
     - ``test-psum`` (passes, each done pulse is checked against the
       accepted reads of its own layer).
   * - One request count per row and entry would count both request queues
       of a row, reach 4 and wrap to 0 in two bits, and report a layer
       early.
     - high (wrong data)
     - One count per request queue and entry. The checker bounds the two
       counts of one queue at 2.
     - ``test-psum`` (passes, with the checker).
   * - The plan claimed that a younger entry can never drain before an
       older one. A stream whose last read of the older layer waits at a
       bank passes at once through a younger layer that does not enable it.
     - low (text)
     - The claim was removed. Report and release order rest on the two
       order pointers alone.
     - The checker asserts the report order in every ``test-psum`` run
       (passes).
   * - The spill parity check, if made on every waiting head pair, fails on
       a pair of a layer whose configuration still waits at the full port.
     - low (false failure)
     - The parity is compared only when the walk takes the pair, against
       the layer being walked.
     - ``test-psum`` (passes, the cluster models run ahead to a layer
       whose configuration has not been taken).
   * - The specification still said that the unit works on one layer at a
       time and keeps a shadow, and gave the done of a layer without reloads
       as the time it becomes active.
     - low (text)
     - `Layers and completion` and `Layer and pass parity` were rewritten,
       with the rule on spill regions in the spill section.
     - None needed.
   * - No test offered a configuration in the first cycle after a reset or
       a flush with two layers open.
     - low (test gap)
     - Both cases were added. A configuration offered in the first cycle
       after a flush must be taken in that cycle. After a reset the port
       stays closed for that first cycle, because no port accepts a
       transfer while its unit is in reset, and takes the configuration in
       the next.
     - ``test-psum`` (flush and reset each with two configurations open).
   * - The plan's flush list left out the walks and stream counters, so a
       walk that survived a flush would never start the next layer (hang).
       Whether the command processor withdraws an offer at a flush was not
       stated.
     - medium (hang)
     - A flush stops every walk and clears every count, order pointer and
       pending report, and a walk loads its counters again at each start.
       The command processor clears its offer at a flush, so no aborted
       layer is taken after it.
     - ``test-psum`` (flush and reset in mid-layer, then every later layer
       checked).
   * - A feeder keeps the window rows that the next pass reads again. If
       the start of the next layer cleared the row buffer while reused
       entries of the old layer still waited in the issue queue, they would
       wait forever, or read the new layer's rows.
     - high (hang, wrong data)
     - The row buffer is cleared only at a flush and at reset. A layer
       starts only after its predecessor's last entry has left the read
       latency line, and a finished layer leaves the buffer empty, which
       the feeder checker asserts at every start.
     - ``test-noc`` (back-to-back layers that switch between reusing and
       plain programs, under backpressure and source stops).
   * - A program with ``count1 = count2 = 256`` and one reusable row. A
       low-byte product of the counts wraps to 0, passes the 128-word
       limit, and the feeder hangs when the 129th kept word finds no slot.
     - high (hang)
     - The plane size is taken only when both counts are below 256, and
       the limit is checked against the full product.
     - ``test-noc`` (a program of 256 columns whose low-byte product is
       0 reuses nothing).
   * - The parameter reads of post-processing were left out of the cycle
       budget of the depthwise layer, and the feeder banks were claimed to
       be free of conflicts although eight feeders share four banks.
     - medium (target)
     - The input is placed on banks 0 to 3 and the output on banks 4 to 7,
       so feeder reads never meet packer writes, and the budget is stated
       as a floor. The test prints the parameter reads, each bank's busy
       and conflict cycles, the feeder stalls and the output-stage
       occupancy, from which the placement of the parameters is to be
       chosen.
     - ``test-top-depthwise-perf``, not yet run with the row buffer.
   * - A stride-2 depthwise layer of odd width with padding at a tile edge
       was thought not to reach the row buffer.
     - low
     - None needed. The corner layer is 15 rows high, so each tile runs two
       passes and reuses one row, and the right tile is padded by the
       feeders.
     - ``test-top-corners``, and ``test-noc`` (a 15-wide stride-2 window
       padded at both edges).
   * - A compute start comes in the same cycle as the copy of its layer into
       a one-entry feeder hold, which then waits forever for a second start,
       and the job hangs.
     - high (hang)
     - Compute starts are counted, and the oldest queued layer goes to the
       feeders while the count is above zero, wherever the layer was when
       its start came.
     - ``test-cmd-flow`` (passes) holds the feeders and releases them from
       three cycles before to three after each compute start that meets a
       copy or a take. Twice in these jobs a layer starts in the cycle in
       which it is copied into the queue, after waiting for a free entry,
       and the testbench checks that this happens at least once. The configuration
       checker compares each compute start's slot with the queue. Its cover
       point ``c_handover_in_copy`` is a start in the cycle just after a
       commit, where only an older layer can start. A chained-layer sweep
       of the same test hits it.
   * - A younger layer with no loads passes the scoreboard long before an
       older layer whose input is still loading, and the feeders run the
       older layer's program on a half-written tile.
     - high (wrong data)
     - Compute starts follow descriptor order (stated, and asserted in the
       phase checker). Transfer-only descriptors do not take part.
     - ``test-top-flow-order`` (passes) holds the older layer's input in
       memory for 1,500 cycles and checks that no feeder read comes before
       it lands, with bit-exact outputs and the flit scoreboard.
   * - With one feeder entry, the validation of a third layer still waits for
       the first layer's compute start, so short layers leave the feeders
       idle.
     - medium (rate)
     - Two feeder entries and one post-processing entry. The bounds that
       remain (routers, a spilling psum layer, four descriptor slots) are
       stated.
     - ``test-cmd-flow`` (passes) checks that three layers are validated
       while the feeders are held. ``test-top-modes`` prints
       compute-start gaps and feeder idle cycles per switch, and it passes
       since descriptors leave their slots for tail entries once their
       layers have drained. ``test-top-2x2-modes`` (passes) overlaps at
       every switch.
   * - The specification said that every in-flight descriptor is in a
       different phase, and that configuration goes straight into each
       unit's shadow.
     - low (text)
     - Phases and ordering describes the queues, the count of compute
       starts, the order rule and the remaining bounds.
     - None needed.
   * - A commit of a descriptor without compute would get a queue entry, so
       a later compute start would send the wrong layer.
     - high (hang)
     - None needed in the design, because only a legal compute descriptor
       commits. The checker asserts that every compute start matches the
       oldest queued layer.
     - ``test-cmd-flow`` (passes) runs a transfer-only descriptor between
       layers with the queue full.
   * - The wide data enables of the queue depended on the feeders' and
       post-processing's ready in the same cycle.
     - medium (timing)
     - A two-entry circular queue with read and write pointers. A copy
       lands only in an entry that was empty at the start of the cycle, and
       the post entry likewise, so every enable comes from flops.
     - ``test-cmd-flow`` (passes) takes and copies in one cycle, which the
       checker's cover point marks. Synthesis timing was not run.
   * - Three short layers could put flits of two layers of one parity into
       one router.
     - medium
     - None needed in the design. A router forwards only from inputs that
       its active table uses and that have not passed the active layer's
       last flit, which Phases and ordering now states.
     - No directed test of a backpressured router input. ``test-top-modes``
       and ``test-top-random`` (passes) run short layers back to back
       with the flit scoreboard.
   * - The mode test measured compute-start gaps, which say nothing about
       feeder idle time.
     - medium (test)
     - ``test-top-modes`` also prints the feeder idle cycles of each switch.
     - ``test-top-modes`` (passes).
   * - A layer with no loads could reach the feeders later than before.
     - low
     - None needed. A compute start comes at least five cycles after the
       verdict and the queue entry is valid two cycles after it, so the
       feeder port's valid rises one cycle after the compute start, as
       before.
     - ``test-top-wake`` (209 cycles, missed; its other checks pass).
   * - The flop budget counted reserved bits and left out the muxes.
     - low (text)
     - About 4,350 flops remain once synthesis removes the unread reserved
       bits, plus about 600 um2 of muxes.
     - None.
   * - Merged with the other units, a cluster that the middle one of three
       layers leaves out published the third layer while its activation
       port still sent the first layer's last flits to other PEs. A PE that
       had finished the first layer was then on the third, of the same
       parity, and the switch checker matched the first layer's flit
       against that PE's identifiers and reported a missed multicast
       (``test-top-2x2-rs-random`` seed 1, cluster 2 PE 0, cycle 8,368).
     - high (false failure)
     - None needed in the design, because the switch delivers by the
       port's own layer. The checker's activation lockstep and take rules
       must also require that the PE runs the port's layer, as its weight
       rules already do. Phases and ordering states the case.
     - ``test-top-2x2-rs-random``, ``test-top-rs-random`` and
       ``test-top-folds-random`` (passes with that checker change applied
       in the working tree, which this change does not carry).

Buffer ECC
==========

The plan for the global buffer's SECDED code, its clear after reset and its
injection register was reviewed in the same way before the RTL was
written. The fixes are part of the block specification (Error correction,
Clear after reset, Injection and Power). The ECC tests were written from
the specification alone, without reading the RTL.

.. list-table:: Review findings on the buffer ECC plan
   :header-rows: 1
   :widths: 34 10 32 24

   * - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - E1. A job that uses one bank is rung right after reset. The other
       banks have no region in flight, so they sleep during the clear, and
       their rows keep check bits that were never written. A later read of
       such a row reports an error that no write caused.
     - high (false errors, faults)
     - Each bank is held awake until its clear has finished, and its 16
       idle cycles count from then.
     - ``test-top-2x2-ecc-review`` (passes) rings a one-bank job during
       the clear, checks that every bank stays awake through the clear,
       and stores every row of every bank, which must read zero or the
       last word written, with no error.
   * - E2. A double-bit word is read by a parameter prefetch that is
       cancelled when post-processing releases its layer, or for a store
       slot that a fault cancelled. The error is charged by layer parity,
       which by then may belong to a younger, healthy job, and that job
       faults.
     - high (a healthy job faults)
     - Only live reads fault: a feeder or reload read of a layer not
       flushed, a residual or parameter read of a layer that
       post-processing has not released, and a store read of a slot that
       was not cancelled. Other reads update the capture and the interrupt
       cause only.
     - ``test-top-2x2-ecc-review`` (passes) breaks the unread output
       words of a store after an abort. The job must end with the abort's
       record alone, and no cancelled store slot may read the buffer.
       ``test-top-2x2-ecc-prefetch`` (fails, listed as a known issue)
       breaks the parameter words of a layer once it has written its last
       output word, but post-processing read none of them after that, so
       the cancelled prefetch is not reached at the top level.
       ``test-post`` flags every word of a prefetch that the release
       cancels, which must stay silent, and ``test-dma`` flags a word read
       for a store that is then cancelled (both pass).
   * - E3. The injection register is armed in the first cycle after reset.
       The clear's first write to that bank takes the injection, and the
       error never reaches the word that software meant to break.
     - medium (test feature lost)
     - Clear writes never take an armed injection. It waits for the first
       port write to its bank.
     - ``test-top-2x2-ecc-review`` (passes) arms the
       injection in the first cycle after reset, checks that it is still
       armed after the clear, and that the first word loaded into the bank
       holds the flipped bit and is corrected when it is read.
   * - E4. A double-bit word read by a live store is written to memory as
       data before the fault stops the store.
     - high (silent corruption in memory)
     - The flagged word's beat is sent with its strobes low, and so is
       every later beat of the same burst.
     - ``test-top-2x2-ecc-double`` (passes) breaks an
       output word in the middle of a store burst and checks that no
       strobe is set from that word to the end of its burst and that
       memory keeps its poison there.
   * - E5. An encoder placed before the bank write needs the bank's grant,
       which arrives late in the cycle, or delays the write by a cycle,
       which changes the write timing that the requesters rely on.
     - medium (timing)
     - The check bits are encoded after arbitration in the write cycle, or
       once per requester port from its registered request. The write is
       never delayed.
     - No simulation test. The encoder sits after arbitration, and the
       buffer's unit layout (``make pnr-unit-gbuf``) meets setup by 58.5 ps
       at the slow corner. The full synthesis has not been run on this
       RTL.

Wake latency
============

The change that reads a descriptor in four streams as its beats land and
wakes the clusters and banks of the descriptor in decode was reviewed in
the same way before its RTL was written. The reviewer had the requirements,
the specification and the plan.

.. list-table:: Review findings on the wake plan
   :header-rows: 1
   :widths: 34 10 32 24

   * - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - The verdict can come before the last beats of the ring read, which
       no stream reads, have been answered. A read error on them would then
       arrive after phases with effects had started.
     - high (rule broken)
     - None needed in the decoder. A slot leaves its fetch phase only with
       a legal verdict and the ring read's answer, so no load, compute,
       store or semaphore write starts before a read error is known. The
       commit only fills shadows, which the fault flush clears. The
       specification now states the rule under Validation.
     - ``test-top-faults`` (passes) has read errors among
       outstanding reads. No test holds the last beats of a ring read and
       then returns an error.
   * - Reading the layer stream before beat 0 would load the capture while
       a committed layer still waits there, or hold transfer-only
       descriptors behind the capture.
     - high (wrong data)
     - The decoder starts a descriptor only after beat 0 has landed and,
       for a compute or weights descriptor, only once the capture is free,
       as before. A transfer-only descriptor never loads the capture. The
       decoder's checker asserts that no beat is captured while the
       capture holds a layer.
     - ``test-cmd-rules`` (passes), ``test-top-random``
       (passes), ``test-top-2x2-random`` (passes).
   * - The saving depends on the landing order. With the layer burst last,
       the programs and routes still follow it through one read port, and
       the verdict is no earlier than with the old decoder.
     - medium (target missed)
     - Partly fixed. The feeder programs wait only for the layer and
       mapping beats (16 to 27), not for the placements. The route check
       still needs every program's enable and the listeners from the
       placements, so the route tables follow both. Splitting the route
       check and a second store read port were not built.
     - ``test-cmd-rules`` (passes) lands the bursts in order,
       reversed, routes and programs first and interleaved.
       ``test-top-wake`` (209 cycles, missed) measures seed 1 only.
   * - The wake target's result depends on a return order that the
       specification did not state. With burst 0 last the weight read
       starts late and no decoder meets 200 cycles.
     - medium (target fragile)
     - The target's row now states the memory model's interleaving and the
       seed. The target is unchanged.
     - ``test-top-wake`` (209 cycles, missed). The burst-0-last order is not
       measured.
   * - The early wake saves about 2 cycles, which the plan did not count,
       and it breaks the unused-cluster rule as the specification worded
       it when two jobs are queued.
     - low (cost and clarity)
     - Counted. In the measured run the banks are awake 30 cycles before
       the first feeder read and the clusters take their configuration one
       cycle after the verdict instead of two, and the first lane follows
       the verdict by 32 cycles instead of 33. The Power section now lists the early wake among the
       conditions and among the exceptions to the unused-cluster rule.
     - ``test-top-wake`` (209 cycles, missed), ``test-top-idle-unused``
       (passes).
   * - Taking the head fields from the DMA's beat register adds a path
       with a 41-bit add across a unit boundary.
     - low (timing)
     - That step was dropped, so the weight read leaves as before.
     - None needed.
   * - Under the descriptor slot rework, a slot can be the head while older
       drained descriptors still store, so "oldest in flight" no longer
       means that no validated layer is unretired.
     - low (clarity)
     - With the slot tracker of this revision the head slot is the oldest
       unretired descriptor. The early wake is armed by the decode slot
       being the head slot, and the rework must extend that to its older
       descriptors.
     - Not tested on the rework.
   * - A late fetch error can arrive after the descriptor has handed its
       slot on under the slot rework.
     - high (wrong charge)
     - As the first row, the slot leaves its fetch phase only with the
       ring read's answer, so it cannot hand on before it.
     - As the first row.
   * - The slot rework brings more descriptors to decode while the capture
       holds a layer.
     - medium (wrong data)
     - As the second row, the decoder's start rule is unchanged.
     - As the second row.

Descriptor tails
================

The change that frees a descriptor slot when its layer has drained, and
keeps the store, the semaphore write, the record and the fault in a tail
entry (Phases and ordering), was reviewed in the same way before its RTL
was written. The reviewer had the requirements, the specification and the
plan. The top-level tests named ``test-top-cmd-*`` were written from the
specification alone and run in ``make test``.

.. list-table:: Review findings, descriptor tails
   :header-rows: 1
   :widths: 34 10 32 24

   * - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - An abort, a buffer error or a read error charged to the oldest slot
       in the cycle in which it moves into its tail entry is lost, or is
       left in the slot for the next descriptor fetched into it.
     - high (rule broken)
     - The tail entry takes the slot's fault of that cycle with the
       descriptor. The interface's table of requests that meet names the
       case.
     - The phase checker asserts in every simulation that a fault set in
       the cycle of the move reaches the tail entry. ``test-top-cmd-younger-abort``
       aborts while an older store is outstanding (passes). No test sweeps the abort across the cycle of the move.
   * - A fault of job A after job B has run a load-free first layer
       reruns job B on an input that job B's second layer has
       overwritten.
     - high (wrong data)
     - Not reachable: the next job is not fetched until the previous
       job's last descriptor has retired. The specification now says so,
       in place of the weaker rule on the first descriptor's loads.
     - ``test-top-cmd-drain-doorbell`` rings a doorbell while the last
       layer of a job drains and stores (passes).
   * - A buffer error that a unit reports a few cycles after its layer
       end arrives after the slot has moved, and is dropped or charged to
       the next descriptor in the slot.
     - medium
     - The error owner follows its descriptor into the tail entry and is
       dropped only at the retire, so a late report charges the tail
       entry.
     - ``test-cmd-flow`` (passes) sends feeder and psum reports two and
       three cycles after the layer end and checks the fault records. The
       error owner checker, run in that test, models owners in tail
       entries.
   * - A store region held in a tail entry is left out of the banks that
       must stay awake, so a bank sleeps under an unfinished store.
     - medium
     - The tail entries' store regions are part of the bank hold and of
       the scoreboard's busy, and tail entries count for the idle status,
       the abort target and the fault order.
     - ``test-cmd-scoreboard`` (passes) checks the bank hold against its
       model with tail stores. No power test puts a bank under a tail
       store.
   * - The ordering model and the proof are left until after the change.
     - medium
     - The proof was extended with the move into tail entries and closes
       at depth 4. The Murphi model follows descriptors in program order
       and has no slots, and the move changes no ordering rule, so it was
       not extended (``model/README.rst``).
     - Scoreboard proof of ``make formal``, run alone with
       ``dv/formal/run.sh scoreboard`` (passes, 15 s).
   * - One pending bit cannot hold both the store's region (released at
       its last buffer read) and its memory range (released at its last
       write response).
     - medium
     - The design already releases both at the store's last write
       response, which is safe for both, and the tail entry keeps that.
       The release table of the specification is corrected.
     - ``test-cmd-scoreboard`` (passes).
   * - The load query against a tail entry must meet both the store's
       region and its memory range, and a compute query its output and
       spill regions.
     - low
     - The specification lists the three checks.
     - ``test-cmd-scoreboard`` (passes), ``make formal`` scoreboard proof
       (passes).
   * - The plan's expected effect named the wrong gate for the
       validation of layer 4.
     - low
     - The specification lists the gates: layer n-2 drained and moved
       into its tail entry, and layer n-6 retired.
     - ``test-top-modes`` and ``test-top-2x2-modes`` (results in the
       README's known issues and the test plan).
   * - Sentences of the specification that depend on four descriptors in
       flight, including the size of the DMA's weight queue.
     - low
     - Changed: the phases, the validation gates, the memory writer, the
       read order (``DESC_SLOTS``) and the release table.
     - Review of the text.
   * - The index after a fault sequence is ambiguous.
     - low
     - Both heads restart at the fetch count of the next job's first
       descriptor, modulo four.
     - ``test-top-faults`` and ``test-top-faults-abort`` run jobs after
       faults.
   * - A tail entry freed and taken in one cycle is undefined.
     - low
     - A slot moves only into a tail entry that is free in the state of
       that cycle, so a retired entry is taken a cycle later at the
       earliest.
     - The phase checker asserts that the move finds the tail entry free.
   * - Tail entries hold more than they need.
     - low
     - The tail entry keeps bits 7:0 of the high detail word only, and no
       extra memory is used for the store transfer. The semaphore signal
       address and value stay in flops (README known issues).
     - None.

Depthwise write path
====================

The depthwise layer was limited by the four post-processing write ports,
which kept asking for the same output bank while another idled. The plan
had two changes. Change A queues each write port's words per bank and gives
each row a bank of its own in every cycle (see Write ports in the block
specification). Change B would have given the post-processing configuration
a first parameter block per cluster, so that the parameter fill starts
before the first pair arrives. Both were reviewed in the same way before
the RTL was written. Change A is built with the review's fixes. Change B is
not built, so its rows give the fix that the plan now carries and name no
test.

.. list-table:: Review findings on the depthwise write path plan
   :header-rows: 1
   :widths: 34 10 32 24

   * - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - H1. The early parameter fill of Change B starts when post-processing
       takes the layer's configuration. The configuration can be taken
       while the layer before still computes and before the layer's
       parameters have been loaded into the buffer, so the fill reads stale
       words and the layer computes with them.
     - high (silent corruption)
     - Change B is not built. Its fix starts the fill at the layer's
       compute start, after the parameter load that the hazard scoreboard
       orders before it.
     - None, because the change is not built.
   * - H2. Change B fills one half of the parameter double buffer for the
       next layer's first block. A pointwise tile chain runs the same block
       in consecutive layers, so the fill can overwrite a half that the
       running layer still reads, or wait for a half that is never freed,
       and hang.
     - high (wrong data, hang)
     - Change B is not built. Its fix tags each half with its layer and
       block and reserves a half before the read for it is issued, so a
       fill never takes a half in use.
     - None, because the change is not built.
   * - M1. A port that never offers the same word twice moves a refused
       word behind the others. A lone word whose bank is owned by another
       row in every cycle of its turn can then wait without bound, and the
       layer never ends.
     - medium (hang)
     - A refused request is offered again, unchanged, in every following
       cycle until the buffer takes it. The bank arbiters are round-robin
       and decide afresh in every cycle, so a request held at an awake bank
       is refused at most P - 1 times in a row, P being the number of
       buffer ports. The buffer's checker asserts that bound for every
       port, and the post-processing checker that a refused write is held
       unchanged.
     - The buffer's bound and the held-request check ran in
       ``test-top-2x2-ecc-double``, ``-ecc-review``, ``-1x1`` and
       ``-modes`` (pass) on this revision, and in ``test-top-random``,
       ``-tiny``, ``-pool``, ``-faults-abort``, ``-pointwise-perf``,
       ``-conv-access``, ``-depthwise-perf``, ``test-top-2x2-random`` and
       ``-ecc-single`` (pass, but for the depthwise figure) on the first
       version of the queues and again in ``make test`` on this revision.
       No test holds a lone word on purpose.
   * - M2. Once the write ports stop limiting, the input banks' floor of
       1,740 cycles plus the fill and the drain come to about 1,950 cycles,
       so the layer meets 2,205 cycles only with little margin.
     - medium (target)
     - None in the design. The measured figure and its table are in the
       specification, so that the margin can be read from them.
     - ``test-top-depthwise-perf`` (fails, listed as a known
       issue) measured 2,742 cycles on the first version of the queues
       and 2,716 on this revision.
   * - M3. Words wait longer in the queues than in the old two-entry slot.
       An abort that flushes post-processing could leave a queued word that
       is written, or reported as accepted, once the next job has taken the
       same layer parity, so the next job's layer ends early or its region
       takes a stale word.
     - medium (wrong data)
     - A flush empties every bank queue and the request register in its
       cycle, and no write is offered during it. The write port's checker
       asserts that nothing is left a cycle after a flush. Words carry only
       their layer parity, and the buffer forms the check bits at the bank
       write, so no error is charged for a write.
     - ``test-post`` (passes) flushes under traffic with the
       buffer ready random. ``test-top-faults-abort`` and
       ``test-top-2x2-ecc-single`` (pass) ran on the first version of the
       queues and in ``make test`` on this revision, and
       ``test-top-2x2-ecc-review`` (passes) on this revision.
   * - M4. The parameter predictor, and the demand fill of Change B, could
       read a block past the layer's last channel, which can lie outside
       the parameter region and read another region's words, or an
       uncorrectable word that faults the job.
     - medium (false fault)
     - The predictor stops at the layer's last block (``out_channels``),
       and a demand fill reads only a block that a pair names. The
       post-processing checker now asserts that every read lies inside its
       region. Change B is not built.
     - ``test-post`` (passes) and every top-level test named in M1
       run with the read check.
   * - M5. The plan named no test of the bank queues and no change to the
       specification.
     - medium (test gap)
     - The specification describes the write ports, the slot bank and the
       wait bound. A bound checker holds a model of every bank queue, and
       the depthwise test prints the write-port table again.
     - ``test-post`` (passes). ``test-top-depthwise-perf`` prints
       the write-port table.
   * - L1. The plan did not say how the parameter reads, the residual reads
       and the writes share the buffer ports.
     - low (specification gap)
     - Writes have their own port. The parameter fills and residual reads
       of a row share its read port in round-robin order, which is kept.
     - No test. The order was not changed.
   * - L2. The plan did not say how the queues are reset or how their
       levels are kept.
     - low (specification gap)
     - Each bank queue is a two-entry queue with a flag per entry and one
       read and one write pointer, all reset asynchronously and cleared by
       a flush. The checker asserts no push into a full queue, no pop from
       an empty one, and the order of every queue against its model.
     - ``test-post`` (passes), with output regions of one to eight
       banks and a random buffer ready.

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


Record order and fetch errors
=============================

Two changes to the command processor were reviewed in the same way before
their RTL was written. Change A makes a store or semaphore write wait until
every older record has been written and answered, so that no younger write
leaves while a record waits for room in the completion queue. Change B
charges an error on a descriptor's ring read as the read fault, instead of
an illegal verdict computed from the errored data. The reviewer had the
requirements, the specification and the plan. The tests named below are
cases of ``test-cmd-flow``, and the record-order, ring-read and
weight-read cases among them failed on the RTL before the changes. On this
revision the command processor's unit tests, ``make lint`` and the 2x2
top-level tests ``test-top-2x2-1x1``, ``test-top-2x2-faults-fields`` and
``test-top-2x2-random`` pass, and so does the whole of ``make test`` with
the top-level tests of both faults.

.. list-table:: Review findings, record order and fetch errors
   :header-rows: 1
   :widths: 34 10 32 24

   * - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - With a full completion queue, two descriptors without memory writes
       retire and fill both entries of the record writer. An abort or a
       ring read error of the next job's descriptor then needs a third
       entry for its fault record, and the record writer, held for the
       whole fault sequence, never frees one.
     - high (hang)
     - The record step of the fault sequence waits for a free entry, and
       the record writer is no longer held in that step. Once you free
       completion queue entries, the held records are written and the
       fault record follows them. The hang was present before the change.
     - "abort behind two held records" and "ring read error behind two
       held records" (pass). Before the fix the first hung until the
       watchdog.
   * - With a full completion queue, a store waits behind an older record,
       and a younger illegal descriptor waits for the store. If the record
       writer were held from the fault on, nothing would move. If it were
       released up to the drain, a record could start in the cycle of the
       drain's check.
     - high (hang)
     - No loop forms. The record writer is held only while the fault
       sequence runs, and the sequence starts only once the faulted
       descriptor is the oldest. The held record is written once you free
       an entry, then the store, then the fault sequence. A record started
       in the cycle in which the sequence starts is waited for before the
       cancel, and the flush does not reach the DMA. The specification now
       says that a full queue can hold the sequence. No progress property
       was added, because the command processor has no formal proof.
     - "store behind a held record, with a younger illegal descriptor"
       (passes). The phase checker asserts that no store or semaphore
       write is requested while a record waits.
   * - An illegal verdict that comes after the OKAY answer of the ring
       read, or in the same cycle, never faults the slot, and the job
       hangs.
     - high (hang)
     - The slot takes the illegal fault in the cycle in which it has both
       its verdict and an OKAY answer, whichever comes last. The slot
       checker asserts that a slot with both that is not legal is faulted
       or blocked.
     - "illegal verdicts before, with and after the answer" (passes), with
       22 verdicts before the answer, 1 in its cycle and 1 after it, each
       recorded with its field.
   * - An illegal verdict that waits for its answer when an older
       descriptor faults stays in the slot and faults the next legal
       descriptor fetched into it.
     - high (wrong record)
     - The held fault is cleared at reset, by the fault sequence and when
       the slot takes a new descriptor. The slot checker asserts that a
       held fault exists only in the fetch phase, before the slot has both
       its verdict and its answer.
     - "illegal verdict waiting for its answer when an older store fails"
       (passes). The next job of four descriptors completes.
   * - The early weight read can leave from the garbage of an errored
       beat 0, and its error, answered before the ring read, becomes the
       slot's fault with the garbage address. Waiting for the ring read's
       answer instead would miss the doorbell-to-first-MAC target.
     - high (wrong record)
     - A weight read error that comes before the slot has its verdict and
       an OKAY answer is held like an illegal verdict. A ring read error
       replaces it, and an illegal verdict wins over it. The early weight
       read is kept. It can still be issued from an errored beat 0,
       because the descriptor beats from the DMA carry no response, and its
       data is then dropped.
     - "legal layer with SLVERR on the ring read and the weight read",
       "illegal layer answered OKAY with SLVERR on the weight read" and
       "legal layer answered OKAY with SLVERR on the weight read" (pass).
       The garbage of the burst cases fails the magic check, so it issues
       no weight read.
   * - The cost of change A is not limited to descriptors that set
       ``record``, because every job's last descriptor writes a record too.
     - low (cost)
     - None in the design. A store or semaphore write waits one record
       round trip behind every older record, explicit or at the end of a
       job, and without bound while the queue is full. Targets measured
       with tensors resident in the buffer are not affected.
     - "stores and signals behind records with late write responses"
       (passes). With 300-cycle write responses each store leaves 10
       cycles after the older record's response.

Registered flush mask
=====================

The feeders and post-processing mask their buffer request valids during a
fault flush. The change moves that mask off the command processor's fault
state. The command processor drives an early flush (``cmd_flush_next``) one
cycle ahead of the flush, each of the two units loads it into registers of
its own, and the request valids are masked with those registers, so every
request reaches the buffer from registers of its own unit (see Requesters
and arbitration in the block specification). The psum unit clears its
request queues at the flush, and the DMA takes no flush, so neither masks a
request and neither needs a copy. The plan was reviewed in the same way
before its RTL was written. The reviewer found no fault in it and asked for
one rule to be settled, which is the row below.

.. list-table:: Review findings, registered flush mask
   :header-rows: 1
   :widths: 34 10 32 24

   * - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - The early flush is decoded from the fault sequence's state and
       count, so it leads the flush only while the stop and flush steps
       run for fixed counts. If an input (a second fault, an abort, a write
       response or a reset of the count) could lengthen or cut either step,
       a unit's copy would differ from the flush for a cycle and let a
       request through in a flush cycle or hold one back after it. A unit
       testbench that drives only ``cmd_flush`` leaves the copies low.
     - low (rule to settle)
     - None needed in the fault sequence: the stop step lasts three cycles
       and the flush 32 (``FLUSH_CYCLES``) whatever the inputs do, and the
       fault state and the copies are reset by the same synchronized
       reset. The command processor's port checker asserts that the flush
       equals the early flush of the cycle before and that both are low in
       reset, and the feeder and post-processing checkers assert that every
       copy equals the flush. The testbenches of both units drive the early
       flush a cycle ahead of each flush.
     - ``test-cmd-units`` compares the two in every cycle of its fault
       cases. ``test-cmd``, ``test-noc``, ``test-post``,
       ``test-top-2x2-faults-fields``, ``test-top-2x2-1x1``,
       ``test-top-2x2-random``, ``test-top-2x2-ecc-double``,
       ``test-top-faults`` and ``test-top-faults-abort`` run with the
       assertions (pass).


Block port stages
=================

The block's own ports are timed from the clock at the port, while the
registers behind them see the clock several hundred picoseconds later, so
the layout pads every input path for hold. Two port stages were changed so
that every input reaches registers through at most two gates and a small
fan-out. The register port samples its requests into registers and raises
its readies from them, one cycle after each valid, with the register
writes, pulses and responses at the accept edge as before. The AXI4
manager's address and write data channels leave through two-entry pointer
buffers, whose port ready moves only a pointer and the entry flags, and its
read data and write responses are loaded whenever the block is ready, with
the valid in a register of its own. The reviewer had the requirements, the
port chapters of the interface specification and the plan, and reviewed it
after the RTL had been written, before the layouts that it serves were run
again.

.. list-table:: Review findings, block port stages
   :header-rows: 1
   :widths: 34 10 32 24

   * - A beat offered while the read ready is low is counted with the word
       of the beat before, if the registered valid takes the port valid
       alone, so that word is used twice and its identifier can be freed
       twice. The same holds for write responses.
     - high (if built so)
     - Not present. The valid and the word are loaded only while the ready
       is high, and the ready is high only when the held beat is taken in
       that cycle or none is held, so a held beat and its word stay
       together until they are taken. Every use of the word is qualified by
       its registered valid.
     - ``test-dma``, ``test-top-2x2-random`` and
       ``test-top-2x2-dma-wdata-first`` under the memory model's read and
       response backpressure (pass).
   * - The port fields of the address and write data buffers are not
       reset, so they are unknown after reset and change while the valid
       is low, and constant fields would break their stated values.
     - medium (if built so)
     - The constant fields (size, burst, lock, cache, protection, quality
       of service) are driven as constants at the port. The other fields
       carry meaning only with their valid, as in the skid buffer that the
       buffers replace, whose data registers had no reset either. The gate
       test checks every valid and ready known after reset.
     - ``test-top-2x2-gate`` (pass) and ``make gate-sim`` on the
       synthesized netlist.
   * - The write response code, if decoded from the sampled request, would
       change while BVALID waits for BREADY once the next write is
       raised.
     - medium (if built so)
     - Not present. The response code is registered at the write accept
       edge, as the read response is.
     - ``test-regs`` (pass). No test holds BREADY low across a following
       unmapped and mapped write pair.
   * - A read and a write of one register whose write data trails the
       write address by a cycle: the read is taken first and returns the
       old value, which the outcome table did not say.
     - low (specification)
     - The outcome table now defines arriving together as the write
       address, the write data and the read address valid in one cycle,
       and says that a read seen before the write data goes first. The
       block behaved so before the change too.
     - None. No test offsets the write data from its address with a read
       of the same register pending.
   * - An abort that becomes due in a cycle in which the oldest tail entry
       retires is held for one cycle, as first planned. Drained descriptors
       with no store, semaphore write or record retire in the cycles after
       it, so the abort is held through each of them and falls on the next
       job, or is dropped when no job is queued, although its own job had
       not retired.
     - high (abort lost or charged to another job)
     - In a cycle in which the oldest tail entry retires, the abort goes to
       the tail entry behind it, or to the oldest slot when no other tail
       entry is in use. Only the retire of a job's last descriptor keeps
       the abort pending, for the next job's first descriptor.
     - ``test-cmd-flow`` sweeps the abort cycle by cycle across runs of
       three and four retires in consecutive cycles, and across the retire
       of a job's first and last descriptor, and checks the charged
       descriptor of every offset. In every simulation the tail entry
       checker asserts that no fault is set into a retiring entry, and the
       phase checker that the descriptor behind it is charged. ``test-top-cmd-abort-retire`` and
       ``test-top-2x2-cmd-abort-retire`` sweep the abort across the retire
       of a job's first and last descriptor at the ports, but not across
       a run of consecutive retires.
   * - An abort written in the cycles before a fault sequence starts stays
       pending through the sequence and then aborts the next job.
     - high (if built so)
     - Not present. The pending abort is cleared at the sequence's clear
       step, and no abort is taken while a sequence runs.
     - None in the suite. The case was run in a scratch copy of the flow
       testbench during the review.
   * - An abort and another fault charged to one descriptor in the same
       cycle: the outcome table gave no outcome.
     - low (specification)
     - The other fault is kept and recorded, and the outcome table says
       so.
     - None. No test charges both in one cycle.
   * - An uncorrectable buffer word reported for a tail entry in the cycle
       in which that entry retires would be written into the freed entry
       and lost.
     - low
     - None. No unit reports a word of a layer that late: the feeders and
       post-processing report before their layer's end, and a spilling
       layer's reloads end before post-processing does. The buffer error
       checker and the tail entry checker assert in every simulation that
       no fault is set into a retiring entry.
     - Every top-level ECC test (pass) runs with both assertions.
   * - The specification tied the abort to "the cycle in which the write is
       seen", which names no port event. Read as the cycle of the write's
       handshake, the charge falls one descriptor later than the
       specification asks.
     - low (specification)
     - The specification now says that the abort is taken in the second
       cycle after the edge that accepts the write, and which descriptor
       is charged when one retires in that cycle.
     - ``test-cmd-flow`` checks the charged descriptor of each offset from
       the cycle in which the abort is taken. The top-level abort sweeps check that an abort
       accepted at or after a record's write address is never charged to
       that record's descriptor.
   * - An abort taken in the cycle in which a faulted job's record is
       accepted and the job leaves is ignored, while an abort taken as a
       job's last descriptor retires goes to the next job.
     - low (specification)
     - None in the design. An abort taken while a fault sequence runs,
       including its last cycle, would apply to the faulted job, which
       already has its fault, and the specification now says that it is
       ignored.
     - None. No test places an abort in that cycle.
   * - A spilling layer's last reload read can report an uncorrectable word
       after the psum unit has taken the next layer of the same parity,
       and the buffer error charge then falls on that younger descriptor.
     - medium (the fault record names the wrong descriptor)
     - None yet. Listed among the known issues.
     - None in the suite. Shown in scratch copies of the flow and psum
       testbenches during the review.
