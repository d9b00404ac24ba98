# Hutton-NPU

Hutton-NPU is a row-stationary neural-network inference engine for signed INT8 activations with INT8 or INT4 weights. It has 256 processing elements in 16 clusters of 4x4, each PE with two 8x8 multipliers that split into four 4x8 multipliers with INT4 weights, for 512 MACs a cycle (1,024 with INT4 weights). A command processor walks a ring of layer descriptors in system memory, a DMA engine moves tiles and weights over a 128-bit AXI4 manager port, and the clusters compute each layer out of a 128 KiB global buffer. Activations and weights reach the clusters over two 4x4 meshes of circuit-switched routers, and 32 post-processing lanes turn finished psums into INT8 output words. The block has one clock, targeted at 425 MHz on ASAP7, and one active-low reset.

```
            s_axil (32b)                          m_axi (128b)
                 |                                     |
            +----v----+  ring, doorbell  +-----+  +----v----+
   irq <----|  regs   |<--------------->| cmd |<->|   dma   |-----------------+
            +----^----+                 +--+--+  +--+---+--+                  |
                 | counters      configs,  |        |   | weight stream       |
            +----+----+          hazards   |  tiles |   v                     |
            |  power  |                    |        | +------+                |
            +---------+            +-------v--------v-+ wpath|                |
        cluster clock gates,       |  global buffer   | ring |                |
        bank sleep                 | 8 banks x 16 KiB | +----+                |
                                   +--+-------------+-+   |                   |
                    8 feeders, reload | packers,spill^     | weight flits      |
                                  +---v-------------+-----v---+               |
                                  | activation and weight     |               |
                                  | meshes, 16 clusters of    |               |
                                  | 4x4 PEs, psum chains      |               |
                                  +------------+--------------+               |
                                               | 2 psums per cluster a cycle  |
                                        +------v------+                       |
                                        | post-process|   outputs, residual   |
                                        |  32 lanes   |-----------------------+
                                        +-------------+   (through the buffer)
```

The specification is in `doc/spec.rst`, the ports, registers and memory formats in `doc/interface.rst`, the design review in `doc/design_review.rst` and the test plan in `doc/verification.rst`. Software includes `include/hn_regs.h`.

## Features

These work today and are exercised by `make test`:

- Descriptor ring with doorbell, a four-entry job queue, refusal of every doorbell while the sticky overflow error is set, completion records, a full completion queue that holds the block until software frees a record, and the interrupt.
- Descriptor fetch and validation of every field, with a fault record that names the failing field. Validation covers cluster chains (whose clusters must agree on output coordinates), spill and reload placements (every spill must be reloaded), several fmaps per PE, the route listener rule, every legal PE output width, feeder reads bounded to the input region, the pooling window and gather-table rules of pooled layers, and the limit of 8 shared output words per pixel in layers without pooling, and ends within the 64 descriptor beats. Up to four descriptors are in flight, retire in order, and pass through the buffer hazard scoreboard.
- Semaphore wait and signal, and a younger load that waits for an older store's last write response.
- Precise faults for AXI read and write errors (SLVERR and DECERR), illegal descriptors and abort, with a drain and no reset.
- AXI4 manager with 32 read and 16 write tags sharing one slot-table design, read data landing by tag in any order, 4-D strided tile loads with edge padding and tile stores. Weight reads queue in a lane of their own, so a weight read that waits for space in the weight ring holds back no tile load, descriptor fetch or semaphore read.
- Global buffer of 8 banks with the region bank swizzle, per-bank round-robin arbitration and per-bank sleep.
- Weight staging ring with early weight reads and the weight packet parser.
- Activation and weight meshes with multicast route tables, active and shadow tables, and layer switching on the last-of-layer flag. Eight activation feeders with zero padding. The four delivery modes are specified as route tables and identifier formulas.
- Row-stationary PEs with INT8 and INT4 weights, one, two or four fmaps per PE, channel interleaving and zero-activation operand gating.
- Psum chains down each cluster column, chaining from cluster to cluster down a mesh column, and spill to and reload from the buffer across channel passes, through one spill writer and one reload reader per cluster row.
- Post-processing lanes with bias, per-channel scale with rounding shift, residual add, saturation, ReLU and ReLU6, 2x2 max and average pooling, and packers that write whole words.
- Cluster clock gating with idle hysteresis, bank sleep, and buffer contents kept through sleep. A layer's configuration is offered only to the clusters it uses, so clusters that a mapping leaves out stay gated for the whole layer.
- Register file with the 64-bit cycle, MAC-active, stall and buffer-access counters. No stall cycle is counted while an aborted layer drains.

