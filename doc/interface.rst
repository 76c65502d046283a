=====================================
Marostica-NoC interface specification
=====================================

Marostica-NoC connects the tiles of a mesh, six columns by six rows by
default. Each node holds one router and one network interface. A tile
reaches the fabric through a 128-bit AXI4 subordinate port (``s_axi``), the
fabric reaches the tile memory through a 128-bit AXI4 manager port
(``m_axi``), and software configures the node through an APB4 port
(``s_apb``). Each tile has its own clock for its two AXI ports. The routers,
the interfaces and the register blocks run on the mesh clock.

Packets travel as 288-bit flits over credit-controlled links in two message
classes. Requests use class 0 and responses use class 1, so a response never
waits behind a request. Each class has two virtual channels (lanes). Routing
is minimal and follows the odd-even turn model of G.-M. Chiu ("The Odd-Even
Turn Model for Adaptive Routing"). In the default dual-path mode a source
splits its traffic between the two admissible directions, as described in
"Dual Path Odd-Even Routing Algorithm for Network on Chips", section III.

Adaptive routing reorders packets, but the AXI ports keep the per-ID order
that AXI requires. Each packet carries a strict bit and a path bit. Requests
and write responses are strict and keep one path and one lane, so they cannot
overtake each other. Read responses are loose and can take any admissible
direction, and the requesting interface restores their order in a 4 KB
reorder buffer.

Nodes and tile index
====================

Node (x, y) sits in column x, counted from 0 in the west, and row y, counted
from 0 in the south. Its tile index is t = MESH_X * y + x, which is 6y + x in
the default mesh. The flattened top-level buses are indexed by tile index, and
the signal of tile t occupies bits [t*W+W-1 : t*W] of a bus that is W bits
wide per tile.

The router ports are numbered as follows. The admissible set and the head
field ``SET`` use one bit per port in the same order.

====  =========  ============
Port  Name       Neighbor
====  =========  ============
0     local      own interface
1     north      (x, y+1)
2     east       (x+1, y)
3     south      (x, y-1)
4     west       (x-1, y)
====  =========  ============

Top-level ports
===============

The top module is ``mar_mesh``. N stands for MESH_X * MESH_Y.

Parameters
----------

=========  =======  ==============================================
Parameter  Default  Meaning
=========  =======  ==============================================
MESH_X     6        Columns, 2 to 6
MESH_Y     6        Rows, 2 to 6
=========  =======  ==============================================

Smaller meshes behave like the full mesh cut to size, so that tests and
proofs can run quickly. The reset value of ``ILV_TILES`` names tiles 0, 5, 30
and 35, so in a smaller mesh you must program ``ILV_TILES`` or clear
``CTRL.ILV_EN`` before you use the interleaved window.

Clocks and resets
-----------------

==============  =========  =====  =============================================
Signal          Direction  Width  Description
==============  =========  =====  =============================================
``mesh_clk``    in         1      Clock of the routers, interfaces, registers
``mesh_rst_n``  in         1      Mesh reset, active low
``tile_clk``    in         N      Clock of the AXI ports of each tile
``tile_rst_n``  in         N      Reset of each tile domain, active low
==============  =========  =====  =============================================

All domains are timed at 425 MHz (2.353 ns). The tile clocks are asynchronous
to the mesh clock and to each other, and they can run at any frequency up to
425 MHz. The clocks must keep running while a reset is asserted. A tile
clock can stop while its tile is out of reset. Transfers of that tile wait,
and requests toward it wait in the fabric, until the clock runs again.

Every AXI channel of both ports crosses between its tile clock and the mesh
clock through an asynchronous FIFO of eight entries, so a port takes at most
eight transfers of a channel ahead of the side that drains them. A channel
that the interface drives toward the tile (R and B of ``s_axi``, AW, W and AR
of ``m_axi``) also has an output register in the tile clock behind its FIFO,
so it holds up to nine transfers that the tile has not taken. The reset
inputs and their minimum lengths are given under `Reset inputs`_.

AXI subordinate port
--------------------

``s_axi`` is the AXI4 subordinate port of each tile, in the tile clock. It
has no user signals. The widths are per tile.

===================  =========  =====  =================================
Signal               Direction  Width  Note
===================  =========  =====  =================================
``s_axi_awid``       in         8
``s_axi_awaddr``     in         40
``s_axi_awlen``      in         8
``s_axi_awsize``     in         3      At most 4 (16 bytes)
``s_axi_awburst``    in         2      FIXED, INCR or WRAP
``s_axi_awlock``     in         1      Exclusive access when 1
``s_axi_awcache``    in         4      Passed to ``m_axi``
``s_axi_awprot``     in         3      Passed to ``m_axi``
``s_axi_awqos``      in         4      Sets the priority, passed on
``s_axi_awregion``   in         4      Passed to ``m_axi``
``s_axi_awvalid``    in         1
``s_axi_awready``    out        1
``s_axi_wdata``      in         128
``s_axi_wstrb``      in         16
``s_axi_wlast``      in         1
``s_axi_wvalid``     in         1
``s_axi_wready``     out        1
``s_axi_bid``        out        8
``s_axi_bresp``      out        2
``s_axi_bvalid``     out        1
``s_axi_bready``     in         1
``s_axi_arid``       in         8
``s_axi_araddr``     in         40
``s_axi_arlen``      in         8
``s_axi_arsize``     in         3      At most 4 (16 bytes)
``s_axi_arburst``    in         2      FIXED, INCR or WRAP
``s_axi_arlock``     in         1      Exclusive access when 1
``s_axi_arcache``    in         4      Passed to ``m_axi``
``s_axi_arprot``     in         3      Passed to ``m_axi``
``s_axi_arqos``      in         4      Sets the priority, passed on
``s_axi_arregion``   in         4      Passed to ``m_axi``
``s_axi_arvalid``    in         1
``s_axi_arready``    out        1
``s_axi_rid``        out        8
``s_axi_rdata``      out        128
``s_axi_rresp``      out        2
``s_axi_rlast``      out        1
``s_axi_rvalid``     out        1
``s_axi_rready``     in         1
===================  =========  =====  =================================

The port takes the W beats of a burst only once it has accepted the burst's
AW, or accepts it in the same cycle. A master can present W beats ahead of
their AW, as AXI allows, but ``s_axi_wready`` stays low for them until the AW
is taken. ``s_axi_awready`` does not depend on W.

AXI manager port
----------------

``m_axi`` is the AXI4 manager port of each tile toward its memory, in the tile
clock. It carries the same signals as ``s_axi`` in the opposite direction,
named ``m_axi_*``, except that the IDs (``m_axi_awid``, ``m_axi_bid``,
``m_axi_arid``, ``m_axi_rid``) are 14 bits wide.

======  ==============================================
Bits    ``m_axi`` ID field
======  ==============================================
13:8    Tile index of the requester
7:0     AXI ID of the request on the requester's ``s_axi``
======  ==============================================

The memory must keep the AXI order per ID. It can interleave read data of
different IDs and return write responses of different IDs in any order.
``m_axi`` never issues a WRAP burst, and each burst it issues lies within one
aligned 256-byte window. The W beats of a write are presented only once its
AW is presented or accepted. A presented AW, W or AR stays presented, with a
stable payload, until the memory accepts it, and this holds through a mesh
reset as well.

APB port and interrupt
----------------------

``s_apb`` is an APB4 subordinate per tile in the mesh clock. The register map
is given under `Registers`_. The widths are per tile.

==================  =========  =====  ============================================
Signal              Direction  Width  Note
==================  =========  =====  ============================================
``s_apb_psel``      in         1
``s_apb_penable``   in         1
``s_apb_pwrite``    in         1
``s_apb_paddr``     in         12     Byte address, bits 1:0 ignored
``s_apb_pwdata``    in         32
``s_apb_pstrb``     in         4      Honoured per byte lane
``s_apb_pprot``     in         3      Not used
``s_apb_prdata``    out        32
``s_apb_pready``    out        1      Always 1
``s_apb_pslverr``   out        1
``irq``             out        1      Error interrupt, level, mesh clock
==================  =========  =====  ============================================

Links and packets
=================

The links are internal, but the route checker and the link checkers observe
them, and the latency targets are measured on them. Each node has a mesh
link in each direction toward each neighbor, and one injection and one
ejection link between the interface and the router local port.

Link signals
------------

============  =====  ==========================================================
Signal        Width  Meaning
============  =====  ==========================================================
flit_valid    1      A flit is on the link this cycle
flit_vc       2      {class, lane}
flit_head     1      First flit of a packet
flit_tail     1      Last flit of a packet
flit_data     288    Flit payload
credit_valid  1      Reverse wire, one credit returned
credit_vc     2      VC of the returned credit
congestion    5      Reverse wire, class-1 report of the receiver (mesh links
                     only)
============  =====  ==========================================================

On a mesh link these fields are carried in protected words, as given under
`Link protection`_, and the injection and ejection links carry them as
listed.

Each receiver of a link, whether a router input or the interface, has four
VCs of eight flits. The sender holds one credit counter per VC. The counter is
reset to 8, is decremented when a flit is sent on that VC, and is incremented
at the end of the cycle in which a credit for that VC arrives. A flit is
never sent without a credit. On each link and VC, the flits sent minus the
credits returned must stay between 0 and 8, and each flit that enters a
router must leave it once, without loss or duplication.

Six flits per VC, the depth the requirements name, cover the five-cycle
credit loop with one to spare. The buffers hold eight, so that a whole
256-byte read response fits in one VC and a blocked response holds a single
router, and because eight flits gave the higher uniform-write rate when both
depths were measured (verification guide, section VC depth). The depth is
one definition of the design, shared by the router inputs and the
interface's ejection buffers. The reset value of ``THRESH`` is set for this
depth.

On a mesh link, the receiving router drives ``congestion`` with the
class-1 local measure, floored at 0, of its output straight ahead, in the
direction the link travels (see `Selection`_), and 16 while it is in reset.
The report covers class 1 only, because every class-0 packet is strict and
no choice reads it. An output at the mesh edge has no neighbor, and the
router reads the ``congestion`` input of that output as 16. The report that
a router sends for its own edge output is therefore always 16.

Link outputs are driven from registers. Flits of different VCs can interleave
on a link flit by flit, but within one VC the flits of a packet are
contiguous. A single-flit packet has both ``flit_head`` and ``flit_tail``
set.

The injection link is interleaved in the same way. The requester keeps one
request packet in progress on each request lane, and each cycle the link
takes a flit of a lane that has one and a credit, so a packet whose lane has
no credit never holds the link while the other lane can send. When both
request lanes can send, they take turns flit by flit. Request and response
flits take turns in the same way.

Packets
-------

A packet is at most one head flit and at most eight data flits. All its
data lies in one aligned 256-byte window. The first flit of a packet has
``flit_head`` set and carries the router fields in its strobe field, bits
287:256. The HEADER bit of the router fields says what the data field of
that flit holds: a header (HEADER 1) or the first data word (HEADER 0).

=================================  ======  ==========================================
Packet                             Class   Flits
=================================  ======  ==========================================
Read request                       0       Head only
Write request                      0       Head and FLITS data flits
Read response, two or more flits   1       FLITS data flits, no head flit
Read response, one flit            1       Head and one data flit
Read response, error               1       Head only
Write response                     1       Head only
=================================  ======  ==========================================

A read response with two or more data flits is sent without a head flit,
so a 256-byte read response takes eight flits on every link. Its first data
flit carries the router fields with HEADER 0 in its strobe field, and its
second data flit carries the reorder fields in its strobe field. The strobe
field of its later data flits is zero. A read response whose response code
is not OKAY or EXOKAY carries no data and keeps its head flit, and so does
a read response of one data flit.

Router fields
-------------

Routers and the route checker read only these fields, and they are placed
alike in every packet type.

=========  =======  ===================================================
Field      Bits     Meaning
=========  =======  ===================================================
SET        260:256  Admissible set of the router the head enters
DST_X      263:261  Destination column
DST_Y      266:264  Destination row
SRC_X      269:267  Source column
MODE       271:270  Routing mode of the requester (0 XY, 1 odd-even, 2 dual-path)
STRICT     272      1 for a strict packet, 0 for a loose packet
PATH       273      0 prefers the Y axis, 1 prefers the X axis
PRIO       274      QoS priority, 1 is high
HEADER     275      1 when the data field of this flit holds a header
TIME       287:276  Mesh time at injection in units of 8 cycles, written by the source router
=========  =======  ===================================================

The lane of a packet is not a router field. A strict packet keeps the lane
of the VC it was injected on at every hop, so a router takes the lane from
the link's ``flit_vc``, and a loose packet can take either lane. The lane of
a request is also given in its header, so that the target can echo it.

Every router keeps a 15-bit count of mesh cycles, its time, cleared by the
mesh reset, so all routers hold the same time. TIME counts in units of 8
cycles. The interface sends TIME as zero, and the router of the source node
writes bits 14:3 of its time into TIME when the head enters from the
injection link. TIME on the ejection link is therefore the injection time
in units of 8 cycles, and a checker that compares heads across hops must
ignore TIME on the injection link.

A packet's age in cycles in a router is that router's time minus 8 * TIME,
modulo 32,768. This is the number of cycles since its head entered from the
injection link plus bits 2:0 of the time in that cycle, so the age runs 0
to 7 cycles ahead of the time actually spent. The age is exact in this
sense while the sum stays below 32,768, which holds for every packet that
has been in the network for fewer than 32,761 cycles. A packet held longer
is covered under `Switch arbitration`_.

The sender of a head writes SET for the router the head enters. The interface
computes it for the router of its node, with that node as the current node.
Each router computes it for the next router, with the neighbor behind the
chosen output as the current node. SET carries no meaning on the ejection
link.

Header
------

A head flit with HEADER set carries the header in its data field. The
reorder fields sit at its bottom, in bits 31:0, and the same 32 bits travel
in the strobe field of the second flit of a read response without a head
flit. Bits 255:113 of a header are zero.

=========  =======  ===================================================
Field      Bits     Meaning
=========  =======  ===================================================
FLITS      3:0      Data flits of a write request, or of a read's response without error
RESP       5:4      AXI response of the packet
TAG        17:6     Tag chosen by the requester, opaque to the other units
RID        22:18    Remapped ID at the requester
TYPE       25:23    0 read request, 1 write request, 4 read response, 5 write response
PKT_NUM    31:26    Packet number of the request
SRC_Y      34:32    Source row
LANE       35       Lane of the ordering group
AXI_ID     43:36    AXI ID at the requester
ADDR       83:44    Address of the first beat in the packet
LEN        91:84    Beats in the packet minus one
SIZE       94:92    AXI size
BURST      96:95    FIXED or INCR
LOCK       97       AXI lock
CACHE      101:98   AXI cache
PROT       104:102  AXI prot
QOS        108:105  AXI QoS
REGION     112:109  AXI region
=========  =======  ===================================================

ADDR to REGION carry the request's piece of the AXI burst. A response
carries no meaning in them, and a checker must ignore them there.

A response copies AXI_ID, RID, TAG, PKT_NUM, MODE, LANE and PRIO from its
request, and a read response also copies FLITS. Its DST is the request's
source and its source is the target node. RESP is 0 in a request, except in
a decode-error request (see `Errors`_). In a response, RESP is the AXI
response of the packet. For a read the most severe response of its beats is
used, which is the largest encoding (DECERR above SLVERR above EXOKAY above
OKAY), and every R beat of the packet returns that RESP on ``s_axi``. A read
response without a head flit carries FLITS, RESP, TAG, RID, TYPE and PKT_NUM
only, in its second flit.

PKT_NUM is the requester's count of request packets toward the
destination node, modulo 64, taken when the request side issues the head.
Reads and writes share one count per destination. The two request lanes
interleave on the injection link, so the numbers toward one destination
rise within each lane but can appear out of order between the lanes.

Data flits
----------

A data flit carries one aligned 32-byte word in bits 255:0, with byte k of
the word at bits 8k+7:8k, and the byte strobes of the word in bits 287:256.

All units count data flits by one rule.

* A FIXED burst carries one data flit per beat. The beat's bytes are placed
  at their lanes within the 32-byte word, by address, with their strobes.
* Any other burst carries one data flit for each aligned 32-byte word it
  touches, in ascending address order. Each beat is merged into its word's
  flit by address, with its strobes.

A read response follows the same rule for the read's beats. Its data flits
carry no byte strobes, and their strobe field holds the router fields or
the reorder fields as given under `Packets`_.

Splitting a burst
-----------------

A burst is split into one packet for each aligned 256-byte window it
touches. An INCR burst gives INCR pieces. A WRAP burst is sent as one INCR
piece when it starts at its wrap boundary, and otherwise as two INCR pieces
in beat order (from the start address to the top of the wrap region, then
from the bottom of the wrap region). A FIXED burst stays FIXED with at most
eight beats per packet. Each piece keeps the burst's SIZE, and ADDR is the
address of its first beat.

The examples below use 16-byte beats unless stated.

=====================================  =======  ==================  =============
Burst                                  Packets  ADDR and LEN         Data flits
=====================================  =======  ==================  =============
INCR, 16 beats at 0x000                1        0x000, 15           8
INCR, 16 beats of 4 bytes at 0x000     1        0x000, 15           2
INCR, 4 beats at 0x0F8                 2        0x0F8, 0 and        1 and 2
                                                0x100, 2
INCR, 64 beats at 0x000 (1 KB)         4        0x000 to 0x300, 15  8 each
FIXED, 16 beats at 0x040               2        0x040, 7 twice      8 each
WRAP, 4 beats at 0x030                 2        0x030, 0 and        1 and 2
                                                0x000, 2
WRAP, 4 beats at 0x000                 1        0x000, 3            2
=====================================  =======  ==================  =============

Link protection
===============

Every mesh link between two routers is protected in each direction by
extended Hamming codes and a go-back-N retry. A single-bit error in a word
is corrected, a word with an uncorrectable error is sent again, and with no
errors a protected link behaves exactly like an unprotected one. The
injection and ejection links between a router and its own interface are not
protected, and neither are the VC buffers, the replay buffers and the
register files.

On a mesh link the fields of `Link signals`_ travel in a forward word that
the sender drives in every cycle, idle cycles included. The credits and the
congestion report travel back in a reverse word that the receiver drives in
every cycle. The route checker and the link checkers read the decoded
fields. A flit can cross a mesh link more than once, so a checker that
counts flits on a mesh link must count the flits that the receiver accepts.

Forward word
------------

The forward word is 314 bits wide and carries the 288-bit flit payload
unchanged at its bottom.

======  =======  ====================================================
Field   Bits     Meaning
======  =======  ====================================================
DATA    255:0    Data field of the payload
STRB    287:256  Strobe field of the payload
VALID   288      A flit is in the word
VC      290:289  {class, lane}
HEAD    291      First flit of a packet
TAIL    292      Last flit of a packet
SEQ     296:293  Sequence number
CCHK    303:297  Check bits of the control code
DCHK    313:304  Check bits of the data code
======  =======  ====================================================

SEQ counts the flits sent on the link, all VCs together, modulo 16. A
replayed flit keeps its number. In an idle word VALID, VC, HEAD, TAIL and
the payload are 0, and SEQ holds the number that the sender will give its
next new flit.

Codes
-----

Each code is an extended Hamming code: r Hamming check bits and one parity
bit over k data bits.

=======  =======  ====  =======  ======  =======  ======
Code     Word     k     Data     r       Hamming  Parity
=======  =======  ====  =======  ======  =======  ======
Control  Forward  41    296:256  6       302:297  303
Data     Forward  256   255:0    9       312:304  313
Reverse  Reverse  27    26:0     6       32:27    33
=======  =======  ====  =======  ======  =======  ======

Data bit j of a code is the word bit j places above the low end of its data
range, so data bit j of the control code is forward bit 256 + j, and
Hamming check bit i is the word bit i places above the low end of its
check range. The control code therefore covers the strobe field, VALID, VC,
HEAD, TAIL and SEQ, and the data code covers the data field.

The check matrix follows one rule for all three codes. The k + r bits of
the codeword are numbered 1 to k + r. The Hamming check bits take the
positions that are powers of two, and the data bits take the other
positions in order, so data bits 0, 1, 2 and 3 take positions 3, 5, 6 and
7. Hamming check bit i is the XOR of the data bits whose position has bit i
set. The parity bit is the XOR of all data bits and Hamming check bits.

A word of zeros is therefore a valid codeword. For example, the idle word
with SEQ 1 has only control data bit 37 set, at position 44, so its CCHK is
0x2C (Hamming check bits 2, 3 and 5 set, parity 0).

The receiver of a code computes the syndrome, which is the XOR of the
received Hamming check bits with the check bits recomputed from the received
data bits, and the parity of all k + r + 1 received bits.

==================================  =======  ==============================
Syndrome                            Parity   Result
==================================  =======  ==============================
0                                   Even     Clean
0                                   Odd      Corrected (the parity bit)
A position from 1 to k + r          Odd      Corrected (the bit at that
                                             position is inverted)
Above k + r                         Odd      Uncorrectable
Not 0                               Even     Uncorrectable
==================================  =======  ==============================

A forward word is good when both of its codes are clean or corrected, and
uncorrectable when either code is uncorrectable. A good word in which
either code corrected a bit is a corrected word. An accepted flit carries
its corrected fields. The control fields must be corrected before the flit
is written into its VC buffer, because a flit written with a wrong VC or
sequence number is lost or lands in another VC. The data field can be
corrected later, on the buffer read, as long as the flit that leaves the
router is the same.

Receiver
--------

Each mesh input holds this state.

=====================  =====  ===========================================
State                  Reset  Meaning
=====================  =====  ===========================================
E                      0      Expected sequence number, 4 bits
Waiting                0      Replay wait
RQ                     0      Replay request number, 2 bits
Timer                  0      Cycles since the last replay request
Requests for E         0      Replay requests since the last wait ended,
                              4 bits, saturating at 15
=====================  =====  ===========================================

The receiver sorts every good word by d = (SEQ - E) mod 16. For a valid
flit, d = 0 is the expected flit, d from 1 to 7 means that a flit is
missing, and d from 8 to 15 is a duplicate from a replay. For an idle word,
d = 0 means that nothing is missing and d from 1 to 8 means that a flit is
missing. An idle word with d from 9 to 15 cannot follow from errors that
the codes handle, and it is ignored.

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Word
     - Not waiting
     - Waiting
   * - Uncorrectable
     - Dropped. Enter the wait.
     - Dropped.
   * - Good flit, d = 0
     - Accepted.
     - Accepted. End the wait.
   * - Good flit, d from 1 to 7
     - Dropped. Enter the wait.
     - Dropped.
   * - Good flit, d from 8 to 15
     - Dropped.
     - Dropped.
   * - Good idle word, d = 0
     - No action.
     - End the wait.
   * - Good idle word, d from 1 to 8
     - Enter the wait.
     - No action.
   * - Good idle word, d from 9 to 15
     - No action.
     - No action.

An accepted flit is written into its VC buffer, and E advances by one. It
does not matter whether the flit decoded clean or corrected, so a stuck
wire that the code masks does not hold up a replay.

Entering the wait sets the wait flag and raises a replay request. Each
replay request advances RQ by one, adds one to the input's replay-request
count in the register block and to the requests for E, and restarts the
timer. A request raised at the word of cycle t is raised again at cycle
t + 16 if the receiver is still waiting after the word of that cycle, and
every 16 cycles after that. This covers a lost reverse word and a replayed
flit that is corrupted again. An uncorrectable word during a wait raises no
request and does not restart the timer.

Ending the wait clears the wait flag and the requests for E. A wait that a
good idle word ends is not counted toward a link failure, so a single
uncorrectable word on a quiet link raises one request and reports no
failure at any ``FAIL_THRESH`` of 2 or more. At a threshold of 1 that one
request reaches the threshold, and the failure is reported.

A flit lost to a miscorrected word, for example one whose VALID was
cleared by a three-bit error, is found by the next good word: a later flit
or an idle word, both numbered ahead of E. The receiver then waits and the
sender resends it.

Link failure
------------

When a replay request brings the requests for E to ``LINK_CTRL.FAIL_THRESH``
or above, and ``LINK_STATUS.FAILED`` of that input is 0, the bit is set and
a link failure is logged (see `Error log and interrupt`_). Later requests of
the same wait log nothing more. The link keeps replaying. ``FAILED`` clears
in the cycle the wait ends, and the log entry and the interrupt stay until
you clear the log. With the reset threshold of 8, a link whose every word
is uncorrectable reports a failure at its eighth request, 112 cycles after
its first bad word.

Traffic routed over a failed link waits until the link recovers.

Sender
------

Each mesh output holds its next sequence number (reset 0), a replay buffer
of R = 8 flits (reset empty) and the last replay request number it served
(reset 0).

Every flit sent for the first time is written into the replay buffer with
its VC, HEAD, TAIL and payload, and its sequence number is given by its
slot. The ACK field of the reverse word is the receiver's E, and every flit
numbered before ACK is freed. The buffer holds the flits sent and not yet
acknowledged, at most 8, and 16 sequence numbers then tell a duplicate from
a gap.

The switch allocator treats the output as having no credit on any VC while
the replay buffer's flits, together with the flits already granted to the
output and on their way to its output register, number 8.

When a good reverse word carries an RQ that differs from the last one
served, the sender records the new RQ and resends from the flit numbered
ACK of that word, one flit per cycle, through the newest flit in the buffer.
Flits granted during the replay are written into the buffer behind the
others and are sent in turn, and no new flit goes on the link ahead of
them. A new request during a replay restarts it from the ACK of the word
that carries it. A replayed flit is bit for bit the flit first sent and
takes no credit, because its first sending took one. When nothing is left
to send, the output drives idle words.

The ACK and the credits of a good reverse word that arrives in cycle c take
effect at the end of c. A new RQ takes effect as a rewind: the flit numbered
ACK of that word is on the link in cycle c + 2. There is no rewind when that
ACK equals the SEQ of the word on the link in cycle c, because the receiver
then gets the flit it expects in that word or the idle word shows that
nothing is missing. The buffer's room counts the flits granted to the output
and still on their way to it, and it may be judged against the ACK of the
cycle before, so the output stalls at most one cycle early.

Once errors stop, a receiver that waits accepts its expected flit within
17 cycles (the timeout of 16 plus one) of the last word that ended in
error. The link retry model checks the same bound at its own sizes.

During a replay the buffer is written and read in the same cycle, and a
read of the slot written in the cycle before must return the new flit. A
one-port buffer, or a read that misses the previous write, resends a stale
flit that the receiver drops as a duplicate, and the flit behind it is
never sent.

Reverse word
------------

The reverse word is 34 bits wide.

======  =======  ===========================================================
Field   Bits     Meaning
======  =======  ===========================================================
CREDIT  15:0     Credits returned per VC, modulo 16, for VC v in bits
                 4v+3:4v
ACK     19:16    E of the receiver
RQ      21:20    Replay request number of the receiver
CONG    26:22    Congestion report, as on the ``congestion`` wire
RCHK    33:27    Check bits of the reverse code
======  =======  ===========================================================

Each CREDIT field counts the credits returned on its VC since the mesh
reset, and it advances by one for each buffer slot freed, at most once per
cycle, in the cycle the unprotected wire would carry the credit. The sender
keeps the last good value of every field. At the end of the cycle in which
a good reverse word arrives, it adds (CREDIT - last CREDIT) mod 16 of each
VC to that VC's credit counter. A reverse word that decodes uncorrectable is
dropped, and every field keeps its last good value. The next good word
carries all of the information, so credits and acknowledgements are late
but never lost or counted twice. A router still reads the report of an
output at the mesh edge as 16.

Timing
------

With no errors the zero-load latency stays exactly 3h + 4 cycles and a
mesh link carries one flit per cycle. At that rate the replay buffer and
the flits on their way to it hold at most four flits, or five with a
six-cycle credit loop, so the buffer never stalls an error-free link.

The credit loop of a mesh link is five cycles when the reverse word is
encoded and decoded within the credit wire cycle, and six cycles otherwise.
The VC depth of 8 covers both. Synthesis decides which one applies, and
the implementation guide records it.

A replay request raised at the word of cycle t is on the reverse word in
cycle t + 1, and the first replayed flit, numbered E, is on the link in
cycle t + 3 at the latest (t + 4 with a six-cycle credit loop). The replay
round trip is therefore at most four cycles, or five, counting both ends,
well inside the 16-cycle timeout.

Credit invariant
----------------

For each VC of a mesh link, in every cycle, the sum of these terms is 8:

* the sender's credit count,
* the credits returned that the sender has not yet added,
* the flits that took a credit and have not been accepted, whether they
  are granted, in the output register, on the link or in the replay buffer,
* the flits in the receiver's VC buffer.

A dropped or replayed copy of a flit changes none of them.

Go-back-N keeps the flit order of each link, so the order within each VC
and along every strict lane is unchanged. The retry uses only the state of
the link itself, so it adds no dependency between channels.

Error injection
---------------

``LINK_INJECT`` flips one or two bits of one forward word on one mesh output
of the node, so that you can exercise the whole path from software. DIR
picks the output (0 north, 1 east, 2 south, 3 west), BIT_A and BIT_B are
bit indices into the forward word (0 to 313), and EN_A and EN_B enable the
two flips. A write with ARM set in its access phase at cycle t flips the
word that the output drives in cycle t + 2, idle or not, and exactly one
word is flipped per write. ARM reads 1 to a transfer whose access phase is
in cycle t + 1 or t + 2, and 0 from cycle t + 3. A write whose access phase
is in cycle t + 1 or t + 2 is therefore ignored with PSLVERR. This check
follows the access phase, not the setup phase, so a write whose setup phase
is in cycle t + 2 is taken. A write with ARM clear only stores the fields.

==========================================  ================================
Flips                                       Outcome at the neighbor's input
==========================================  ================================
One bit                                     One corrected word
Two bits in one code                        One uncorrectable word and a
                                            replay
One bit in each forward code                One corrected word
The same bit with both enabled, or neither  No change
==========================================  ================================

On an output at the mesh edge the word reaches no receiver, and ARM clears
as usual.

Mesh reset
----------

A mesh reset clears both ends of every mesh link together: E, the wait, RQ,
the timers and the requests for E in the receivers, and the next sequence
numbers, the replay buffers, the last served request numbers and the last
CREDIT values in the senders. The credit counters return to 8, and the link
registers return to their reset values. An input at the mesh edge is tied
to zero, which decodes as a good idle word with SEQ 0, so it never waits.

Limits of the protection
------------------------

A code that takes three or more bit errors in one word can decode them as
clean, miscorrect them, or report them as uncorrectable. Only the last of
these is handled. When such a word decodes good, its wrong fields are taken
as sent, and the design does not detect it. Wrong data or strobes are
delivered, a wrong VC or a set VALID writes a flit into a VC whose credits
do not cover it, a wrong router field sends a head off its route, and a
wrong SEQ can drop a flit or accept a stale one. A cleared VALID is the
exception, because the next good word shows the gap. Three or more errors
in a reverse word can likewise return wrong credits, acknowledgements or
request numbers. The outcome of any of these is not defined.

A fault that corrupts every reverse word of a link stops its traffic. It is
logged as uncorrectable reverse words but raises no link failure.
Rerouting around a failed link is not provided.

Address map
===========

Each requester decodes the first address of each burst with the
registers of its node. The whole burst goes to the decoded destination, which is safe
because an AXI burst never crosses a 4 KB boundary. The address sent in the
head and on ``m_axi`` is the full AXI address, unchanged.

The decode checks three cases in order.

#. Interleaved window. The address hits when ``CTRL.ILV_EN`` is 1 and
   address bits 39:ILV_SHIFT equal the same bits of ILV_BASE. The 4 KB
   granule bits 13:12 of the address then pick the tile from ``ILV_TILES``.
   With COUNT 0 all granules go to TILE0. With COUNT 1 bit 12 picks TILE0
   or TILE1. With COUNT 2 bits 13:12 pick TILE0 to TILE3.
#. Tile window. The address hits when ``CTRL.TILE_WIN_EN`` is 1 and address
   bits 39:TILE_SHIFT+6 equal the same bits of TILE_BASE. The index is
   address bits TILE_SHIFT+5:TILE_SHIFT, and it is valid when it is below N.
   The index is the tile index of the destination.
#. Decode error. Any other address, and a tile window index of N or more,
   is a decode error (see `Errors`_).

ILV_BASE is {``ILV_BASE_HI``, ``ILV_BASE_LO``} and TILE_BASE is
{``TILE_BASE_HI``, ``TILE_BASE_LO``}. Base bits below the compared range are
stored and read back but not used. A tile index in ``ILV_TILES`` must be
below N, and the outcome of a larger one is not defined.

With the reset values, tile t owns the 256 MB at t * 0x1000_0000 and the 4
GB at 0x80_0000_0000 is interleaved over tiles 0, 5, 30 and 35 in 4 KB
granules. All other addresses give a decode error, including 0x2_4000_0000
to 0x3_FFFF_FFFF, where the tile window index is 36 or more.

Routing
=======

Modes
-----

The routing mode comes from ``CTRL.MODE`` of the requester. It travels in
the request head and is copied into the response, so each packet is routed
by its requester's mode, and a mode change at the target cannot move a
group's responses.

.. list-table::
   :header-rows: 1
   :widths: 15 40 45

   * - Mode
     - Strict packets
     - Loose packets
   * - XY (0)
     - X first, then Y
     - Same as strict
   * - Odd-even (1)
     - Y axis when two outputs are admissible
     - Output with the larger congestion measure (see `Selection`_)
   * - Dual-path (2)
     - Preferred axis of PATH at every hop
     - Preferred axis, with fallback to the other output (see
       `Selection`_)

Admissible set
--------------

In XY mode the set holds one output. It is east or west while the
destination column differs from the current one, then north or south, then
local.

In odd-even and dual-path mode the set is Chiu's minimal odd-even set. Let c
be the current node, s the source and d the destination, with
dx = d.x - c.x and dy = d.y - c.y. The Y output means north when dy > 0 and
south when dy < 0.

* When dx = 0 and dy = 0, the set is local.
* When dx = 0 and dy is not 0, the set is the Y output.
* When dx > 0 and dy = 0, the set is east.
* When dx > 0 and dy is not 0, the set holds the Y output if c.x is odd or
  c.x = s.x, and east if d.x is odd or dx is not 1.
* When dx < 0, the set holds west, and the Y output as well if dy is not 0
  and c.x is even.

The source of a request is the requester and the source of a response is the
target. A packet whose source is in the destination's column therefore has one
output at each hop and does not split. Odd-even and dual-path packets make
only odd-even turns, so the two modes can share the network in any mix. XY
routing turns from east to north or south in even columns, which the odd-even
model forbids, and so XY traffic mixed with odd-even traffic can deadlock (see
`Changing the mode`_).

Selection
---------

When the set has one output, the packet takes it and PATH has no effect.
When it has two, one is on the Y axis (north or south) and one on the X axis
(east or west), and the router selects as follows.

* A strict packet always takes its preferred axis (Y for PATH 0, X for
  PATH 1), with no fallback.
* A loose packet in dual-path mode takes its preferred axis, unless the free
  credits of that output in the packet's class are below ``THRESH`` of the
  router's node and the other output has the larger congestion measure. It
  then takes the other output. A threshold of 0 therefore disables fallback.
* A loose packet in odd-even mode takes the output with the larger
  congestion measure, and the Y output on a tie. ``THRESH`` is not used.

The rule applies at each router, including the source router.

The free credits of output o in class c are the credits held for the two
class-c VCs at o, from 0 to 16. A link that is busy every cycle and drains
freely keeps about eleven of them, so a threshold of 12 catches it. The
congestion measure of o is signed and counts further ahead.

* The local measure of o is the free credits of o less the class-c flits in
  this router's input buffers whose packet is already allocated to o. It is
  not floored, so an output with more flits waiting than free credits reads
  below 0. An input VC counts toward o only while the packet at its front is
  allocated to o, and then with that packet's buffered flits up to and
  including its tail. The flits of a later packet queued behind that tail
  count only once it is allocated in turn.
* In the count of a cycle, a flit is buffered from the cycle after it
  arrives through the cycle in which it wins the switch, and a packet is
  allocated from the cycle after it wins its output VC. A tail therefore
  still counts in the cycle it wins the switch, and the head behind it
  counts nowhere in the next cycle. A head that wins its output VC and the
  switch in the same cycle never counts itself.
* The report of o is the ``congestion`` wire that returns on the link
  leaving through o, driven by the neighbor at the far end of o. That
  neighbor sends the class-1 local measure, by its own count and floored at
  0, of its output that continues in the same direction, registered one
  cycle after it counts it. A router east of the node, for example, reports
  on its own east output.
* For class 1, the measure of o is the smaller of the local measure and the
  report when the packet has at least two hops left on the axis of o (dy for
  the Y output, dx for the X output), and the local measure alone otherwise.
  With one hop left on that axis, the packet turns or leaves at the neighbor
  and never uses the link that the report describes. For class 0, the
  measure is the local measure.

The report alone never triggers a fallback, because the trigger reads only
the free credits of the preferred output. It can keep a packet from falling
back onto an output whose next link is saturated. The router registers the
trigger and the comparison one cycle ahead for every pair of outputs, both
with and without each report, and each head picks its variant by its hops
left. A choice can therefore lag the credits by a cycle and the neighbor's
count by two.

For example, take a loose dual-path read response with PATH 0 at node
(2,1), from source (2,1) to destination (3,4), at a router whose ``THRESH``
is 6. Its set holds north and east. North has 4 free credits with one flit
allocated to it and waiting, and a report of 12, so its measure is 3 and
the trigger holds because 4 is below 6. East has 12 free credits and a
report of 2, because the east output of (3,1) carries eastbound traffic.
The packet has 1 hop left on X and will turn north at (3,1), so the report
is not used and the X measure is 12. The packet falls back to east. Were
the destination (4,4), with 2 hops left on X, the X measure would be 2 and
the packet would stay on north. Had north 6 free credits and six flits
waiting, its measure would be 0 but the packet would stay on north, because
6 is not below the threshold. A strict packet in every case stays on north.

Because that timing cannot be seen at the ports, a checker must accept any
loose choice within the admissible set. What it can always check is:

* each hop is minimal and inside the admissible set of the packet's mode,
* XY order in XY mode, and odd-even turns only in the other modes,
* a strict packet on its preferred axis at each hop with two admissible
  outputs, and on its lane on each link,
* no split when the source is in the destination's column,
* SET of each head leaving a router equals the admissible set of the next
  node.

Lanes
-----

A strict packet travels on lane LANE of its class on all links, including
the injection and ejection links. A loose packet can take either lane of its
class at each hop. An output VC is given to a new packet once the tail of
its previous packet has left the router. Each lane alone is an odd-even
network, so pinning strict packets to a lane adds no dependency cycle.

The requester chooses PATH and LANE per ordering group (see `Ordering
rules`_).

Responses
---------

===============  ======  =========================  ==============================
Response         STRICT  PATH                       Lane on the links
===============  ======  =========================  ==============================
Write response   1       PATH of the request        LANE of the request
Read response    0       PKT_NUM[0] of the request  Either lane at each hop
===============  ======  =========================  ==============================

Both copy the LANE field of the request. The packets of a split read
alternate paths on their way back.

Latency and pipeline
--------------------

A hop takes one link cycle and two router stages. A flit is written into its
input VC buffer at the end of the link cycle. In stage 1 the router selects
the route from the lookahead set, allocates a VC and speculatively allocates
the switch. In stage 2 the flit crosses the crossbar into the output
register, and a head gets the next router's set. The output register drives
the next link cycle. At zero load a flit on an input link in cycle t is on
the output link in cycle t + 3.

A single-flit packet that crosses h hops is on the ejection link exactly
3h + 4 cycles after it is on the injection link, counting both cycles. For
example, a request to the local tile (h = 0) takes 4 cycles and a request
across the whole 6x6 mesh (h = 10) takes 34.

The credit for a buffer slot is registered at the end of the switch grant
cycle, is on the credit wire in the next cycle, and is added to the upstream
counter at the end of that cycle. The credit loop is five cycles, or six on
a mesh link whose reverse word takes a cycle of its own (see `Timing`_), so
one VC can stream one flit per cycle through a hop.

Switch arbitration
------------------

Arbitration follows the age of each packet (see `Router fields`_), so that
the flows sharing a saturated link get about equal shares however far from
the link they merge. Every flit of a packet has the age of its head.

When several flits compete for one output, the router ranks their requests
in this order:

#. non-speculative requests (flits whose packet already holds its output VC),
#. the larger age key,
#. round robin among the rest.

A head that waits for an output VC gets one by the same key. When a VC is
free, the waiting head with the largest key takes it, and round robin
decides among equal keys.

The key of a packet is a bucket of its age in cycles, and each octave of age
is split into two buckets.

=================  ==============================================
Age                Age key
=================  ==============================================
0 to 3             The age itself
4 and above        2e + b, where bit e is the leading one of the
                   age and b is bit e - 1
=================  ==============================================

For example, ages 64 to 95 have age key 12, ages 96 to 127 age key 13 and
ages 128 to 191 age key 14. The largest age key, 29, holds ages 24,576 to
32,767. A packet held in the network past the bound given under `Router
fields`_, for example behind a memory that holds AWREADY low for tens of
thousands of cycles, wraps to a small age and ranks as a young packet once
more. It is still
delivered, and the order among such packets is free.

The key of a packet with PRIO = 0 is its age key. A packet with PRIO = 1
adds 2 to its age key, so the largest key is 31. A high-priority
packet therefore ranks like a low-priority packet about one octave older, at
any age. A high-priority head of age 1,000 (age key 19, key 21), for
example, wins against a low-priority head of age 1,500 (key 20), ties one of
age 1,600 (key 21), where round robin decides, and loses against one of age
3,100 (key 23). No packet waits forever, because the key of a waiting
packet keeps rising (from 0 again after its age wraps) and equal keys fall
to round robin.

PRIO of a request is 1 when its AxQOS is at or above ``QOS_CTRL.LEVEL`` of
the requester, and a response inherits the PRIO of its request.

Changing the mode
-----------------

Every tile must be in XY mode, or none of them may be. You can mix the
odd-even and dual-path modes freely, and you can move tiles between them one
by one under traffic. A change that moves any tile into or out of XY mode
must be made on all tiles while the fabric is drained.

#. Stop issuing new transactions on all tiles.
#. Wait until ``STATUS.IDLE`` reads 1 on every tile.
#. Write ``CTRL.MODE`` on all tiles.
#. Wait until ``STATUS.CHANGE_PENDING`` reads 0 on every tile.
#. Resume traffic.

Keep the fabric drained until the last tile's change has applied. A tile
that changes alone, or tiles that change one by one under traffic, leave XY
and odd-even packets in the network together, and that can deadlock.

AXI behaviour
=============

Per-ID order
------------

Responses to one AXI ID return in issue order, separately for reads and for
writes. The R bursts of one ARID return in AR order and the B responses of
one AWID return in AW order. Reads and writes are not ordered against each
other, and different IDs are not ordered at all.

A burst that is split into several packets returns as one R burst with one
RLAST, or as one B. The B carries the most severe response of its packets.
Read data of different IDs can interleave on R only at packet boundaries,
which are the aligned 256-byte windows of the burst, or each group of eight
beats of a FIXED burst. The beats of one packet are not separated by beats
of another ID.

Beat placement
--------------

Beat addresses and byte lanes follow the AXI rules. For a burst that starts
at address A with S = 2^SIZE bytes per beat, let A0 be A rounded down to a
multiple of S.

* In an INCR burst beat 0 is at A and beat n is at A0 + n * S.
* In a FIXED burst every beat is at A.
* In a WRAP burst A is aligned to S, the wrap region is S * (LEN + 1) bytes
  aligned to its size, and beat n is at A + n * S wrapped into that region.
* A beat at address B carries the bytes from B up to the end of its
  S-byte container. Byte b sits on lane b mod 16 of the 128-bit bus and on
  lane b mod 32 of the data flit for the 32-byte word that holds it.

On writes, bytes with their strobe low are not written. Only the active byte
lanes of an R beat are defined, and a checker must compare only those.

The memory sees each piece with the master's SIZE, beat addresses and
byte strobes. ``m_axi_wstrb`` is low outside the active lanes of each beat.
A master must not set WSTRB outside the active lanes (an AXI rule), and the
result of doing so is not defined.

Exclusive access
----------------

AxLOCK, AxCACHE, AxPROT, AxQOS and AxREGION pass to ``m_axi`` unchanged.
Because the ``m_axi`` ID holds both the requester's tile index and its AXI
ID, an exclusive read and the exclusive write that follows it reach the
memory's monitor with the same ID. An EXOKAY response passes back to
``s_axi`` unchanged. An exclusive burst of up to 128 bytes always fits one
packet.

Same-ID stall
-------------

A request whose AXI ID still has transactions in flight, in the same
direction, toward a different destination node is held until that ID has
nothing in flight in that direction, as defined under `Group lifetime`_.
The channel stalls meanwhile, and later requests on it wait too. A decode
error counts as a separate destination, which matches no tile, not even the
requester's own. Whether the held request has already been accepted on its
channel is not defined.

Requests that meet
------------------

The table gives the outcome wherever two requests can meet on one address
or one resource.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Requests
     - Outcome
   * - Two writes from one tile with one AWID to one address
     - Issue order. The later write's data is left.
   * - Two writes from one tile with two AWIDs to one address
     - Order free. Either value can be left.
   * - Two writes from two tiles to one address
     - Order free. Either value can be left.
   * - A read and a write to one address, both outstanding
     - Order free, as in AXI, whatever the tiles and IDs. The read returns
       the old or the new data.
   * - A read accepted after the B handshake of a write to the same address
     - Returns that write's data, or the data of a write performed after it.
   * - Two reads from one tile with two ARIDs
     - Order free. Each returns the memory contents at the time it is
       performed.
   * - Two reads from one tile with one ARID
     - Data and RLAST in issue order.
   * - Reads of one ARID to two destinations
     - The second waits for the first (same-ID stall), so issue order holds.
   * - A write of one AWID to its own tile, then an unmapped write of the
       same AWID
     - The DECERR waits (same-ID stall), so the Bs return in issue order.
   * - An exclusive read and write from one tile with one ID
     - One ``m_axi`` ID at the memory, so EXOKAY can return.
   * - Requests of several tiles at one memory
     - Any interleaving. Order per ``m_axi`` ID holds.

Limits
------

=========================================  =========================
Resource per tile                          Limit
=========================================  =========================
Outstanding read transactions              32
Outstanding write transactions             32
AXI IDs in flight per direction            32
Read reorder buffer                        4 KB (128 flits)
Read packets in the reorder buffer         128
Write data buffered ahead of injection     1 KB (32 flits) per lane
Write data stored at the target            4 KB (128 flits), 16 packets
Writes outstanding at the target memory    16, at most 8 per lane
Reads outstanding at the target memory     4 packets, at most 3 per lane
=========================================  =========================

A split burst counts as one transaction. A request that would exceed a limit
waits, and its channel stalls, until an entry frees. AW and AR each accept
one request per mesh clock cycle while nothing stalls them, and up to two
accepted requests per channel can wait for an outstanding entry, behind the
eight that the crossing of the channel holds.

The transaction and ID limits apply to the tables of the interface. A
transaction leaves them when it leaves its group (see `Group lifetime`_),
not at the handshake on ``s_axi``. The R and B crossings each hold up
to nine finished responses beyond the tables. With RREADY or BREADY held
low, a tile can therefore have more transactions injected and unanswered
than the tables allow.

=============================================  =====  ======
Injected and unanswered, READY held low        Reads  Writes
=============================================  =====  ======
Single-beat transactions on any number of IDs  41     41
=============================================  =====  ======

Each R beat takes one place in the crossing, so only the RLAST beats among
the nine count as finished reads. With bursts of n beats the crossing holds
at most 1 + 8 / n finished reads, rounded down. A B always takes one place.

The reorder buffer holds 128 slots of one data flit each, 64 in each of two
banks. A read packet of n data flits reserves n free slots, taken from the
two banks in turn, so it needs (n + 1) / 2 free slots in the bank it starts
in and n / 2 in the other, rounded down. The slots need not be adjacent, and
any free slot of a bank can be taken. A packet starts in the bank after the
last slot of the previous packet that reserved any, or in the other bank
when the packet fits only there. A read packet issues only once all its
slots are reserved, so a single 4 KB read burst fills the whole buffer.

Each slot is given back as soon as the beats of its data flit have been
read out toward R, whatever the state of older packets of other groups. A
group whose responses are delayed therefore holds only its own slots, and
other groups keep reading in the rest at full rate, however the held slots
are scattered. A decode-error read reserves no slot, because no data returns
for it, but each of its packets counts against the 128 read packets.

The target side of a node takes each write packet off the ejection link at
one flit per cycle into its write data store, so a packet leaves the network
without waiting for the memory's W channel. It presents AW and W on
``m_axi`` in the order the packets arrive. A read is presented only once the
target has room for its whole response packet, and a write only once its B
has a place in the response queue of its lane. The target therefore never
holds RREADY or BREADY low. Each response lane has its own queue, and the
target injects from whichever lane holds a credit, so a stall on one lane
never holds the responses of the other. When both lanes have a flit and a
credit, the target sends from the two lanes in turn, one flit each.

Within a lane, write responses leave in the order they are answered. A B
from the memory is answered in the cycle after its handshake on the mesh
side of the ``m_axi`` B crossing. A DECERR or SLVERR that the target
generates is answered in the cycle after the target takes the head of its
write packet from its ejection buffer. The target takes at most one request
head per cycle, from the two lanes in turn when both have a head that can
go. The head of such a write is taken at the earliest in the cycle after it
is on the ejection link. It is taken in that cycle when no older flit of
its VC is still in the target, a write entry and a place in the response
lane of the write are free (16 and 8, as in the table above), and the turn
does not go to a head of the other lane. Its answer is then given in the
second cycle after the head is on the ejection link. Otherwise the head is
taken in the first later cycle in which these conditions hold. When a B and
a generated answer are answered in the same cycle, the B leaves first. A
response never passes an older write of its ``m_axi`` ID, so one that is
answered while an older write of its ID is still unanswered waits. The
SLVERR answers that a tile reset gives to the writes left at its memory wait
as well (see `Isolated tiles`_). Waiting responses are placed in the lane at
most one per cycle for the whole target, each after the older writes of its
ID, in any order across IDs, and they can leave after responses that were
answered later.

Ordering rules
==============

An ordering group is one AXI ID, in one direction, toward one destination
node. A decode error is a separate destination (see `Same-ID stall`_), and the
same-ID stall makes sure that an ID has at most one group in flight per
direction. The Murphi models in ``model/`` check the rules below at the
smallest sizes where requests collide.

Group lifetime
--------------

A transaction joins its group when it takes its outstanding entry, one
cycle or more before its first packet issues, and it leaves the group when
its last response enters the clock crossing toward the tile.
A write leaves in the mesh cycle its B enters the crossing FIFO, and a read
in the mesh cycle after its RLAST beat enters it. The handshake on ``s_axi``
follows after the latency of the crossing, or later while the tile holds
RREADY or BREADY low, and the group does not wait for it. The group is in
flight while it holds any transaction. Note that the landing of a response
in the requester does not end it.

* When the last transaction of a group leaves in the cycle a new transaction
  of the same group takes its entry, the group stays in flight and keeps its
  PATH and LANE.
* The same-ID stall compares the decoded destination of a request with the
  destination of the group in flight for the same AXI ID and direction.
* A group that empties can start again, or its AXI ID can start a group
  toward another destination, from the next cycle. A request held by the
  same-ID stall therefore takes its entry one cycle after the previous group
  leaves at the earliest, which can be before the tile takes that group's
  last RLAST beat or B.

Path and lane
-------------

The requester chooses PATH and LANE when a group starts, and it keeps them
for all packets of the group while the group is in flight.

* In dual-path mode PATH is bit 0 of the requester's count of groups
  started toward the destination in the group's direction, which advances
  by one at each group start. Reads and writes keep counts of their own,
  because a group never holds both, so two read groups or two write groups
  started back to back toward one destination take different PATHs. The
  counts are cleared by the mesh reset and advance in every mode. A
  decode-error group counts toward the requester's own node.
* In odd-even and XY mode PATH is 0.
* In every mode the group takes the request lane with the shorter queue.
  The queue of a lane counts the write data flits buffered for it and the
  flits sent on it that the router has not yet returned as credits. A lane
  is taken as longer when its count exceeds the other's by 4 or more.
  Otherwise LANE follows a turn that changes at every group start, whichever
  rule chose the lane of that start. Reads and writes keep separate turns.

A checker can rely on the packets of one group in flight sharing PATH and
LANE, and on both lanes being used.

Order in the fabric
-------------------

* Requests are strict. The packets of one group follow one path through one
  chain of VC buffers, so they reach the target in issue order.
* The memory keeps the order per ``m_axi`` ID, and the target injects write
  responses in the order the memory returned them.
* Write responses are strict and echo the request's PATH and LANE, so they
  reach the requester in issue order.
* Read responses are loose and can land in any order. The requester
  reserves reorder buffer slots at issue and releases a packet once it is
  complete. The packets of one group are released in issue order, one
  packet per cycle, and different groups interleave at packet boundaries.
* A write burst is complete when all its packets have been answered.
  Complete bursts leave on B in the order they completed, with the most
  severe response of the burst. The Bs of one ID then leave in issue order,
  and Bs of different IDs follow completion order.

The outcomes of requests that meet on one address are given under
`Requests that meet`_, and the effect of resets under `Resets`_.

Cases for the tests
-------------------

Each case below is a counterexample that the models found against a
weaker rule, and each is a directed test at the top level.

.. list-table::
   :header-rows: 1
   :widths: 8 52 40

   * - Case
     - Stimulus
     - Expected outcome
   * - C1
     - Two single-beat writes with one AWID to one tile, with BREADY held low
       until both Bs have landed in the requester.
     - Two OKAY Bs in AW order.
   * - C2
     - A read of one ARID, then a read of the same ARID to the same tile,
       timed so that its AR issues in the cycle the first RLAST is accepted,
       then a read of another ARID.
     - Both reads return in AR order with their data, and the third read is
       served normally.
   * - C3
     - A 512-byte read with RREADY held low until both packets have landed,
       then a read of the same ARID to another tile.
     - One R burst with one RLAST and the right RID, then the second read.
   * - C4
     - Back-to-back writes of one AWID to one address under congestion on
       the preferred path, then a read of that address after both Bs.
     - Bs in AW order, and the read returns the second write's data.
   * - C5
     - A write burst to an unmapped address that crosses a 256-byte window,
       then a write of the same AWID to the requester's own tile.
     - The DECERR B first, then the OKAY B.

Errors
======

Decode errors
-------------

An address that decodes to no tile goes to the requester's own node as a
decode-error request, split like any other burst. It carries RESP = DECERR
and no data, so FLITS is 0 for a write. The requester consumes and drops the
write data. The target of that node answers DECERR without touching memory,
in order with that group's other responses. On ``s_axi`` a read returns
ARLEN + 1 beats with RRESP = DECERR and zero data, and a write returns one B
with BRESP = DECERR.

Memory errors
-------------

SLVERR from the memory passes back to the requester. A read response packet
whose beats include SLVERR or DECERR carries no data, and each beat of that
packet returns zero data. The other packets of the burst return normally. A
write returns the most severe response of its packets.

Isolated tiles
--------------

A request that reaches a tile whose domain is in reset or recovering (see
`Resets`_) is answered with SLVERR after its write data is consumed, without
a memory access. Transactions that were pending at that tile's memory when
it reset are answered with SLVERR, in group order. The data of such a write
may or may not have been written.

The target decides when it takes a request head from its ejection buffer. A
head taken while the tile is isolated gets SLVERR, and a head taken after the
isolation ends is served by the memory. A request that reaches the tile near
the end of the isolation, or waits in the ejection buffer across it, can
therefore get either outcome.

Error log and interrupt
-----------------------

The requester logs each transaction that returns SLVERR or DECERR on
``s_axi``, once per transaction, when the response of its last packet
lands. ``ERR_STATUS.RESP`` is the most severe response of all the packets of
the transaction (DECERR above SLVERR), which is the BRESP of a write and the
most severe RRESP of a read, whatever order the packets land in. The first
logged transaction is captured in ``ERR_STATUS``, ``ERR_ADDR_LO``,
``ERR_ADDR_HI`` and ``ERR_INFO``, with the AxADDR of the transaction as the
address. Later ones only increment ``ERR_STATUS.COUNT``, which saturates at
0xFFFF. Writing 1 to ``ERR_STATUS.VALID`` clears the log and the count. An
error in the same cycle as the clearing write can be captured or lost.

Link errors go to the same log, with the direction in ``ERR_INFO.DIR``.
Every uncorrectable forward word at a mesh input is logged with TYPE 1,
whether it is a flit or an idle word and whether the input is waiting or
not. A link failure (see `Link failure`_) is logged with TYPE 2. Every
uncorrectable reverse word at a mesh output is logged with TYPE 3. For a
link entry RESP, WRITE, ``ERR_ADDR_LO``, ``ERR_ADDR_HI``, AXI_ID and TILE
read 0, and for an AXI entry DIR reads 0.

When several errors arrive in one cycle, each counts once. If the log is
empty, it captures one of them in this order: an AXI response, a link
failure, an uncorrectable forward word, an uncorrectable reverse word, and
within a type north, east, south, west. COUNT advances by the number of the
others. ``ERR_STATUS.LINK_FAIL`` is set by every link failure, captured or
counted, and is cleared with the log.

``irq`` is asserted while ``ERR_STATUS.VALID`` and ``IRQ_ENABLE.ERR`` are
both 1, or while ``ERR_STATUS.LINK_FAIL`` and ``IRQ_ENABLE.LINK`` are both
1. With only LINK enabled, you are told of link failures whatever entry the
log captured first.

Resets
======

No port accepts a transfer while the logic behind it is in reset. The
asynchronous FIFOs between the domains are never cleared from one side
alone. When either domain enters reset, the other side freezes its half and
acknowledges, and only then are both halves cleared. The ports reopen as
given under `Reopening the ports`_. The handshake itself keeps running
through a reset of one domain alone, and it is reset only while both
domains are in reset.

Reset inputs
------------

Both reset inputs can be asserted and released at any time, without regard
to either clock. Each passes through a three-stage synchronizer in the clock
of its own domain, so a domain enters reset three of its cycles after you
assert the input and leaves reset three cycles after you release it. In this
specification the reset of a domain means this synchronized reset, and the
first cycle after a reset is the first cycle in which the domain is out of
it. A master or memory that shares a reset input with its tile should take it
through the same delay, or stay idle for three tile cycles after the release.

==========================  ==================================================
Reset                       Minimum length of the asserted input
==========================  ==================================================
Power-on, both domains      16 cycles of the slower clock, both inputs
                            asserted together
Both domains, later         The power-on length, counted while both inputs
                            are asserted. Resets of the two domains that
                            overlap count as a reset of both domains, even
                            when they are asserted or released apart.
One domain alone            Two rising edges of that domain's clock, or one
                            cycle when the input changes only away from those
                            edges (driven from that clock)
==========================  ==================================================

The power-on length is needed because the crossings reset their own
handshake only while each side sees both domains in reset, and that view
takes up to five cycles to form. The handshake then brings every crossing
flop to a known state from any initial value.

A reset of one domain alone is completed by the handshake however short it
is, as long as that domain's own synchronizer samples it. The other domain
samples the same input through a synchronizer of its own, so a pulse that
spans a single rising edge can be missed by its own domain while the other
domain sees it. A tile reset missed this way leaves the tile isolated, with
its ``s_axi`` port closed, until the next reset. A pulse that spans two
rising edges is sampled by at least one of them.

Mesh reset alone
----------------

A mesh reset clears all routers, interfaces and register blocks. Packets in
flight are lost, and all registers return to their reset values. The tile
halves of the crossings keep a small record that only a tile reset clears.

* Transactions outstanding on ``s_axi`` are not answered. An R burst in
  progress stops without RLAST. W beats that the port still owes for an AW
  it accepted before the reset are taken and dropped through WLAST once the
  port reopens.
* An R beat or B already presented on ``s_axi`` stays presented, with a
  stable payload, until the master takes it.
* A transfer presented on ``m_axi`` stays presented until the memory
  accepts it (see `AXI manager port`_).
* Each W burst still owed to the memory, for an AW that was presented or
  accepted, is finished with zero-strobe beats through WLAST. The memory
  therefore sees complete bursts, but a write caught by the reset may be
  only partly written.
* R and B still owed by the memory are accepted and dropped. No new request
  is presented on ``m_axi`` until nothing is owed.

Because a mesh reset leaves the masters' transactions unanswered, you
should reset the tiles together with the mesh.

Tile reset alone
----------------

A tile reset clears that tile's halves of the crossings, and its registers
keep their values. The mesh side sees the reset input through a synchronizer
that does not need the tile clock, and isolates the tile within four mesh
cycles of its assertion. ``STATUS.ISOLATED`` reads 1 while the tile is
isolated. The rest of the mesh runs on.

* Requests of the tile that have not been injected are dropped. Write
  packets are injected only once all their data is buffered, so a write
  packet either reaches its target whole or not at all. Packets already
  injected still reach their targets and can change memory.
* Responses to requests of the tile are accepted and dropped. They may
  or may not be logged in ``ERR_STATUS``.
* Requests from other tiles to the isolated tile, and transactions pending
  at its memory, are answered with SLVERR as described under `Errors`_.

The tile leaves isolation once it is out of reset, the crossing is clean
again and no transaction from before the reset is still waiting in the
interface. On the request side, every response to the tile's own
transactions must have landed and been dropped. On the target side, every
request taken for the memory before the isolation must be finished with it:
its AR or AW accepted or flushed, its write data sent or discarded, and its
response received or set to SLVERR. Requests taken during the isolation
never reach the memory (see `Isolated tiles`_), so the traffic that other
tiles keep sending does not delay the end of the isolation. SLVERR responses
can still leave the target after the isolation ends, in group order with
later responses.

When nothing from before the reset is waiting, ``STATUS.ISOLATED`` reads 0
at most 4 tile cycles plus 4 mesh cycles after the release of
``tile_rst_n``, or 8 tile cycles plus 8 mesh cycles after its assertion,
whichever is later.

Both domains
------------

A reset of both domains clears everything, and nothing is owed afterwards.
``STATUS.ISOLATED`` can read 1 after it until the tile has been out of reset
long enough for its crossing to be clean. It reads 0 at most 6 tile cycles
plus 8 mesh cycles after the later of the two releases.

A request that reaches a tile that is still isolated is answered with
SLVERR (see `Isolated tiles`_). The ports of a tile open only after its own
isolation ends, but another tile can have a slower clock and still be
isolated. Before a master that shares its tile's reset sends to another
tile, it must therefore wait until 6 cycles of that tile's clock plus 8 mesh
cycles have passed since the later release, or until ``STATUS.ISOLATED`` of
that tile reads 0.

Reset window
------------

The side that is not reset learns of the other domain's reset through
synchronizers, so it can still accept transfers for a short time after the
reset input is asserted. This window lasts four cycles of the mesh clock plus
four cycles of the tile clock, counted from the assertion of the input. After
the window and until the ports reopen, a mesh reset leaves ``s_axi`` accepting
nothing, and a tile reset leaves the mesh side accepting no request for the
tile and dropping every response to it. The same rules cover a transfer
that the reset domain itself passed to the crossing in the three cycles
before its synchronized reset began.

A transfer accepted in the window is handled as shown below. It is never
delivered after the reset ends, and never delivered twice.

=============  ======================================  ======================================
Channel        Mesh reset alone                        Tile reset alone
=============  ======================================  ======================================
s_axi AW, AR   Passed to the interface before its      Passed to the interface before the
               reset, or lost. The transaction is      isolation and dropped there, or lost
               not answered.
s_axi W        Passed or lost. The rest of its burst   Passed before the isolation and
               is dropped as owed beats. A beat        dropped there, or lost
               whose AW has not been accepted is not
               taken, so a burst whose AW is accepted
               after the ports reopen completes
               normally.
s_axi R, B     Presented on ``s_axi`` and held until   Lost
               taken, or lost
m_axi AW, AR   Presented on ``m_axi`` and held until   Presented before the tile reset, or
               taken, or lost. A presented write is    lost. The interface answers it with
               finished with zero-strobe beats and     SLVERR.
               its response is dropped.
m_axi W        Presented, or replaced by a             Presented before the tile reset, or
               zero-strobe beat                        lost
m_axi R, B     Taken from the memory, then passed to   Passed to the interface before the
               the interface before its reset, or      isolation, or lost. The interface
               dropped                                 answers with SLVERR what it has not
                                                       received.
=============  ======================================  ======================================

A transfer offered to the side that is not reset after the window waits
until the ports reopen and then completes normally. The exceptions are W
beats owed after a mesh reset and responses to a tile in reset, which are
dropped as described above. When a reset is shorter than the window, a
transfer that the other side offers in the first cycle after the reset input
is released can still fall into the window.

Reopening the ports
-------------------

The AXI ports of a tile stay closed until both domains are out of reset, the
crossing is clean, and the tile is no longer isolated. While they are closed,
AWREADY, ARREADY, RVALID and BVALID are low on ``s_axi``, WREADY is low except
for owed beats being dropped, and no new request is presented on ``m_axi``.
This holds whichever domain leaves reset first, and however long the other
reset is held. The tile half opens only after it has seen the cleared FIFO
pointers and, through a synchronizer, the end of the mesh reset. A transfer
that the reset domain presents in its first cycle after the reset is held by
its master and accepted once the port opens, and it then completes normally.

APB accesses while the mesh is in reset have no effect.

Registers
=========

Each tile has one APB4 register block in the mesh clock. Addresses are byte
offsets, and all registers are 32 bits wide and word aligned. PREADY is
always 1. The register block judges each transfer in its setup phase, so
PADDR, PWRITE, PWDATA and PSTRB must hold their setup-phase values through
the access phase, as APB requires. PSLVERR is 1 for an access to an
unmapped offset (a write is ignored and a read returns 0), for a write to a
read-only register (it is ignored) and for the invalid values listed below
(the write is ignored). Bits outside the fields of a register read 0, and a
write ignores them, except in ``TILE_SHIFT`` and ``ILV_SHIFT``, where a
write that sets any of bits 31:6 is refused like an invalid SHIFT. A read of the write-only ``CNT_CTRL`` returns 0 without
an error.

Register map
------------

======  ================  ======  =====================  ===========
Offset  Name              Access  Reset                  Takes effect
======  ================  ======  =====================  ===========
0x000   ID                RO      0x4D41_0100
0x004   NODE              RO      Node coordinates
0x008   CTRL              RW      0x0000_0032            Pending
0x00C   STATUS            RO      Live
0x010   THRESH            RW      0x0000_000C            Next cycle
0x020   TILE_BASE_LO      RW      0x0000_0000            Pending
0x024   TILE_BASE_HI      RW      0x0000_0000            Pending
0x028   TILE_SHIFT        RW      0x0000_001C            Pending
0x030   ILV_BASE_LO       RW      0x0000_0000            Pending
0x034   ILV_BASE_HI       RW      0x0000_0080            Pending
0x038   ILV_SHIFT         RW      0x0000_0020            Pending
0x03C   ILV_TILES         RW      0xA31E_0500            Pending
0x040   QOS_CTRL          RW      0x0000_0008            Next cycle
0x044   RD_REGULATOR      RW      0x0040_4000            Next cycle
0x048   WR_REGULATOR      RW      0x0040_4000            Next cycle
0x050   ERR_STATUS        RW1C    0x0000_0000            Next cycle
0x054   ERR_ADDR_LO       RO      0x0000_0000
0x058   ERR_ADDR_HI       RO      0x0000_0000
0x05C   ERR_INFO          RO      0x0000_0000
0x060   IRQ_ENABLE        RW      0x0000_0000            Next cycle
0x07C   CNT_CTRL          WO      None                   Next cycle
0x080   INJ_FLITS_REQ     RO      0x0000_0000
0x084   INJ_FLITS_RSP     RO      0x0000_0000
0x088   EJ_FLITS_REQ      RO      0x0000_0000
0x08C   EJ_FLITS_RSP      RO      0x0000_0000
0x090   INJ_PKTS_REQ      RO      0x0000_0000
0x094   INJ_PKTS_RSP      RO      0x0000_0000
0x098   EJ_PKTS_REQ       RO      0x0000_0000
0x09C   EJ_PKTS_RSP       RO      0x0000_0000
0x0A0   LINK_CNT_NORTH    RO      0x0000_0000
0x0A4   LINK_CNT_EAST     RO      0x0000_0000
0x0A8   LINK_CNT_SOUTH    RO      0x0000_0000
0x0AC   LINK_CNT_WEST     RO      0x0000_0000
0x0B0   LINK_STATUS       RO      Live
0x0B4   LINK_CTRL         RW      0x0000_0008            Next cycle
0x0B8   LINK_INJECT       RW      0x0000_0000            Next cycle
======  ================  ======  =====================  ===========

Register fields
---------------

================  =======  ===============  ===========  =================================================
Register          Bits     Field            Reset        Description
================  =======  ===============  ===========  =================================================
ID                31:0     ID               0x4D410100   Block identifier
NODE              2:0      X                x            Column of the node
NODE              10:8     Y                y            Row of the node
CTRL              1:0      MODE             2            0 XY, 1 odd-even, 2 dual-path. A write of 3 is
                                                         ignored with PSLVERR.
CTRL              4        TILE_WIN_EN      1            Enables the tile window
CTRL              5        ILV_EN           1            Enables the interleaved window
STATUS            0        CHANGE_PENDING   0            A mode or address-map write is waiting
STATUS            1        IDLE             1            No outstanding entry and no accepted request
STATUS            2        ISOLATED         \-           The tile is isolated (see `Tile reset
                                                         alone`_). A mesh reset loads the tile's own
                                                         state, so the field reads 0 after a mesh
                                                         reset alone.
THRESH            4:0      THRESH           12           Congestion threshold. Bits 31:5 of a write are ignored, and a field value above 16 stores 16.
TILE_BASE_LO      31:0     BASE             0            Tile window base, address bits 31:0
TILE_BASE_HI      7:0      BASE             0            Tile window base, address bits 39:32
TILE_SHIFT        5:0      SHIFT            28           Log2 of one tile's aperture, 12 to 33. Any other
                                                         value is ignored with PSLVERR.
ILV_BASE_LO       31:0     BASE             0            Interleaved window base, address bits 31:0
ILV_BASE_HI       7:0      BASE             0x80         Interleaved window base, address bits 39:32
ILV_SHIFT         5:0      SHIFT            32           Log2 of the interleaved window size, 14 to 39.
                                                         Any other value is ignored with PSLVERR.
ILV_TILES         5:0      TILE0            0            Tile index of granule 0
ILV_TILES         13:8     TILE1            5            Tile index of granule 1
ILV_TILES         21:16    TILE2            30           Tile index of granule 2
ILV_TILES         29:24    TILE3            35           Tile index of granule 3
ILV_TILES         31:30    COUNT            2            0 one tile, 1 two tiles, 2 four tiles. A write of
                                                         3 is ignored with PSLVERR.
QOS_CTRL          3:0      LEVEL            8            AxQOS at or above LEVEL is high priority
RD_REGULATOR      0        EN               0            Enables the read regulator
RD_REGULATOR      15:8     RATE             0x40         Tokens added per cycle, in 1/256 flit
RD_REGULATOR      27:16    DEPTH            64           Bucket size in flits
WR_REGULATOR      0        EN               0            Enables the write regulator
WR_REGULATOR      15:8     RATE             0x40         Tokens added per cycle, in 1/256 flit
WR_REGULATOR      27:16    DEPTH            64           Bucket size in flits
ERR_STATUS        0        VALID            0            An error is captured. Write 1 to clear.
ERR_STATUS        2:1      RESP             0            2 SLVERR, 3 DECERR
ERR_STATUS        3        WRITE            0            1 for a write, 0 for a read
ERR_STATUS        5:4      TYPE             0            0 AXI response, 1 uncorrectable forward word,
                                                         2 link failure, 3 uncorrectable reverse word
ERR_STATUS        6        LINK_FAIL        0            A link failure was logged since the last clear
ERR_STATUS        31:16    COUNT            0            Errors after the first, saturating
ERR_ADDR_LO       31:0     ADDR             0            Address bits 31:0 of the first error
ERR_ADDR_HI       7:0      ADDR             0            Address bits 39:32 of the first error
ERR_INFO          7:0      AXI_ID           0            AXI ID of the first error
ERR_INFO          13:8     TILE             0            Destination tile index, or the requester's index for a
                                                         decode error
ERR_INFO          17:16    DIR              0            Direction of a link error: 0 north, 1 east, 2 south,
                                                         3 west
IRQ_ENABLE        0        ERR              0            Enables ``irq`` on a captured error
IRQ_ENABLE        1        LINK             0            Enables ``irq`` on a link failure
CNT_CTRL          0        CLEAR            \-           Write 1 to clear the flit, packet and link counts
INJ_FLITS_REQ     31:0     COUNT            0            Flits of class 0 on the injection link
INJ_FLITS_RSP     31:0     COUNT            0            Flits of class 1 on the injection link
EJ_FLITS_REQ      31:0     COUNT            0            Flits of class 0 on the ejection link
EJ_FLITS_RSP      31:0     COUNT            0            Flits of class 1 on the ejection link
INJ_PKTS_REQ      31:0     COUNT            0            Packets of class 0 on the injection link (flits with ``flit_head`` set)
INJ_PKTS_RSP      31:0     COUNT            0            Packets of class 1 on the injection link (flits with ``flit_head`` set)
EJ_PKTS_REQ       31:0     COUNT            0            Packets of class 0 on the ejection link (flits with ``flit_head`` set)
EJ_PKTS_RSP       31:0     COUNT            0            Packets of class 1 on the ejection link (flits with ``flit_head`` set)
LINK_CNT_NORTH    15:0     CORRECTED        0            Corrected forward words at the north input
LINK_CNT_NORTH    31:16    REQUESTS         0            Replay requests of the north input
LINK_CNT_EAST     15:0     CORRECTED        0            As LINK_CNT_NORTH, for the east input
LINK_CNT_EAST     31:16    REQUESTS         0            As LINK_CNT_NORTH, for the east input
LINK_CNT_SOUTH    15:0     CORRECTED        0            As LINK_CNT_NORTH, for the south input
LINK_CNT_SOUTH    31:16    REQUESTS         0            As LINK_CNT_NORTH, for the south input
LINK_CNT_WEST     15:0     CORRECTED        0            As LINK_CNT_NORTH, for the west input
LINK_CNT_WEST     31:16    REQUESTS         0            As LINK_CNT_NORTH, for the west input
LINK_STATUS       3:0      FAILED           0            Link failure of each mesh input, bit n for
                                                         direction n
LINK_CTRL         3:0      FAIL_THRESH      8            Replay requests for one sequence number that
                                                         report a failure, 1 to 15. A write of 0 is
                                                         ignored with PSLVERR.
LINK_INJECT       0        ARM              0            Write 1 to flip the next word, clears itself (see
                                                         `Error injection`_)
LINK_INJECT       1        EN_A             0            Flip bit BIT_A
LINK_INJECT       2        EN_B             0            Flip bit BIT_B
LINK_INJECT       5:4      DIR              0            Mesh output: 0 north, 1 east, 2 south, 3 west
LINK_INJECT       16:8     BIT_A            0            First bit index in the forward word
LINK_INJECT       28:20    BIT_B            0            Second bit index in the forward word
================  =======  ===============  ===========  =================================================

The flit counters count head and data flits, and the eight counters wrap at
2^32. A flit in the same cycle as a clearing write can be counted or not.

A CORRECTED count counts every corrected forward word at its input, flit or
idle, whether the receiver accepts it or drops it. A REQUESTS count counts
every replay request of its input, including those repeated after a
timeout. Both saturate at 0xFFFF, and ``CNT_CTRL.CLEAR`` clears them with the
other counters. An uncorrectable word is not counted there but logged (see
`Error log and interrupt`_). The link counts and ``LINK_STATUS`` include
the word that a mesh input takes in cycle t from cycle t + 2 onward.

A write to ``LINK_INJECT`` is ignored with PSLVERR while ARM reads 1, and
when it would store a BIT_A or BIT_B above 313.

Pending changes
---------------

A write to ``CTRL`` or to any address-map register (``TILE_BASE_LO`` to
``ILV_TILES``) is held pending, and ``STATUS.CHANGE_PENDING`` reads 1.
While a change is pending, the request side accepts no new AW or AR, but it
finishes the requests it has already accepted. A request that ``s_axi`` has
taken but the request side has not yet taken is decoded with the values in
force when the request side takes it, and ``STATUS.IDLE`` does not count it.
The pending values apply together in the first cycle after the write's
access phase in which ``STATUS.IDLE`` is 1. From the next cycle they are in
force, the request side accepts AW and AR again, and ``CHANGE_PENDING``
reads 0. A pending register reads back the pending value, and a second write
while pending replaces it. A write whose access phase is in the cycle in
which a change applies does not join it but starts a new pending change.

``STATUS.IDLE`` covers only the requesting side of this tile. A requester
that is idle has nothing in flight anywhere in the fabric.

Regulators
----------

Each regulator is a token bucket in units of 1/256 flit. It gains RATE
units per cycle up to DEPTH flits, and it is charged the data flits of each
packet issued in its direction. A read request is charged the flits its
response will carry. A packet issues only while the bucket holds at least
one whole flit, so the count can go below zero. The bucket
refills to DEPTH when EN goes from 0 to 1. A disabled regulator does not hold
traffic back. Over any T cycles an enabled regulator lets at most
DEPTH + 8 + T * RATE / 256 data flits through.

Performance
===========

The targets are measured in Verilator on the 6x6 mesh with all tiles in
dual-path mode. Each tile memory is ideal. It takes every request and W beat
at once, answers a read 40 tile cycles after its AR handshake and a write 40
tile cycles after its last W beat, and interleaves R data and reorders Bs
across IDs. Every tile clock runs at the mesh frequency, each with a phase
of its own.

=====================  ================================================  ====================
Measurement            Traffic                                           Target
=====================  ================================================  ====================
Zero-load latency      One single-flit read request over h hops, h = 0   At most 3h + 4 cycles,
                       to 10, from injection link to ejection link       both cycles counted
Transpose              Tile (x, y) reads 256-byte blocks from tile       At least 0.22 data
                       (5 - x, 5 - y)                                    flits per cycle at
                                                                         each tile
Uniform random writes  Each tile writes 256-byte blocks to tiles         At least 0.40 flits
                       chosen uniformly, as fast as the mesh accepts     per tile per cycle
=====================  ================================================  ====================

The transpose figure counts the R data flits that reach each tile per cycle,
over a window after a warm-up. The uniform figure counts the request flits (head
and data) that the routers accept on the injection links, averaged over the
tiles.

The tests in the table below measure the figures. Every read and write is
an INCR burst of 16 beats of 16 bytes, which is one aligned 256-byte block,
with all strobes set and AxQOS 0, and RREADY and BREADY stay high. In the
transpose tests tile (x, y) reads blocks of tile (5 - x, 5 - y) with ARID 0,
1, 2 and 3 in turn. In the uniform tests each write goes to one of the other
tiles, chosen uniformly at random, with the AWIDs of the table in turn, and
its W beats are offered without waiting for its AW. A tile has at most the
given number of transactions presented or outstanding on ``s_axi``, from
the AR or AW to the RLAST beat or the B, and presents another one whenever
it is below that number. The warm-up runs from the start of the traffic and
the window follows it, both counted in mesh cycles. The seed is the
simulator seed (``+verilator+seed``), which sets the random choices of the
testbench and the initial values of the flops.

=========================  =========  ===========  =======  =======  ======  =====
Test                       Mode       Outstanding  AXI IDs  Warm-up  Window  Seed
=========================  =========  ===========  =======  =======  ======  =====
``perf_transpose``         dual-path  32 reads     0 to 3   5,000    12,000  23145
``perf_transpose_oe``      odd-even   32 reads     0 to 3   5,000    12,000  65217
``perf_transpose_xy``      XY         32 reads     0 to 3   5,000    12,000  910
``perf_thresh_N``          dual-path  32 reads     0 to 3   2,000    5,000   See below
``target_transpose_6x6``   dual-path  32 reads     0 to 3   2,000    3,000   2727
``perf_uniform``           dual-path  32 writes    0 to 31  5,000    12,000  15703
``perf_uniform_16ids``     dual-path  32 writes    0 to 15  5,000    12,000  64401
``perf_uniform_oe``        odd-even   32 writes    0 to 31  5,000    12,000  22192
``perf_uniform_xy``        XY         32 writes    0 to 31  5,000    12,000  99651
``perf_uniform_xy_16ids``  XY         32 writes    0 to 15  5,000    12,000  42618
``perf_uniform_3x3``       dual-path  32 writes    0 to 31  2,000    4,000   2345
``target_uniform_6x6``     dual-path  32 writes    0 to 31  2,000    3,000   44523
=========================  =========  ===========  =======  =======  ======  =====

``perf_uniform_3x3`` runs on the 3x3 mesh. ``perf_thresh_N`` is
``perf_transpose`` with ``THRESH`` set to N on every node, for N = 0, 4, 8,
10, 12, 14 and 16, with seeds 7341, 95430, 92927, 25640, 65097, 49263 and
94402. The latency tests (``perf_latency`` with seed 37646 and
``target_latency_6x6`` with seed 1386) send one read of a single 16-byte
beat with ARID 1 from tile (0, 0) to each tile in turn, each once the one
before has completed.
