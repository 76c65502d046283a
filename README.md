# Marostica-NoC

Version 0.9. Release 1.0 waits for the layouts of the interface units `mar_cdc`, `mar_ni_req`, `mar_ni_rob` and `mar_ni_tgt`, which have not been completed (see Known issues). The transpose and uniform-write targets are missed, as the results table states.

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
| Request side: address map with tile and 4 KB interleaved windows, ID remap, 32 + 32 outstanding entries, same-ID stall, AW and AR accepted every cycle, burst split, 128-to-256-bit packing, write data in two 64x256 banks with a ring per request lane, path per ordering group and lane by queue length, the two request lanes interleaved flit by flit on the injection link | built, own loopback testbench passes |
| Reorder buffer: 4 KB in two 64x256 single-port banks, slots taken one by one from a free list per bank at issue and given back at read-out, decode-error reads without slots, per-ID release, split-burst merging, B merging, most severe response logged | built, own testbench passes |
| Target side: 4 KB write data store on macros taking a flit per cycle, per-lane response queues with the B slot reserved at accept, read buffer on macros, AXI4 manager, SLVERR and DECERR | built, tested at the top level |
| Clock crossings: ten Gray-coded FIFOs, a freeze-and-acknowledge reset handshake reset at power-on, a stated reset window, W taken only after its AW, tile isolation, mesh-reset record | built, own testbenches pass (backpressure on every output, one- and two-cycle resets, window sweeps, power-on from X in Icarus) |
| Registers (APB4) and QoS regulators | built, tested at the top level |
| Ordering protocol models in Murphi (`make model`) | both pass |
| Proofs in SymbiYosys (`make formal`) | see results |
| Whole-mesh synthesis and timing (`make synth`) | built, see results |
| Layout of each unit (`make pnr`) | flow built; every router unit and `mar_ni_port`, `mar_regs` and `mar_qos` meet every check, the other interface units are not laid out, see known issues |

## Using the repository

| command | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on each shipped file list (`rtl/mesh.f`, `rtl/router.f`, `rtl/ni.f`); waivers are in `rtl/lint/waivers.vlt`, each with its reason |
| `make elab` | Yosys reads the whole mesh (2x2) and fails on any latch, combinational loop, undriven or multiply driven net |
| `make test` | the unit testbenches (router, reorder buffer and request side, clock crossing), the 3x3 top-level set, one 6x6 random run and the three targets on a short window at 6x6; the unit suites run beside the top-level ones, their lines marked `unit:`. A CI run builds the unit and 3x3 testbenches with coverage and the 6x6 testbench without it (`TB_PLAIN_SIZES=6`) |
| `make perf` | the performance measurements at 6x6 (`dv/tb/README.rst`, section Measurements) |
| `make coverage` | the tests on coverage builds, then line and branch coverage of the RTL (at least 90% each), the cover properties and the tests' cover points (`dv/coverage/README.rst`) |
| `make formal` | the SymbiYosys proofs (`formal/README.rst`) |
| `make mutants` | the mutant table, deliberate test bugs applied to copies of the RTL (`dv/mutants/README.rst`) |
| `make model` | the Murphi models (needs the `rumur` package) |
| `make synth` | synthesis of the router and of the interface with their units kept, each timed against its own SDC, and the 6x6 mesh timed from Liberty models of the two blocks |
| `make gates` | gate-level checks outside CI: synthesizes the router and a 2x2 interface when their RTL changed, runs `burst_kinds` on a 2x2 mesh of the two netlists in Verilator, and starts one gate-level node from X in Icarus (`dv/gates/run.sh`) |
| `make pnr` | the OpenROAD flow on each unit in `PNR_UNITS`, one at a time, at full width from `syn/pnr/config.mk`, checked by `syn/pnr/check.sh` |
| `make ci` | what CI runs: lint, test on coverage builds, coverage and mutants in turn, with elab and then formal run one job at a time beside them (their lines marked `elab:` and `formal:`), each stage timed |

