# Marostica-NoC

Version 0.9. This version moves the router fields into the strobe field of every head flit, sends read responses of two or more data flits without a head flit, deepens every VC buffer to eight flits and widens the ID remap to 32 entries per direction. The layouts in the results table predate that change, so release 1.0 waits for new layouts of the changed units. The transpose and uniform-write targets are missed, as the results table states.

Marostica-NoC is a 6x6 mesh network on chip for a datacenter inference accelerator. Every node holds one router and one network interface. A tile reaches the fabric through a 128-bit AXI4 subordinate port, the fabric reaches the tile's memory through a 128-bit AXI4 manager port, and software configures each node through an APB4 port. Packets travel as 288-bit flits (256 data bits and 32 byte strobes) in two message classes of two virtual channels each, routed by dual-path odd-even adaptive routing, and the interfaces restore AXI per-ID order. Every head flit carries the fields that routers read in its strobe field, so a read response of two or more data flits needs no head flit.

The design is hand-written Verilog-2005. Everything seen at the ports and registers is specified in the interface specification, and software uses the register header `sw/mar_regs.h`. The design review keeps the faults that reviews found, each with the test or run that covers it. The verification guide and the implementation guide describe how the results below were obtained. These four documents are in `doc/`, and each testbench, the proofs and the models have a guide in their own folder.

```
            tile_clk domain            |                 mesh clock (425 MHz)
                                       |
  s_axi  ---->+-----------+            |   +------------+   +-------------+
  (tile as    | mar_cdc   |---AW/W/AR--+-->| mar_ni_req |-->|             |      N
   manager)   | 10 async  |<--B/R------+---| mar_ni_rob |<--| mar_ni_port |<---> |
              | FIFOs,    |            |   +------------+   |  local link |   W--R--E   mar_router
  m_axi  <----| reset     |<--AW/W/AR--+---| mar_ni_tgt |<->|             |      |      (5 ports,
  (tile       | handshake |---B/R------+-->|            |   +-------------+      S       4 VCs x 8 flits)
   memory)    +-----------+            |   +------------+
                                       |   mar_regs (APB4)   mar_qos (AxQOS, token buckets)
```

## Features

| feature | state |
| --- | --- |
| 6x6 mesh top level (`mar_mesh`), with MESH_X and MESH_Y parameters and the node coordinates as ports | built |
| Router with eight-flit VC buffers, lookahead routing from the router fields in the strobe field, the odd-even admissible set and XY, strict and loose selection with fallback at every hop when the preferred output's free credits fall below `THRESH`, age-ranked VC and switch allocation, two stages plus one link cycle per hop | built, own testbench passes |
| Request side with the address map, an ID remap of 32 entries per direction, 32 + 32 outstanding entries with their records in register files, same-ID stall, a PATH that alternates between groups started toward one destination, burst split, 128-to-256-bit packing and the two request lanes interleaved flit by flit on the injection link | built, own loopback testbench passes |
| Reorder buffer of 4 KB in two RAM banks, taking read responses with or without a head flit at one flit per cycle, with slots reserved at issue, packet descriptors and slot lists in register files, release in order within each of 32 groups per direction, and merging of split bursts and Bs | built, own testbench passes |
| Target side with a 4 KB write data store, read responses sent without a head flit when they carry two or more data flits, ejection lanes and response heads in register files, per-lane response queues, the AXI4 manager port, SLVERR and DECERR | built, tested at the top level |
| Clock crossings with ten Gray-coded FIFOs, a freeze-and-acknowledge reset handshake and tile isolation | built, own testbenches pass |
| Registers (APB4) and QoS regulators | built, tested at the top level |
| Ordering protocol models in Murphi (`make model`) | both pass |
| Proofs in SymbiYosys (`make formal`) | see results |
| Whole-mesh synthesis and timing (`make synth`) | built, see results |
| Layout of each unit (`make pnr`) | every unit meets every check except `mar_ni_req`, whose detailed routing has not finished, see results |

## Using the repository

Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, eqy, Icarus and lcov must be on the path. The layout flow also needs OpenROAD with its ASAP7 platform.

