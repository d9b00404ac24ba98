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
- Descriptor fetch and validation of every field, with a fault record that names the failing field. Validation covers cluster chains (whose clusters must agree on output coordinates), spill and reload placements (every spill must be reloaded), several fmaps per PE, the route listener rule, every legal PE output width, feeder reads bounded to the input region, the pooling window and gather-table rules of pooled layers, the limit of 8 shared output words per pixel in layers without pooling, the look-ahead rule between the PEs that a feeder program serves (`FIELD_LOOK_AHEAD`), and route tables whose link ends agree and whose activation edge inputs match the enabled feeder programs. Validation ends within the 64 descriptor beats. Up to four descriptors are in flight, retire in order, and pass through the buffer hazard scoreboard.
- Semaphore wait and signal, and a younger load that waits for an older store's last write response.
- Precise faults for AXI read and write errors (SLVERR and DECERR), illegal descriptors and abort, with a drain and no reset.
- AXI4 manager with 32 read and 16 write tags sharing one slot-table design, read data landing by tag in any order, 4-D strided tile loads with edge padding and tile stores. Weight reads queue in a lane of their own, so a weight read that waits for space in the weight ring holds back no tile load, descriptor fetch or semaphore read.
- Global buffer of 8 banks with the region bank swizzle, per-bank round-robin arbitration and per-bank sleep.
- Weight staging ring with early weight reads and the weight packet parser.
- Activation and weight meshes with multicast route tables, active and shadow tables, and layer switching on the last-of-layer flag. Eight activation feeders with zero padding, each with a row buffer that keeps the window rows the next pass reads again, so a depthwise layer reads each input row from the buffer once. The four delivery modes are specified as route tables and identifier formulas.
- Row-stationary PEs with INT8 and INT4 weights, one, two or four fmaps per PE, channel interleaving and zero-activation operand gating. A PE takes the next layer's first-pass weights into the free half of its weight scratchpad while it finishes its layer.
- Psum chains down each cluster column, chaining from cluster to cluster down a mesh column, and spill to and reload from the buffer across channel passes, through one spill writer and one reload reader per cluster row. The psum unit holds two layers, so the next spilling layer writes and reloads while the last one drains.
- Post-processing lanes with bias, per-channel scale with rounding shift, residual add, saturation, ReLU and ReLU6, 2x2 max and average pooling, and packers that write whole words.
- Cluster clock gating with idle hysteresis, bank sleep, and buffer contents kept through sleep. A layer's configuration is offered only to the clusters it uses, so clusters that a mapping leaves out stay gated for the whole layer.
- Register file with the 64-bit cycle, MAC-active, stall and buffer-access counters. No stall cycle is counted while an aborted layer drains.

The top-level tests run 1x1, strided and padded depthwise, three-channel first layers, fully connected layers folded over two channel passes, a 3x3 convolution folded over four channel passes with chains, spill and reload, chains down a mesh column followed at once by a layer on other routes, max and average pooled layers, and the pooled layer at the gather-table limit, each bit-exact to the reference model and recomputed by ConvInteger and NumPy. The constrained-random generator solves each layer and its mapping in one `randomize()` call on the tensor that the previous layer left in the buffer, and runs three jobs of three to six chained layers on both builds, with and without channel folds, under AXI backpressure, interleaved read data and up to 300 cycles of read latency. The delivery-mode job changes mode on both networks between seven back-to-back layers and finishes bit-exact on both builds. Two tests show the next layer's weights reaching the PEs before the layer switch, over three pointwise row tiles followed at once by a folded 3x3 convolution, and while a layer waits for its input or its store. The counters are checked exactly against the testbench's own counts around the jobs of the system tests.

## Running

| Command | What it does |
|---|---|
| `make test` | Every unit and top-level test on fixed seeds. This is the test command that CI runs. |
| `make lint` | Verilator `-Wall` and slang on the 4x4 and 2x2 builds |
| `make coverage` | Line, branch and covergroup coverage of the runs of the last `make test`, per unit and for the block, against 90% of lines and branches and every declared bin |
| `make elab` | The synthesis linter on both builds: no latch, combinational loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs on small builds (`dv/formal/`), each under a time limit |
| `make model` | The Murphi protocol models in `model/` (not in CI) |
| `make synth` | Synthesis and timing of the full 4x4 build at the slow corner (not in CI); with `SYNTH_KEEP_MODULES=1` it also writes a netlist from which `tools/unit_cells.sh` counts the cells of each unit |
| `make synth-units` | Synthesis and timing of each unit on its own (not in CI) |
| `make pnr`, `make equiv` | Layout of the 2x2 build and its equivalence check (release steps, not in CI) |

