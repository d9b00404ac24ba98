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
                           8 feeders  |   packers   ^     | weight flits      |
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

- Descriptor ring with doorbell, a four-entry job queue, refusal of every doorbell while the sticky overflow error is set, completion records and the interrupt.
- Descriptor fetch, validation of every field with a fault record that names the failing field, up to four descriptors in flight, in-order retire, and the buffer hazard scoreboard.
- Precise faults for AXI read errors, illegal descriptors and abort, with a drain and no reset. Write errors are handled too, but tested only in the DMA's own test.
- AXI4 manager with 32 read and 16 write tags, read data landing by tag in any order, 4-D strided tile loads with edge padding and tile stores.
- Global buffer of 8 banks with the region bank swizzle, per-bank round-robin arbitration and per-bank sleep.
- Weight staging ring with early weight reads and the weight packet parser.
- Activation and weight meshes with multicast route tables, active and shadow tables, and layer switching on the last-of-layer flag. Eight activation feeders with zero padding.
- Row-stationary PEs with INT8 and INT4 weights, channel interleaving, zero-activation operand gating, psum chains down each cluster column and the cluster output stage.
- Post-processing lanes with bias, per-channel scale with rounding shift, residual add, saturation, ReLU and ReLU6, and packers that write whole words.
- Cluster clock gating with idle hysteresis and bank sleep.
- Register file with the 64-bit cycle, MAC-active, stall and buffer-access counters.

The top-level tests run 1x1 (pointwise and fully connected) layers with random shapes and mappings. Larger filters, strides and depthwise layers are implemented in the PE and tested there, but not yet at the top level (see Known issues).

## Running

| Command | What it does |
|---|---|
| `make test` | Every unit and top-level test on fixed seeds. This is the test command that CI runs. |
| `make lint` | Verilator `-Wall` and slang on the 4x4 and 2x2 builds |
| `make elab` | The synthesis linter on both builds: no latch, combinational loop, undriven or multiply driven net |
| `make model` | The Murphi protocol models in `model/` (not in CI) |
| `make synth` | Synthesis and timing of the full 4x4 build at the slow corner (not in CI) |
| `make pnr`, `make equiv` | Layout of the 2x2 build and its equivalence check (release steps, not in CI) |

`.ci/run` installs what the flow needs and runs `make lint`, `make test` and `make elab`. The tools, their versions and the step that each one runs are listed in `tools/README.rst`.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| MAC-active, 28x28 pointwise, 64 to 128 channels, input resident | at least 75% | 70.9% (17,694 cycles) | `make test-top-pointwise-perf` |
| MAC-active, 28x28x64 depthwise 3x3 | at least 40% | not measured | none yet |
| Buffer accesses per MAC, 14x14 3x3, 64 to 64 | at most 0.1 | not measured | none yet |
| Doorbell to first MAC | at most 200 cycles | not measured | none yet |
| Cluster clock enables low after the last completion record | within 64 cycles | not measured | none yet |
| Clock, full 4x4 build after synthesis, slow corner | 425 MHz | worst setup slack +3.5 ps, no failing endpoint (3,029,789 cells, 682,667 flops, 502,314 um2) | `make synth` |
| Clock, 2x2 build after layout, slow and fast corners | 425 MHz, setup and hold | not measured: the run was stopped at clock-tree synthesis | `make pnr` |

The synthesis figure is the synthesis tool's own estimate before placement. The layout flow and the equivalence check have been run only on the global buffer alone (`make pnr PNR_TOP=hn_gbuf`, then `make equiv`), where it routed with no DRC violation and proved equivalent to its RTL, but missed setup by 173 ps at the slow corner on its own port budgets. The gate-level test has not been run.

## Known issues

- The pointwise MAC-active figure is 70.9%, short of the 75% target (`make test-top-pointwise-perf`).
- The depthwise MAC-active, buffer-access, doorbell-latency and clock-enable targets have no test yet.
- `make pnr` has not run to completion on the 2x2 build (about 818,000 cells after synthesis), so routing, DRC, hold and the corners are unchecked, and the routed netlist has not been through `make equiv` or the gate-level test.
- The top-level tests generate only 1x1 layers. 3x3, strided, depthwise and padded layers are tested in the PE, cluster and feeder unit tests but not through the whole block, and neither are delivery modes other than the 1x1 mappings', semaphores, write errors, DECERR or a full completion queue.
- Psum chaining between clusters, spill and reload, pooling and more than one fmap per PE are not built. The command processor rejects such descriptors with `FIELD_UNSUPPORTED`.
- The command processor accepts only PE output widths of 1, 2, 4, 8 or 16 channels, which rejects some legal mappings. With an odd channel step per pass and all 16 clusters, validation takes about 256 cycles.
- The routing rule that a cluster port with no listening PE gets no flits is not checked by the command processor. A descriptor that breaks it can hang the array.
- A post-processing gather table holds four words per cluster. A mapping with more unfinished words per cluster would hang, and nothing checks for it.
- The 2x2 build is linted and elaborated but not simulated in `make test`.
- Coverage and formal proofs are not in place. The covergroups are sampled, but only 1x1 layers hit them.
- The synthesis linter in `make elab` warns that the gated cluster clocks drive flops that read registers of the ungated clock on the same edge. The warning does not fail the step and is left for the layout run to confirm with real clock skew.
- Two mutants survive as waived, because they are equivalent (`mutants/waived.tsv`). Neither has been proved equivalent by a tool; the reasons are worked by hand.

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | The RTL, one folder per unit, with `rtl/hn.f` for the design and `rtl/hn_sva.f` for the bound checkers |
| `dv/` | Unit testbenches in `dv/unit/`, the top-level testbench, reference model and tests in `dv/top/`, `dv/tb/`, `dv/model/` |
| `doc/` | Specification, interface, design review and test plan |
| `include/` | The register header |
| `model/` | Murphi models of the layer change and the hazard scoreboard |
| `mutants/` | The mutant table and the scripts that draw and run it |
| `syn/` | Timing constraints and layout settings |
| `tools/` | Everything that names the synthesis, layout, simulation and equivalence tools |
