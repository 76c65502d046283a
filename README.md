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
| Router: lookahead routing, odd-even admissible set, XY, strict and loose selection with congestion fallback at every hop on a measure of free credits downstream, the smaller of the local room and the class-1 room the next router reports for the link beyond when the packet goes on straight there, separable VC allocator and speculative switch allocator both ranked by packet age (injection time carried in the head) and QoS, two stages plus one link cycle per hop | built, own testbench passes |
| Request side: address map with tile and 4 KB interleaved windows, ID remap, 32 + 32 outstanding entries, same-ID stall, AW and AR accepted every cycle, burst split, 128-to-256-bit packing, write data in two 64x256 banks, path and lane per ordering group | built, own loopback testbench passes |
| Reorder buffer: 4 KB in two 64x256 single-port banks, slots taken one by one from a free list per bank at issue and given back at read-out, decode-error reads without slots, per-ID release, split-burst merging, B merging, most severe response logged | built, own testbench passes |
| Target side: 4 KB write data store on macros taking a flit per cycle, per-lane response queues with the B slot reserved at accept, read buffer on macros, AXI4 manager, SLVERR and DECERR | built, tested at the top level |
| Clock crossings: ten Gray-coded FIFOs, a freeze-and-acknowledge reset handshake reset at power-on, a stated reset window, W taken only after its AW, tile isolation, mesh-reset record | built, own testbenches pass (backpressure on every output, one- and two-cycle resets, window sweeps, power-on from X in Icarus) |
| Registers (APB4) and QoS regulators | built, tested at the top level |
| Ordering protocol models in Murphi (`make model`) | both pass |
| Proofs in SymbiYosys (`make formal`) | see results |
| Whole-mesh synthesis and timing (`make synth`) | built, see results |
| Layout of each unit (`make pnr`) | flow built, run on one unit |

## Using the repository

| command | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on each shipped file list (`rtl/mesh.f`, `rtl/router.f`, `rtl/ni.f`); waivers are in `rtl/lint/waivers.vlt`, each with its reason |
| `make elab` | Yosys reads the whole mesh (2x2) and fails on any latch, combinational loop, undriven or multiply driven net |
| `make test` | the unit testbenches (router, reorder buffer and request side, clock crossing), the 3x3 top-level set, one 6x6 random run and the three targets on a short window at 6x6; the unit suites run beside the top-level ones, their lines marked `unit:` |
| `make perf` | the performance measurements at 6x6 (`dv/tb/README.rst`, section Measurements) |
| `make coverage` | the tests on coverage builds, then line and branch coverage of the RTL (at least 90% each), the cover properties and the tests' cover points (`dv/coverage/README.rst`) |
| `make formal` | the SymbiYosys proofs (`formal/README.rst`) |
| `make mutants` | the mutant table, deliberate test bugs applied to copies of the RTL (`dv/mutants/README.rst`) |
| `make model` | the Murphi models (needs the `rumur` package) |
| `make synth` | synthesis of the router and of the interface with their units kept, each timed against its own SDC, and the 6x6 mesh timed from Liberty models of the two blocks |
| `make gates` | gate-level checks outside CI: synthesizes the router and a 2x2 interface when their RTL changed, runs `burst_kinds` on a 2x2 mesh of the two netlists in Verilator, and starts one gate-level node from X in Icarus (`dv/gates/run.sh`) |
| `make pnr` | the OpenROAD flow on each unit in `PNR_UNITS`, one at a time, at full width from `syn/pnr/config.mk`, checked by `syn/pnr/check.sh` |
| `make ci` | what CI runs: lint, elab, test on coverage builds, coverage, formal and mutants, each stage timed |

CI runs `.ci/run`, which installs make, python3, ccache and lcov and calls `make ci`. Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, eqy and Icarus must be on the path. The testbench C++ is split into small files and built through ccache, so a mutant copy recompiles only what its fault changed.