`make test` runs the targets side by side (`TEST_JOBS`, the core count by default), longest first, and stops any target that runs longer than `TEST_TIMEOUT` seconds (1,800 by default, 300 for the three row-stationary generator tests), which then counts as failed. Every target prints the CPU time it used, and the generated C++ of every testbench is compiled through ccache, with its cache in `build/ccache`. Tests listed in `dv/known_failing.txt` are run and reported but do not fail the step. Every simulator build counts line, branch and covergroup coverage, so `make coverage` reads the runs of `make test` instead of running the suite again. To keep the builds short, the simulator unrolls no loop whose body holds more than 300 statements (the psum testbench keeps the default), and the testbenches that simulate for only seconds (`VSIM_QUICK_TARGETS` in the Makefile) compile their generated C++ without optimization. With these settings the 16 unit targets of `make test` used 2,020 s of CPU against 2,839 s before, and the shared cluster build 117 s against 644 s, with the same coverage points hit; the top-level builds have not yet been timed with them. `.ci/run` installs what the flow needs and runs `make lint`, `make test`, `make coverage`, `make elab`, `make formal` and `make mutants`. The tools, their versions and the step that each one runs are listed in `tools/README.rst`.

On the revision before the unroll limit and the unoptimized builds, `.ci/run` on a clean clone with an empty HOME, using all eight cores of the machine, passed in 37 minutes (lint 2, test 22, coverage and elaboration under a minute each, formal 9, mutants 4), and its processes used about 174 CPU-minutes (lint 5, test 133, formal 9, mutants 27). `make test` reported 47 targets passed and 4 failed as known issues, `make formal` 4 proofs passed and 2 undecided as known issues, and `make mutants` 28 rows killed and 2 proved equivalent. On two cores the CPU time alone comes to about 87 minutes if both cores stay busy; a whole run pinned to two cores has not been timed on this revision (see the known issues).

## Measured results

Each figure below was measured on seed 1 at the stated make target, on the RTL of this revision unless the row says otherwise. The synthesis figures come from the revision just before this one, which differs from it only in the command processor's descriptor decoder.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| MAC-active, 28x28 pointwise, 64 to 128 channels, input resident | at least 75% | 93.0% (13,482 cycles from the first feeder read to the last output word written to the buffer); 77.7% over the whole job from doorbell to interrupt (16,146 cycles), which adds the descriptor, the first weight load and the store of the three output tiles to memory | `make test-top-pointwise-perf` |
| MAC-active, 28x28x64 depthwise 3x3, stride 1, padding 1, tensors resident | at least 40% (2,205 cycles) | 29.5% (2,987 cycles from the first feeder read to the last output word) | `make test-top-depthwise-perf` |
| Buffer accesses per MAC, 14x14 3x3, 64 to 64 | at most 0.1 | 0.0069 (50,078 accesses over 7,225,344 products, folded over four channel passes with chains, spill and reload) | `make test-top-conv-access` |
| Doorbell to first MAC, after sleep, input resident, 64-cycle read latency | at most 200 cycles | 216 cycles | `make test-top-wake` |
| Cluster clock enables low after the last completion record | within 64 cycles | every one of the 16 enables low within 64 cycles of the record's write response | `make test-top-idle` |
| Clusters that a mapping leaves out | gated for the whole layer | gated within 20 cycles of the doorbell and held low until the interrupt, in a one-layer and a two-layer job | `make test-top-idle-unused` |
| Clock, full 4x4 build after synthesis, slow corner | 425 MHz | worst setup slack -117.4 ps, 78,582 failing endpoints (3,647,825 cells, 755,989 flops, 586,893 um2) | `make synth SYNTH_KEEP_MODULES=1` |
| Clock, 2x2 build after layout, slow and fast corners | 425 MHz, setup and hold | not measured: the run was stopped at clock-tree synthesis on an earlier revision | `make pnr` |

The synthesis figures are the synthesis tool's own estimate before placement. The cells of each unit, counted by `tools/unit_cells.sh` from the same run, are:

| Unit | Copies | Cells | Flops | Share of cells |
|---|---|---|---|---|
| Clusters | 16 | 2,571,472 | 543,264 | 70.5% |
| Post-processing | 1 | 577,744 | 114,388 | 15.8% |
| Command processor | 1 | 241,291 | 39,523 | 6.6% |
| Psum spill and reload | 1 | 64,379 | 15,362 | 1.8% |
| Feeders | 1 | 55,129 | 13,582 | 1.5% |
| DMA | 1 | 39,856 | 10,761 | 1.1% |
| Activation mesh | 1 | 33,580 | 10,329 | 0.9% |
| Top-level glue | 1 | 31,813 | 0 | 0.9% |
| Global buffer (without its SRAM macros) | 1 | 13,700 | 2,724 | 0.4% |
| Weight path | 1 | 7,723 | 2,020 | 0.2% |
| Weight mesh | 1 | 7,479 | 3,168 | 0.2% |
| Registers | 1 | 3,054 | 746 | 0.1% |
| Power manager | 1 | 602 | 120 | 0.0% |
| Reset synchronizer | 1 | 3 | 2 | 0.0% |

### Coverage

Line and branch coverage of the RTL under `rtl/` (without the bound checkers and the macro models) over every target of `make test`, from `make coverage`. Lines are the statements of procedural blocks, because the simulator gives continuous assignments no line points; branches are the arms of every `if`, `case` and conditional operator. `dv/coverage/exclusions.txt` holds the exclusions with their reasons.

| Unit | Lines | Branches |
|---|---|---|
| Clusters | 712 of 715 (99.6%) | 345 of 347 (99.4%) |
| Command processor | 2,384 of 2,423 (98.4%) | 919 of 939 (97.9%) |
| Common blocks | 97 of 97 (100%) | 60 of 60 (100%) |
| DMA | 412 of 412 (100%) | 183 of 183 (100%) |
| Global buffer | 70 of 70 (100%) | 16 of 16 (100%) |
| Memory wrappers | 56 of 56 (100%) | 27 of 27 (100%) |
| Meshes and feeders | 293 of 293 (100%) | 152 of 152 (100%) |
| Post-processing | 532 of 554 (96.0%) | 229 of 230 (99.6%) |
| Power manager | 31 of 31 (100%) | 12 of 12 (100%) |
| Psum spill and reload | 271 of 271 (100%) | 87 of 87 (100%) |
| Registers | 277 of 278 (99.6%) | 129 of 131 (98.5%) |
| Top level | 62 of 62 (100%) | 2 of 2 (100%) |
| Weight path | 113 of 113 (100%) | 65 of 65 (100%) |
| Block | 5,310 of 5,375 (98.8%) | 2,226 of 2,251 (98.9%) |

All 130 covergroup bins of the test plan and all 68 cover properties are hit.

The layout flow and the equivalence check have been run only on the global buffer alone (`make pnr PNR_TOP=hn_gbuf`, then `make equiv`), where it routed with no DRC violation and proved equivalent to its RTL, but missed setup by 173 ps at the slow corner on its own port budgets. The gate-level test has not been run. The pointwise test measured 17,694 cycles from doorbell to interrupt (70.9%) two revisions ago, before the PE started a pixel once the first window group it reads has landed and before the weight preload; the specification's performance section breaks those cycles down by cause.

## Known issues