CI runs `.ci/run`, which installs make, python3, ccache and lcov and calls `make ci`. Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, eqy and Icarus must be on the path. The testbench C++ is split into files of about 40,000 statements and built through ccache. The mutant stage builds one copy per suite with every row of the suite behind its own plusarg select, so it builds four testbenches however many rows the table holds. The unit testbenches compile their C++ at `-O0` (reorder buffer, clock crossing) or at `-O1` for the per-cycle code only (router), because their runs take seconds and their builds minutes. The formal stage runs beside the others because its longest proof holds one core for most of the stage.

`make gates` builds the mesh from the RTL top (`mar_mesh`, `mar_node`) around the router netlist of `make synth` and an interface netlist of its own, because the interface netlist fixes the mesh size (`MESH_X` and `MESH_Y` are 2 there). The ASAP7 cell models and the fakeram and register-file models are read where the OpenROAD flow's platform directory keeps them. The script copies the fakeram models into the build folder with their write corrected to store the word (the shipped model ORs it into the old one) and their zero-delay specify block removed for Icarus, and it derives the 64x256 model from the 256x256 one. The register-file model of the router's flit buffers (`fakeregfile_32x46`) does not compile as shipped, so its copy also gets a repaired port list and read block, and its write stores the bits that `wmask_in` selects. The read data of every macro model goes to X when the macro is not enabled, as shipped. The macro's read data is unknown after a cycle without a read and shows the old word of a row being written, so the RAM wrapper (`mar_ram_sp`) of the reorder buffer, whose unpacker takes several beats from one read, keeps the last word read in a register of its own (`HOLD`). The other RAM users take the read word in the cycle after the read. Its RTL model (`mar_ram_sp_model`) behaves like the macro, so the RTL tests exercise the same hold register. At time 0 the register-file copies print a warning for each write clock edge seen with an unknown write enable or address, and fill their array with X as shipped, which is expected while every flop is still X. The Icarus power-on test reads the netlists as synthesized, with the PDK cell models unchanged. For Verilator, Yosys reads each netlist with the Liberty files of its cells and flattens it into plain gates and flops, so the mesh test checks the cell functions as the Liberty files state them. Each flat netlist is then compiled once into a library of its own (`verilator --lib-create`) with its macro models, and the mesh testbench reaches it through a wrapper that has the block's name and ports. This is needed because Verilator expands a netlist once per node. A first build of the flat netlists straight into the 2x2 mesh reached 11.9 GB in the Verilator front end after six minutes and was stopped. Measured from an empty build folder and compiler cache with `taskset -c 2-7 make gates JOBS=3`, under `/usr/bin/time` and a sampler of process memory, on the shared 8-core machine beside layouts and a CI run, synthesis took 146 s and 0.4 GB for the router and 440 s and 1.4 GB for the 2x2 interface (the two ran side by side). Flattening took 1.2 GB and 28 s for the router and 6.5 GB and 201 s for the interface. The router library took 1.3 GB and 148 s, and the interface library 5.3 GB and 648 s at three jobs. The 2x2 testbench then builds in 105 s, `gates_burst_kinds` simulates 65 µs in 65 s, and the Icarus power-on test takes 191 s with its build. The whole `make gates` after synthesis took 23 minutes wall at a peak of 6.7 GB. The flat netlists and the libraries stay in `build/gates` and are rebuilt only when a netlist is newer, so you must delete `build/gates/lib` after you change a macro model. The flattening and the library builds are not started with less than `GATE_MIN_GB` (12) GB free, and `BUILD_LOCK` names a lock file to hold while they run. The mesh testbench leaves out the unit checkers and the probes that bind inside the blocks and keeps the checkers on the router ports and the AXI ports (`dv/tb/README.rst`). The power-on test (`dv/gates/mar_node_x_tb.v`) holds both resets of one gate-level node for 16 tile cycles with every flop and RAM word starting at X, then checks on every mesh and tile clock edge that the AXI valid and ready outputs, `pready`, `pslverr`, `irq` and the valid and credit outputs of every link, the local link included, are 0 or 1, and reads the `ID` and `NODE` registers.

