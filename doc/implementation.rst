====================
Implementation guide
====================

The mesh is built from two blocks, the router (``mar_router``) and the
network interface (``mar_ni``), one of each per node. Both are synthesized
for the ASAP7 PDK at 425 MHz (2.353 ns) in the mesh clock, and the tile side
of the interface is timed at the same frequency in its own clock. The flit
buffers of the router sit in register-file macros and the large RAMs of the
interface in fakeram macros, each behind a wrapper (``mar_ram_tp`` and
``mar_ram_sp``).

Synthesis
=========

``make synth`` synthesizes the router and the interface with their units
kept, and times each block against its own SDC (``syn/mar_router.sdc`` and
``syn/mar_ni.sdc``). It then times the 6x6 mesh from Liberty models of the
two blocks.

The mesh timing models each block by its ports only, so the internal paths
of a block are timed in that block's own run. A 500 ps wire is charged on
every path between blocks. The mesh timing leaves out placement, clock trees
and skew, reset paths, block-internal hold and the fast corner.

You can also synthesize one unit alone with the block's file list and SDC.
For ``mar_ni_req`` this takes about two minutes, synthesis and timing
together. The unit's own ports then get a quarter of the cycle outside the
unit on either side.

.. code-block:: sh

   SYN_OUT=build/syn/mar_ni_req SYN_DEFINES="-D MAR_ASAP7_MACROS" \
     SYN_MACROS="fakeram7_64x256 fakeram7_256x32 fakeregfile_128x64 fakeregfile_32x46" \
     bash syn/synth.sh mar_ni_req rtl/ni.f syn/mar_ni.sdc

The results table of the README gives the worst slack and the cell count of
each run. The ``make synth`` run on commit 7dce52f, at the slow ASAP7 corner
before placement, also gave these paths:

=================================  =============================================
Run                                Further results
=================================  =============================================
Router                             +236 ps flop to flop, +757 ps input to flop,
                                   6,939 flop bits, 35 macros
