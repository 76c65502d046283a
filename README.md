# Marostica-NoC

Version 0.9. Release 1.0 waits for the layouts of the interface units `mar_ni_req` and `mar_ni_tgt`, which have not been completed (see Known issues). The transpose and uniform-write targets are missed, as the results table states.

Marostica-NoC is a 6x6 mesh network on chip for a datacenter inference accelerator. Every node holds one router and one network interface. A tile reaches the fabric through a 128-bit AXI4 subordinate port, the fabric reaches the tile's memory through a 128-bit AXI4 manager port, and software configures each node through an APB4 port. Packets travel as 288-bit flits (256 data bits and 32 byte strobes) in two message classes of two virtual channels each, routed by dual-path odd-even adaptive routing, and the interfaces restore AXI per-ID order.

The design is hand-written Verilog-2005. Everything seen at the ports and registers is specified in the interface specification, and software uses the register header `sw/mar_regs.h`. The design review keeps the faults found in the plan and where each is covered. The verification guide and the implementation guide describe how the results below were obtained. These four documents are in `doc/`, and each testbench, the proofs and the models have a guide in their own folder.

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
| 6x6 mesh top level (`mar_mesh`), with MESH_X and MESH_Y parameters and the node coordinates as ports | built |
| Router with lookahead routing, the odd-even admissible set and XY, strict and loose selection with fallback at every hop when the preferred output's free credits fall below `THRESH`, age-ranked VC and switch allocation, two stages plus one link cycle per hop | built, own testbench passes |
| Request side with the address map, ID remap, 32 + 32 outstanding entries with their records in register files, same-ID stall, burst split, 128-to-256-bit packing and the two request lanes interleaved flit by flit on the injection link | built, own loopback testbench passes |
| Reorder buffer of 4 KB in two RAM banks, with slots reserved at issue, packet descriptors and slot lists in register files, per-ID release and merging of split bursts and Bs | built, own testbench passes |
| Target side with a 4 KB write data store, ejection lanes and response heads in register files, per-lane response queues, the AXI4 manager port, SLVERR and DECERR | built, tested at the top level |
| Clock crossings with ten Gray-coded FIFOs, a freeze-and-acknowledge reset handshake and tile isolation | built, own testbenches pass |
| Registers (APB4) and QoS regulators | built, tested at the top level |
| Ordering protocol models in Murphi (`make model`) | both pass |
| Proofs in SymbiYosys (`make formal`) | see results |
| Whole-mesh synthesis and timing (`make synth`) | built, see results |
| Layout of each unit (`make pnr`) | flow built. Every router unit and `mar_ni_rob`, `mar_cdc`, `mar_ni_port`, `mar_regs` and `mar_qos` meet every check, the other interface units do not yet, see known issues |

## Using the repository

Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, eqy and Icarus must be on the path. The layout flow also needs OpenROAD with its ASAP7 platform.

| command | what it does |
| --- | --- |
| `make lint` | Runs Verilator `-Wall` and slang on each shipped file list (`rtl/mesh.f`, `rtl/router.f`, `rtl/ni.f`). The waivers are in `rtl/lint/waivers.vlt`, each with its reason. |
| `make elab` | Reads the whole mesh (2x2) in Yosys and fails on any latch, combinational loop, undriven or multiply driven net. |
| `make test` | Runs the unit testbenches, the 3x3 top-level set, one 6x6 random run and the three targets on a short window at 6x6. |
| `make perf` | Runs the performance measurements at 6x6, on a build with the router, reorder buffer and clock crossing compiled into the mesh so that the probes inside them sample. |
| `make coverage` | Runs the tests on coverage builds, then checks line and branch coverage of the RTL (at least 90% each), the cover properties and the tests' cover points. |
| `make formal` | Runs the SymbiYosys proofs. |
| `make mutants` | Runs the mutant table, deliberate test bugs applied to copies of the RTL, each against the test that must catch it. |
| `make model` | Runs the Murphi models (needs the `rumur` package) and the transpose flow model (Python 3 with numpy). |
| `make synth` | Synthesizes the router and the interface, times each against its own SDC, and times the 6x6 mesh from Liberty models of the two blocks. |
| `make gates` | Runs `burst_kinds` on a 2x2 mesh of the router and interface netlists in Verilator, and starts one gate-level node from X in Icarus. It runs outside CI. |
| `make pnr` | Runs the OpenROAD flow on each unit in `PNR_UNITS`, one at a time, at full width from `syn/pnr/config.mk`, checked by `syn/pnr/check.sh`. |
| `make ci` | Runs what CI runs, which is lint, test on coverage builds, coverage and mutants in turn, with elab and then formal beside them. Each stage is timed. |

## Results

