# Top-level verification

The top-level testbench drives `hn_top` through its two bus ports only. An AXI4-Lite driver programs the registers and rings the doorbell, and an AXI4 memory model serves descriptors, tensors, weight streams and records from a sparse byte memory. Expected values come from the reference model in `dv/model/`, which implements the layer semantics and post-processing of the specification and knows nothing of the mapping. The testbench is plain class-based SystemVerilog and builds with Verilator (`--binary`, assertions on).

## Running the tests

Every top-level test is a make target that runs one simulator binary with `+test=<name>`:

| Target | What it does |
|---|---|
| `test-top-model` | Hand-worked post-processing values, and random conv, depthwise, strided and padded layers for the recomputation script |
| `test-top-mapping` | 40 generated 1x1 mappings and 12 unfolded row-stationary mappings through the mapping interpreter, without the design |
| `test-top-fold-mapping` | Six folded row-stationary mappings from the generator through the mapping interpreter, without the design |
| `test-top-tiny` | One pixel, 8 to 8 channels, through one PE of one cluster |
| `test-top-tiny-pair` | The same pixel on two clusters, so each weight packet also reaches a cluster where no PE matches it |
| `test-top-1x1` | A directed 8x8, 64 to 64 channel 1x1 layer with ReLU on all 16 clusters, loaded and stored by DMA, with record, interrupt and MAC_ACTIVE checks |
| `test-top-random` | Nine jobs of one or two random 1x1 layers (INT8 and INT4, q of 4 or 8, residual, random regions and transfer shapes) under no stress, backpressure, or up to 300 cycles of read latency |
| `test-top-jobs` | Four jobs queued with fetching off, a refused fifth doorbell, overflow clear, the fifth job rung again, five completion records |
| `test-top-reset` | Reset during a busy layer, a read and a write raised in the first cycle after reset, then a clean job |
| `test-top-faults` | A read SLVERR among outstanding reads, a bad magic, a spilling cluster in a layer of one channel pass and an abort, each followed by a bit-exact job |
| `test-top-faults-more` | Read SLVERR with at least 20 reads outstanding, read DECERR, write SLVERR and DECERR, an illegal descriptor of each field class, an error on a younger load while an older descriptor stores, and an abort, each followed by a bit-exact job |
| `test-top-idle`, `test-top-wake` | Clock enables after the last record, unused clusters, buffer contents through sleep, doorbell to first MAC, a doorbell into a gated block and a long memory stall |
| `test-top-host` | Store then load of one memory range, semaphores with weights that change while a descriptor waits, and a full completion queue |
| `test-top-cmd-desc-order` | Descriptor fetch bursts returned with the route tables ahead of the feeder programs and in reverse, legal layers whose feeders, clusters and regions change, and refusals by `FIELD_ROUTE` and `FIELD_FEEDER` that a stale field would let pass |
| `test-top-cmd-refused-wake`, `test-top-cmd-unused-wake` | Clock enables and bank sleep after a refused descriptor in an idle block, and clusters of a queued layer kept gated while the running layers leave them out |
| `test-top-cmd-drain-doorbell` | The next job's doorbell while the last layer of a job drains or stores, with the next job's loads after the last store response |
| `test-top-cmd-younger-fault`, `test-top-cmd-younger-abort` | SLVERR on a younger descriptor's weights or input, and aborts, while an older descriptor's store is outstanding and after it has retired |
| `test-top-cmd-abort-retire`, `test-top-2x2-cmd-abort-retire` | An `ABORT` write swept one cycle at a time across the retire of a job's first descriptor with a second still loading, of a job's last descriptor with a job queued behind it and of a lone job, each outcome checked against the two that the specification allows |
| `test-top-cmd-weight-backlog` | Weight-heavy layers, two more than the descriptors in flight, under slow memory, with weight reads waiting for ring space |
| `test-top-mutate` | Thirty descriptors with one field changed at random, each refused with the one field that the rule model finds broken or run bit-exact |
| `test-top-depthwise-perf`, `test-top-conv-access` | The depthwise MAC-active and the buffer-access targets of the specification |
| `test-top-modes` | Seven back-to-back layers that change the delivery mode of both networks, with every flit counted at every PE |
| `test-top-corners`, `test-top-fold-corners` | Stride-2 depthwise tiles of odd width padded by the DMA and the feeders, a three-channel first layer, fully connected layers over two channel passes, the longest 24-bit runs, a chain down a mesh column followed at once by other routes, and reload racing spill |
| `test-top-pointwise-perf` | 28x28, 64 to 128 channels with the input resident and three output row tiles ping-ponged; prints the MAC-active figure against the 75% target |
| `test-top-rs-random` | Three jobs of random row-stationary layers (1x1, 2x2 and 3x3 convolution at stride 1 and 2, depthwise, fully connected, padded by the feeders or the DMA, pooled, residual, each delivery mode on both networks), each a chain of three to six layers in which each layer reads the previous output in the buffer, under backpressure and up to 300 cycles of read latency with interleaved read data. Up to three jobs are added, each planned to hold the required kinds that the first three left out |
| `test-top-folds-random` | The same generator with every layer folded over a chain of cluster rows, channel passes with spill and reload, or both |
| `test-top-2x2-1x1`, `test-top-2x2-random`, `test-top-2x2-modes`, `test-top-2x2-rs-random` | The same tests on a 2x2-cluster build |
| `test-top-2x2-ecc-single` | A single-bit error at each of the 72 stored bits of buffer words that a folded layer with a residual reads, each corrected, with `ECC_COUNT`, `ECC_CAPTURE` and the interrupt exact |
| `test-top-2x2-ecc-double` | A double-bit error on a feeder, residual, reload and store read, each ending in a `FAULT_GB_ECC` record and a drain, with no strobed store beat from the bad word on, and a bit-exact job after it |
| `test-top-2x2-ecc-review` | The clear after reset, a reset in the middle of it, a doorbell during it, a read of every buffer row, bank sleep, the enable bit, `ECC_CLEAR`, the injection register and a store cancelled by an abort |
| `test-top-2x2-ecc-prefetch` | Double-bit words in a released layer's parameters, which must fault nothing; a known issue, because the stimulus does not reach a cancelled prefetch |
| `test-top-2x2-cmd-record-hold` | A record that waits for a full one-entry completion queue must hold every write of the next descriptor (store, semaphore and record) until `CQ_HEAD` moves |
| `test-top-2x2-cmd-record-order` | Fourteen layers and transfers with records and semaphore signals under write responses 150 to 400 cycles late, with the write order monitor on |
| `test-top-2x2-cmd-fetch-error` | SLVERR with random data on each of the four descriptor fetch bursts, returned in address order, in reverse and interleaved, and DECERR on the first, each a read fault record with the burst address, then bit-exact jobs without a reset |
| `test-top-2x2-dma-wdata-first` | A store of 80 two-beat bursts into a memory that takes write data ahead of its address and raises `AWREADY` in 10% of cycles |

