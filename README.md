# Marostica-NoC

Version 1.1.

Marostica-NoC is a 6x6 mesh network on chip for a datacenter inference accelerator. Every node holds one router and one network interface. A tile reaches the fabric through a 128-bit AXI4 subordinate port, the fabric reaches the tile's memory through a 128-bit AXI4 manager port, and software configures each node through an APB4 port. Packets travel as 288-bit flits (256 data bits and 32 byte strobes) in two message classes of two virtual channels each, routed by dual-path odd-even adaptive routing, and the interfaces restore AXI per-ID order. The design is hand-written Verilog-2005. The interface specification, the verification guide, the implementation guide and the design review are in `doc/`, and software uses the register header `sw/mar_regs.h`.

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
| 6x6 mesh top level (`mar_mesh`) with MESH_X and MESH_Y parameters and the node coordinates as router and interface ports | built |
| Router with eight-flit VC buffers, lookahead routing from the router fields in the strobe field, the odd-even admissible set and XY, strict and loose selection with fallback at every hop when the preferred output's free credits fall below `THRESH`, age-ranked VC and switch allocation, two stages plus one link cycle per hop | built, own testbench passes |
| Request side with the address map, an ID remap of 32 entries per direction, 32 + 32 outstanding entries with their records in register files, same-ID stall, a PATH that alternates between groups started toward one destination, burst split with one B per split write, 128-to-256-bit packing and the two request lanes interleaved flit by flit on the injection link | built, own loopback testbench passes |
| Reorder buffer of 4 KB in two RAM banks, taking read responses with or without a head flit at one flit per cycle, with slots reserved at issue, packet descriptors and slot lists in register files, release in order within each of 32 read groups, so that a split burst's R data leaves as one burst | built, own testbench passes |
| Target side with a 4 KB write data store, read responses sent without a head flit when they carry two or more data flits, ejection lanes and response heads in register files, per-lane response queues, the AXI4 manager port, SLVERR and DECERR | built, own write table testbench passes, tested at the top level. Each response lane leaves in the order its writes were answered |
| Clock crossings with ten Gray-coded FIFOs, a freeze-and-acknowledge reset handshake and tile isolation | built, own testbenches pass |
| Registers (APB4) and QoS regulators, with per-input link counts, link status, failure threshold and link error injection | built, tested at the top level |
| Link protection on every mesh link: a control code and a data code (extended Hamming) on every link word, corrected before the buffer write, go-back-N retry from an 8-flit replay buffer per output, cumulative credits and acknowledgement in a protected reverse word, link failure status, error log entries and interrupt (`mar_rt_link_tx`, `mar_rt_link_rx`, `mar_ecc_enc`, `mar_ecc_dec`) | built, own link-pair testbench and proofs pass, tested at the top level with corruption on every mesh link, synthesized in the router and run at gate level |
| Protocol models in Murphi (`make model`): ordering, request pipeline and link retry | all three pass |
| Proofs in SymbiYosys (`make formal`) | see results |
| Whole-mesh synthesis and timing (`make synth`) | built, see results |
| Layout of each unit (`make pnr`) | every unit meets every check, with `mar_ni_req` laid out as its read and write halves and four interface units not laid out again since the constraints changed (see known issues) |

## Using the repository

Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with the yices, bitwuzla and boolector solvers, eqy, Icarus, lcov and Python 3 must be on the path. `make synth`, `make gates` and `make pnr` also need OpenSTA and the OpenROAD flow with its ASAP7 platform, which `FLOW_HOME` names.

