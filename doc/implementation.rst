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
gate-level figures are from commit 6a4d101, whose RTL is the current one.
The layouts are from commits 5107c2d and 6a4d101, except those of two
units, which `Layout runs`_ names.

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

``make synth`` on commit 6a4d101 gave these results (slow corner, before
placement).

=====================  ===========================================================
Run                    Results
=====================  ===========================================================
Router                 +97 ps worst, flop to flop (input port to link
                       receiver), +188 ps input to flop (link word to VC
                       write), +141 ps flop to output, 120,563 cells, 17,498
                       flop bits, 35 macros
Interface              Mesh clock +143 ps worst, flop to output
                       (``m_flit_vc``), +168 ps flop to flop, +724 ps input to
                       flop. Tile clock +233 ps (``s_axi_awvalid`` to
                       ``s_axi_wready``). 176,477 cells, 31,109 flop bits, 34
                       macros
6x6 mesh               Router to router +344 ps on the forward link words and
                       +485 ps on the reverse words, router to interface
                       +939 ps, interface to router +884 ps, link events
                       +1,562 ps, link configuration +968 ps, reset copy to the
                       interfaces +1,699 ps, mesh outputs +312 ps, tile clocks
                       +271 ps, hold +3 ps
=====================  ===========================================================

No endpoint fails. Less than a tenth of the cycle (235 ps) is left at 1,767
endpoints of the router and 971 of the interface. Between blocks the forward
link words have the least setup slack, and the hold figure of the mesh is the
mesh reset input to the first stage of its synchronizer.

PSLVERR also leaves from a flop, because the register block judges each
transfer in its setup phase.

Cells per unit
--------------

The cells of each unit below come from the same run. A unit's cells
include its submodules and leave out its macros.

==================  ======  ===========  ===========  ======  ==================================================
Unit                Copies  Cells, all   Flop bits,   Macros  What the cells are for
                            copies       all copies
==================  ======  ===========  ===========  ======  ==================================================
``mar_rt_link_tx``  4       67,067       11,472       0       Link word encoder and register, replay buffer of
                                                              eight encoded words in flops, reverse word
                                                              decoder, sequence and credit state
``mar_rt_in``       5       28,659       5,083        35      Four VCs of eight 288-bit flits per port in seven
                                                              32x46 register-file macros, and the router
                                                              fields and straight-ahead bits of every slot in
                                                              flops for the front copies
``mar_rt_link_rx``  4       6,952        188          0       Link word decoder and corrector, sequence check,
                                                              reverse word fields
``mar_rt_swa``      1       6,513        380          0       Switch allocation, 5x5 crossbar and the local
                                                              output register
``mar_rt_vca``      1       5,973        220          0       VC allocation ranked by age key
``mar_rt_route``    1       4,691        60           0       Selection flags in four variants per output
                                                              pair, free credits, signed measures and
                                                              congestion report, next-hop set
``mar_ni_req``      1       48,838       8,392        6       Packing with a packet in progress per request
                                                              lane and its write strobes in 32x46 register
                                                              files (16,901), outstanding tables with their
                                                              address and node in 32x46 register files
                                                              (two copies, 21,170), remap groups of 32 per
                                                              direction (8,881)
``mar_ni_tgt``      1       44,084       7,471        17      Ejection lanes and response heads in 32x46
                                                              register files, read table (17,909), write
                                                              table (7,249), write store, per-lane response
                                                              queues
``mar_cdc``         1       39,528       8,514        0       Ten depth-8 FIFOs with their data in flops
``mar_ni_rob``      1       36,654       5,480        11      Ejection buffers with their data words in 32x46
                                                              register files, free lists, release order of 32
                                                              groups (14,685), R unpacking (4,286), packet
                                                              descriptors and slot lists in 128x64 register
                                                              files
``mar_regs``        1       4,371        848          0       Register map, error log, counters
``mar_ni_port``     1       2,209        334          0       Local link multiplexer, request lane choice and
                                                              credit counters
``mar_qos``         1       792          70           0       Priority mapping and token buckets
==================  ======  ===========  ===========  ======  ==================================================

