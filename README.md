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
- Descriptor fetch and validation of every field, with a fault record that names the failing field. Validation covers cluster chains, spill and reload placements, several fmaps per PE, the route listener rule and every legal PE output width, and ends within the 64 descriptor beats. Up to four descriptors are in flight, retire in order, and pass through the buffer hazard scoreboard.
- Semaphore wait and signal, and a younger load that waits for an older store's last write response.
- Precise faults for AXI read and write errors (SLVERR and DECERR), illegal descriptors and abort, with a drain and no reset.
- AXI4 manager with 32 read and 16 write tags sharing one slot-table design, read data landing by tag in any order, 4-D strided tile loads with edge padding and tile stores.
- Global buffer of 8 banks with the region bank swizzle, per-bank round-robin arbitration and per-bank sleep.
- Weight staging ring with early weight reads and the weight packet parser.
- Activation and weight meshes with multicast route tables, active and shadow tables, and layer switching on the last-of-layer flag. Eight activation feeders with zero padding. The four delivery modes are specified as route tables and identifier formulas.
- Row-stationary PEs with INT8 and INT4 weights, one, two or four fmaps per PE, channel interleaving and zero-activation operand gating.
- Psum chains down each cluster column, chaining from cluster to cluster down a mesh column, and spill to and reload from the buffer across channel passes, through one spill writer and one reload reader per cluster row.
- Post-processing lanes with bias, per-channel scale with rounding shift, residual add, saturation, ReLU and ReLU6, and packers that write whole words.
- Cluster clock gating with idle hysteresis, bank sleep, and buffer contents kept through sleep.
- Register file with the 64-bit cycle, MAC-active, stall and buffer-access counters, which every top-level job checks exactly against the testbench's own counts.

The top-level tests run 1x1, strided and padded depthwise, three-channel first layers, fully connected layers folded over two channel passes, and chains down a mesh column followed at once by a layer on other routes, each bit-exact to the reference model and recomputed by ConvInteger and NumPy. The constrained-random row-stationary generator and its folded layers do not pass yet (see Known issues).

## Running

| Command | What it does |
|---|---|
| `make test` | Every unit and top-level test on fixed seeds. This is the test command that CI runs. |
| `make lint` | Verilator `-Wall` and slang on the 4x4 and 2x2 builds |
| `make elab` | The synthesis linter on both builds: no latch, combinational loop, undriven or multiply driven net |
| `make model` | The Murphi protocol models in `model/` (not in CI) |
| `make synth` | Synthesis and timing of the full 4x4 build at the slow corner (not in CI) |
| `make pnr`, `make equiv` | Layout of the 2x2 build and its equivalence check (release steps, not in CI) |

`make test` runs the targets side by side (`TEST_JOBS`, the core count by default) and stops any target that runs longer than `TEST_TIMEOUT` seconds (1,800 by default), which then counts as failed. Tests listed in `dv/known_failing.txt` are run and reported but do not fail the step. `.ci/run` installs what the flow needs and runs `make lint`, `make test`, `make elab` and `make mutants`. The tools, their versions and the step that each one runs are listed in `tools/README.rst`.

## Measured results

Each figure below was measured on seed 1 at the stated make target, on the RTL of this revision unless the row says otherwise.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| MAC-active, 28x28 pointwise, 64 to 128 channels, input resident | at least 75% | 70.9% (17,694 cycles) | `make test-top-pointwise-perf` |
| MAC-active, 28x28x64 depthwise 3x3, stride 1, padding 1, tensors resident | at least 40% (2,205 cycles) | 25.6% (3,451 cycles from the first feeder read to the last output word) | `make test-top-depthwise-perf` |
| Buffer accesses per MAC, 14x14 3x3, 64 to 64 | at most 0.1 | not measured: the run did not finish | `make test-top-conv-access` |
| Doorbell to first MAC, after sleep, input resident, 64-cycle read latency | at most 200 cycles | 209 cycles | `make test-top-wake` |
| Cluster clock enables low after the last completion record | within 64 cycles | every enable was already low when the record's write response arrived; the power manager alone lowers an enable 17 cycles after its last reason to run | `make test-top-idle`, `make test-power` |
| Clock, full 4x4 build after synthesis, slow corner | 425 MHz | worst setup slack +3.5 ps, no failing endpoint (3,029,789 cells, 682,667 flops, 502,314 um2), measured on the previous revision, before the psum spill and reload unit, the split PE and pooling | `make synth` |
| Clock, 2x2 build after layout, slow and fast corners | 425 MHz, setup and hold | not measured: the run was stopped at clock-tree synthesis | `make pnr` |