| command | what it does |
| --- | --- |
| `make lint` | Runs Verilator `-Wall` and slang on each shipped file list (`rtl/mesh.f`, `rtl/router.f`, `rtl/ni.f`). The waivers are in `rtl/lint/waivers.vlt`, each with its reason. |
| `make elab` | Reads the whole mesh (2x2) in Yosys and fails on any latch, combinational loop, undriven or multiply driven net. |
| `make test` | Runs the unit testbenches, the 3x3 top-level set, one 6x6 random run and the three targets on a short window at 6x6. |
| `make perf` | Runs the performance measurements at 6x6, on a build with the router, reorder buffer and clock crossing compiled into the mesh so that the probes inside them sample. |
| `make coverage` | Runs the tests on coverage builds, then checks line and branch coverage of the RTL (at least 90% each), the cover properties and the tests' cover points. |
| `make formal` | Runs the SymbiYosys proofs. |
| `make mutants` | Runs the mutant table, one-line deliberate test bugs each applied to a copy of the RTL and run against the test that must catch it. |
| `make model` | Runs the Murphi models (needs the `rumur` package) and the transpose flow model (Python 3 with numpy). |
| `make synth` | Synthesizes the router and the interface, times each against its own SDC, and times the 6x6 mesh from Liberty models of the two blocks. |
| `make gates` | Runs `burst_kinds` on a 2x2 mesh of the router and interface netlists in Verilator, and starts one gate-level node from X in Icarus. It runs outside CI. |
| `make pnr` | Runs the OpenROAD flow on each unit in `PNR_UNITS`, one at a time, at full width from `syn/pnr/config.mk`, checked by `syn/pnr/check.sh`. |
| `make ci` | Runs what CI runs, which is lint, test on coverage builds, coverage and mutants in turn, with elab and then formal beside them. Each stage is timed. |

## Results

Every figure below names the make target that measured it. Simulation figures are in mesh cycles, with 40-cycle tile memories, from the fixed seeds in the test scripts. Rows that name no commit give the CI run on commit dcb9abe (verification guide, section CI runs). The verification guide and the implementation guide give the figures of earlier designs and say how each figure is measured.