The link units hold 74,019 of the router's 120,563 cells. The four replay
buffers alone hold 10,048 bits in flops (eight words of 314 bits per mesh
output).

The interface has 176,477 cells, about 1.9 times its planned cell count,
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
at 20.0 GB in its layout (see `Layout runs`_), so an eight-slot target may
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

The units below were laid out with ``make pnr``, the router units and
``mar_qos`` from the RTL and ``syn/`` files of commit 5107c2d, and the other
interface units from commit 6a4d101. The RTL and SDC of the router and of
``mar_qos`` are the same at both commits. Up to five layouts ran at once on
8 cores and 23 GB with swap space, beside synthesis and simulation, so the
wall times are longer than those of a layout run alone.

Each unit keeps the defaults of ``syn/pnr/config.mk`` except for these
settings.

==================================  ==============================================  ============================================
Units                               Settings                                        Reason
==================================  ==============================================  ============================================
``mar_rt_in``                       5 um macro halo, 30% core utilization, 20 ps    Every pin of a register-file macro sits on
                                    hold margin                                     one edge. The flow repairs hold at the
                                                                                    slow corner, and paths that met hold there
                                                                                    by 2 ps missed it at the fast corner.
``mar_rt_swa``                      20% core utilization, pins one track apart      3,937 pins
``mar_rt_link_rx``                  20% core utilization                            664 pins on a die of about 1,700 cells
``mar_ni_port``                     Pins one track apart                            Whole flits on every side
``mar_cdc``                         28% core utilization, 0.50 placement density    At 40%, detailed routing left thousands of
                                                                                    violations among the FIFO data flops.
``mar_ni_rob``, ``mar_ni_tgt``      5 um macro halo, 30% core utilization, 0.55     Register-file macros, as in ``mar_rt_in``,
                                    placement density                               and a unit of over 40,000 cells
==================================  ==============================================  ============================================

Every finished layout met every check of ``syn/pnr/check.sh``, so it had
every net routed, no DRC violation at the end of detailed routing, and a
minimum and a maximum delay on every port. Setup slack is taken at the slow
corner, and hold slack at the corner of the worst hold path. Cells are
counted after layout, and the memory is the peak of the flow's steps.

==================  =======  =======  =======  =======  ==========  =======  ======  ===========  ============
Unit                Threads  Commit   Wall     Peak     Routing     Hold     Cells   Setup slack  Hold slack
                                      time     memory   violations  buffers
                                                        after the
                                                        first pass
==================  =======  =======  =======  =======  ==========  =======  ======  ===========  ============
``mar_rt_link_tx``  2        5107c2d  53 min   6.3 GB   4,468       0        18,259  +25 ps       +27 ps, fast
``mar_rt_link_rx``  2        5107c2d  6 min    1.7 GB   123         0        2,778   +26 ps       +38 ps, fast
``mar_rt_in``       2        5107c2d  26 min   4.0 GB   1,853       403      10,852  +29 ps       +11 ps, fast
``mar_rt_route``    2        5107c2d  17 min   3.3 GB   1,724       0        7,365   +38 ps       +40 ps, fast
``mar_rt_vca``      2        5107c2d  20 min   4.1 GB   3,650       0        7,302   +119 ps      +20 ps, fast
``mar_rt_swa``      2        5107c2d  43 min   4.1 GB   6,388       0        9,234   +33 ps       +30 ps, fast
``mar_qos``         2        5107c2d  4 min    1.3 GB   294         0        1,441   +820 ps      +32 ps, fast
``mar_regs``        2        6a4d101  13 min   2.4 GB   1,421       0        5,174   +81 ps       +10 ps, slow
``mar_ni_port``     2        6a4d101  9 min    1.8 GB   627         0        3,623   +98 ps       +4 ps, fast
``mar_ni_tgt``      3        6a4d101  110 min  20.0 GB  10,628      825      53,154  +318 ps      +18 ps, fast
``mar_ni_req_wr``   2        7dce52f  83 min   10.6 GB  7,763       132      33,220  +315 ps      +5 ps, fast
``mar_ni_rob``      3        7dce52f  81 min   17.4 GB  11,192      1,382    47,328  +114 ps      +22 ps, fast
``mar_ni_req_rd``   2        7dce52f  38 min   5.3 GB   4,209       21       17,016  +69 ps       +5 ps, fast
==================  =======  =======  =======  =======  ==========  =======  ======  ===========  ============

