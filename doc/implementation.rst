====================
Implementation guide
====================

The mesh is built from two blocks, the router (``mar_router``) and the
network interface (``mar_ni``), one of each per node. Both are synthesized
for the ASAP7 PDK at 425 MHz (2.353 ns) in the mesh clock, and the tile side
of the interface is timed at the same frequency in its own clock. The flit
buffers of the router sit in register-file macros, and the tables and data
stores of the interface in register-file and fakeram macros, each behind a
wrapper (``mar_ram_tp`` and ``mar_ram_sp``).

``make synth``, ``make gates`` and ``make pnr`` run outside CI. They take the
ASAP7 platform from the OpenROAD flow, so ``FLOW_HOME`` must name the flow
directory that holds ``platforms/asap7`` for all three. Every output goes
under ``BUILD`` (``build`` by default).

Every figure below names the commit it was measured on. The synthesis and
gate-level figures are from commit aeed3d0. The router RTL has not changed
since, and the interface has since driven PREADY, the armed output and the
first injection flip toward the router from flops of their own. The cells
per unit and the layouts are from earlier commits, which the sections name.

Router pipeline
===============

A flit takes two router stages and one link cycle per hop, and every stage
ends in a register.

============  ================================================  ==========================
Cycle         Logic                                             Register at its end
============  ================================================  ==========================
Link          Receiver decodes and corrects the link word and   VC buffer of the input
              checks its sequence number                        port, receiver state
Stage 1       Route selection, VC allocation, speculative       Crossbar setting, VC
              switch allocation                                 state
Stage 2       Crossbar and next router's route set, sender      Link word of each mesh
              encodes the flit                                  sender, local output
============  ================================================  ==========================

The switch allocator registers only the local output. For a mesh output it
hands the sender the crossbar flit in stage 2, and the sender encodes it,
folds the lookahead set into the control check bits last and registers the
whole link word. The replay buffer keeps the encoded words in flops. A word
is written in the cycle before its flit leaves and read without a register
on a replay.

The receiver holds the reverse word in a register. It loads the encoding of
the next credit counts, ACK, RQ and the congestion report that the route
unit hands over in stage 2. A slot freed in the switch grant cycle is
therefore on the reverse word in the next cycle, and the sender decodes the
word and adds the credit in that same cycle. The credit loop of a mesh link
is five cycles, which is the shorter of the two loops that the interface
specification (section Timing) allows. The receiver's word events
(``word_corrected``, ``replay_requested``, ``word_uncorrectable``) and the
sender's ``reverse_uncorrectable`` leave flops.

Synthesis
=========

``make synth`` synthesizes the router and the interface with their units
kept, and times each block against its own SDC (``syn/mar_router.sdc`` and
``syn/mar_ni.sdc``) at the slow corner before placement. It then times the
6x6 mesh from Liberty models of the two blocks. Each block leaves its
netlist, cell counts (``cells.txt``), timing report (``timing.txt``), timing
model and the commit it was built from (``commit.txt``) in
``build/syn/mar_router`` and ``build/syn/mar_ni``, and the mesh its report
in ``build/syn/mar_mesh``.

Reset paths are left out before placement, because every reset reaches its
flops through one unbuffered net until the layout flow builds its tree. The
mesh timing models each block by its ports only, so the internal paths of a
block are timed in that block's own run. A 500 ps wire is charged on every
path between blocks. The mesh timing leaves out placement, clock trees and
skew, reset paths, block-internal hold and the fast corner.

The mesh reset synchronizer also hands the value of its second stage
(``rst_ahead_n``) to each interface. One flop of the register block takes it
on the same edge as the synchronizer's third stage and drives PREADY, so
PREADY equals the synchronized reset in every cycle and no reset net reaches
the port. The input of that flop is a data path, and it is timed in the
interface run and in the mesh timing.

You can also synthesize one unit alone with the block's file list and SDC.
The unit's own ports then get a quarter of the cycle outside the unit on
either side.

.. code-block:: sh

   SYN_OUT=build/syn/mar_ni_req SYN_DEFINES="-D MAR_ASAP7_MACROS" \
     SYN_MACROS="fakeram7_64x256 fakeram7_256x32 fakeregfile_128x64 fakeregfile_32x46" \
     bash syn/synth.sh mar_ni_req rtl/ni.f syn/mar_ni.sdc

``make synth`` on commit aeed3d0 gave these results (slow corner, before
placement).

=====================  ===========================================================
Run                    Results
=====================  ===========================================================
Router                 +97 ps flop to flop, +188 ps input to flop (link word to
                       VC write), +141 ps flop to output, 120,563 cells, 17,498
                       flop bits, 35 macros