You can run one test with `make test-top-random`, and change its seed with `TOP_SEED=<n>`. Each run writes its log and its layer dumps to `build/sim/top/<test>/`, and `dv/scripts/check_accumulators.py` then recomputes every dumped layer's 32-bit accumulators with onnxruntime's ConvInteger and with NumPy. A test passes only when its summary line reports no failure and every dump agrees, and the dumps are recomputed even when the summary counts a failure. A test in `dv/known_failing.txt` is a known issue only while the listed `FAIL:` line is its one failure, so every check of such a test must still run after the listed one has failed. The script needs the Python packages `onnxruntime`, `onnx` and `numpy`, and fails when it cannot import them.

## Checks

After every job the scoreboard compares each output byte in memory with the model, including the zero channels of the last output word, and checks that the padding between output rows still holds its fill pattern. It reads the completion queue and checks each record's kind, code, job number, ring index, descriptor count and timestamp order, then the interrupt line, IRQ_STATUS, STATUS and RING_HEAD.

A monitor bound into every `hn_pe` reports each `act_take` and `weight_take` to a flit scoreboard. From the descriptor, the testbench predicts the exact sequence of activation and weight flits (data and tag, except layer parity) that every PE must take. A take that does not match the head of that PE's queue is a misrouted or duplicated flit, and anything left in a queue after the job is a lost flit. The monitors also add up `mac_lanes`, and the 1x1 test compares the sum with MAC_ACTIVE.