Interface, mesh clock              +159 ps flop to flop (inside the reorder
                                   buffer's release order), +143 ps flop to
                                   output, +761 ps input to flop, +303 ps
                                   input to output (PSEL to PRDATA), 30,923
                                   flop bits, 34 macros
=================================  =============================================

The worst path of the router runs from a flop to a link output, with the
link budget, and the worst path of the interface from a configuration
register to its output toward the router (``cfg_threshold``). The interface
outputs leave straight from flops into the 250 ps send budget. PSLVERR
leaves from a flop, because the register block judges each transfer in its
setup phase. Decoded in the access phase, it kept +125 ps in the whole
interface and missed by 6 ps in the layout of ``mar_regs``, whose APB path
from PWDATA to PSLVERR had only the fifth of the cycle that the APB budget
leaves. Commit 86586dc,
before the tables moved into register files, gave +250 ps flop to flop in
the interface with 44,925 flop bits.

Cells per unit
--------------

The cells of each unit below come from ``make synth`` on commit 7dce52f (slow
ASAP7 corner, before placement), with VCs of eight flits, read responses
without a head flit and 32 remap groups per direction. A unit's cells
include its submodules.

================  ======  ===========  ===========  ======  ==================================================
Unit              Copies  Cells, all   Flop bits,   Macros  What the cells are for
                          copies       all copies
================  ======  ===========  ===========  ======  ==================================================
``mar_rt_in``     5       26,309       4,995        35      Four VCs of eight 288-bit flits per port in seven
                                                            32x46 register-file macros, and the router
                                                            fields and straight-ahead bits of every slot in
                                                            flops for the front copies
``mar_rt_swa``    1       7,714        1,552        0       5x5 crossbar and output registers
``mar_rt_vca``    1       5,943        220          0       VC allocation ranked by age key
``mar_rt_route``  1       4,743        80           0       Selection flags in four variants per output
                                                            pair, free credits, signed measures and report,
                                                            next-hop set
``mar_ni_req``    1       49,197       8,392        6       Packing with a packet in progress per request
                                                            lane and its write strobes in 32x46 register
                                                            files (16,901), outstanding tables with their
                                                            address and node in 32x46 register files
                                                            (two copies, 21,483), remap groups of 32 per
                                                            direction (9,041)
``mar_ni_tgt``    1       43,403       7,471        17      Ejection lanes and response heads in 32x46
                                                            register files, read and write tables, write
                                                            store, per-lane response queues
``mar_ni_rob``    1       37,055       5,480        11      Ejection buffers with their data words in 32x46
                                                            register files, free lists, release order of 32
                                                            groups (15,061), R unpacking, packet descriptors
                                                            and slot lists in 128x64 register files
``mar_cdc``       1       39,267       8,514        0       Ten depth-8 FIFOs with their data in flops
``mar_regs``      1       3,109        638          0       Register map, error log, counters
``mar_ni_port``   1       2,203        334          0       Local link multiplexer, request lane choice and
                                                            credit counters
``mar_qos``       1       821          94           0       Priority mapping and token buckets
================  ======  ===========  ===========  ======  ==================================================

The router has 45,374 cells. The measurement copy with VCs of eight flits
and the old packet format had 50,133 (verification guide, section VC depth).
Moving the router fields into the strobe field shortened the fields kept
for the front copies, because TIME fell from 16 to 12 bits.

The interface is about 1.8 times its planned cell count (175,056 cells with
``make synth`` on commit 7dce52f, 174,397 on commit 94c6a7d, 173,940 on commit 48e3ffa, 185,089 on
commit b932389 and 254,215
on commit 86586dc before the tables moved into register files). The
request side's packing stage doubled when the two request lanes were
interleaved. Its write strobes have since moved from flops into two 32x46
register files, one beside each write data bank, which took the packing
stage from 26,847 to 16,861 cells and the request side from 54,004 to 44,155
when the unit is synthesized alone (commit f29be2e, with the command above).
Its slack at 2.353 ns stayed at +143 ps worst (from a flop to
``m_flit_valid``), and flop to flop went from +741 ps to +733 ps. In the
whole interface on commit 48e3ffa the request side was 43,966 cells, the
target 42,695 and the reorder buffer 41,949. The router is within its plan,
since its flit buffers moved onto register-file macros.

The remap table has since grown from 16 to 32 groups per direction. The
request side synthesized alone with the command above (commit eff1d60) then
has 49,218 cells, 8,356 flop bits and six macros, of which the two group
tables take 8,938 cells. Its worst slack at 2.353 ns is +162 ps, from
``s_axi_arlen`` into the staged first piece, and +330 ps flop to flop, into
the read side's group table. The unit is now larger than the 46,641 cells
of its last layout attempt (see `Layout runs`_), so its layout will need
at least the memory that attempt used.

Target read slots
-----------------

The target serves each read request from one slot of its read table
(``mar_ni_tgt_rtab``). The number of slots is a parameter of ``mar_ni_tgt``.

================  =======  ====================================================
Parameter         Default  Meaning
================  =======  ====================================================
``READ_PACKETS``  4        Read response packets served at once, 2 to 16
================  =======  ====================================================

A slot is taken when the target accepts the read request head and is given
back once the last data flit of its response has been read out of the data
banks, or when an error response without data has been released. A lane can
hold at most ``READ_PACKETS`` - 1 slots, so a lane that waits for credits
always leaves one slot to the other lane. That is 3 of 4 slots by default and
7 of 8 at ``READ_PACKETS`` = 8.

Every slot owns eight data flits, four rows in each of the two 64x256 data
banks, and one row of the 32-row response head file (two 32x46 register
files). The banks therefore hold up to 16 slots and the head file up to 32,
and a larger value stops the build. Raising the parameter adds no macro. It
adds flops for each slot's state and for the same-ID age matrix, which grows
with the square of the slot count. Verilator lint (``-Wall``) and slang pass
at 2, 4, 8 and 16 slots. The specification's limits give 4 packets, so you
must change them with the default.

The target synthesized alone with the command under `Synthesis`_ (commit
6a4e33b, slow corner, before placement) gives these results. The eight-slot
run took a copy of ``mar_ni_tgt.v`` with the default changed. Both have one
macro fewer than in `Cells per unit`_, because the read head file now keeps
76 bits per row instead of 113.

================  ======  =========  ======  ===========  ============
``READ_PACKETS``  Cells   Flop bits  Macros  Worst slack  Read table
================  ======  =========  ======  ===========  ============
4                 42,932  7,471      17      +560 ps      17,862 cells
8                 49,645  8,721      17      +419 ps      24,569 cells
================  ======  =========  ======  ===========  ============

At 8 slots the worst path is inside the read table, flop to flop. The
layout of the four-slot target already peaked at 23.2 GB (see `Layout
runs`_), so an eight-slot target may need more memory than a 24 GB machine
has.

A response of two or more data flits leaves without a head flit. Its head
record is read from the head file when its slot is released, and the
router fields and the reorder fields are kept in flops per lane until the
first two data flits have been read from the banks. The next packet of a
lane can be released in the cycle in which the last flit of the previous one
lands in the lane queue, so each lane sends eight flits of a 256-byte read
in every nine cycles while its credits last.

Layout
======

Both blocks exceed 40,000 cells, so ``make pnr`` lays out their units one by
one. It runs the stock OpenROAD flow on each unit named in ``PNR_UNITS``, one
at a time, at full width from ``syn/pnr/config.mk``, and
``syn/pnr/check.sh`` checks each result. A layout fails when a metric, a
report section or the final netlist or constraints are missing, or when a
data port lacks its minimum or its maximum delay.

.. code-block:: sh

   make pnr PNR_UNITS=mar_rt_vca

Port constraints
----------------

A unit laid out alone gives every port delay against the clock at one of its
own flops (``-reference_pin`` in ``syn/mar_router.sdc`` and
``syn/mar_ni.sdc``), not against the ideal clock edge. The flops of the
neighbouring unit or block that drive and take those ports see about the
same clock insertion delay. After clock tree synthesis a port path is
therefore timed as the flop-to-flop path it is in the chip, for hold as well
as setup. Before the clock tree is built the two references are the same,
so the budgets and ``make synth`` are unchanged.

The link budget of ``syn/mar_ni.sdc`` (out within 250 ps of the edge, in
750 ps after it) holds only for the block and for ``mar_ni_port``, which own
the link ports. The reorder buffer and the target name their side of the
local link unit the same way (``s_flit_*``, ``s_credit_*``, ``m_flit_*``),
but that unit registers those signals, so they keep the unit budget. The SDC
tells the cases apart by ``DESIGN_NAME``, which the layout flow and
``syn/synth.sh`` set to the unit. Without this, the first layout of
``mar_ni_rob`` met -591 ps at ``s_credit_lane`` after clock tree synthesis.

The skew between the clock trees of two blocks is not modelled in a unit
layout, which assumes that the mesh clock tree balances the blocks.

Layout runs
-----------

Every unit below was laid out from the RTL of commit 7dce52f, on a copy of
the tree that still held one unused define in the shared header. Up to four
layouts ran at once on 8 cores and 24 GB, with a 16 GB swap file beside the
memory, and each row gives its own threads, wall time and peak memory. Every
unit that met the checks had every net routed, no DRC violation, and a
minimum and a maximum delay on every port. Setup slack is taken at the slow
corner and hold slack at the fast corner, and cells are counted after
layout.

.. list-table::
   :header-rows: 1
   :widths: 14 28 58

   * - Unit
     - Settings
     - Run
   * - ``mar_rt_in``
     - 5 um macro halo, 30% core utilization, 20 ps hold margin
     - Met every check at 10,624 cells, +100 ps and +18 ps. Detailed routing
       left 1,669 violations after its first pass and none at its end, and
       hold repair added 1,027 buffers. 22 minutes on 2 threads at 3.7 GB.
       The first run without the hold margin (32 minutes, 4.4 GB) ended at
       -2 ps hold at the fast corner on four paths that met hold at the slow
       corner, at which the flow repairs, by 2 ps.
   * - ``mar_rt_route``
     - Default
     - Met every check at 6,942 cells, +58 ps and +56 ps. Detailed routing
       left 1,240 violations after its first pass and none at its end. 10
       minutes on 2 threads at 2.4 GB.
   * - ``mar_rt_vca``
     - Default
     - Met every check at 7,302 cells, +119 ps and +20 ps. Detailed routing
       left 3,650 violations after its first pass and none at its end. 22
       minutes on 2 threads at 3.9 GB.
   * - ``mar_rt_swa``
     - 20% core utilization, pins one track apart
     - Met every check at 10,634 cells, +35 ps and +30 ps. Detailed routing
       left 5,715 violations after its first pass and none at its end. 52
       minutes on 2 threads at 5.2 GB.
   * - ``mar_ni_req_rd``
     - Default
     - Met every check at 17,016 cells, +69 ps and +5 ps. Setup slack was
       +78 ps after clock tree synthesis and +10 ps after global routing.
       Detailed routing left 4,209 violations after its first pass and none
       at its end. 38 minutes on 2 threads at 5.3 GB.
   * - ``mar_ni_req_wr``
     - Default
     - Met every check at 33,220 cells, +315 ps and +5 ps. Setup slack was +324 ps after clock tree synthesis and +282 ps after global routing, and hold repair added 132 buffers. Detailed routing left 7,763 violations after its first pass and none at its end. 83 minutes on 2 threads at a peak of 10.6 GB, partly in swap.
   * - ``mar_ni_rob``
     - 5 um macro halo, 30% core utilization and 0.55 placement density
     - Met every check at 47,328 cells, +114 ps and +22 ps. Setup slack was +200 ps after clock tree synthesis and +97 ps after global routing, and hold repair added 1,382 buffers. Detailed routing left 11,192 violations after its first pass and none at its end. 81 minutes on 3 threads at a peak of 17.4 GB, partly in swap.
   * - ``mar_ni_tgt``
     - 5 um macro halo, 30% core utilization and 0.55 placement density
     - Met every check at 52,272 cells, +228 ps and +39 ps. Setup slack was
       +248 ps after clock tree synthesis and +195 ps after global routing.
       Detailed routing left 10,575 violations after its first pass and none
       at its end, and hold repair added 619 buffers. 101 minutes on 3
       threads at a peak of 20.3 GB, with about 8 GB of other layouts in
       swap during its detailed routing.
   * - ``mar_ni_port``
     - Pins one track apart
     - Met every check at 3,623 cells, +98 ps and +24 ps. Detailed routing
       left 627 violations after its first pass and none at its end. 12
       minutes on 2 threads at 1.9 GB.
   * - ``mar_regs``
     - Default
     - Met every check at 3,937 cells, +141 ps and +33 ps, on 1 thread in
       22 minutes at 3.5 GB. The first run, with PSLVERR decoded in the
       access phase, missed setup by 6 ps from PWDATA to PSLVERR (eight
       cells, every one already upsized by the flow's repair), and a second
       run with ABC mapping for a 400 ps period gave the same netlist, since
       the flow's speed script maps for delay whatever the period. The
       register block now judges a transfer in its setup phase (see
       `Synthesis`_).

The RTL of ``mar_cdc`` and ``mar_qos`` has not changed since their layouts,
which met every check: ``mar_cdc`` on commit 627422f at 44,585 cells, +146 ps
and +27 ps, with 28% core utilization and 0.50 placement density, after two
attempts that stopped in detailed routing, and ``mar_qos`` on commit d15b358
at 1,582 cells, +957 ps and +32 ps.

``mar_ni_req`` is laid out as its read half (``mar_ni_req_rd``) and its write
half (``mar_ni_req_wr``). Each half holds its AR or AW stage, its burst split,
its outstanding table and its remap groups, and the write half also holds the
packing stage. The top of the unit, 8,666 of its 49,197 cells (the lane
choice, the route sets and the injection multiplexer), is in neither layout.
The whole unit was laid out twice on earlier RTL and did not finish:

* Commit 4c36e39, staged read piece, 5 um macro halo, 28% core utilization
  and 0.50 placement density: 46,641 cells after synthesis. Setup slack was
  +151 ps after placement, +148 ps after clock tree synthesis and +75 ps
  after global routing, which left no overflow. Detailed routing left
  12,775 violations after its first pass (26 minutes) and 1,715 after its
  second, at a peak of 20.6 GB, and was stopped in its third pass 68 minutes
  in.
* The first attempt, at 61,286 cells after synthesis, met -313 ps worst
  setup slack after clock tree synthesis, and global routing stopped with 55
  overflows (GRT-0116) after 46 minutes.

The request side's late paths were first in the burst split (depth 44 to
49, from the AR stage's head pointer through the wrap mask and the first
piece). They now take the next piece address from the burst type and the
wrap mask from acceptance, and its write strobes moved into register files
(see `Cells per unit`_). A layout of that RTL, at 28% core utilization and
0.50 placement density with a 5 um macro halo, gave -160 ps after placement
and -129 ps after clock tree synthesis, and was stopped in global routing.
The detailed routing of a unit of this size needs 18 to 23 GB, so only one
such layout fits on a 24 GB machine, with nothing else of size beside it.

Placement of ``mar_ni_req`` then left its worst paths between the send
decision and the registers of the read piece at the head (-160 ps from the
link credits with ideal clocks, -129 ps after clock tree synthesis). The
first piece of a read was cut from the staged AR in the cycle of its
admission, and the admission that selects it waits for the send decision.
The AR stage now cuts the first piece when it accepts the AR and stages it
beside the request, and the read and write heads are numbered and routed
apart. The read head's values are then formed from registers, while the
write head's record still follows the write lane choice, which sees the
credits. Every output of ``mar_ni_req`` was compared cycle by cycle between
the two versions in the loopback testbench at four seeds (about 25,000
cycles each, through a temporary bind that is not kept), and the traces
were identical. The split now starts at the AR inputs of the unit, which
get a quarter of the cycle outside it when the unit is laid out alone.

Gate-level checks
=================

``make gates`` runs outside CI. It synthesizes the router and a 2x2
interface when their RTL changed, runs ``burst_kinds`` on a 2x2 mesh of the
two netlists in Verilator, and starts one gate-level node from X in Icarus
(``dv/gates/run.sh``).

Building the gate-level mesh
----------------------------

The mesh is built from the RTL top (``mar_mesh``, ``mar_node``) around the
router netlist of ``make synth`` and an interface netlist of its own,
because the interface netlist fixes the mesh size (``MESH_X`` and ``MESH_Y``
are 2 there). The ASAP7 cell models and the fakeram and register-file models
are read where the OpenROAD flow's platform directory keeps them.

The macro models need these corrections, which the script makes on copies
in the build folder:

* The fakeram models get a write that stores the word, because the shipped
  model ORs it into the old one. Their zero-delay specify block is removed
  for Icarus, and the 64x256 model is derived from the 256x256 one.
* The model of the 32x46 register file (``fakeregfile_32x46``), which holds
  the router's flit buffers and the interface's tables, does not compile as
  shipped, so its copy also gets a repaired port list and read block, and
  its write stores the bits that ``wmask_in`` selects.
* The shipped model of the reorder buffer's register file
  (``fakeregfile_128x64``) has a single port and not the pins of its Liberty
  file, so its model is made from the repaired 32x46 copy with the width,
  depth and address width changed.

The read data of every macro model goes to X when the macro is not enabled,
as shipped. The register-file copies print a warning for each write clock
edge seen with an unknown write enable or address, and fill their array with
X as shipped, even when the write enable is 0. The warnings therefore go on
after reset for a macro whose write address is built from an unreset field
(such as the VC of an idle link) until its first write. A real macro writes
nothing in that case.

The macro's read data is unknown after a cycle without a read and shows the
old word of a row being written. The reorder buffer's unpacker takes several
beats from one read, so its RAM wrapper (``mar_ram_sp``) keeps the last word
read in a register of its own (``HOLD``). The other RAM users take the read
word in the cycle after the read. The RTL model of the wrapper
(``mar_ram_sp_model``) behaves like the macro, so the RTL tests exercise the
same hold register.

For Verilator, Yosys reads each netlist with the Liberty files of its cells
and flattens it into plain gates and flops, so the mesh test checks the cell
functions as the Liberty files state them. Each flat netlist is then
compiled once into a library of its own (``verilator --lib-create``) with its
macro models, and the mesh testbench reaches it through a wrapper that has
the block's name and ports. This is needed because Verilator expands a
netlist once per node. A first build of the flat netlists straight into the
2x2 mesh reached 11.9 GB in the Verilator front end after six minutes and
was stopped.

The flat netlists and the libraries stay in ``build/gates`` and are rebuilt
only when a netlist is newer, so you must delete ``build/gates/lib`` after you
change a macro model. The flattening and the library builds are not started
with less than ``GATE_MIN_GB`` (12) GB free, and ``BUILD_LOCK`` names a lock
file to hold while they run.

The mesh testbench leaves out the unit checkers and the probes that bind
inside the blocks, and keeps the checkers on the router ports and the AXI
ports (see the Mesh testbench guide).

Power-on from X
---------------

The Icarus test (``dv/gates/mar_node_x_tb.v``) reads the netlists as
synthesized, with the PDK cell models unchanged. It holds both resets of one
gate-level node for 16 tile cycles with every flop and RAM word starting at
X. It then checks on every mesh and tile clock edge that the AXI valid and
ready outputs, ``pready``, ``pslverr``, ``irq`` and the valid and credit
outputs of every link, the local link included, are 0 or 1, and it reads the
``ID`` and ``NODE`` registers.

Results
-------

The results table of the README gives the checks on netlists of commit
7dce52f. The 2x2 interface netlist flattens to 678,256 cells and 30,611
flops for Verilator, its gate library took 267 s at a peak of 3.5 GB, and
the whole run took 11 minutes. On commit 4c36e39 the gate-level checks used the router netlist of
``make synth`` on commit ba13a03, whose RTL differs only in comments (45,718
cells, 35 register files of 32x46), and the 2x2 interface netlist (with 16
register files of 32x46, three of 128x64, eight fakeram macros of 64x256 and
two of 256x32). ``burst_kinds`` on the 2x2 mesh passed: no read data error,
and no AXI protocol, route or link checker fired over 13,898 handshakes and
2,304 heads, and the memory image (10,894 bytes) matched the model. The
Icarus test saw 25 control outputs known on all 393 clock edges of 200 idle
mesh cycles and two register reads after a 16-cycle power-on reset, and read
``ID`` and ``NODE`` correctly. The interface's gate library took 197 s at a
peak of 3.4 GB, beside a layout's detailed routing, and the run took 5
minutes with the flat netlists of an earlier, stopped run.

On commit 7024f11 (RTL as commit 6171b96) the Icarus test passed in the
same way on a 2x2 interface netlist of 171,967 cells, and ``burst_kinds``
was not run, because memory was held by two layouts.

On commit 86586dc, before the interface's tables moved into register files,
``burst_kinds`` on the 2x2 mesh (router 246,686 cells and interface
1,000,712 once flattened) saw no read data error, and no AXI protocol, route
or link checker fired over 13,898 handshakes and 2,304 heads. The memory
image (10,879 bytes) matched the model. The run before the reorder buffer's
RAM wrapper kept its read word (commit 819cf89) failed with 219 read data
errors on later beats of INCR and WRAP reads.

The steps below were measured with ``make synth`` on commit 7de2a50 and
``make gates JOBS=3`` on commit 7024f11, which differ only in the README,
under ``/usr/bin/time -v``, one heavy job at a time on the shared 8-core
machine beside two layouts. The peaks of the Yosys steps are the ones
Yosys reports.

============================================  =====  ===============
Step                                          Time   Peak memory
============================================  =====  ===============
``make synth``, whole                         427 s  1.0 GB
Synthesis and timing of the router            99 s
Synthesis and timing of the interface         302 s
Mesh timing from the block models             26 s
Synthesis and timing of the 2x2 interface     334 s  0.4 GB in Yosys
Flattening of the router                      25 s   1.2 GB
Flattening of the interface                   119 s  4.4 GB
Library of the router                         147 s  1.3 GB
Icarus power-on test with build               72 s
``make gates``, whole, without the mesh test  708 s  4.5 GB
============================================  =====  ===============

The interface flattens to 661,796 cells, of which 31,166 are flops.