Interface              +169 ps flop to flop, +312 ps on the tile clock, -1,024 ps
                       from ``rst_n`` to ``s_apb_pready``, 176,384 cells, 31,095
                       flop bits
6x6 mesh               Router to router +344 ps, router to interface +940 ps,
                       interface to router +138 ps, link events +1,518 ps,
                       configuration +138 ps, mesh clock +138 ps, outputs
                       +312 ps, tile clocks +350 ps, hold +3 ps
=====================  ===========================================================

The negative path of the interface ran through the register block, whose
PREADY then followed the synchronized reset over the unbuffered reset net.
PREADY now leaves from the flop described above, and the interface has not
been synthesized again since. The interface outputs toward the router leave
straight from flops into the 250 ps send budget, and with the wire they kept
+138 ps into the router, the least setup slack between blocks.

PSLVERR also leaves from a flop, because the register block judges each
transfer in its setup phase. With PSLVERR decoded in the access phase,
``make synth`` on commit f7cd834 gave +125 ps from PADDR to PSLVERR in the
whole interface, and the layout of ``mar_regs`` missed setup by 6 ps (see
`Layout runs`_).

Cells per unit
--------------

The cells of each unit below come from ``make synth`` on commit 7dce52f (slow
ASAP7 corner, before placement), before the link units. A unit's cells
include its submodules and leave out its macros.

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

The router had 45,374 cells and 6,939 flop bits on commit 7dce52f. The link
units raised that to 120,563 cells and 17,498 flop bits on commit aeed3d0.
The four replay buffers alone hold 10,048 bits in flops (eight words of 314
bits per mesh output). No per-unit count of the link units has been taken.

The interface has 176,384 cells, about 1.9 times its planned cell count,
mostly in tables that are searched or updated every cycle and so stay in
flops. The request side's write strobes sit in two 32x46 register files, one
beside each write data bank.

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

The target synthesized alone with the command under `Synthesis`_ on commit
6a4e33b, before its write table released answers in lane order, gives these
results (slow corner, before placement). The eight-slot run took a copy of
``mar_ni_tgt.v`` with the default changed.

================  ======  =========  ======  ===========  ============
``READ_PACKETS``  Cells   Flop bits  Macros  Worst slack  Read table
================  ======  =========  ======  ===========  ============
4                 42,932  7,471      17      +560 ps      17,862 cells
8                 49,645  8,721      17      +419 ps      24,569 cells
================  ======  =========  ======  ===========  ============

At 8 slots the worst path is inside the read table, flop to flop. The
eight-slot target has not been laid out. The four-slot target already peaked
at 20.3 GB in its layout (see `Layout runs`_), so an eight-slot target may
need more memory than a 24 GB machine has.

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
one and never a whole block. It runs the stock OpenROAD flow on each unit
named in ``PNR_UNITS`` (every unit by default, with ``mar_ni_req`` as its two
halves), one at a time, at full width from ``syn/pnr/config.mk``, on
``PNR_CORES`` threads (2 by default). The flow log of each unit goes to
``build/pnr/<unit>.log``.

.. code-block:: sh

   make pnr PNR_UNITS=mar_rt_vca

``syn/pnr/check.sh`` then checks each result. A layout fails when a net is
left unrouted, detailed routing leaves a DRC violation, or setup or hold
slack is negative at either corner. It also fails when a metric, a report
section or the final netlist or constraints are missing, or when a data port
lacks its minimum or its maximum delay. The check prints one line per unit
with its cells, area, DRC count and the worst setup and hold slack with
their corners.

The settings that differ from the defaults of ``syn/pnr/config.mk`` (2 um
macro halo, 40% core utilization, 0.60 placement density, pins two tracks
apart) are set per unit in that file, each with its reason.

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

Every data port of the router and the interface has a budget of its own in
the block's SDC. An input is given its arrival after the clock edge, and an
output the time after the edge by which it must be out. Every input may
change 20 ps after the edge at the earliest, so every output must hold its
value for 20 ps.

=========================================================  ===========  ===========
Ports                                                      Inputs       Outputs
=========================================================  ===========  ===========
Mesh links (``s_link_word``, ``m_link_reverse``,           750 ps       250 ps
``m_link_word``, ``s_link_reverse``)
Local link (``s_flit_*``, ``m_credit_*``, ``m_flit_*``,    750 ps       250 ps
``s_credit_*``)
Link events of the router (``link_*``)                     750 ps       250 ps
Configuration toward the router (``cfg_threshold``,        750 ps       250 ps
``cfg_link_fail_threshold``, ``cfg_inject_*``)
``rst_n``, ``rst_ahead_n``, ``node_x``, ``node_y``,        750 ps
``mesh_edge``
APB ports and ``irq``                                      941 ps       1,412 ps
Tile ports, in the tile clock                              941 ps       1,412 ps
Ports of a unit that are not block ports                   588 ps       1,765 ps
=========================================================  ===========  ===========