`make gates` builds the mesh from the RTL top (`mar_mesh`, `mar_node`) around the router netlist of `make synth` and an interface netlist of its own, because the interface netlist fixes the mesh size (`MESH_X` and `MESH_Y` are 2 there). The ASAP7 cell models and the fakeram and register-file models are read where the OpenROAD flow's platform directory keeps them. The script copies the fakeram models into the build folder with their write corrected to store the word (the shipped model ORs it into the old one) and their zero-delay specify block removed for Icarus, and it derives the 64x256 model from the 256x256 one. The register-file model of the router's flit buffers (`fakeregfile_32x46`) does not compile as shipped, so its copy also gets a repaired port list and read block, and its write stores the bits that `wmask_in` selects. The read data of every macro model goes to X when the macro is not enabled, as shipped. At time 0 the register-file copies print a warning for each write clock edge seen with an unknown write enable or address, and fill their array with X as shipped, which is expected while every flop is still X. The cell models are used unchanged. The mesh testbench leaves out the unit checkers that bind inside the blocks and keeps the checkers on the router ports and the AXI ports (`dv/tb/README.rst`). The Verilator build is not started with less than `GATE_MIN_GB` (16) GB free, and `BUILD_LOCK` names a lock file to hold while it builds. The power-on test (`dv/gates/mar_node_x_tb.v`) holds both resets of one gate-level node for 16 tile cycles with every flop and RAM word starting at X, then checks on every mesh and tile clock edge that the AXI valid and ready outputs, `pready`, `pslverr`, `irq` and the valid and credit outputs of every link, the local link included, are 0 or 1, and reads the `ID` and `NODE` registers.

`make synth` models each block by its ports only, so the internal paths of a block are timed in that block's own run. A 500 ps wire is charged on every path between blocks. The mesh timing leaves out placement, clock trees and skew, reset paths, block-internal hold and the fast corner. Both blocks exceed 40,000 cells, so `make pnr` takes their units one by one.

## Results

Every figure below names the make target that measured it. Simulation figures are in mesh cycles, with 40-cycle tile memories, from the fixed seeds in the test scripts.

