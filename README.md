# Marostica-NoC

Marostica-NoC is a 6x6 mesh network on chip for a datacenter inference accelerator. Every node holds one router and one network interface. A tile reaches the fabric through a 128-bit AXI4 subordinate port, the fabric reaches the tile's memory through a 128-bit AXI4 manager port, and software configures each node through an APB4 port. Packets travel as 288-bit flits (256 data bits and 32 byte strobes) in two message classes of two virtual channels each, routed by dual-path odd-even adaptive routing, and the interfaces restore AXI per-ID order.

The design is hand-written Verilog-2005. The specification of everything seen at the ports and registers is `doc/interface.rst`, the design review table is `doc/design_review.rst`, and software uses the register header `sw/mar_regs.h`.

```
            tile_clk domain            |                 mesh clock (425 MHz)
                                       |
  s_axi  ---->+-----------+            |   +------------+   +-------------+
  (tile as    | mar_cdc   |---AW/W/AR--+-->| mar_ni_req |-->|             |      N
   manager)   | 10 async  |<--B/R------+---| mar_ni_rob |<--| mar_ni_port |<---> |
              | FIFOs,    |            |   +------------+   |  local link |   W--R--E   mar_router
  m_axi  <----| reset     |<--AW/W/AR--+---| mar_ni_tgt |<->|             |      |      (5 ports,
  (tile       | handshake |---B/R------+-->|            |   +-------------+      S       4 VCs x 6 flits)
   memory)    +-----------+            |   +------------+
                                       |   mar_regs (APB4)   mar_qos (AxQOS, token buckets)
```

## Features

| feature | state |
| --- | --- |
| 6x6 mesh top level (`mar_mesh`), MESH_X and MESH_Y parameters, coordinates as ports | built |
| Router: lookahead routing, odd-even admissible set, XY, strict and loose selection with congestion fallback at every hop, separable VC allocator, speculative switch allocator with age and QoS ranking, two stages plus one link cycle per hop | built, own testbench passes |
| Request side: address map with tile and 4 KB interleaved windows, ID remap, 32 + 32 outstanding entries, same-ID stall, burst split, 128-to-256-bit packing, path and lane per ordering group | built |
| Reorder buffer: 4 KB in two 64x256 single-port banks, slots reserved at issue, per-ID release, split-burst merging, B merging | built, own testbench passes |
| Target side: depacketizer, AXI4 manager, response packetization, SLVERR and DECERR | built, tested at the top level |
| Clock crossings: ten Gray-coded FIFOs with a freeze-and-acknowledge reset handshake, tile isolation, mesh-reset record | built, own testbenches pass |
| Registers (APB4) and QoS regulators | built, tested at the top level (`registers`, `error_log`, `counters`, `regulator`) |
| Ordering protocol models in Murphi (`make model`) | both pass |
| Proofs in SymbiYosys (`make formal`) | see results |
| Layout (`make pnr`) | not written yet |

## Using the repository

| command | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on each shipped file list (`rtl/mesh.f`, `rtl/router.f`, `rtl/ni.f`); waivers are in `rtl/lint/waivers.vlt`, each with its reason |
| `make elab` | Yosys reads the whole mesh (2x2) and fails on any latch, combinational loop, undriven or multiply driven net |
| `make test` | the unit testbenches (router, reorder buffer, clock crossing) and the quick set of top-level tests |
| `make perf` | the three performance measurements at 6x6 |
| `make mutants` | runs the rows of the mutant table whose unit's own tests pass (`dv/mutants/`) |
| `make formal` | the SymbiYosys proofs |
| `make model` | the Murphi models (needs the `rumur` package) |
| `make synth` | synthesis and timing of the router and of the interface at the slow ASAP7 corner |
| `make ci` | what CI runs: lint, elab, test and mutants |

CI runs `.ci/run`, which installs its packages and calls `make ci`. Verilator 5.052, slang and Yosys with `read_slang` must be on the path.

## Results

Every figure below names the make target that measured it. Simulation figures are in mesh cycles, with 40-cycle tile memories, from the fixed seeds in the test scripts.