A unit laid out alone keeps the block budget on the block ports it owns,
under the unit's own port names, and the SDC tells the units apart by
``DESIGN_NAME``, which the layout flow and ``syn/synth.sh`` set to the unit.

==================  ==========================================================
Unit                Block ports it owns
==================  ==========================================================
``mar_rt_link_tx``  ``m_link_word``, ``m_link_reverse``, ``cfg_inject_*``,
                    ``link_inject_done``, ``link_reverse_uncorrectable``
``mar_rt_link_rx``  ``s_link_word``, ``s_link_reverse``,
                    ``cfg_link_fail_threshold`` and the other link events
``mar_rt_route``    ``cfg_threshold``
``mar_ni_port``     The local link
``mar_regs``        APB ports, ``irq``, the link events, the configuration
                    toward the router and the flit inputs it counts
``mar_cdc``         Tile ports
==================  ==========================================================

The reorder buffer and the target name their side of the local link unit as
the block names the local link, but that unit registers those signals, so
they keep the unit budget. Without this, the first layout of ``mar_ni_rob``
met -591 ps at ``s_credit_lane`` after clock tree synthesis.

The receiver decodes a link word in the cycle it arrives, and the input port
writes the flit into its VC buffer in the same cycle. The two units split
the 1,603 ps after the link arrival so that each keeps about the same margin
when it is synthesized alone. The sender's reverse word decoder and route
selection split the reverse word's cycle the same way. In stage 2 the
switch allocator hands each sender its crossbar flit and the route unit
hands each receiver its next congestion report, and both are split so that
the two sides keep about the same margin in the whole router.

=====================================================  =====================
Unit ports                                             Time after the edge
=====================================================  =====================
Receiver ``m_flit_data``, input port ``s_flit_data``   1,560 ps
Receiver and input port valid, VC, head and tail       1,650 ps
Input port ``vc_active``, ``vc_out_port`` and            200 ps
``front_count`` out, route in
Sender ``credit_return`` and ``congestion`` out         1,500 ps
Route ``remote_measure`` in                            1,600 ps
Crossbar ``link_flit_data``, sender ``s_flit_data``    1,500 ps
Route ``report_next``, receiver ``congestion_next``    1,820 ps
=====================================================  =====================

An SDC stops with an error, in ``make synth`` and in the layout flow, when a
port pattern matches no port of its direction, when a block port has no
budget of its own, and when it has no rules for the design it is read for.

The skew between the clock trees of two blocks is not modelled in a unit
layout, which assumes that the mesh clock tree balances the blocks.

Layout runs
-----------

Every unit in the table below was laid out with ``make pnr`` from the RTL
and ``syn/`` files of commit 7dce52f. The runs used a copy of the tree
that still held one define in the shared header (``MAR_MESH_MAX``) that no
file uses. Up to four layouts ran at once on 8 cores and 24 GB, with a 16 GB
swap file beside the memory, and each row gives its own threads
(``PNR_CORES``), wall time and peak memory. Every unit that met the checks
had every net routed, no DRC violation, and a minimum and a maximum delay on
every port. Setup slack is taken at the slow corner and hold slack at the
fast corner, and cells are counted after layout. The README gives the cells
and slack of each unit in its results table.