The synthesis figure is the synthesis tool's own estimate before placement, and it has not been taken again for this revision. The layout flow and the equivalence check have been run only on the global buffer alone (`make pnr PNR_TOP=hn_gbuf`, then `make equiv`), where it routed with no DRC violation and proved equivalent to its RTL, but missed setup by 173 ps at the slow corner on its own port budgets. The gate-level test has not been run. The specification's performance section breaks the pointwise cycles down by cause.

## Known issues

- The pointwise MAC-active figure is 70.9%, short of the 75% target. The breakdown in the specification puts about 2,280 cycles on the PE's per-pixel window wait, 1,810 on the last tile's store and 840 on weights that a PE takes only after its layer switch. None of these is fixed yet.
- The depthwise MAC-active figure is 25.6%, short of the 40% target (`test-top-depthwise-perf`). The output stage sends one pair a cycle, which alone needs about 1,568 of the 2,205 cycles, and about 1,860 cycles are not yet explained.
- Doorbell to first MAC takes 209 cycles against the 200-cycle target (`test-top-wake`).
- The buffer-access target has no figure: `test-top-conv-access` folds the layer over channel passes with chains and spill, and did not finish within its time limit.
- `test-top-modes` and `test-top-2x2-modes`, which change delivery mode between back-to-back layers, do not finish: in the first layer (grouped multicast) no PE of cluster 0 takes its flits. Whether the design or the test's mapping is at fault is not yet known.
- The constrained-random row-stationary tests (`test-top-rs-random`, `test-top-2x2-rs-random`, `test-top-folds-random`) do not pass, and the generator's folded mappings disagree with the reference model in the mapping interpreter (`test-top-fold-mapping`), so the generator itself is at fault there.
- Pooling is built in the post-processing lanes and tested in `test-post`, but the command processor still refuses pooled layers with `FIELD_UNSUPPORTED`, because the pool window rule and the gather-table rule of the specification are not checked yet. A mapping past the gather-table rule would hang a lane pair until a flush.
- The command processor does not check that a feeder reads only words inside the input region (`FIELD_FEEDER`), so such a descriptor runs and reads other data (`test-top-faults-more`).
- After an abort in mid-layer, `MAC_ACTIVE` and `STALL` differ from the testbench's counts (`test-top-faults-more`).
- `FIELD_RUN_LIMIT` can never fire. The scratchpad rule limits a 24-bit run to 64 products (16 per PE times four PE rows), far below the 511 and 8,191 limits, so the longest legal runs are tested bit-exact instead of a run one product too long.
- A cluster that a mapping leaves unused wakes for about 17 cycles whenever the next layer's configuration is offered, so the promise that unused clusters stay gated for the whole layer does not hold at the top level.
- The command processor does not check that chained clusters produce the same output coordinates, and it does not refuse a spill that no cluster reloads.
- `hn_cmd_phase.sv` (682 lines) and `hn_cmd_decode.sv` (628 lines) are above the 600-line guide.
- `make pnr` has not run to completion on the 2x2 build, so routing, DRC, hold and the corners are unchecked, and the routed netlist has not been through `make equiv` or the gate-level test. `make synth` has not been run on this revision.
- Coverage and formal proofs are not in place.
- The synthesis linter in `make elab` warns that the gated cluster clocks drive flops that read registers of the ungated clock on the same edge. The warning does not fail the step and is left for the layout run to confirm with real clock skew.
- Two mutants survive as waived, because they are equivalent (`mutants/waived.tsv`). Neither has been proved equivalent by a tool; the reasons are worked by hand.
- The CI steps were last run on an 8-core machine, where lint took 5 minutes, the tests 21 minutes before the four longest top-level tests were stopped by hand, and the mutants 23 minutes. With the 30-minute limit per test target a whole run is expected to take about 65 minutes there. It has not been timed on two cores, where the simulator builds, the cluster tests and the mutant rows of the command processor and cluster may take it past its time limit.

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