The memory model checks every burst: 16-byte beats, INCR, at most 16 beats per read and 32 per write, no 4 KB crossing, AxCACHE, AxPROT, AxLOCK and AxQOS values, write IDs below 16, no read tag reused while outstanding, at most 32 reads and 16 writes outstanding, WLAST on the last beat only, and no write outside the output areas and the completion queue. A bound checker (`hn_tb_axi_checker`) holds the concurrent assertions on both ports: stable requests until accepted, closed ports during reset, legal response codes and known handshakes. It also pairs write data bursts with write addresses in order, whichever comes first, and checks `WLAST` once the length is known. On request the memory model answers a chosen burst with a chosen response and random data, holds write responses between a least and a greatest latency, and takes write data ahead of its address (`w_before_aw`), pairing the held beats with addresses in order.

The write order monitor (`hn_tb_write_order`, fed at the manager port by `hn_tb_write_order_monitor`) checks that stores, semaphore writes and records leave in descriptor order. A test calls `env.order.start()` with the completion queue's range and names each descriptor with its record flag and write ranges (`cmd_put_xfer` and `cmd_put_layer` do this). No write address of a younger descriptor may be raised before the write response of an older descriptor's record.

Before a layer goes to the design, the mapping interpreter (`dv/model/hn_mapping_model_pkg.sv`) runs its descriptor in software. It walks the feeder programs, follows the route tables, evaluates every PE's identifier formulas, takes the matching flits, multiplies with the PE weight layout, accumulates down the chains and places the results with the output formulas. Every output must be produced exactly once and agree with the model.

## The 1x1 mapping

The generator treats a 1x1 layer as a pixel stream. PE rows form one chain over the input channels, PE columns hold different filters, mesh rows take different blocks of pixels and mesh columns take different filter blocks. The placement of cluster (r, c) is lrow = 4r and lcol = c * pe_cols, so a PE at (pr, pc) sees LR = 4r + pr and LC = c * pe_cols + pc.

With q = 8, PE row pr accumulates channel groups pr*G to pr*G + G - 1. With q = 4, two PE rows share each flit: row pr takes byte half pr mod 2 of channel groups (pr/2)*G to (pr/2)*G + G - 1. The formulas are:

| Formula | q = 8 | q = 4 |
|---|---|---|
| act_row | (LR & 3) | (LR >> 1) & 1 |
| act_half | 0 | LR & 1 |
| act_row_match_shift | log2 G | log2 G |
| w_row, w_col | LR & 3, LC | LR & 3, LC |
| out_ch | LC * P | LC * P |
| out_col | (LR >> 2) * F | (LR >> 2) * F |
| out_row | 0 | 0 |

F is the pixel block of a mesh row and out_ch_pass_step is (mesh columns) * pe_cols * P, so pass k of PE column LC produces filters LC*P + k*step to LC*P + k*step + P - 1. The output tile index (row * out_width + col) * out_groups + channel / 8 then equals the dense tile index because out_row is 0 and out_col is the linear pixel index.