.. list-table::
   :header-rows: 1
   :widths: 14 28 58

   * - Unit
     - Settings
     - Run
   * - ``mar_rt_in``
     - 5 um macro halo, 30% core utilization, 20 ps hold margin
     - Detailed routing left 1,669 violations after its first pass and none
       at its end, and hold repair added 1,027 buffers. 22 minutes on 2
       threads at 3.7 GB. The first run without the hold margin (32 minutes,
       4.4 GB) ended at -2 ps hold at the fast corner, on four paths that met
       hold by 2 ps at the slow corner, at which the flow repairs.
   * - ``mar_rt_route``
     - Default
     - Detailed routing left 1,240 violations after its first pass and none
       at its end. 10 minutes on 2 threads at 2.4 GB.
   * - ``mar_rt_vca``
     - Default
     - Detailed routing left 3,650 violations after its first pass and none
       at its end. 22 minutes on 2 threads at 3.9 GB.
   * - ``mar_rt_swa``
     - 20% core utilization, pins one track apart
     - Detailed routing left 5,715 violations after its first pass and none
       at its end. 52 minutes on 2 threads at 5.2 GB.
   * - ``mar_ni_req_rd``
     - Default
     - Setup slack was +78 ps after clock tree synthesis and +10 ps after
       global routing, and hold repair added 21 buffers. Detailed routing
       left 4,209 violations after its first pass and none at its end. 38
       minutes on 2 threads at 5.3 GB.
   * - ``mar_ni_req_wr``
     - Default
     - Setup slack was +324 ps after clock tree synthesis and +282 ps after
       global routing, and hold repair added 132 buffers. Detailed routing
       left 7,763 violations after its first pass and none at its end. 83
       minutes on 2 threads at a peak of 10.6 GB, partly in swap.
   * - ``mar_ni_rob``
     - 5 um macro halo, 30% core utilization and 0.55 placement density
     - Setup slack was +200 ps after clock tree synthesis and +97 ps after
       global routing, and hold repair added 1,382 buffers. Detailed routing
       left 11,192 violations after its first pass and none at its end. 81
       minutes on 3 threads at a peak of 17.4 GB, partly in swap.
   * - ``mar_ni_tgt``
     - 5 um macro halo, 30% core utilization and 0.55 placement density
     - Setup slack was +248 ps after clock tree synthesis and +195 ps after
       global routing, and hold repair added 619 buffers. Detailed routing
       left 10,575 violations after its first pass and none at its end. 101
       minutes on 3 threads at a peak of 20.3 GB, partly in swap.
   * - ``mar_ni_port``
     - Pins one track apart
     - Detailed routing left 627 violations after its first pass and none at
       its end. 12 minutes on 2 threads at 1.9 GB.
   * - ``mar_regs``
     - Default
     - Detailed routing left 1,251 violations after its first pass and none
       at its end. 22 minutes on 1 thread at 3.5 GB. The first run, on the
       RTL of commit f7cd834 with PSLVERR decoded in the access phase, missed
       setup by 6 ps from PWDATA through seven gates to PSLVERR. A second run
       with ABC mapping for a 400 ps period gave the same netlist, since the
       flow's speed script maps for delay whatever the period.

``mar_cdc`` was laid out on commit 627422f with 28% core utilization and
0.50 placement density, after two attempts at the default die that stopped
in detailed routing, and ``mar_qos`` on commit d15b358 with the default
settings. Both met every check. The RTL of ``mar_cdc`` and its settings have
not changed since. The regulator of ``mar_qos`` has changed since (it now
fills an enabled bucket to the DEPTH written with EN), and the unit has not
been laid out again.

Request side
~~~~~~~~~~~~

``mar_ni_req`` is laid out as its read half (``mar_ni_req_rd``) and its write
half (``mar_ni_req_wr``). Each half holds its AR or AW stage, its burst split,
its outstanding table and its remap groups, and the write half also holds the
packing stage. The top of the unit is in neither layout. It holds the lane
choice and send decision, the route sets, the packet and group counters per
destination and the injection multiplexer, and it has been timed only inside
the whole interface by ``make synth``. ``make synth`` keeps neither half
apart, so it gives no cell count for the top alone. The layout flow
synthesized the halves to 16,386 and 30,972 cells, against 49,197 for the
whole unit in ``make synth``, so the top is about 1,800 cells. This is
only an estimate, because the two counts come from different synthesis
scripts.

No layout of the whole unit has finished. The attempts, all on earlier RTL
and at full width, went as follows.

#. The first attempt, at the default die, had 61,286 cells after synthesis.
   It met -313 ps worst setup slack after clock tree synthesis, and global
   routing stopped with 55 overflows (GRT-0116) after 46 minutes. The late
   paths ran through the burst split (depth 44 to 49, from the AR stage's
   head pointer through the wrap mask and the first piece).
#. The split then took the next piece address from the burst type and the
   wrap mask from acceptance, and the write strobes moved into register
   files (see `Cells per unit`_). A layout at 28% core utilization and 0.50
   placement density with a 5 um macro halo gave -160 ps after placement and
   -129 ps after clock tree synthesis, and was stopped in global routing.
   Its worst paths ran from the link credits through the send decision into
   the registers of the read piece at the head, because the first piece of
   a read was cut from the staged AR in the cycle of its admission.