| measurement | target | result | make target |
| --- | --- | --- | --- |
| Zero-load latency of a single-flit packet over h hops, h = 0 to 10 | at most 3h+4 cycles | exactly 3h+4 for every h | `make perf` |
| Transpose reads of 256-byte blocks, dual-path mode, lowest tile | at least 0.22 data flits per cycle | 0.071 (mean about 0.17), missed | `make perf` |
| Uniform random 256-byte writes, flits accepted per tile per cycle | at least 0.40 | 0.237 mean, 0.222 lowest, missed | `make perf` |
| Router stage 1 at the slow ASAP7 corner, after pre-placement buffering | 2.353 ns | 1.729 ns worst path, +598 ps slack, 198,055 cells | `make synth` |
| Interface (`mar_ni`) at the slow ASAP7 corner, after pre-placement buffering | 2.353 ns | -81 ps worst slack, 230,114 cells | `make synth` |
| Router testbench | | 53 passed, 0 failed | `make test` |
| Reorder buffer and request-side loopback testbenches | | 20 passed, 0 failed | `make test` |
| Clock-crossing testbenches | | 95 passed, 0 failed | `make test` |
| Top-level quick set (3x3, all bound checkers on) | | 32 passed and 1 known failure; the `regulator` test, added later, passed when run alone | `make test` |
| Top-level 6x6 functional runs | | 2 passed, 0 failed | `bash dv/tb/run.sh full` |
| SymbiYosys proofs | | 10 passed: allocator exclusivity and release order unbounded; whole-router credit conservation, exclusivity and order bounded at depth 9 to 10; release progress bounded at depth 11 | `make formal` |
| Murphi models | | both pass: ordering 2,806,379 states in about 150 s, request pipeline 100,811 states in about 12 s | `make model` |
| Mutant table (deliberate test bugs applied to copies of the RTL) | 30 rows | all 30 run in CI: 25 killed, 1 proved equivalent with eqy, 2 waived, 2 surviving and listed below | `make mutants` |

The synthesis figures come from Yosys and OpenROAD timing before placement, with no wire load, so they are optimistic. `make synth` times the router and the interface, not the whole mesh.

## Known issues

| item | reason |
| --- | --- |
| Transpose target missed (0.071 against 0.22) | The north and south links of columns 2 and 3 in the middle rows run at 0.81 to 0.87 flits per cycle, and the west half of the mesh receives less than the east half. Not yet diagnosed further. |
| Uniform random write target missed (0.237 against 0.40) | Every tile sits between 0.22 and 0.26. A single tile writing alone reaches 0.50 data flits per cycle (the `regulator` test with the regulator disabled), so the limit appears only under mesh-wide load. Not yet diagnosed. |
| Interface misses 2.353 ns by 81 ps before placement | Found by `make synth`; the failing path is not yet analysed. Only the mesh clock is constrained in that run, so tile-clock paths are not timed. |
| Router and interface are about twice the planned cell count | Each flit-buffer bit needs a write multiplexer because the library has no enable flop. Not yet reduced. |
| `make pnr` is not written | No layout has been run. |
| `make synth` does not time the whole mesh | The router and the interface are timed one at a time; the links between nodes are register to register. |
| Coverage target not yet in CI | `make coverage` does not exist yet. |
| Top-level test `split_last_first` fails | Its stimulus never makes a later read packet land before an earlier one, and the overtaking probe it reads is never written, so the case is not reached. |
| No test mixes XY and odd-even modes | The rule that every tile runs XY or none is a software rule, and only `STATUS.CHANGE_PENDING` is tested. |
| Clock-crossing FIFO can drop an entry pushed in the first few cycles after the other domain's reset asserts | The reset is seen through a synchronizer, so about 5 read-clock plus 4 write-clock cycles pass before the port closes. |
| The crossing's handshake flops take no domain reset | They must keep running through either reset, so both domains must be reset together at power-on. A tile reset must last at least 16 cycles of the slower clock. |
| `STATUS.ISOLATED` reads 1 for a few cycles after a mesh reset alone | The isolation flag resets to 1 and clears once the crossing has resynchronized. |
| AR and AW are each accepted at most every other cycle | The request side stages each address for one cycle before decoding. |
| The error log records the response of a transaction's first failed packet | The specification asks for the most severe one. |
| A credit stall on one response lane at the target also holds the other lane | The target has one response queue. |
| The clock-crossing testbench does not apply B and R backpressure | A duplicated-beat fault in the crossing was found by the top-level tests, not by the unit testbench. |
| Whole-router proofs are bounded | `make formal` proves the whole router at depth 9 to 10 only; pdr did not converge. |
| The Murphi models are reduced | The ordering model merges path and lane into two routes per destination, and the pipeline model covers reads only. |
| Two mutant rows are waived, one is proved equivalent and two survive | Rows 7 and 9 change reset values that are never observed and are waived; row 12 is proved equivalent with eqy. Rows 18 and 28 also change reset values that are never observed, but no proof exists yet, so they are listed as surviving in `dv/known_failures.txt`. |