The top-level tests run 1x1, strided and padded depthwise, three-channel first layers, fully connected layers folded over two channel passes, a 3x3 convolution folded over four channel passes with chains, spill and reload, chains down a mesh column followed at once by a layer on other routes, max and average pooled layers, and the pooled layer at the gather-table limit, each bit-exact to the reference model and recomputed by ConvInteger and NumPy. The constrained-random generator solves each layer and its mapping in one `randomize()` call on the tensor that the previous layer left in the buffer, and runs three jobs of three to six chained layers on both builds, with and without channel folds, under AXI backpressure, interleaved read data and up to 300 cycles of read latency. The delivery-mode job changes mode on both networks between seven back-to-back layers and finishes bit-exact on both builds. The counters are checked exactly against the testbench's own counts around the jobs of the system tests.

## Running

| Command | What it does |
|---|---|
| `make test` | Every unit and top-level test on fixed seeds. This is the test command that CI runs. |
| `make lint` | Verilator `-Wall` and slang on the 4x4 and 2x2 builds |
| `make elab` | The synthesis linter on both builds: no latch, combinational loop, undriven or multiply driven net |
| `make model` | The Murphi protocol models in `model/` (not in CI) |
| `make synth` | Synthesis and timing of the full 4x4 build at the slow corner (not in CI); with `SYNTH_KEEP_MODULES=1` it also writes a netlist from which `tools/unit_cells.sh` counts the cells of each unit |
| `make synth-units` | Synthesis and timing of each unit on its own (not in CI) |
| `make pnr`, `make equiv` | Layout of the 2x2 build and its equivalence check (release steps, not in CI) |

`make test` runs the targets side by side (`TEST_JOBS`, the core count by default), longest first, and stops any target that runs longer than `TEST_TIMEOUT` seconds (1,800 by default, 300 for the three row-stationary generator tests), which then counts as failed. Every target prints the CPU time it used, and the generated C++ of every testbench is compiled through ccache, with its cache in `build/ccache`. Tests listed in `dv/known_failing.txt` are run and reported but do not fail the step. `.ci/run` installs what the flow needs and runs `make lint`, `make test`, `make elab` and `make mutants`. The tools, their versions and the step that each one runs are listed in `tools/README.rst`.

On this revision, `.ci/run` on a clean clone with an empty HOME took 28 minutes on six cores of an 8-core machine, and its processes used about 133 CPU-minutes (lint 5, test 101, elaboration under 1, mutants 26). `make test` alone, pinned to two cores with `taskset -c 0,1`, took 53 minutes (45 targets passed, 4 failed as known issues), so a whole run on two cores is expected to take about 70 minutes.

## Measured results