| command | what it does |
| --- | --- |
| `make lint` | Runs Verilator `-Wall` and slang on each shipped file list (`rtl/mesh.f`, `rtl/router.f`, `rtl/ni.f`), with the waivers and their reasons in `rtl/lint/waivers.vlt`. |
| `make elab` | Reads the whole mesh (2x2) in Yosys and fails on any latch, combinational loop, undriven or multiply driven net. |
| `make test` | Runs the unit testbenches, the 3x3 top-level set, one 6x6 random run and the three targets at 6x6, the two throughput targets on a short window. |
| `make perf` | Runs the performance measurements at 6x6, and one uniform-write run at 3x3. |
| `make coverage` | Runs the tests on coverage builds, then checks line and branch coverage of the RTL (at least 90% each), the cover properties and the tests' cover points. |
| `make formal` | Runs the SymbiYosys proofs. |
| `make mutants` | Runs the mutant table, one-line deliberate test bugs each applied to a copy of the RTL and run against the test that must catch it. |
| `make model` | Runs the Murphi models (needs the `rumur` package) and the transpose flow model (Python 3 with numpy). |
| `make synth` | Synthesizes the router and the interface, times each against its own SDC, and times the 6x6 mesh from Liberty models of the two blocks. |
| `make gates` | Runs `burst_kinds` on a 2x2 mesh of the router and interface netlists in Verilator, and starts one gate-level node from X in Icarus. |
| `make pnr` | Lays out each unit in `PNR_UNITS` with the OpenROAD flow, one at a time, at full width from `syn/pnr/config.mk` and the SDC of its block, and checks each with `syn/pnr/check.sh`. |
| `make ci` | Runs what CI runs, which is lint, test on coverage builds, coverage and mutants in turn, with elab and then formal beside them. |

## Results

Every figure below names the commit it was measured on and its make target. The `make perf` figures of commit 5107c2d come from its tests run through `dv/tb/run.sh` on the testbench build of `make test`. The verification guide and the implementation guide say how each figure was measured.

The throughput figures come from the 6x6 mesh in dual-path mode unless a row names another mode or size. Every read and write is one 256-byte INCR burst (16 beats of 16 bytes), and a tile presents another one whenever it has fewer than the given number outstanding. The memory latency counts from the AR handshake or the last W beat. The interface specification, section Performance, gives the seed of each test.

| measurement | traffic | target | result | commit and make target |
| --- | --- | --- | --- | --- |
| Zero-load latency of a single-flit packet over h hops, h = 0 to 10 | One single-beat read with ARID 1 from tile (0, 0) to each tile in turn, each once the one before has completed | at most 3h+4 cycles | exactly 3h+4 for every h | 5107c2d, `make test` (`target_latency_6x6`) and `make perf` (`perf_latency`) |
| Transpose reads, data flits per cycle at each tile | 32 reads outstanding per tile on ARIDs 0 to 3, memory latency 40 tile cycles with the tile clock at the mesh frequency, 5,000-cycle warm-up, 12,000-cycle window | at least 0.22 at the lowest tile in dual-path mode | dual-path 0.147 lowest (tile 21), 0.239 mean, missed. Odd-even 0.153 lowest, 0.244 mean. XY 0.219 lowest, 0.279 mean | 5107c2d, `make perf` (`perf_transpose`, `perf_transpose_oe`, `perf_transpose_xy`) |
| Transpose reads on the short window of `make test` | 32 reads outstanding per tile on ARIDs 0 to 3, memory latency 40 tile cycles with the tile clock at the mesh frequency, 2,000-cycle warm-up, 3,000-cycle window | at least 0.22 at the lowest tile | 0.149 lowest (tile 15), 0.244 mean, missed | 5107c2d, `make test` (`target_transpose_6x6`) |
| Transpose reads with THRESH 0, 4, 8, 10, 12 (reset value), 14 and 16 on every node | 32 reads outstanding per tile on ARIDs 0 to 3, memory latency 40 tile cycles with the tile clock at the mesh frequency, 2,000-cycle warm-up, 5,000-cycle window | | lowest tile 0.123, 0.141, 0.148, 0.149, 0.151, 0.149 and 0.152 | 5107c2d, `make perf` (`perf_thresh_*`) |
| Uniform random writes, flits accepted per tile per cycle | 32 writes outstanding per tile on AWIDs 0 to 31, or 0 to 15, memory latency 40 tile cycles with the tile clock at the mesh frequency, 5,000-cycle warm-up, 12,000-cycle window | at least 0.40 mean in dual-path mode | 32 IDs 0.337 mean, 0.202 lowest (tile 10), missed. 16 IDs 0.343 mean, 0.257 lowest (tile 10), missed | 5107c2d, `make perf` (`perf_uniform`, `perf_uniform_16ids`) |
| Uniform random writes on the short window of `make test` | 32 writes outstanding per tile on AWIDs 0 to 31, memory latency 40 tile cycles with the tile clock at the mesh frequency, 2,000-cycle warm-up, 3,000-cycle window | at least 0.40 mean | 0.334 mean, 0.195 lowest (tile 16), missed | 5107c2d, `make test` (`target_uniform_6x6`) |
| Uniform random writes in odd-even and XY mode | 32 writes outstanding per tile on AWIDs 0 to 31 (XY also 0 to 15), memory latency 40 tile cycles with the tile clock at the mesh frequency, 5,000-cycle warm-up, 12,000-cycle window | | odd-even 0.327 mean. XY 0.408 mean over 32 IDs and 0.396 over 16 | 5107c2d, `make perf` (`perf_uniform_oe`, `perf_uniform_xy`, `perf_uniform_xy_16ids`) |
| Uniform random writes on the 3x3 mesh | 32 writes outstanding per tile on AWIDs 0 to 31, memory latency 40 tile cycles with the tile clock at the mesh frequency, 2,000-cycle warm-up, 4,000-cycle window | | 0.528 mean | 5bca11d, `make perf` (`perf_uniform_3x3`) |