The west feeder of mesh row r walks l0 over the channel groups, l1 over x, l2 over the rows of its block and l3 over the passes, with stride0 = 1, stride1 = in_groups, stride2 = width * in_groups and stride3 = 0, so every pass replays the same pixels. The tag row is l0 and col_all is set. A layer described as one long row (height 1) splits x instead of rows. Activation routes run east along each used mesh row to local port 0. Weight routes run east along mesh row 0, south down each used column and into local port 0. Weight packets are addressed by (pe row, LC), so one packet reaches the same PE in every mesh row.

Worked through for the directed layer (8x8 pixels, 64 to 64 channels, 4x4 mesh): in_groups = 8, q = 8, 4 chain rows, G = 2, P = 4, 4 PE columns, F = 16 pixels per mesh row and one pass. PE (pr, pc) of cluster (r, c) takes 32 flits (16 pixels x 2 groups), holds 2 x 8 x 4 = 64 weight bytes for filters 16c + 4pc to 16c + 4pc + 3 and channels 16pr to 16pr + 15, and the chain end (pr = 3) emits pixels 16r to 16r + 15.

Constraints kept by the generator: q * G <= 16 activation bytes, G * q * Pp <= 96 weight bytes (Pp is P rounded up to 2, or to 4 with INT4 weights, where bytes are halved), P <= 16, a cluster covers 8 or 16 output channels per pass, the filter slots exceed out_channels by less than 8, and F <= 255 because out_col uses an 8-bit multiplier. Weight payload per PE is always a whole number of words. When the stream would have an odd number of words, one packet is split in two packets with the same tag, because a PE fills its weight half in arrival order either way.

## Row-stationary layers

`dv/tb/hn_tb_layer_pkg.sv` generates every other layer kind. `hn_tb_rs_choice` holds the layer and its mapping as rand fields with constraint blocks: the shape (1x1, convolution, depthwise, fully connected), filter size, stride, padding and whether the DMA or the feeders apply it, weight width, activation, pooling, residual, the tensor sizes, the mapping (q, G, filters per PE, column blocks, output rows per cluster, splits, chain length, channel passes, row and filter groups, pass kind) and the delivery mode of each network. One `randomize()` call per layer solves them all, and `post_randomize()` checks the solution against the mapping rules, which are written out a second time as plain code. A chained layer takes the previous result's height, width and channels as fixed state, so the solver offers only kinds and mappings that fit it. Every result is kept within limits (a height of 1, 2, 3, 4, 6 or 8 rows, and at most 32 channels on the 2x2 mesh) under which a depthwise 3x3 layer at stride 1 and padding 1 can always follow. That layer is the fallback that the fifth solve asks for when four mesh plans have failed. The wanted kind, modes, pooling, output size, weight width and DMA padding are soft constraints, so the solver drops those that the input rules out. The rand fields are only as wide as their ranges, because the solver steers each free bit in a round of its own. A run prints the kind, option and mode counts and the numbers of solves, retries and fallbacks.

`hn_tb_rs_new_layer(name, rng, mesh_dim, allow_folds, require_folds, source, act_wanted, weight_wanted, pool_wanted)` returns a planned `hn_tb_rs_case`, or null when no legal layer was found. The last three arguments request an activation mode, a weight mode and a pooling mode, and -1 leaves the choice free. When two solves with these requests give no legal layer, the requests are dropped. Pass the previous case as `source` to make the layer read that case's output region in the buffer with feeder padding. Then call `fill(rng)` and hand the case to `env.run_job` like a 1x1 case. `hn_tb_rs_case` extends `hn_tb_conv_case`, so the environment builds its weights, regions, memory, descriptor and flit predictions through the same calls. The expected flits of every PE come from the mapping interpreter run on the finished descriptor.

The mapping follows the row-stationary dataflow. PE rows hold filter rows in blocks of B = 1, 2 or 4 rows (for R = 1, 2 or 3), and a cluster holds one to four such blocks, which are channel splits in a convolution and channel blocks in a depthwise layer. PE columns hold output rows times column blocks of filters. A cluster of row group gR, filter group gF and chain position k is placed at