- The full 4x4 build misses the 425 MHz clock in synthesis (`make synth SYNTH_KEEP_MODULES=1`), by 117.4 ps with 78,582 failing endpoints, on the revision just before this one, which still had the four-stream descriptor decoder described below. The failing paths are the weight scratchpad writes of every PE (76,800 endpoints, worst -64.8 ps), which the cluster switch's layer state now reaches through the preload's half select, the rounding stage of the post-processing lanes (1,728 endpoints, -117.4 ps), the pooling and feeder-bound checks of the command processor (51 endpoints, -114.1 ps, in logic that this revision takes back and replaces with its earlier form, which missed by -258 ps and -307 ps in the last synthesis before the pipelining) and three DMA paths (-22.1 ps). A synthesis of the psum unit alone misses by 45.3 ps from a reload stream's layer bit through the written-count select and the row arbiter. The synthesis of this exact revision was started and stopped unfinished.
- The depthwise MAC-active figure is 29.5% (2,987 cycles), short of the 40% target (`test-top-depthwise-perf`). The feeders now keep the rows that consecutive passes share in a row buffer, the input sits on banks 0 to 3 and the output on banks 4 to 7, and the test prints each bank's busy and conflict cycles, the feeder stalls and the output stages' occupancy. The specification's performance section gives the floors of each unit (1,740 cycles for the input banks, 1,568 for the output stages and write ports); the post-processing parameter reads, which refill every pass, are not yet placed or counted in that budget.
- Doorbell to first MAC takes 216 cycles against the 200-cycle target (`test-top-wake`). A decoder that reads the descriptor's beats in four streams as they land, with an early wake of the descriptor's clusters and banks, reached 197 cycles in a run on the revision just before this one, but it let the route check see a route table before the feeder programs it is checked against, which refused legal descriptors, and its early wake raised the clock enables of clusters that the running layer leaves out (`test-top-idle-unused`). It is taken back in this revision.
- `test-top-modes` on the 4x4 build runs all seven layers bit-exact, but the two high-reuse layers start feeding only after the layer ahead has written its last output word, where the test requires the next layer to start while the previous one drains. A trace showed the cause: the command processor's single configuration capture buffer is freed only when the feeders take their configuration at the start of the layer's compute phase, which waits for the layer's own input load, so the next descriptor's decode waits too. A hold of the feeders' configuration that frees the buffer at commit has been written but not taken in, because its design review found a handover lost in the cycle of the copy (a hang) and no rule ordering the compute starts of two layers that then wait together.
- `test-top-2x2-modes`, which passed on the previous revision, now fails: its seven layers finish bit-exact, but the high-bandwidth layer 2 starts feeding at cycle 878, after the high-reuse layer 1 has written its last word at 829. Which of this revision's changes (the weight preload, the two-layer psum unit, the feeder row buffer, the buffer's registered grants or the DMA's beat queue) delays it is not yet found.
- The command processor refuses feeder programs that can break the look-ahead rule between PEs (`FIELD_LOOK_AHEAD`) by a sufficient condition. The condition counts every PE that a program serves, although only the PEs of one cluster or chain wait for each other, so it refuses some legal programs (the specification names them). No route rule ties the weight path to the west input of router (0, 0), so a weight table with no listener at all is refused only if another rule refuses it.
- The shared-word part of `FIELD_OUTPUT_GROUP` is evaluated for the first output pass and does not drop words outside the tile, so it can refuse an unusual legal mapping. The pooling check takes up to 256 cycles for a pooled layer with four fmaps. The feeder bound treats columns, rows and passes as independent, so it can refuse an unusual program that moves its tile window between passes without moving its address.
- At most five weight reads can wait for ring space; a sixth waits at the DMA's command port and holds back every read behind it. The psum unit raises its configuration ready while it is in reset.
- Post-processing (577,744 cells) is larger than its 32 lanes need, and each PE selects its own copy of the layer configuration from a wide vector, so the clusters hold 70.5% of the block's cells.
- `make pnr` has not run to completion on the 2x2 build, so routing, DRC, hold and the corners are unchecked, and the routed netlist has not been through `make equiv` or the gate-level test.
- The lines and branches that no test reaches (`build/coverage/uncovered.txt` after `make coverage`) are mostly error arms of the command processor's record and semaphore paths, the default arms of case statements, the constant functions that size the post-processing multiplier's compression tree, which run only at elaboration, and an arm of the cluster sequencer. They have not yet been sorted into missing tests and unreachable logic. The flush input of the skid buffer is tied low at every instance, so its flush arms are reached only by the unit test of the common blocks.
- `make formal` proves delivery through each router of the 2x2 mesh by k-induction (the whole-mesh property follows by a composition argument in the test plan, which rests on the two route rules that validation now enforces), the hazard scoreboard's ordering rule, the ownership rules of the DMA slot table, and that a PE takes no weight flit and runs no layer before its first configuration (`pe_fill`). The progress proof on the 2x2 mesh and the spill-before-reload proof of the psum unit reach no result within their 240 s limits and are listed in `dv/known_failing.txt`. The scoreboard proof assumes the phase engine's insert, query and retire behaviour, and the DMA proof leaves out the AXI tag table of the read engine.
- Mutant rows 20 and 27 are settled by proofs in `make mutants`. Row 20 is a miter of the mutated router against the original from reset. Row 27 rests on the `pe_fill` proof together with the fact that `fill_half_q` is read only under a weight take, which was checked by reading the RTL; a miter of the mutated PE reached no result in 600 s.
- The synthesis linter in `make elab` warns that the gated cluster clocks drive flops that read registers of the ungated clock on the same edge. The warning does not fail the step and is left for the layout run to confirm with real clock skew.
- Under coverage the simulator reports the ready signals of a PE column's psum chain as a combinational loop (UNOPTFLAT), so the cluster testbench builds with warnings not fatal. The synthesis linter of `make elab` finds no combinational loop in the same RTL.
- A whole `.ci/run` pinned to two cores has not been timed on this revision. The one run started was stopped after 75 minutes, because other builds had exhausted the machine's memory and no top-level target had finished, so its time said nothing about two cores. The last two-core measurement, of `make test` alone on an earlier revision, took 53 minutes; this revision adds two top-level tests, cluster and psum cases, and three proofs.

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