Each figure below was measured on seed 1 at the stated make target, on the RTL of this revision unless the row says otherwise.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| MAC-active, 28x28 pointwise, 64 to 128 channels, input resident | at least 75% | 89.7% (13,992 cycles from the first feeder read to the last output word written to the buffer); 73.0% over the whole job from doorbell to interrupt (17,172 cycles), which adds the descriptor, the weight load and the store of the three output tiles to memory | `make test-top-pointwise-perf` |
| MAC-active, 28x28x64 depthwise 3x3, stride 1, padding 1, tensors resident | at least 40% (2,205 cycles) | 26.0% (3,389 cycles from the first feeder read to the last output word) | `make test-top-depthwise-perf` |
| Buffer accesses per MAC, 14x14 3x3, 64 to 64 | at most 0.1 | 0.0069 (50,078 accesses over 7,225,344 products, folded over four channel passes with chains, spill and reload) | `make test-top-conv-access` |
| Doorbell to first MAC, after sleep, input resident, 64-cycle read latency | at most 200 cycles | 209 cycles (205 on the previous revision, before the pooling check's walk ran for every layer) | `make test-top-wake` |
| Cluster clock enables low after the last completion record | within 64 cycles | every one of the 16 enables low within 64 cycles of the record's write response | `make test-top-idle` |
| Clusters that a mapping leaves out | gated for the whole layer | gated within 20 cycles of the doorbell and held low until the interrupt, in a one-layer and a two-layer job | `make test-top-idle-unused` |
| Clock, full 4x4 build after synthesis, slow corner | 425 MHz | worst setup slack -306.8 ps, 2,979 failing endpoints (3,517,458 cells, 737,186 flops, 567,486 um2) | `make synth SYNTH_KEEP_MODULES=1` |
| Clock, 2x2 build after layout, slow and fast corners | 425 MHz, setup and hold | not measured: the run was stopped at clock-tree synthesis on an earlier revision | `make pnr` |

The synthesis figures are the synthesis tool's own estimate before placement, taken on this revision except for the last commit, which takes back a change to the cluster output stage (the path it added is listed below). The cells of each unit, counted by `tools/unit_cells.sh` from the same run, are:

| Unit | Copies | Cells | Flops | Share of cells |
|---|---|---|---|---|
| Clusters | 16 | 2,536,784 | 538,704 | 72.1% |
| Post-processing | 1 | 579,767 | 114,340 | 16.5% |
| Command processor | 1 | 169,011 | 28,816 | 4.8% |
| Psum spill and reload | 1 | 55,912 | 14,312 | 1.6% |
| Feeders | 1 | 42,402 | 12,422 | 1.2% |
| DMA | 1 | 38,862 | 10,273 | 1.1% |
| Activation mesh | 1 | 33,545 | 10,329 | 1.0% |
| Top-level glue | 1 | 31,647 | 0 | 0.9% |
| Global buffer (without its SRAM macros) | 1 | 11,583 | 1,936 | 0.3% |
| Weight mesh | 1 | 7,358 | 3,168 | 0.2% |
| Weight path | 1 | 6,941 | 2,020 | 0.2% |
| Registers | 1 | 3,064 | 744 | 0.1% |
| Power manager | 1 | 579 | 120 | 0.0% |
| Reset synchronizer | 1 | 3 | 2 | 0.0% |

The layout flow and the equivalence check have been run only on the global buffer alone (`make pnr PNR_TOP=hn_gbuf`, then `make equiv`), where it routed with no DRC violation and proved equivalent to its RTL, but missed setup by 173 ps at the slow corner on its own port budgets. The gate-level test has not been run. The pointwise test measured 17,694 cycles from doorbell to interrupt (70.9%) before the PE learned to start a pixel once the first window group it reads has landed; the specification's performance section breaks those cycles down by cause.

## Known issues

- The full 4x4 build misses the 425 MHz clock by 306.8 ps in synthesis (`make synth`). The failing paths, worst first, are in the command processor's validation checks (the feeder bound, -307 ps, its operand products and shifts; the pooling check, -258 ps; the fold check, -175 ps; the mapping check, -70 ps), in the cluster output stage (-202 ps, from the PE select through the chained add, a change that the last commit takes back; before it the stage missed by 17 ps in a synthesis of the cluster alone), in the psum reload walk and the post-processing read slots, whose paths start at the DMA's landing FIFO and cross the buffer's combinational request-to-grant path (-115 ps and -63 ps), in the post-processing pairs (-35 ps) and in the DMA's write-data burst FIFO (-39 ps). The validation checks were shortened once (trees for the pooled maxima, registered operands, narrower feeder products), and the timing has not been taken again since.
- The depthwise MAC-active figure is 26.0%, short of the 40% target (`test-top-depthwise-perf`), after two attempts. The output stage sends one pair a cycle and each cluster row's post-processing write port has the same floor, about 1,568 cycles of the 2,205, and the buffer banks serve about 9,744 feeder reads, 6,272 output writes and 504 parameter reads in the layer, so bank conflicts stall the write ports. A feeder row cache that would serve the rows shared by consecutive passes from a register file is designed but not built.
- The pointwise target is met over the layer's own window, but over the whole job, from doorbell to interrupt with the descriptor, the weight load and the store of the output tiles to memory, the figure is 73.0%. A PE now preloads the next layer's pass-0 weights into the idle half of its weight scratchpad before the layer switch, and neither figure has been measured again since.
- Doorbell to first MAC takes 209 cycles against the 200-cycle target, after two attempts (205 cycles on the previous revision), (`test-top-wake`). The pooling check now walks every layer to count shared output words, which added about 4 cycles to validation. Waking the clusters and banks of a descriptor while it is still being validated is proposed and not built.
- A feeder program must deliver activations in nearly the order in which the output stage takes the PEs' pixels (specification, "Look-ahead between PEs"). The command processor does not check this rule, so a descriptor that breaks it passes validation and stops its layer with flits waiting at a cluster port, and only an abort ends it. The directed and generated layers keep to the rule; the generator therefore keeps its results at most 4 pixels wide.
- `test-top-modes` on the 4x4 build runs all seven layers bit-exact, but the two high-reuse layers start feeding only after the layer ahead has written its last output word (layer 1 at cycle 1,091 against 1,006, layer 4 at 2,187 against 2,110), where the test requires the next layer to start while the previous one drains. The cause is not yet found. The 2x2 build passes the same test.
- `FIELD_RUN_LIMIT` can never fire. The scratchpad rule limits a 24-bit run to 64 products (16 per PE times four PE rows), far below the 511 and 8,191 limits, so the longest legal runs are tested bit-exact instead of a run one product too long.
- The shared-word part of `FIELD_OUTPUT_GROUP` is evaluated for the first output pass and does not drop words outside the tile, so it can refuse an unusual legal mapping. The pooling check takes up to 256 cycles for a pooled layer with four fmaps. The feeder bound treats columns, rows and passes as independent, so it can refuse an unusual program that moves its tile window between passes without moving its address.
- The psum unit takes one layer at a time, so back-to-back spilling layers lose overlap. At most five weight reads can wait for ring space; a sixth waits at the DMA's command port and holds back every read behind it. A weight read cancelled after its ring reservation leaves the reserved ring slots unused until the ring wraps.
- The generated layers are small (results of at most 8x4 pixels), so large tiles rest on the directed tests, and a run of the random tests reaches 7 to 10 of the 16 delivery-mode changes of each network.
- Post-processing (579,767 cells) is larger than its 32 lanes need, and each PE selects its own copy of the layer configuration from a wide vector (in `hn_cluster.sv` and the cluster switch), about 17% of a cluster's cells.
- `make pnr` has not run to completion on the 2x2 build, so routing, DRC, hold and the corners are unchecked, and the routed netlist has not been through `make equiv` or the gate-level test.
- Coverage and formal proofs are not in place.
- The synthesis linter in `make elab` warns that the gated cluster clocks drive flops that read registers of the ungated clock on the same edge. The warning does not fail the step and is left for the layout run to confirm with real clock skew.
- Two mutants survive as waived, because they are equivalent (`mutants/waived.tsv`). Neither has been proved equivalent by a tool; the reasons are worked by hand.
- A whole `.ci/run` has not been run on two cores. Its two-core time below is the sum of the pinned `make test` run and the other steps' CPU time halved.

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | The RTL, one folder per unit (`rtl/psum/` holds the spill writers and reload readers), with `rtl/hn.f` for the design and `rtl/hn_sva.f` for the bound checkers |
| `dv/` | Unit testbenches in `dv/unit/`, the top-level testbench, reference model and tests in `dv/top/`, `dv/tb/`, `dv/model/` |
| `doc/` | Specification, interface, design review and test plan |
| `include/` | The register header |
| `model/` | Murphi models of the layer change and the hazard scoreboard |
| `mutants/` | The mutant table and the scripts that draw and run it |
| `syn/` | Timing constraints and layout settings |
| `tools/` | Everything that names the synthesis, layout, simulation and equivalence tools |