`make synth` models each block by its ports only, so the internal paths of a block are timed in that block's own run. A 500 ps wire is charged on every path between blocks. The mesh timing leaves out placement, clock trees and skew, reset paths, block-internal hold and the fast corner. Both blocks exceed 40,000 cells, so `make pnr` takes their units one by one.

A unit laid out alone gives every port delay against the clock at one of its own flops (`-reference_pin` in `syn/mar_router.sdc` and `syn/mar_ni.sdc`), not against the ideal clock edge. The flops of the neighbouring unit or block that drive and take those ports see about the same clock insertion delay, so after clock tree synthesis a port path is timed as the flop-to-flop path it is in the chip, for hold as well as setup. Before the clock tree is built the two references are the same, so the budgets and `make synth` are unchanged. The skew between the clock trees of two blocks is not modelled in a unit layout, which assumes that the mesh clock tree balances the blocks. `syn/pnr/check.sh` fails a layout when a metric, a report section or the final netlist or constraints are missing, or when a data port lacks its minimum or its maximum delay.

## Results

Every figure below names the make target that measured it. Simulation figures are in mesh cycles, with 40-cycle tile memories, from the fixed seeds in the test scripts. The tree measured is the one CI ran unless a row names another commit.

| measurement | target | result | make target |
| --- | --- | --- | --- |
| Zero-load latency of a single-flit packet over h hops, h = 0 to 10 | at most 3h+4 cycles | exactly 3h+4 for every h | `make test` (`target_latency_6x6`), `make perf` (`perf_latency`) |
| Transpose reads of 256-byte blocks, dual-path mode, lowest tile | at least 0.22 data flits per cycle | 0.112 lowest (tile 13), 0.209 mean, missed; 2.5% of two-way loose heads left their PATH axis, busiest link 0.980 flits per cycle | `make perf` (`perf_transpose`) |
| The same on the short window of `make test` | at least 0.22 | 0.112 lowest (tile 19), 0.210 mean, missed; 2.0% of two-way loose heads left their PATH axis, busiest link 0.981 flits per cycle | `make test` (`target_transpose_6x6`) |
| Transpose with age arbitration only, before the room report (commit ea56df4) | at least 0.22 | 0.127 lowest (tile 19), 0.209 mean, missed | `make perf` (`perf_transpose`) |
| Transpose in odd-even and XY mode, before age arbitration | | odd-even 0.054 lowest, 0.174 mean; XY 0.131 lowest, 0.191 mean (3,000-cycle window) | `make perf` (`perf_transpose_oe`, `perf_transpose_xy`) |
| Uniform random 256-byte writes over 16 AXI IDs, flits accepted per tile per cycle, dual-path mode, with the two request lanes interleaved on the injection link | at least 0.40 | 0.315 mean, 0.211 lowest (tile 28), missed; before the interleaving 0.331 and 0.244 (tile 16). Both request lanes of a tile sit inside a stalled packet most of the time (gaps 1.41 lane cycles per cycle), the link refuses a request flit for lack of credit in 0.64 of cycles, class 0 flits wait 17.2 cycles per hop beyond the three-cycle hop, busiest link 0.589 flits per cycle. The drain and memory compare after the window did not finish within the 900 s test limit on the loaded machine, so the run has no verdict | `bash dv/tb/run.sh perf_uniform` |
| The same on the short window of `make test` | at least 0.40 | 0.316 mean, 0.161 lowest (tile 28), missed; before the interleaving 0.326 and 0.203 (tile 22); busiest link 0.633 flits per cycle | `bash dv/tb/run.sh target_uniform_6x6` |
| Uniform random writes in odd-even and XY mode, with the request lanes interleaved | | odd-even 0.314 mean, 0.139 lowest (tile 10); XY 0.391 mean, 0.334 lowest (tile 14); before the interleaving odd-even 0.317 and 0.137 (tile 10), XY 0.379 and 0.306 (tile 9). The odd-even run passed its end checks (drain, memory compare); the XY run did not finish its drain within the 900 s test limit on the loaded machine | `bash dv/tb/run.sh perf_uniform_oe perf_uniform_xy` |
| Uniform random writes on the 3x3 mesh, 4,000 cycles after 2,000 of warm-up | | 0.498 mean, 0.479 lowest (tile 6) with the request lanes interleaved; 0.499 and 0.469 (tile 4) on the tree before, and 0.469 and 0.432 before the write data buffer fix | `bash dv/tb/run.sh perf_uniform_3x3` |
| Switch matching and lane pinning under uniform writes on the 3x3 mesh | | an input with a VC holding a flit, a credit and its output VC sent nothing while that output was idle in 0.009 of input cycles (0.023 of the ready ones); strict request heads waited for a VC 0.563 times per router cycle, and in 0.296 of them (0.526 of the waits) the other request VC at their output was unallocated | `bash dv/tb/run.sh perf_uniform_3x3` |
| Router testbench | | 69 passed, 0 failed | `make test` |
| Reorder buffer and request-side loopback testbenches | | 28 passed, 0 failed | `make test` |
| Clock-crossing testbenches | | 140 passed, 0 failed (FIFO 86, crossing 37, power-on from random state at eight seeds 16, power-on from X in Icarus 1) | `make test` |
| Top-level set (3x3 and 6x6, AXI protocol checkers and every bound checker on) | | 53 passed and 2 known failures (`target_transpose_6x6`, `target_uniform_6x6`) | `make test` |
| `rob_fast_group`, R beats per cycle of one ID from a fast tile, alone and beside 64 reorder slots held by another ID | beside at least 0.95 of alone | 0.583 alone, 0.583 beside, passes | `make test` |
| Line and branch coverage of the RTL over the unit suites, the 3x3 set on a coverage build and the 6x6 tests | 90% each | 99.9% of lines (1,841 of 1,843), 99.0% of branches (4,548 of 4,595), no exclusion; all 60 cover properties and cover points hit, among them the corner cases `cc_column_no_split` 9,024, `cc_split_last_first` 6, `cc_group_flip_at_landing` 14, `cc_tile_reset_reads` 395, `cc_narrow_sparse_write` 4,489 and `cc_narrow_unaligned_read` 5,279, and `fallback_taken` 513, `fallback_refused` 19,293, `rresp_exokay_beat_at_isolation` 1 | `make coverage` (the CI run below) |
| SymbiYosys proofs | | 9 passed, one at a time on the loaded machine (`JOBS=1 bash formal/run.sh`, 1,125 s wall, 744 s CPU): allocator exclusivity unbounded (pdr); a head among the oldest requesters loses at most nine allocations of an output VC in a row, unbounded (`vca_fair`, pdr, 139 s); whole-router credit conservation, one holder per output VC and flit order unbounded by k-induction with buffer invariants (`router_credit_order`, 568 s); reorder-buffer release order by k-induction (274 s); release within 5 cycles with R never stalled, unbounded by k-induction with progress invariants (`rob_progress`, 7 s). No cycle bound for a waiting head in the router (see known issues). The CI run of an earlier tree had 10 proofs, with the router proofs bounded at depth 9 to 10, in a 742 s formal stage | `make formal` |
| Murphi models | | both pass: ordering 2,806,379 states in about 150 s, request pipeline 100,811 states in about 12 s | `make model` |
| Mutant table (deliberate test bugs applied to copies of the RTL) | 30 rows | 26 killed, 3 proved equivalent (rows 12 and 28 with eqy, row 18 with a SymbiYosys miter), 1 waived (row 7); row 9 left the table with its waiver when its line was rewritten, and row 35 was drawn in its unit; rows 11, 23, 25 and 26 left earlier for the same reason | `make mutants` |
| CI on two cores of this machine, commit 86586dc (`taskset -c 0,1 .ci/run` from a fresh clone with an empty HOME and compiler cache, beside layouts and a gate-level build on the other cores) | under two hours on 2 cores, aiming at half an hour | passed in 54.1 minutes wall, 104 CPU-minutes (user and sys), 4.7 GB peak: lint 173 s, elab 34 s, test 2,589 s (the 6x6 testbench built in 1,441 s), coverage 5 s, mutants 473 s, with formal (995 s) beside them. The half-hour aim is missed | `.ci/run` |
| The same on commit c510186, before the end of isolation under load was fixed | | passed in 49.5 minutes wall, 90 CPU-minutes: lint 152 s, elab 27 s, test 2,355 s with the three `tile_reset_lengths` tests failing as known failures, coverage 5 s, mutants 450 s, formal 619 s beside them | `.ci/run` |
| Cover points of the 3x3 set without the three `tile_reset_lengths` runs (plain build, not a coverage run, before the CI run above) | every `cc_` corner-case point hit | 48 passed, 0 failed, 745 s of test run time at two tests at a time. `cc_group_flip_at_landing` 10 hits, 4 in `group_flip_landing` (2 of them accepted in the tile cycle of the last handshake, the same at seed offsets 1 to 4) and 6 in `model_c2`. The other corner-case points: `cc_column_no_split` 1,217, `cc_split_last_first` 2, `cc_tile_reset_reads` 113, `cc_narrow_sparse_write` 713, `cc_narrow_unaligned_read` 961. `fallback_taken` and `fallback_taken_at_source` 15 each, all at the source router in `fallback_hotspot`: 1 of 95 loose two-way hops at THRESH 6, 11 of 107 at THRESH 12 and 3 in the drain at the fixed seed, and 27 to 35 and 82 to 85 in the two phases at seed offsets 1 to 3 | `bash dv/tb/run.sh` with the 48 test names, and `SEED_OFFSET=n bash dv/tb/run.sh group_flip_landing` or `fallback_hotspot` |
| Router (`mar_router`) at the slow ASAP7 corner, before placement (commit 86586dc) | 2.353 ns | +147 ps worst (flop to link output, with the link budget), +185 ps flop to flop, +632 ps input to flop; 45,522 cells, 6,459 flop bits, 35 macros | `make synth` |
| Interface (`mar_ni`), mesh clock (commit 86586dc) | 2.353 ns | +120 ps worst (APB address to PSLVERR, no wait state), +250 ps flop to flop, +144 ps flop to output; 254,215 cells, 44,925 flop bits, 10 macros. With the read word held in all ten RAMs (commit c510186) the same run gave +123 ps flop to flop, 260,465 cells and 46,530 flop bits | `make synth` |
| Interface (`mar_ni`), tile clock (commit 86586dc) | 2.353 ns | +312 ps | `make synth` |
| 6x6 mesh from the block models: router to router links, router to interface, interface to router (commit 86586dc) | 2.353 ns, 500 ps wire charged | +823 ps, +1,180 ps, +753 ps | `make synth` |
| 6x6 mesh: mesh clock, mesh outputs, tile clocks, hold (commit 86586dc) | | +618 ps, +141 ps, +350 ps, +3 ps | `make synth` |
| Layout of `mar_rt_vca` (commit eb211cb, pins two tracks apart) | every net routed, no DRC violation, no negative slack | met: 7,302 cells, 0 DRC violations, +119 ps setup (slow corner), +20 ps hold (fast corner), every port with a minimum and a maximum delay; 27 minutes on 2 threads beside other work. An earlier tree with the earlier unit constraints met them at +392 ps and +8 ps | `make pnr PNR_UNITS=mar_rt_vca` |
| Layout of `mar_rt_route` (commit d15b358, pins two tracks apart) | the same | met: 6,102 cells, all 6,888 nets routed, 0 DRC violations after four passes (1,317 after the first), +243 ps setup (slow corner), +44 ps hold (fast corner), every port with a minimum and a maximum delay; 16 minutes on 2 threads beside other work. With pins one track apart, two M4 spacing violations between the clock pin and its neighbours stayed from the fourth pass until the run was stopped in the twentieth | `make pnr PNR_UNITS=mar_rt_route` |
| Layout of `mar_ni_port` (commit 8e56428, port delays from a flop's clock) | the same | met: 2,361 cells, every net routed, 0 DRC violations, +98 ps setup (slow corner), +24 ps hold (fast corner), every port with a minimum and a maximum delay; 53 minutes on 2 threads beside other work | `make pnr PNR_UNITS=mar_ni_port` |
| Layout of `mar_regs` (commit d15b358, pins two tracks apart) | the same | met: 3,878 cells, all 3,648 nets routed, 0 DRC violations after four passes (1,133 after the first), +43 ps setup (slow corner), +29 ps hold (fast corner), every port with a minimum and a maximum delay; 26 minutes on 2 threads beside other work. The die was not changed, because global routing used 11% of the routing resources with no overflow | `make pnr PNR_UNITS=mar_regs` |
| Layout of `mar_qos` (commit d15b358, pins two tracks apart) | the same | met: 1,582 cells, all 1,488 nets routed, 0 DRC violations after four passes (326 after the first), +957 ps setup (slow corner), +32 ps hold (fast corner), every port with a minimum and a maximum delay; 6 minutes on 2 threads beside other work. With pins one track apart (commit f079835) it also met every check, at +957 ps and +30 ps | `make pnr PNR_UNITS=mar_qos` |
| Layout of `mar_rt_swa` (commit f079835, 20% core utilization, pins one track apart) | the same | met: 11,329 cells, all 11,967 nets routed, 0 DRC violations after eight passes (6,474 after the first, most of them M2 end-of-line rules among the cells), +41 ps setup (slow corner), +31 ps hold (fast corner), every port with a minimum and a maximum delay; 85 minutes on 2 threads beside other work, 64 of them in detailed routing, at 5.5 GB. Its 3,937 pins take 58% of the edge slots | `make pnr PNR_UNITS=mar_rt_swa` |
| Layout of `mar_rt_in` with its register-file buffers (commit 46eb167, 5 um macro halo, 30% core utilization, pins two tracks apart) | the same | met: 10,319 cells and 7 macros, all 9,165 nets routed, 0 DRC violations after six passes (1,855 after the first, most of them M2 end-of-line rules among the cells), +89 ps setup (slow corner), +2 ps hold (fast corner) after 640 hold buffers, every port with a minimum and a maximum delay; 34 minutes on 2 threads beside other work, at 3.9 GB. With a 2 um halo and 40% (commit 8e56428) detailed routing was stopped after 77 minutes, with 2,199 violations left by its first pass around the macros | `make pnr PNR_UNITS=mar_rt_in` |
| Layout of `mar_cdc` (commit eb211cb, second attempt) | the same | not finished: 41,899 cells after synthesis, no hold violation to repair after clock tree synthesis or global route, +82 ps setup after clock tree synthesis and +85 ps after global route (slow corner); detailed routing at 12.7 GB left 7,817 violations after its first pass (26 minutes) and 472 after its second, and was stopped for lack of time at 314 in its third, 95 minutes into the flow on 2 threads beside other work | `make pnr PNR_UNITS=mar_cdc` |
| Layout of `mar_ni_req` (commit eb211cb, first attempt) | the same | failed: 61,286 cells after synthesis, -313 ps worst setup slack and -5,557 ps total after clock tree synthesis (slow corner), and global routing stopped with 55 overflows left (GRT-0116) after 46 minutes on 2 threads | `make pnr PNR_UNITS=mar_ni_req` |
| Gate-level node (1,1) of a 2x2 mesh started from X in Icarus, router netlist on its 35 register-file macros and 2x2 interface netlist (commit 86586dc) | every control output known after reset | passed: 25 control outputs known on all 393 clock edges of 200 idle mesh cycles and two register reads after a 16-cycle power-on reset, `ID` and `NODE` read correctly | `make gates` |
| `burst_kinds` on a 2x2 mesh of the same netlists in Verilator, flattened to their Liberty functions (router 246,686 cells, interface 1,000,712) and compiled once per block | passes | passed: no read data error, no AXI protocol, route or link checker fired over 13,898 handshakes and 2,304 heads, and the memory image (10,879 bytes) matches the model. The run before the reorder buffer's RAM wrapper kept its read word (commit 819cf89) failed with 219 read data errors on later beats of INCR and WRAP reads | `make gates` |

Cells per unit from `make synth` on commit 86586dc (slow ASAP7 corner, before placement; a unit's cells include its submodules):

| unit | copies | cells, all copies | flop bits, all copies | macros | what the cells are for |
| --- | --- | --- | --- | --- | --- |
| `mar_rt_in` | 5 | 27,437 | 4,535 | 35 | four VCs of six 288-bit flits per port in seven 32x46 register-file macros, and the head fields and straight-ahead bits of every slot in flops for the front copies |
| `mar_rt_swa` | 1 | 7,663 | 1,552 | 0 | 5x5 crossbar and output registers |
| `mar_rt_vca` | 1 | 5,909 | 220 | 0 | VC allocation ranked by age key |
| `mar_rt_route` | 1 | 3,972 | 76 | 0 | selection flags in four variants per output pair, room and report, next-hop set |
| `mar_ni_rob` | 1 | 90,420 | 13,631 | 2 | per-slot and per-packet descriptor tables in flops, release lists, R unpacking |
| `mar_ni_tgt` | 1 | 65,490 | 11,675 | 6 | ejection lanes, write and read tables, per-lane response queues |
| `mar_ni_req` | 1 | 53,323 | 10,050 | 2 | outstanding tables (two copies, 29,129 cells), packing, remap groups |
| `mar_cdc` | 1 | 39,267 | 8,514 | 0 | ten depth-8 FIFOs with their data in flops |
| `mar_regs` | 1 | 3,086 | 636 | 0 | register map, error log, counters |
| `mar_ni_port` | 1 | 1,807 | 325 | 0 | local link multiplexer and credit counters |
| `mar_qos` | 1 | 821 | 94 | 0 | priority mapping and token buckets |

## Known issues

| item | reason |
| --- | --- |
| Transpose target missed (0.112 lowest, 0.210 mean on the short window against 0.22) | Two design attempts were made. Age arbitration (injection time in the head, a 5-bit age key in switch and VC allocation) raised the lowest tile from 0.071 to 0.127. The room report (each router tells its upstream neighbor the class-1 room of the output straight ahead, and a loose head that goes on straight takes the smaller of that and its own room) did not raise it further: 0.112 lowest and 0.209 mean in `make perf`, 0.112 and 0.210 on the short window of `make test`. The column 2 and 3 links across the middle rows stay at about 0.98 flits per cycle, and only about 2% of two-way loose heads leave their PATH axis, because both admissible outputs of the column-2 and column-3 routers lead onto saturated links. The `THRESH` reset value (6) was not chosen from a sweep of the new measure. |
| Uniform random write target missed (0.316 mean, 0.161 lowest on the short window against 0.40) | Three design attempts were made: the target's write data store with per-lane response queues, then the request side's write data buffer, which sent packets at half rate after a bank collision (3x3 mean 0.469 to 0.501), then the interleaving of the two request lanes on the injection link, with the lane of a new group chosen by queue length. The interleaving raised XY mode from 0.379 to 0.391 but lowered dual-path mode from 0.331 to 0.315 in `perf_uniform`. A tile now keeps a packet in progress on both lanes, and both stall for lack of credit at the router's local input, because the strict requests ahead of them wait on their fixed paths: class 0 flits wait about 17 cycles per hop beyond the three-cycle hop, while no mesh link carries more than 0.59 flits per cycle. The limit is head-of-line blocking of strict wormhole requests inside the mesh, and more packets in flight per tile deepen it. The column-4 tiles stay lowest. |
| Interface is about 2.6 times its planned cell count | The reorder buffer's per-slot tables, the target's tables and the request side's outstanding tables sit in flops. The router is within its plan, at 45,522 cells, since its flit buffers moved onto register-file macros. |
| Interface link outputs and APB PSLVERR keep less than 150 ps of slack before placement | Every flop-to-flop path of the mesh clock has at least +250 ps. The link outputs (+144 ps) leave straight from flops into the 250 ps send budget, and PSLVERR (+120 ps) is decoded from the address with no wait state. |
| Layouts missing or failing | Every router unit (`mar_rt_in`, `mar_rt_swa`, `mar_rt_route`, `mar_rt_vca`) and the interface units `mar_ni_port`, `mar_regs` and `mar_qos` meet every layout check. `mar_rt_in` keeps only +2 ps of hold slack at the fast corner. The second attempt at `mar_cdc` had positive setup slack and no hold violation after global route, but its detailed routing did not finish in the time given (7,817 violations after the first pass, 472 after the second, 314 when it was stopped in the third). The first attempt at `mar_ni_req` missed setup by 313 ps after clock tree synthesis and stopped in global routing with 55 overflows, so the request side needs a larger die or a change to its paths before it lays out. The reorder buffer (90,420 cells) and the target (65,490) were not attempted, because the flow needs about 18 GB at 60,000 cells beside the other work on this machine. The interface is therefore not yet shown to lay out, and release 1.0 waits for it. |
| The router has no cycle bound for a waiting head | No proof shows that a waiting head in the router is allocated within a number of cycles. `vca_fair` proves that a head among the oldest requesters loses at most nine allocations of an output VC in a row, and `a_allocation_loss_bound` checks the same in simulation. A cycle bound under an assumption that output VCs free within one cycle was tried in the router harness (`formal/README.rst`, section Limits), but k-induction did not finish within 21 minutes and a bounded run cannot reach the bound, so it is left out. The per-cycle grant checks of the allocators are proved on each allocator alone, with the input assumptions proved in the whole router, because k-induction and PDR of those checks on the whole router did not finish within 13 minutes. `router_credit_order` takes 568 s on the loaded machine, so each proof keeps 2,400 s. |
| The Murphi models are reduced | The ordering model merges path and lane into two routes per destination, and the pipeline model covers reads only. |
| No test mixes XY and odd-even modes | The rule that every tile runs XY or none is a software rule, and only `STATUS.CHANGE_PENDING` is tested. |
| Short tile resets exposed three testbench faults | A trial of `r4_5_isolation_edge` with the target reset for four mesh cycles at a tile clock ratio of 1.7 reported `m_axi` AW withdrawn before AWREADY and a B, later an R beat, at the target with no outstanding request of its ID. The memory model left reset when the reset input was released, so after a pulse of about two tile cycles it accepted requests that the interface presented before its own synchronized reset began, and answered them after that reset. The model now stays in reset until the synchronized tile reset ends, as the specification asks of a memory that shares the input. Once a reset tile left isolation under load, two more showed up in `tile_reset_lengths_slow` and `tile_reset_lengths_fast`. The `m_axi` protocol checker counted the burst of an AW when the AW was presented and kept it when the interface withdrew the AW in its own reset, so after a reset of 2.9 tile cycles it reported WLAST on the wrong beats and W before its AW, while the memory model saw every burst whole. It now forgets the burst of a withdrawn AW. The AXI manager model recorded an AR that the interface took on the first tile clock edge after the reset input fell and waited for its response, although the specification lets the interface drop such a request unanswered. A later read of the same ID, to another tile, was then matched to it and reported RLAST on the wrong beat and wrong data. The manager now abandons an AR or AW taken after its reset input fell. |
| A reset of one domain alone must span two edges of its clock | A one-edge asynchronous pulse can be missed by its own domain's synchronizer while the other domain sees it; the specification states the minimum and the design does not detect a shorter pulse. |