| measurement | target | result | make target |
| --- | --- | --- | --- |
| Zero-load latency of a single-flit packet over h hops, h = 0 to 10 | at most 3h+4 cycles | exactly 3h+4 for every h | `make perf` (`perf_latency`), `make test` (`target_latency_6x6`) |
| Transpose reads of 256-byte blocks, dual-path mode, lowest tile | at least 0.22 data flits per cycle | 0.127 lowest (tile 19), 0.209 mean, missed, measured before the room report was added to the selection; not yet measured with it | `make perf` (`perf_transpose`, run alone) |
| The same on the short window of `make test` | at least 0.22 | 0.133 lowest (tile 13), missed, measured before the room report; not yet measured with it | `make test` (`target_transpose_6x6`) |
| Transpose in odd-even and XY mode, before age-based arbitration | | odd-even 0.054 lowest, 0.174 mean; XY 0.131 lowest, 0.191 mean (3,000-cycle window) | `make perf` (`perf_transpose_oe`, `perf_transpose_xy`) |
| Uniform random 256-byte writes over 16 AXI IDs, flits accepted per tile per cycle | at least 0.40 | 0.331 mean, 0.237 lowest (tile 10), missed | `make perf` (`perf_uniform`, windows of 3,000 and 6,000 cycles through `TB_PLUSARGS`) |
| The same on the short window of `make test` | at least 0.40 | 0.334 mean, missed | `make test` (`target_uniform_6x6`) |
| The same after the write data buffer fix, 6x6, and in odd-even and XY mode | at least 0.40 | not measured: the 6x6 testbench was not rebuilt with the fix | `make perf` (`perf_uniform`, `perf_uniform_oe`, `perf_uniform_xy`) |
| Uniform random writes on the 3x3 mesh, 4,000 cycles after 2,000 of warm-up | | 0.501 mean, 0.470 lowest (tile 0), against 0.469 mean and 0.432 lowest before the buffer fix | `bash dv/tb/run.sh perf_uniform_3x3` |
| Router testbench | | 69 passed, 0 failed | `make test` (`bash dv/router/run.sh`) |
| Reorder buffer and request-side loopback testbenches | | 28 passed, 0 failed | `make test` |
| Clock-crossing testbenches | | 140 passed, 0 failed (FIFO 86, crossing 37, power-on from random state at eight seeds 16, power-on from X in Icarus 1) | `make test` |
| Top-level set (3x3 and 6x6, AXI protocol checkers and every bound checker on) | | 42 passed and 5 known failures (`reset_short_pulses`, `single_beat_rate`, `rob_fast_group`, `target_transpose_6x6`, `target_uniform_6x6`) | `make test` |
| 3x3 top-level set after the write data buffer and review row R4-5 fixes | | 41 passed and 3 failed: `reset_short_pulses` and `rob_fast_group` as listed, and `r4_5_isolation_edge`, whose earlier one-cycle sweep missed the read case; the quarter-cycle sweep now committed passed when run alone | `bash dv/tb/run.sh quick` and `bash dv/tb/run.sh r4_5_isolation_edge` |
| `rob_fast_group`, R beats per cycle of one ID from a fast tile over 1,500 cycles, alone and beside 64 reorder slots held by another ID | beside at least 0.95 of alone | 0.583 alone, 0.583 beside (ratio 1.000), passes | `bash dv/tb/run.sh rob_fast_group` |
| Line and branch coverage of the RTL | 90% each | 99.9% of lines (1,728 of 1,730), 96.9% of branches (4,893 of 5,047), no exclusion; every cover property and every cover point of the tests hit | `make coverage` |
| SymbiYosys proofs | | 10 passed in 664 s on 8 cores: allocator exclusivity unbounded (pdr), reorder-buffer release order by k-induction, whole-router credit conservation, exclusivity and order bounded at depth 9 to 10, release progress bounded at depth 11 (`formal/README.rst` gives why those depths cover the credit loop and the buffers) | `make formal` |
| Murphi models | | both pass: ordering 2,806,379 states in about 150 s, request pipeline 100,811 states in about 12 s | `make model` |
| Mutant table (deliberate test bugs applied to copies of the RTL) | 30 rows | 25 killed, 3 proved equivalent (rows 12 and 28 with eqy, row 18 with a SymbiYosys miter), 2 waived (rows 7 and 9); rows 16, 21 and 30 were settled in a second run of those rows (16 and 21 on their whole unit suites, 30 once its log was line-buffered); rows 11, 23, 25 and 26 left the table when their lines were rewritten, and rows 31 to 34 were drawn in their units | `make mutants`, `python3 scripts/mutants.py run 16 21 30` |
| CI stage times on this 8-core machine | under two hours on 2 cores | lint 182 s, elab 31 s, test 1,304 s (both mesh sizes built once, on coverage builds), coverage 5 s, formal 664 s; the mutant stage took about 35 minutes on 4 jobs in a separate run beside other work. Not measured on 2 cores for this tree | `.ci/run` |
| CI parts on two cores (`taskset -c 6,7`, each stage run on its own, empty HOME and ccache for everything but the mutants, which used a cache warm from the 3x3 builds; the machine was shared and a second two-core job ran on the same cores, so wall times are upper bounds) | under two hours on 2 cores, aiming at half an hour | CPU time (user and sys): lint 186 s, elab 41 s, router testbench build and 59 tests 233 s, reorder buffer testbenches 269 s, clock crossing 138 s, 3x3 coverage build and `smoke_rw` 1,160 s, the other 42 tests of the 3x3 set 489 s, formal 956 s (1,562 s wall, with `router_exclusive` cut off by its 1,200 s limit), mutant stage 3,549 s (2,606 s wall on 2 jobs, 90.7% cache hits, 1,077 s of it in row 30). Not measured on two cores: the 6x6 coverage build and its four tests (the machine-wide 6x6 build lock stayed taken by other builds) and coverage. Not yet shown to fit | `make lint`, `make elab`, each suite's `run.sh`, `make formal`, `make mutants` |
| Gate-level node (1,1) of a 2x2 mesh started from X in Icarus, router netlist on its 35 register-file macros and 2x2 interface netlist, both from commit 39faaea | every control output known after reset | passed: 25 control outputs known on all 393 clock edges of 200 idle mesh cycles and two register reads after a 16-cycle power-on reset, `ID` and `NODE` read correctly; 125 s to build and run | `make gates` |
| `burst_kinds` on a 2x2 mesh of the same netlists in Verilator | passes | failed: the Verilator build stopped at elaboration with 34 errors, because the write probe (`dv/tb/mar_write_probe.sv`) binds to signals inside `mar_ni` that the netlist does not keep, so the test did not run | `make gates` |
| Router (`mar_router`) at the slow ASAP7 corner, before placement | 2.353 ns | +147 ps (flop to link output, with the link budget), +288 ps flop to flop, 45,144 cells, 6,267 flop bits, 35 macros | `make synth` |
| Interface (`mar_ni`), mesh clock | 2.353 ns | +250 ps flop to flop, +144 to +147 ps flop to link output (with the link budget), +120 ps APB PSLVERR; 252,960 cells, 44,393 flop bits, 10 macros | `make synth` (interface run, `syn/synth.sh mar_ni rtl/ni.f syn/mar_ni.sdc`) |
| Interface (`mar_ni`), tile clock | 2.353 ns | +312 ps | `make synth` |
| 6x6 mesh from the block models: router to router links, router to interface, interface to router | 2.353 ns, 500 ps wire charged | +759 ps, +1,207 ps, +619 ps | `make synth` |
| 6x6 mesh: mesh clock ports, tile clocks, hold | | +141 ps, +269 ps, +3 ps | `make synth` |

