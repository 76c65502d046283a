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
| Registers (APB4) and QoS regulators | built, tested at the top level |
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

RESULTS_TABLE

## Known issues

KNOWN_ISSUES