The hold buffers of ``mar_rt_in`` were added after clock tree synthesis
(386) and after global routing (17).

``mar_ni_rob``, ``mar_ni_req_wr``, ``mar_ni_req_rd`` and ``mar_cdc`` were
not laid out again. Their RTL has not changed since their layouts, apart
from an unused synchronizer output in ``mar_cdc``. The committed SDC differs
from the one of their layouts in that every output now has a hold
requirement of 20 ps (``set_output_delay -min -20``), and the reset of
``mar_cdc`` keeps the unit budget. ``mar_cdc`` last met every check on
commit 627422f with 44,585 cells, +146 ps setup and +27 ps hold. A new
layout of it on commit 6a4d101 was stopped in detailed routing to leave the
memory to ``mar_ni_tgt``. The peaks of ``mar_ni_req_wr`` and ``mar_ni_rob``
were reached partly in swap.

Request side
~~~~~~~~~~~~

``mar_ni_req`` is laid out as its read half (``mar_ni_req_rd``) and its
write half (``mar_ni_req_wr``). Each half holds its AR or AW stage, its
burst split, its outstanding table and its remap groups, and the write half
also holds the packing stage. The top of the unit is in neither layout. It
holds the lane choice and send decision, the route sets, the packet and
group counters per destination and the injection multiplexer, and it is
timed only inside the whole interface by ``make synth``, which keeps neither
half apart. On commit 7dce52f, whose request-side RTL is the current one,
the layout flow synthesized the halves to 16,386 and 30,972 cells, against
49,197 for the whole unit in ``make synth``, so the top is about 1,800
cells. This is only an estimate, because the counts come from different
synthesis scripts.

No layout of the whole unit has finished. The attempts, all on earlier RTL
and at full width, went as follows.

#. At the default die the unit had 61,286 cells after synthesis and met
   -313 ps after clock tree synthesis, through the burst split (depth 44 to
   49, from the AR stage's head pointer through the wrap mask and the first
   piece). Global routing stopped with 55 overflows (GRT-0116) after 46
   minutes.
#. The split then took the next piece address from the burst type and the
   wrap mask from acceptance, and the write strobes moved into register
   files. At 28% core utilization and 0.50 placement density with a 5 um
   macro halo the unit met -129 ps after clock tree synthesis, from the link
   credits through the send decision into the registers of the read piece
   at the head, and was stopped in global routing.
#. The AR stage then cut the first piece when it accepted the AR, and the
   read and write heads were numbered and routed apart. On commit 4c36e39,
   with the same settings, the unit had 46,641 cells after synthesis and
   met +75 ps after global routing with no overflow. Detailed routing left
   12,775 violations after its first pass and 1,715 after its second, at a
   peak of 20.6 GB, and was stopped in its third pass 68 minutes in.

The remap table has since grown to 32 groups per direction, so the unit is
larger than in the third attempt. The detailed routing of a unit of 45,000
to 55,000 cells peaked at 17.4 to 20.6 GB here, so only one such layout
fits on a 24 GB machine with nothing else of size beside it.

Since the third change the read head's values are formed from registers,
while the write head's record still follows the write lane choice, which
sees the credits. Every output of ``mar_ni_req`` was compared cycle by cycle
before and after that change in the loopback testbench at four seeds (about
25,000 cycles each), and the traces were identical. The split starts at the
AR inputs of the unit, which get a quarter of the cycle outside it when the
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

``make gates`` on commit 6a4d101 passed both checks, with the router netlist
of ``make synth`` and a 2x2 interface netlist of the same commit.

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
* A layout of ``mar_ni_rob``, ``mar_ni_req_wr``, ``mar_ni_req_rd`` or
  ``mar_cdc`` with the committed SDC (see `Layout runs`_).
* A layout of the target with eight read slots.
* Timing of the mesh after placement, with clock trees, skew, reset paths or
  the fast corner.
* A gate-level test of the 6x6 mesh, or of any test other than
  ``burst_kinds``, and any gate-level simulation with timing.