#. The AR stage then cut the first piece when it accepted the AR and staged
   it beside the request, and the read and write heads were numbered and
   routed apart. On commit 4c36e39, with the same settings, the unit had
   46,641 cells after synthesis. Setup slack was +151 ps after placement,
   +148 ps after clock tree synthesis and +75 ps after global routing, which
   left no overflow. Detailed routing left 12,775 violations after its first
   pass (26 minutes) and 1,715 after its second, at a peak of 20.6 GB, and
   was stopped in its third pass 68 minutes in.

Since the third attempt the remap table has grown to 32 groups per
direction, which makes the unit larger than the 46,641 cells of that
attempt. The detailed routing of a unit of 45,000 to 55,000 cells peaked at
17.4 to 20.6 GB here, so only one such layout fits on a 24 GB machine, with
nothing else of size beside it.

After the third change, the read head's values are formed from registers,
while the write head's record still follows the write lane choice, which
sees the credits. Every output of ``mar_ni_req`` was compared cycle by cycle
between the versions before and after that change in the loopback testbench
at four seeds (about 25,000 cycles each, through a temporary bind that is
not kept), and the traces were identical. The split now starts at the AR
inputs of the unit, which get a quarter of the cycle outside it when the
unit is laid out alone.

Gate-level checks
=================

``make gates`` synthesizes the router and a 2x2 interface when their RTL
changed, runs ``burst_kinds`` on a 2x2 mesh of the two netlists in
Verilator, and starts one gate-level node from X in Icarus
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
same hold register. Before the wrapper kept its read word (commit 819cf89),
``burst_kinds`` on the gate-level mesh failed with 219 read data errors on
later beats of INCR and WRAP reads.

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
synthesized, with the PDK cell models unchanged. It holds both resets of
node (1,1) for 16 tile cycles with every flop and RAM word starting at X. It
then checks on every mesh and tile clock edge for 200 idle mesh cycles that
its control outputs are 0 or 1. These are the AXI valid and ready outputs,
``pready``, ``pslverr``, ``irq``, the valid and credit wires of the local
link, and every bit of the four forward and four reverse link words, because
the neighbour decodes idle words too. Last, it reads the ``ID`` and ``NODE``
registers and compares them with their expected values.

Results
-------

``make gates`` passed both checks with the router netlist of ``make synth``
on commit aeed3d0, link units included, and a 2x2 interface netlist of
commit 665f893, whose RTL is that of commit aeed3d0.

* ``burst_kinds`` on the 2x2 mesh matched 10,894 bytes of memory image, and
  no AXI protocol, route or link checker fired over 13,898 handshakes and
  2,304 heads.
* The Icarus test found no unknown control output on any of the 393 clock
  edges checked after reset.

The steps below come from the runs on commit 7dce52f, before the link units,
each on the shared 8-core machine beside layouts, one heavy job at a time.
The router netlist has grown since. The whole runs were
timed with ``/usr/bin/time -v``, the steps of ``make synth`` and the 2x2
synthesis from the times of their output files, the flattening from the
Yosys log, and the rest from the script's own output. The peaks of the Yosys
steps are the ones Yosys reports. The ``make gates`` run found the 2x2
interface netlist and the flat router netlist already built by an earlier
run on the same netlists, so its whole time leaves both out.

==============================================  =====  ===============
Step                                            Time   Peak memory
==============================================  =====  ===============
``make synth``, whole                           451 s  1.0 GB
Synthesis and timing of the router              101 s  0.2 GB in Yosys
Synthesis and timing of the interface           327 s  0.4 GB in Yosys
Mesh timing from the block models               23 s
Synthesis and timing of the 2x2 interface       275 s  0.4 GB in Yosys
Flattening of the router                        25 s   1.2 GB
Flattening of the interface                     87 s   4.5 GB
Library of the router                           94 s   1.4 GB
Library of the interface                        267 s  3.5 GB
Build of the 2x2 gate-level mesh testbench      97 s
``burst_kinds`` on the 2x2 gate-level mesh      24 s
Icarus power-on test with build                 60 s
``make gates``, whole, without the two above    637 s  4.6 GB
==============================================  =====  ===============

Runs not made
=============

These runs have not been made on the current RTL:

* A layout of either whole block, or of the top of ``mar_ni_req``, or of
  ``mar_ni_req`` whole (see `Request side`_).
* A new layout of ``mar_cdc``, whose RTL and settings are unchanged since its
  layout on commit 627422f, and of ``mar_qos``, whose regulator has changed
  since its layout on commit d15b358.
* A layout of the target with eight read slots.
* Timing of the mesh after placement, with clock trees, skew, reset paths or
  the fast corner.
* A gate-level test of the 6x6 mesh, or of any test other than
  ``burst_kinds``, and any gate-level simulation with timing.