| measurement | target | result | make target |
| --- | --- | --- | --- |
| Zero-load latency of a single-flit packet over h hops, h = 0 to 10 | at most 3h+4 cycles | exactly 3h+4 for every h, in `make perf` on commit 54d08e4 as well | `make test` (`target_latency_6x6`), `make perf` (`perf_latency`) |
| Transpose reads of 256-byte blocks, dual-path mode, lowest tile, 12,000 cycles after 5,000 of warm-up (commit 54d08e4) | at least 0.22 data flits per cycle | 0.147 lowest (tile 21), 0.241 mean, missed | `make perf` (`perf_transpose`) |
| The same on the short window of `make test` | at least 0.22 | 0.145 lowest (tile 15), 0.240 mean, missed | `make test` (`target_transpose_6x6`) |
| Transpose in odd-even and in XY mode (same tree as the dual-path row) | | odd-even 0.146 lowest, 0.243 mean. XY 0.209 lowest, 0.278 mean | `make perf` (`perf_transpose_oe`, `perf_transpose_xy`) |
| Transpose in dual-path mode with THRESH 0, 4, 8, 10, 12 (reset value), 14 and 16 on every node, 5,000 cycles after 2,000 of warm-up (same tree) | | lowest tile 0.125, 0.146, 0.149, 0.149, 0.149, 0.151 and 0.149 | `make perf` (`perf_thresh_*`) |
| Uniform random 256-byte writes over 32 AXI IDs, flits accepted per tile per cycle, dual-path mode (same tree) | at least 0.40 | 0.338 mean, 0.205 lowest (tile 28), missed | `make perf` (`perf_uniform`) |
| The same over 16 AXI IDs (same tree) | at least 0.40 | 0.338 mean, 0.242 lowest (tile 28), missed | `make perf` (`perf_uniform_16ids`) |
| Uniform writes over 32 IDs on the short window of `make test` | at least 0.40 | 0.343 mean, 0.215 lowest (tile 28), missed | `make test` (`target_uniform_6x6`) |
| Uniform random writes in odd-even and in XY mode, and on the 3x3 mesh (same tree) | | odd-even 0.329 mean. XY 0.407 mean over 32 IDs and 0.399 over 16. 3x3 0.528 mean | `make perf` (`perf_uniform_oe`, `perf_uniform_xy`, `perf_uniform_xy_16ids`, `perf_uniform_3x3`) |
| Router, reorder buffer and request-side loopback, and clock-crossing testbenches | | 261 passed, 0 failed (router 80, reorder buffer and loopback 41, clock crossing 140) | `make test` |
| Top-level set (3x3 and 6x6, AXI protocol checkers and every bound checker on) | | 75 passed and 2 known failures (`target_transpose_6x6`, `target_uniform_6x6`) | `make test` |
| Line and branch coverage of the RTL over the unit suites, the 3x3 set on a coverage build and the 6x6 tests | 90% each | 100.0% of lines (2,017 of 2,017), 99.1% of branches (5,210 of 5,255), all 81 cover properties and cover points hit | `make coverage` |
| SymbiYosys proofs | | 12 passed, among them the cycle bounds of a waiting strict head (see known issues) | `make formal` |
| Murphi models (commit 455ad07, the models unchanged since) | | both pass: ordering 2,806,379 states, request pipeline 100,811 states | `make model` |
| Mutant table (deliberate test bugs, one line each, applied to copies of the RTL) | 30 rows | 26 killed, 3 proved equivalent, 1 waived | `make mutants` |
| CI from a fresh clone with an empty HOME, on eight cores | aiming at 30 minutes | passed in 16.3 minutes, 90 CPU-minutes. Lint 149 s, elab 26 s, test 642 s, coverage 6 s, mutants 180 s, formal 782 s beside them | `.ci/run` |
| CI on two cores from a fresh clone (same commit, `taskset -c 0,1`) | aiming at 30 minutes | passed in 45.7 minutes, 89 CPU-minutes, so the aim is missed on two cores. Lint 174 s, elab 32 s, test 2,126 s, coverage 5 s, mutants 433 s, formal 1,097 s beside them | `.ci/run` |
| Router (`mar_router`) at the slow ASAP7 corner, before placement (commit 94c6a7d) | 2.353 ns | +147 ps worst (flop to link output), +236 ps flop to flop, 45,374 cells | `make synth` |
| Interface (`mar_ni`), mesh clock and tile clock (same commit) | 2.353 ns | +125 ps worst (APB address to PSLVERR), +195 ps flop to flop (inside the reorder buffer), +312 ps on the tile clock, 174,397 cells, 30,922 flop bits | `make synth` |
| 6x6 mesh from the block models: router to router links, router to interface, interface to router (same commit) | 2.353 ns, 500 ps wire charged | +951 ps, +937 ps, +887 ps | `make synth` |
| 6x6 mesh: mesh clock, mesh outputs, tile clocks, hold (same commit) | | +581 ps, +145 ps, +350 ps, +3 ps | `make synth` |
| Gate-level node (1,1) of a 2x2 mesh started from X in Icarus (router netlist of commit 94c6a7d, interface netlist of commit 91511da, both with the RTL of commit dcb9abe) | every control output known after reset | passed, all control outputs known on all 393 clock edges after reset | `make gates` |
| `burst_kinds` on a 2x2 mesh of the same netlists in Verilator | passes | passed, 13,898 handshakes and 2,304 heads checked, 10,894 bytes of memory image matched | `make gates` |

Every unit is laid out alone by `make pnr PNR_UNITS=<unit>`, to every net routed, no DRC violation and no negative slack. Setup slack is taken at the slow corner and hold slack at the fast corner. Every layout below predates the change of packet format, VC depth and remap table, which changed every unit except `mar_cdc` and `mar_qos`, so these rows describe the earlier RTL of their commits.