| measurement | target | result | commit and make target |
| --- | --- | --- | --- |
| Unit testbenches and the top-level set (3x3 and 6x6) | | units 331 passed and 1 known failure (router 89 and `merge_fairness_centre`, reorder buffer and loopback 41, clock crossing 140, target write table 3, SECDED codes 27, link pair 31). Top level 103 passed and 2 known failures (`target_transpose_6x6` and `target_uniform_6x6`) | f5b4ee8, `make test` (from `.ci/run`) |
| Line and branch coverage of the RTL, cover properties and cover points | 90% each | 99.9% of lines (2,414 of 2,415), 96.1% of branches (6,081 of 6,328), link units and codes included, all 17 cover properties and 69 cover points hit | f5b4ee8, `make coverage` (from `.ci/run`) |
| SymbiYosys proofs | | 14 passed, among them the router's credit proof driven through link peers and the link pair proof (bounded, depth 14, see known issues) | f5b4ee8, `make formal` (from `.ci/run`) |
| Murphi models | | all three pass: ordering 2,806,379 states, request pipeline 100,811 states, link retry 713,248 states in 143 s with two threads | 10dedfc, `make model` |
| Mutant table (deliberate test bugs) | 30 rows | 26 killed, 3 proved equivalent, 1 waived | f5b4ee8, `make mutants` (from `.ci/run`) |
| CI on eight cores | aiming at 30 minutes | passed in 47 minutes, 152 CPU-minutes, while a layout on three threads and the two-core CI run below shared the machine. Lint 193 s, elab 35 s, test 1,077 s, coverage 10 s, mutants 206 s, formal 2,768 s beside them. The last run with the machine to itself took 19 minutes, on commit 10dedfc | f5b4ee8, `make ci` (from `.ci/run`) |
| CI on two cores | within 120 minutes | passed in 76 minutes, 147 CPU-minutes, with the run pinned to two cores while layouts and a second CI run shared the machine. Lint 220 s, elab 43 s, test 3,880 s, coverage 9 s, mutants 440 s, formal 3,869 s beside them | aaa5ebf, `make ci` (from `.ci/run`) |
| Router (`mar_router`) before placement, with the link units | 2.353 ns | +97 ps worst (flop to flop), +188 ps input to flop, +141 ps flop to output, 120,563 cells, 17,498 flop bits, 35 macros | 6a4d101, `make synth` |
| Interface (`mar_ni`) before placement, mesh clock and tile clock | 2.353 ns | +143 ps worst (flop to `m_flit_vc`), +168 ps flop to flop (inside the reorder buffer), +724 ps input to flop, +233 ps on the tile clock, 176,477 cells, 31,109 flop bits, 34 macros | 6a4d101, `make synth` |
| 6x6 mesh timed from the block models | 2.353 ns | forward link words +344 ps, reverse link words +485 ps, router to interface +939 ps, interface to router +884 ps, link events +1,562 ps, configuration +968 ps, mesh reset to the PREADY flops +1,699 ps, mesh outputs +312 ps, tile clocks +271 ps, hold +3 ps | 6a4d101, `make synth` |
| Gate-level 2x2 mesh of the router netlist and a 2x2 interface netlist | node (1,1) leaves reset from X with every control output known, and `burst_kinds` passes | passed. Every control output of node (1,1) was known on all 393 clock edges checked after reset in Icarus, and `burst_kinds` checked 13,898 handshakes and 2,304 heads and matched 10,894 bytes of memory image in Verilator | 6a4d101 (both netlists), `make gates` |