| Field | Convolution | Depthwise |
|---|---|---|
| lrow | 32*gF + k*splits*B | gF*splits*B |
| lcol | gR*rows_per_cluster*col_blocks | gR*rows_per_cluster*col_blocks |

so that LR & (B-1) is the filter row r, (LR & 31) >> log2 B the channel split, LR >> 5 the filter group, and LC >> log2 col_blocks the output row. The activation identifier is `r + output_row * U`, which reuses each input row diagonally, and the feeder tags each flit with its row l2 and its channel group l0. Weight packets are addressed by (LR & 31, filter block), so a filter row reaches every PE that shares it.

The delivery mode of each network is chosen by name for every layer:

| Mode | Activations | Weights |
|---|---|---|
| High bandwidth | One feeder per row group, one filter group | Every PE column addressed, the cluster position in `w_col` |
| High reuse | One feeder for all clusters of a single row group | `col_all` set, one filter group and one column block |
| Grouped multicast | One feeder per row group, shared by its filter groups and chain | `w_col` yields the column block, shared by all row groups |
| Interleaved multicast | One feeder per two or three row groups on clusters that lie apart | One-word packets sent round robin over the addresses |

Every activation tree runs from its feeder along the feeder's mesh row and then north or south down each destination column, and two trees never claim the same router output. Weight routes run east along mesh row 0 and south down each used column.

Folds chain up to four clusters down one mesh column (`PSUM_DEST_CHAIN` and `chain_in`) and split the input channels over up to four channel passes, in which the bottom cluster of each chain spills and the top or the bottom cluster reloads. A layer with pad > 0 that reads a resident tensor uses a negative feeder base, written in 16-bit two's complement.

`test-top-rs-random` and `test-top-folds-random` run three jobs of three to six chained layers, and every job runs under AXI backpressure with read latency up to 300 cycles and out-of-order, interleaved read data. Each layer prints a line when it is generated and each job when it is done. Input tiles are square, and most first layers ask for an output 14 to 28 pixels wide. The last layer of each job requests pooling (max in even jobs, average in odd ones), and in `test-top-folds-random` the first layer of each job is folded. Until each required kind (1x1, 3x3 at stride 1 and 2, depthwise 3x3 at stride 1 and 2, fully connected) has appeared, the next layer asks for one, then for a kind and weight width not yet seen. The first layer of a job, whose input is free, asks for a 3x3 convolution or a fully connected layer first. On each network the next layer asks for a mode whose change from the previous layer has not yet occurred. The test fails unless every kind and every mode on both networks has appeared.

Each feeder program walks the channel groups in `l0`, the input rows of all its PEs in `l1` and the input columns in `l2`, so every column position reaches each PE of the feeder before the next position reaches any, and no PE runs past its look-ahead (specification, "Look-ahead between PEs"). The feeder pads `l1` against the tile width and `l2` against the tile height, which is why the tiles are square.

Every row-stationary run samples the covergroups of `hn_tb_rs_coverage`: kind by weight width, the delivery mode of each network, the change of mode between consecutive layers of a job on each network (16 bins each), fold kind, pooling, activation, stride, padding, residual, resident input and input width parity. Because the simulator reports no coverage at run time, the class also counts every point, and the test prints the counts and the largest output of each kind at the end.

The mapping interpreter follows the route tables until no router input changes, because a stream that runs west or north reaches the next router only in the following sweep. It also checks the listener rule: a local port is routed exactly when an enabled PE of an enabled cluster listens on it, and every listening port is reached by a source.

## Mutants

`mutants/draw.sh COUNT` draws lines with `shuf` from `rtl/<unit>/*.sv` (checkers excluded), half of them control lines, picks each fault from a fixed operator list, and appends rows to `mutants/table.tsv`. `mutants/run.sh` applies rows to copies of the tree under `build/mutants/` and runs each row's test target. A build failure never counts as a kill, and a testbench watchdog does. `mutants/ci_units.txt` lists the units whose rows run in CI.