| unit | commit | cells | setup | hold | DRC | result |
| --- | --- | --- | --- | --- | --- | --- |
| `mar_rt_in` | 46eb167 | 10,319 | +89 ps | +2 ps | 0 | met |
| `mar_rt_route` | d15b358 | 6,102 | +243 ps | +44 ps | 0 | met |
| `mar_rt_vca` | eb211cb | 7,302 | +119 ps | +20 ps | 0 | met |
| `mar_rt_swa` | f079835 | 11,329 | +41 ps | +31 ps | 0 | met |
| `mar_ni_port` | 8e56428 | 2,361 | +98 ps | +24 ps | 0 | met |
| `mar_regs` | d15b358 | 3,878 | +43 ps | +29 ps | 0 | met |
| `mar_qos` | d15b358 | 1,582 | +957 ps | +32 ps | 0 | met |
| `mar_cdc` | 627422f | 44,585 | +146 ps | +27 ps | 0 | met |
| `mar_ni_rob` | c31f816 | 49,133 | +122 ps | +22 ps | 0 | met |
| `mar_ni_tgt` | 7de2a50 | 53,820 | +285 ps | +18 ps | 0 | met |
| `mar_ni_req` | 4c36e39 | 46,641 after synthesis | +75 ps after global routing | | | detailed routing not finished, see known issues |

## Known issues

| item | reason |
| --- | --- |
| Transpose target missed | The lowest tile reaches 0.147 of 0.22 in dual-path mode (`make perf`), and XY mode reaches 0.209. The lowest tiles spend about 40% of their read slot trip waiting for one of their target's four read slots, which stay held until the response network takes the responses. Eight read slots gave 0.144, and no `THRESH` from 4 to 16 gives more than 0.151 (verification guide, section Packet format without head flits). |
| Uniform random write target missed | The mean reaches 0.338 of 0.40 in dual-path mode over 32 IDs and over 16 (`make perf`), and XY mode reaches 0.407. The remap no longer limits a tile. W waits for room in the write data buffer, which drains only as fast as the router local input takes request flits (verification guide, section Uniform random writes). |
| Interface is about 1.8 times its planned cell count | It synthesizes to 174,397 cells, mostly tables kept in flops because they are searched or updated every cycle (implementation guide, section Cells per unit). |
| Interface link outputs and APB PSLVERR keep less than 150 ps of slack before placement | The link outputs leave straight from flops into the 250 ps send budget, and PSLVERR is decoded from the address with no wait state. |
| `mar_rt_in` keeps only +2 ps of hold slack at the fast corner | It meets every check, with little margin. |
| The changed units have no layout yet | The router's units, `mar_ni_req`, `mar_ni_rob`, `mar_ni_tgt`, `mar_ni_port` and `mar_regs` changed with the packet format, VC depth and remap table, and none has been laid out since. `mar_ni_req` had not finished detailed routing before the change either. |
| `mar_ni_req` is over the size that lays out whole here | It synthesizes to 48,992 cells with 32 remap groups per direction, above the 45,000 at which a unit lays out whole on a 24 GB machine, and its last layout attempt, at 46,641 cells, peaked at 20.6 GB. |
| A packet's age can wrap in a slow-tile reset test | `tile_reset_lengths_slow` kept one packet 3,971 cycles in the network, against the 4,096 cycles at which the 12-bit age wraps. The testbench fails any test in which a packet stays 4,096 cycles or more, and a wrapped age only makes the packet rank as young (design review R13-1). |
| The target sends a read response lane's packets 8 flits in 9 cycles | Each response lane waits a cycle between packets. The two lanes interleave on the injection link, so the link stays full while both lanes have packets. |
| The reorder buffer's release order holds the interface's worst flop-to-flop path | With 32 groups per direction the release order has 14,782 cells and keeps +195 ps flop to flop before placement (`make synth`), against +221 ps before the change. It has not been laid out since. |
| The router's cycle bound for a waiting head holds only among packets of one key | `swa_wait`, `vc_release` and `vca_wait` bound a strict head's wait to 4,832 cycles only when every request carries one key and the neighbours return credits and send within 8 cycles. A loose head, or one that older packets keep outranking, has no proved bound (Formal proofs, section Wait bounds). |
| The request side's send decision still reaches the write head and the piece registers' enables | The staged read piece took it off the read head's values, but the write head's record and the spare slot's enables still follow it (design review R11-2). |
| The Murphi models are reduced | The ordering model merges path and lane into two routes per destination, and the pipeline model covers reads only. |
| No test mixes XY and odd-even modes | The rule that every tile runs XY or none is a software rule, and only `STATUS.CHANGE_PENDING` is tested. |
| A reset of one domain alone must span two edges of its clock | A one-edge asynchronous pulse can be missed by its own domain's synchronizer while the other domain sees it. The specification states the minimum and the design does not detect a shorter pulse. |