Each unit was laid out alone with `make pnr PNR_UNITS=<unit>`. The router units and `mar_qos` were laid out from commit 5107c2d, whose router and regulator RTL is that of main, and `mar_regs`, `mar_ni_port` and `mar_ni_tgt` from commit 6a4d101. Four interface units were not laid out again (see known issues), and their rows give their last layouts.

| unit | cells after layout | setup, slow corner | hold (corner) | DRC | result | commit |
| --- | --- | --- | --- | --- | --- | --- |
| `mar_rt_in` | 10,852 | +29 ps | +11 ps (fast) | 0 | met | 5107c2d |
| `mar_rt_route` | 7,365 | +38 ps | +40 ps (fast) | 0 | met | 5107c2d |
| `mar_rt_vca` | 7,302 | +119 ps | +20 ps (fast) | 0 | met | 5107c2d |
| `mar_rt_swa` | 9,234 | +33 ps | +30 ps (fast) | 0 | met | 5107c2d |
| `mar_rt_link_tx` | 18,259 | +25 ps | +27 ps (fast) | 0 | met | 5107c2d |
| `mar_rt_link_rx` | 2,778 | +26 ps | +38 ps (fast) | 0 | met | 5107c2d |
| `mar_qos` | 1,441 | +820 ps | +32 ps (fast) | 0 | met | 5107c2d |
| `mar_regs` | 5,174 | +81 ps | +10 ps (slow) | 0 | met | 6a4d101 |
| `mar_ni_port` | 3,623 | +98 ps | +4 ps (fast) | 0 | met | 6a4d101 |
| `mar_ni_tgt` | 53,154 | +318 ps | +18 ps (fast) | 0 | met | 6a4d101 |
| `mar_ni_req_rd` | 17,016 | +69 ps | +5 ps (fast) | 0 | met, not laid out again | 7dce52f |
| `mar_ni_req_wr` | 33,220 | +315 ps | +5 ps (fast) | 0 | met, not laid out again | 7dce52f |
| `mar_ni_rob` | 47,328 | +114 ps | +22 ps (fast) | 0 | met, not laid out again | 7dce52f |
| `mar_cdc` | 44,585 | +146 ps | +27 ps (fast) | 0 | met, not laid out again | 627422f |

## Known issues