Every figure below names the make target that measured it. Simulation figures are in mesh cycles, with 40-cycle tile memories, from the fixed seeds in the test scripts. The tree measured is the one CI ran unless a row names another commit.

| measurement | target | result | make target |
| --- | --- | --- | --- |
| Zero-load latency of a single-flit packet over h hops, h = 0 to 10 | at most 3h+4 cycles | exactly 3h+4 for every h, in `make perf` on commit 7de2a50 as well | `make test` (`target_latency_6x6`), `make perf` (`perf_latency`) |
| Transpose reads of 256-byte blocks, dual-path mode, lowest tile, 12,000 cycles after 5,000 of warm-up (commit 7de2a50) | at least 0.22 data flits per cycle | 0.125 lowest (tile 14), 0.202 mean, missed. Busiest link 0.945 (north out of (3,2)), 39.5% of two-way loose heads off their PATH axis | `make perf` (`perf_transpose`) |
| The same on the short window of `make test` | at least 0.22 | 0.123 lowest (tile 20), 0.202 mean, missed. Busiest link 0.943 (north out of (3,2)), 37.9% of two-way loose heads off their PATH axis | `make test` (`target_transpose_6x6`) |
| Transpose at `THRESH` 0, 4, 6 (reset value), 8 and 12, 5,000 cycles after 2,000 of warm-up (commit 7de2a50) | | lowest 0.117, 0.123, 0.130, 0.129, 0.122, mean 0.212, 0.199, 0.207, 0.205, 0.201. No value reaches 0.22, and 4 to 12 lie within the window noise of about 0.005 | `make perf` (`perf_thresh_0` to `perf_thresh_12`) |
| Read round trip of the lowest tile (14) against a fast one (23), mean mesh cycles from request injection to the last R beat (commit 7de2a50) | | 1,015 against 616. Tile 14 waits 472 for one of the target's four read slots and 155 for release behind an earlier response, against 209 and 43, with 56 in the memory and 152 for the response in the mesh | `make perf` (`perf_transpose`) |
| Transpose in odd-even mode (commit 7de2a50) | | 0.128 lowest (tile 20), 0.207 mean, busiest link 0.921 | `make perf` (`perf_transpose_oe`) |
| Transpose in XY mode (commit 7de2a50) | | 0.155 lowest (tile 21), 0.224 mean, the links of columns 0 and 5 saturate | `make perf` (`perf_transpose_xy`) |
| Transpose with the earlier fallback rule (commit 9c11354) | at least 0.22 | 0.112 lowest (tile 13), 0.209 mean, missed | `make perf` (`perf_transpose`) |
| Transpose with age arbitration only, before the room report (commit ea56df4) | at least 0.22 | 0.127 lowest (tile 19), 0.209 mean, missed | `make perf` (`perf_transpose`) |
| Uniform random 256-byte writes over 16 AXI IDs, flits accepted per tile per cycle, dual-path mode, request lanes interleaved (commit 7de2a50) | at least 0.40 | 0.319 mean, 0.222 lowest (tile 10), missed | `make perf` (`perf_uniform`) |
| The same on the short window of `make test` | at least 0.40 | 0.304 mean, 0.160 lowest (tile 28), missed. Busiest link 0.628 | `make test` (`target_uniform_6x6`) |
| Uniform random writes in odd-even mode (commit 7de2a50) | | 0.311 mean, 0.141 lowest | `make perf` (`perf_uniform_oe`) |
| Uniform random writes in XY mode (commit 7de2a50) | | 0.390 mean, 0.344 lowest | `make perf` (`perf_uniform_xy`) |
| Uniform random writes on the 3x3 mesh, 4,000 cycles after 2,000 of warm-up (commit 7de2a50) | | 0.497 mean, 0.487 lowest | `make perf` (`perf_uniform_3x3`) |
| Uniform random writes before the lane interleaving (commit 9c11354) | at least 0.40 | 0.331 mean, 0.244 lowest (tile 16), missed | `make perf` (`perf_uniform`) |
| Transpose flow model: best split (dual-path bound), rule with the signed measure on the router's own outputs, rule with the neighbor's flags one hop back, rule with congestion along the whole remaining route | | 0.254, 0.205, 0.220, 0.240 per tile (model figures, not measurements) | `make model` (`model/transpose_flow.py`) |
| Router testbench | | 76 passed, 0 failed | `make test` |
| Reorder buffer and request-side loopback testbenches | | 33 passed, 0 failed | `make test` |
| Clock-crossing testbenches | | 140 passed, 0 failed | `make test` |
| Top-level set (3x3 and 6x6, AXI protocol checkers and every bound checker on) | | 65 passed and 2 known failures (`target_transpose_6x6`, `target_uniform_6x6`) | `make test` |
| `rob_fast_group`, R beats per cycle of one ID from a fast tile, alone and beside 64 reorder slots held by another ID | beside at least 0.95 of alone | 0.583 alone, 0.583 beside, passes | `make test` |
| Line and branch coverage of the RTL over the unit suites, the 3x3 set on a coverage build and the 6x6 tests | 90% each | 100.0% of lines (1,907 of 1,907), 99.0% of branches (4,843 of 4,891), all 68 cover properties and cover points hit | `make coverage` (the CI run below) |
| SymbiYosys proofs | | 12 passed, one at a time in the CI run below (961 s wall, 605 s CPU), among them the cycle bounds of a waiting strict head (see known issues) | `make formal` |
| Murphi models | | both pass: ordering 2,806,379 states in about 150 s, request pipeline 100,811 states in about 12 s | `make model` |
| Mutant table (deliberate test bugs applied to copies of the RTL) | 30 rows | 26 killed, 3 proved equivalent, 1 waived | `make mutants` |
| CI of the landed commit e0ab37f on this 8-core machine, run by the CI service from a fresh clone with nothing else running | at most 30 minutes | passed in 1,020 s (17.0 minutes) | `.ci/run` |
| CI on two cores from a fresh clone, commit 6171b96 (verification guide, section CI runs) | under two hours on 2 cores, aiming at half an hour | passed in 43.1 minutes wall, 83.8 CPU-minutes (user and sys), 2.5 GB peak. The half-hour aim is missed on two cores | `make ci` (`.ci/run`) |
| The same on commit 2429dbd | | passed in 48.0 minutes wall, 93.3 CPU-minutes (user and sys), 2.5 GB peak | `make ci` (`.ci/run`) |
| The same on commit 86586dc, before the unit libraries | | passed in 54.1 minutes wall, 104 CPU-minutes, 4.7 GB peak | `make ci` (`.ci/run`) |
| The same on commit c510186, before the end of isolation under load was fixed | | passed in 49.5 minutes wall, 90 CPU-minutes | `make ci` (`.ci/run`) |
| Cover points of the 3x3 set without the three `tile_reset_lengths` runs (plain build, not a coverage run, before the CI run on commit 86586dc) | every `cc_` corner-case point hit | 48 passed, 0 failed, every corner-case point hit | `bash dv/tb/run.sh` with the 48 test names |
| Router (`mar_router`) at the slow ASAP7 corner, before placement (commit 7de2a50, RTL as commit 6171b96) | 2.353 ns | +147 ps worst (flop to link output), +174 ps flop to flop, 45,718 cells | `make synth` |
| Interface (`mar_ni`), mesh clock (same commit) | 2.353 ns | +120 ps worst (APB address to PSLVERR), +166 ps flop to flop (inside the reorder buffer), 173,940 cells (185,089 at commit b932389, 254,215 at commit 86586dc), 31,478 flop bits | `make synth` |
| Interface (`mar_ni`), tile clock (same commit) | 2.353 ns | +312 ps | `make synth` |
| Request side (`mar_ni_req`) synthesized alone, with its write strobes in register files (commit f29be2e) | 2.353 ns | +143 ps worst (flop to link output), +733 ps flop to flop, 44,155 cells (54,004 and +741 ps before) | `syn/synth.sh` on the unit (implementation guide, section Synthesis) |
| 6x6 mesh from the block models: router to router links, router to interface, interface to router (commit 7de2a50) | 2.353 ns, 500 ps wire charged | +871 ps, +1,057 ps, +776 ps | `make synth` |
| 6x6 mesh: mesh clock, mesh outputs, tile clocks, hold (same commit) | | +620 ps, +141 ps, +350 ps, +3 ps | `make synth` |
| Layout of `mar_rt_vca` (commit eb211cb) | every net routed, no DRC violation, no negative slack | met: +119 ps setup (slow corner), +20 ps hold (fast corner) | `make pnr PNR_UNITS=mar_rt_vca` |
| Layout of `mar_rt_route` (commit d15b358) | the same | met: +243 ps setup, +44 ps hold | `make pnr PNR_UNITS=mar_rt_route` |
| Layout of `mar_ni_port` (commit 8e56428) | the same | met: +98 ps setup, +24 ps hold | `make pnr PNR_UNITS=mar_ni_port` |
| Layout of `mar_regs` (commit d15b358) | the same | met: +43 ps setup, +29 ps hold | `make pnr PNR_UNITS=mar_regs` |
| Layout of `mar_qos` (commit d15b358) | the same | met: +957 ps setup, +32 ps hold | `make pnr PNR_UNITS=mar_qos` |
| Layout of `mar_rt_swa` (commit f079835) | the same | met: +41 ps setup, +31 ps hold | `make pnr PNR_UNITS=mar_rt_swa` |
| Layout of `mar_rt_in` with its register-file buffers (commit 46eb167) | the same | met: +89 ps setup, +2 ps hold | `make pnr PNR_UNITS=mar_rt_in` |
| Layout of `mar_cdc` (commit 627422f, third attempt, 28% core utilization) | the same | met: 44,585 cells, 0 DRC violations, +146 ps setup (slow corner), +27 ps hold (fast corner) | `make pnr PNR_UNITS=mar_cdc` |
| Layout of `mar_ni_rob` (commit c31f816, first attempt, 30% core utilization, 5 um macro halo) | the same | met: 49,133 cells, 0 DRC violations, +122 ps setup (slow corner), +22 ps hold (fast corner) | `make pnr PNR_UNITS=mar_ni_rob` |
| Layout of `mar_ni_req` (commit eb211cb, first attempt) | the same | failed: -313 ps worst setup slack after clock tree synthesis, 55 global routing overflows | `make pnr PNR_UNITS=mar_ni_req` |
| Gate-level node (1,1) of a 2x2 mesh started from X in Icarus (commit 7024f11, RTL as commit 6171b96) | every control output known after reset | passed, 25 control outputs known on all 393 clock edges after reset | `make gates` |
| `burst_kinds` on a 2x2 mesh of the same netlists in Verilator | passes | not run on this commit (see known issues) | `make gates` |