Cells per unit from `make synth` (slow ASAP7 corner, before placement; a unit's cells include its submodules):

| unit | copies | cells, all copies | flop bits, all copies | macros | what the cells are for |
| --- | --- | --- | --- | --- | --- |
| `mar_rt_in` | 5 | 205,603 | 35,895 | 0 | four VCs of six 288-bit flits per port in flops, each bit with a hold multiplexer, and the read multiplexers |
| `mar_rt_swa` | 1 | 7,663 | 1,552 | 0 | 5x5 crossbar and output registers |
| `mar_rt_vca` | 1 | 5,984 | 220 | 0 | VC allocation ranked by age key |
| `mar_rt_route` | 1 | 4,016 | 76 | 0 | selection, congestion measure and report, next-hop set |
| `mar_ni_rob` | 1 | 88,926 | 13,117 | 2 | per-slot and per-packet descriptor tables in flops, release lists, R unpacking |
| `mar_ni_tgt` | 1 | 65,348 | 11,657 | 6 | ejection lanes, write and read tables, per-lane response queues |
| `mar_ni_req` | 1 | 53,704 | 10,050 | 2 | outstanding tables (2 x 14,600 cells), packing, remap groups |
| `mar_cdc` | 1 | 39,267 | 8,514 | 0 | ten depth-8 FIFOs with their data in flops |
| `mar_regs` | 1 | 3,086 | 636 | 0 | register map, error log, counters |
| `mar_ni_port` | 1 | 1,807 | 325 | 0 | local link multiplexer and credit counters |
| `mar_qos` | 1 | 821 | 94 | 0 | priority mapping and token buckets |

## Known issues

| item | reason |
| --- | --- |
| Transpose target missed (0.127 lowest, 0.209 mean against 0.22), and the second attempt is not yet measured | Age-based arbitration raised the lowest tile from 0.071 to 0.127. The column 2 and 3 links across the middle rows still ran at 0.91 to 0.97 flits per cycle, and column-2 sources fell back only 7 to 18% of the time because both of their outputs lead onto saturated links. The selection now takes the smaller of the local room and the room the next router reports for the link beyond it, and uses that report only when the packet has two or more hops left on the output's axis and so goes on straight at the next router, as design review row R5-1 requires. The router testbench checks both rules. The 6x6 figures for this measure will come from the merged tree. On this branch the 6x6 testbench has not been built with it, so `perf_transpose`, `perf_sweep`, `target_transpose_6x6`, `target_latency_6x6` and `random_full_6x6` have not been run on it, and the `THRESH` reset value (6) was not chosen from a sweep of the new measure. |
| Uniform random write target missed (0.331 mean, 0.237 lowest against 0.40), not remeasured at 6x6 after the buffer fix | The write path tables of `perf_uniform_3x3` showed the request side's write data buffer sending a packet at about half rate: a bank read that lost to a write fell into step with the writes that followed, so every later write took the bank too. The buffer now holds such a write a cycle, which removed every empty-buffer gap (0.28 of cycles to 0) and raised the 3x3 mean from 0.469 to 0.501. What remains at 3x3: the local link refuses a request flit for lack of credit in 0.29 of cycles, a staged AW waits on the same-ID stall in 0.22, and `s_axi` W is stalled in 0.11 of tile cycles. The testbench presents W in every cycle and never reaches its limit of 32 writes, but it takes the 16 IDs in a fixed rotation, so a write waits whenever its ID is still in flight to another tile. |
| `reset_short_pulses` not yet passing with the corrected checker | The design drops RVALID only in its own synchronized reset, and the protocol checker now holds each side of a port to its own reset. A first version of that change reported withdrawals at power-on from the random state ahead of the first reset, and the version that waits for the synchronizer to fill has not been run at the top level. |
| Interface link outputs and APB PSLVERR keep less than 150 ps of slack before placement | Every flop-to-flop path of the mesh clock has at least +250 ps. The link outputs (+144 to +147 ps) leave straight from flops into the link budget, and PSLVERR (+120 ps) comes through the zero-wait-state APB decode, so neither changes with the logic behind it. The read issue reached this without added latency: each piece is cut a cycle ahead, and the window of the next piece is stepped on the burst type alone, because a piece that is not the last of an INCR burst always ends on a window boundary. |
| Interface is about 2.6 times its planned cell count | The reorder buffer's per-slot tables and the request side's outstanding tables are the largest parts. The router is within its plan, at 45,144 cells, since its flit buffers moved onto register-file macros. |
| `make pnr` has been run on one unit only | `mar_rt_vca`: every net routed, no DRC violation, +392 ps setup at the slow corner and +8 ps hold at the fast corner. The other units have not been laid out. |
| No gate-level top-level test has run | `make gates` starts a gate-level node from X in Icarus and passes, but `burst_kinds` on the 2x2 gate-level mesh was not built, because the write probe of the mesh testbench binds to signals inside `mar_ni` that the interface netlist does not keep. The gate-level mesh build must leave that probe out, as it leaves out the unit checkers. Earlier runs were not started for lack of memory (the script needs `GATE_MIN_GB`, 16 GB, free), and a lint run of the whole gate-level mesh with earlier netlists was killed at 9.5 GB, so the build may also need more memory than this machine has. |
| Router exclusivity proof not timed on an idle machine since the congestion report was added | With the report as a free input of the proof harness, `router_exclusive` passed in 2,630 s under a machine load of about 30, after a first run timed out at the 1,200 s limit of `make formal` (`FORMAL_TIMEOUT=3600 bash formal/run.sh router_exclusive`). The other router proofs passed within the limit. |
| `router_exclusive` not yet proved with the register-file buffers | On a machine loaded by other work the proof reached depth 7 of 9 in 3,000 s and timed out. Its proof model has the same size as before the buffers moved (3,494 registers, 73,186 AND gates), because flit data lies outside its cone, and the previous RTL ran at the same pace beside it. `router_order`, `router_credit` and `router_cover` passed at their depths. |
| Whole-router proofs are bounded | The router's credit, exclusivity and order proofs are bounded at depth 9 to 10 (`formal/README.rst`); k-induction of the credit proof at depth 4 failed with counter-range invariants. |
| CI is not yet shown to fit two cores | The parts measured on two cores add up to about 2,300 s of CPU time for the test stage without its 6x6 build and tests, and 3,549 s for the mutant stage, so the whole run exceeds the half-hour aim on two cores before the 6x6 build and the proofs are counted. The 6x6 build, coverage and formal were not measured on two cores. |
| Mutant row 30 costs 15 minutes | With the regulator's reset inverted, the `regulator` test's idle watchdog and rate check fire, but the test goes on until its 900 s wall-clock limit. The test needs to stop at its first error. |
| `router_exclusive` can exceed its time limit on two shared cores | On two cores shared with another two-core job, the proof was cut off at the 1,200 s limit of `formal/run.sh` and failed, while the other nine proofs passed. |
| The Murphi models are reduced | The ordering model merges path and lane into two routes per destination, and the pipeline model covers reads only. |
| No test mixes XY and odd-even modes | The rule that every tile runs XY or none is a software rule, and only `STATUS.CHANGE_PENDING` is tested. |
| A four-cycle tile reset at a slow tile clock upsets the target | A trial of `r4_5_isolation_edge` with the target's reset held four mesh cycles at a tile clock ratio of 1.7 (about 2.4 tile cycles) reported `m_axi` AW withdrawn before AWREADY and, a few hundred cycles later, a B at the target with no outstanding write of its ID (`mar_ni_tgt_checker`). At a ratio of 2.3 the same pulse, below the two-edge minimum, gave the second error. It was seen on the build with the review row R4-5 fix and was not tried without it. The committed test holds the reset 20 cycles. Not yet diagnosed. |
| A reset of one domain alone must span two edges of its clock | A one-edge asynchronous pulse can be missed by its own domain's synchronizer while the other domain sees it; the specification states the minimum and the design does not detect a shorter pulse. |