| item | reason |
| --- | --- |
| Transpose target missed | The lowest tile stays below 0.22 in dual-path mode in `make perf` and `make test` (see results). Its reads wait for one of the target's four read slots, which stay held until the response network takes the responses (verification guide, section Packet format without head flits). |
| Uniform random write target missed | The mean stays below 0.40 in dual-path mode over 32 and over 16 IDs (see results), while XY mode over 32 IDs reaches it. W waits for room in the write data buffer, which drains only as fast as the router's local input takes request flits (verification guide, section Uniform random writes). |
| Interface is about 1.9 times its planned cell count of about 95,000 | It synthesizes to 176,477 cells (`make synth`, commit 6a4d101), mostly tables kept in flops because they are searched or updated every cycle (implementation guide, section Cells per unit). |
| Four interface units were not laid out again against the committed constraints | `mar_ni_req_rd`, `mar_ni_req_wr`, `mar_ni_rob` and `mar_cdc` keep their layouts of commits 7dce52f and 627422f. Their RTL has not changed since, apart from an unused synchronizer output in `mar_cdc`. The committed interface SDC gives every output a 20 ps hold requirement that those layouts did not have, and it leaves the reset of `mar_cdc` at the unit budget. A new layout of `mar_cdc` on commit 6a4d101 was stopped in detailed routing to leave the machine's memory to the layout of `mar_ni_tgt`. |
| `mar_ni_req` is laid out as its two halves, not whole | Its read half (`mar_ni_req_rd`) and write half (`mar_ni_req_wr`) meet every check, but the top of the unit (lane choice, route sets and injection multiplexer, about 1,800 cells) is in neither layout. No whole-unit layout has finished on a 24 GB machine (implementation guide, section Layout runs). |
| The target sends a read response lane's packets 8 flits in 9 cycles | Each lane waits a cycle between packets, but the two lanes interleave on the injection link, which stays full while both have packets (implementation guide, section Target read slots). |
| The mutant table has 19 control rows and 11 data rows, and no row in the link units | Half the rows should be in control logic, but rows whose lines were rewritten were replaced by later draws, which came out control-heavy. The table only takes added rows (Mutants guide, section Rows replaced). |
| The router's cycle bound for a waiting head holds only among packets of one key | `swa_wait`, `vc_release` and `vca_wait` bound a strict head's wait to 4,832 cycles only when every request carries one key and the neighbours return credits and send within 8 cycles (Formal proofs, section Wait bounds). A loose head, or one that older packets keep outranking, has no proved bound. |
| The request side's send decision still reaches the write head and the piece registers' enables | The staged read piece took it off the read head's values, but not off the write head's record and the spare slot's enables (implementation guide, section Layout runs, and design review R11-2). |
| The Murphi models are reduced | The ordering model merges path and lane into two routes per destination, and the pipeline model covers reads only. The link retry model runs two VCs of depth 2, a 3-bit sequence number and a replay buffer of 3, and leaves out the codes, stuck bits, the buffer's ports, the failure counter, the registers and a miscorrected acknowledgement (model guide). |
| No throughput was measured with corrupted link words | The `make perf` figures with the link units are from clean links. No rate was measured with words corrupted at 1 in 1,000, and `perf_uniform_3x3` was not run with the link units. |
| The link pair proof is bounded and rests on one assumption | `link_pair` passes to depth 14 and assumes that a word the receiver does not call uncorrectable carries the control fields as sent. That was proved for the reverse code but not for the 41-bit control code (Formal proofs guide, section Link harness). |
| A three-way merge can settle at 0.300, 0.300 and 0.401 | With `TIME` in units of 8 cycles, ages of the three flows that fall in one key bucket tie to round robin, which favours the flow that arrives alone. Router `merge_fairness_centre` fails at (2,2), and 6 of 20 other seeds at (2,2) and 2 of 20 at (3,1) settle the same way (known failure, router testbench guide). |
| The 290-cycle bound of `local_injection_centre` and `local_injection_edge` is not proved by a seed sweep | Both pass at their seeds, but 3 of seeds 21 to 40 wait 300 to 304 cycles. The cause is not traced (router testbench guide). |
| No test mixes XY and odd-even modes | The rule that every tile runs XY or none is a software rule, and only `STATUS.CHANGE_PENDING` is tested. |
| A reset of one domain alone must span two edges of its clock | A one-edge asynchronous pulse can be missed by its own domain's synchronizer while the other domain sees it, and the design does not detect a shorter pulse than the specification's minimum. |