## Known issues

| item | reason |
| --- | --- |
| Transpose target missed | Age arbitration, the room report and fallback on free credits below `THRESH` each fell short, a VC rule for traffic passing a busy output lowered the rate (design review R8-2), and no `THRESH` from 0 to 12 reaches 0.22. The lowest tiles spend about 60% of their round trip waiting at the target, whose read slots stay held until the response network takes their responses, and those responses have a single odd-even path west out of column 3. The flow model finds that no rule which sees only the router's own outputs reaches 0.22 (verification guide, section Transpose). Where inside the routers those responses wait was not measured. |
| Uniform random write target missed | A tile keeps about 22 writes in flight, capped by its 16 remap entries and the same-ID stall, over a round trip of about 656 cycles, where 0.40 flits per cycle needs one under about 495. Interleaving the request lanes on the injection link raised XY mode but not dual-path mode (verification guide, section Uniform random writes). |
| Interface is about 1.8 times its planned cell count | It synthesizes to 173,940 cells. The request side (43,966), the target (42,695) and the reorder buffer (41,949) keep their indexed fields in register files, and the rest is mostly flops that are searched or updated every cycle (implementation guide, section Synthesis). |
| Interface link outputs and APB PSLVERR keep less than 150 ps of slack before placement | The link outputs leave straight from flops into the 250 ps send budget, and PSLVERR is decoded from the address with no wait state. |
| Layouts of `mar_ni_req` and `mar_ni_tgt` missing | The reorder buffer now lays out. The request side was not laid out again after its late paths were fixed and its strobes moved into register files, and the target was not attempted, because one layout of this size needs about 18 GB (implementation guide, section Layout runs). Release 1.0 waits for them. |
| `mar_rt_in` keeps only +2 ps of hold slack at the fast corner | It meets every check, with little margin. |
| A new group's PATH can repeat the previous group's | PATH is taken from the parity of the destination's packet count when a group is admitted, so groups admitted before the previous packet toward that destination issues share a PATH and the split between the two paths is uneven (design review R9-4). |
| The router's cycle bound for a waiting head holds only among packets of one key | `swa_wait`, `vc_release` and `vca_wait` bound a strict head's wait to 4,832 cycles when every request carries the same key and the neighbours return credits and send within 8 cycles. A head that older packets keep outranking, and a loose head, have no cycle bound (Formal proofs, section Wait bounds). |
| `group_flip_landing` was not run against a planted fault since it was rebased | It now judges group continuity from the time a response enters the clock crossing, by a new probe, and passes at three seeds, but no faulty design has been shown to fail it. |
| The Murphi models are reduced | The ordering model merges path and lane into two routes per destination, and the pipeline model covers reads only. |
| No test mixes XY and odd-even modes | The rule that every tile runs XY or none is a software rule, and only `STATUS.CHANGE_PENDING` is tested. |
| `burst_kinds` on the gate-level mesh was not run on the release tree | The interface's gate library was not built, because the machine's memory was held by layouts (implementation guide, section Gate-level checks). The last pass was on commit 86586dc, before the interface's tables moved into register files. |
| A reset of one domain alone must span two edges of its clock | A one-edge asynchronous pulse can be missed by its own domain's synchronizer while the other domain sees it. The specification states the minimum and the design does not detect a shorter pulse. |
