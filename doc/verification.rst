==================
Verification guide
==================

The design is verified against the interface specification, which the
reference model and the tests are written from. Every unit runs in the
top-level testbench. The router, the reorder buffer with the request side,
the clock crossing, the target's write table, the mesh link pair and the
SECDED codes also have testbenches of their own. Proofs in SymbiYosys cover
what simulation reaches least easily, and three Murphi models check the
ordering protocol, the request pipeline and the link retry.

==========================  ==================================================
Check                       Guide
==========================  ==================================================
Top-level tests             Mesh testbench
Router tests                Router testbench
Reorder buffer tests        Reorder buffer and request side
Clock-crossing tests        Clock-crossing testbenches
Target write table tests    Target write table
Link pair tests             Mesh link pair
SECDED code tests           SECDED code testbench
Coverage                    Coverage
Proofs                      Formal proofs
Mutant table                Mutants
Ordering models             Ordering models, Ordering model findings
Gate-level checks           Gate-level checks, Implementation guide
==========================  ==================================================

Continuous integration
======================

CI runs ``.ci/run``, which installs make, python3, ccache and lcov, checks
that every tool is on the path and calls ``make ci``. The simulators and
proof tools that the README lists must be installed beforehand.

``make ci`` runs lint, test, coverage and mutants in turn. Elab and then
formal run one job at a time beside them, and their lines are marked
``elab:`` and ``formal:``. The formal stage runs beside the others because
its longest proof holds one core for most of the stage. Every stage is
timed, and every stage runs even after another fails.

The test stage runs the unit suites beside the top-level ones, with their
lines marked ``unit:``. It builds the unit and 3x3 testbenches with coverage
and the 6x6 testbench without it (``TB_PLAIN_SIZES=6``), so the coverage
stage only reads the data of that run. These settings keep the builds short:

* The testbench C++ is split into files of about 40,000 statements and
  built through ccache.
* The unit testbenches compile their C++ at ``-O0`` (reorder buffer, clock
  crossing), or at ``-O1`` for the per-cycle code only (router), because
  their runs take seconds and their builds minutes.
* The mutant stage builds one copy per suite with every row of the suite
  behind its own plusarg select, so it builds four testbenches however many
  rows the table holds.
* The mesh testbench compiles the router, the reorder buffer and the clock
  crossing once each into a library of its own (``verilator --lib-create``),
  with the checkers bound inside them, and every node reaches them through a
  wrapper with the unit's ports. The libraries do not depend on the mesh
  size, so the 3x3 and 6x6 builds with the same options share them, and the
  tests of one size start while the next size builds. The rest of the
  interface stays in the mesh build, because its probes and the target
  checker count into the testbench package, of which a library keeps its own
  copy that the test never reads. For the same reason the reorder buffer's
  slot probe and the router's allocation probe are left out of a library
  build, and ``make perf`` builds the mesh flat (``TB_LIBRARIES=0``).

A test that fails and is listed in ``dv/known_failures.txt`` is reported as
a known failure and does not fail its stage. The list gives the reason for
each.

Latest run
----------

Commit 10dedfc, which has the link units, ran ``.ci/run`` on an 8-core
machine (``make ci JOBS=8``), and every stage passed in 19 minutes wall and
111 CPU-minutes. Other load on the machine during the run was not recorded.

==========  ==================================================  ========
Stage       What it ran                                         Wall
==========  ==================================================  ========
lint        Verilator ``-Wall`` and slang on the mesh, router   177 s
            and interface file lists
elab        Yosys on a 2x2 ``mar_mesh``                         29 s
test        Router 90 runs, reorder buffer and loopback 41,     781 s
            clock crossing 140, target write table 3, SECDED
            codes 27, link pair 31, and 92 top-level runs (88
            at 3x3, ``random_full_6x6`` and the three 6x6
            targets)
coverage    Line and branch report, cover properties and cover  7 s
            points from the data of the test stage
mutants     30 rows in suite copies, eight tasks at a time      173 s
formal      14 proofs, one at a time beside the other stages    914 s
==========  ==================================================  ========

The test stage reported four known failures: the router's
``merge_fairness_centre``, ``target_transpose_6x6`` and
``target_uniform_6x6``, which miss their targets, and ``link_failure_irq``.
Since that run the link sender and receiver register their words, the
register block, the regulator and the reset synchronizer have changed, and
the top-level set has grown to 104 runs. CI has not been run on those
changes.

``make perf``, ``make gates``, ``make synth``, ``make pnr`` and ``make model``
run outside CI, and the README and the implementation guide name the commit
of each of their figures.

Runs on fewer cores
-------------------

On two cores of an 8-core machine (``taskset -c 0,1 .ci/run``), from a fresh
clone with an empty HOME and compiler cache and beside other jobs, commit
dcb9abe, before the link units, passed in 45.7 minutes wall and 89.1
CPU-minutes: lint 174 s, elab 32 s, test 2,126 s, coverage 5 s, mutants
433 s and formal 1,097 s. The half-hour aim is therefore missed on two
cores. The unit libraries of the mesh testbench cut the CPU time of the 6x6
build from 2,420 s to 1,014 s, measured on commit 96a2f40.

Test results
============

The 140 clock-crossing tests are 86 of the FIFO, 37 of the crossing, the
power-on and ``cdc.basic`` again from random state at seeds 2 to 9 (16), and
one power-on from X in Icarus. They apply backpressure on every output,
one- and two-cycle resets and sweeps of the reset window. The top-level set
runs with the AXI protocol checkers and every bound checker on. The results
table of the README gives the count of each suite.

Read responses without a head flit
----------------------------------

The route checker, the link checker, the cover monitor and the probes read
the router fields in the strobe field of every head flit, and take the
reorder fields of a read response without a head flit from its second flit.
The Mesh testbench guide, section Routes and links, gives these checks and
the limit on a packet's time in the network.

The table gives what the tests of this packet format saw in the release CI
run (``make test`` on commit 12739c5).

=============================  ================================================
Test                           Result
=============================  ================================================
mixed_read_sizes               Every shape on both response VCs. The second flit
                               of a headless packet followed its first in the
                               next cycle 33 times and after a gap 25 times
headless_route_every_hop       225 router hops of headless heads judged, as
                               predicted
split_last_first               13 headless last packets landed first
reset_headless_half_ejected    Each reset met a half-ejected packet at its first
                               attempt
target_store_full_ejection     16 write packets held, 9 request flits ejected
                               while they were
remap_full_table               The 33rd ID and the second request of ID 0
                               injected 10 to 15 cycles after the first landing
path_split                     22 of 22 groups took the other PATH from the
                               group of their direction before them
zero_load_latency_3x3          3h + 4 cycles for 0 to 4 hops
=============================  ================================================

The longest time in the network was 3,971 cycles, in
``tile_reset_lengths_slow``, where requests wait at a target while its tile is
isolated. Section Packet format without head flits gives the ``make perf``
figures of this format.

Age range and target lane order
-------------------------------

``TIME`` counts mesh time in units of 8 cycles, so an age is exact for a
packet that has been in the network fewer than 32,761 cycles, and the route
checker fails a packet that stays that long. Two tests cover the target's
write response order and the stamp of a response whose read was held at the
memory.

==============================  ================================================
Test                            What it checks
==============================  ================================================
lane_order_decerr_and_memory_b  Memory Bs and a generated DECERR leave a
                                response lane of one target in the order they
                                were answered, with the Bs of seven IDs taken
                                in consecutive cycles around the DECERR
slow_memory_read_stamp          The ``TIME`` of a response whose read the memory
                                held for 17,500 cycles, under the rule chosen
                                with ``+TXN_STAMP``
==============================  ================================================

``lane_order_decerr_and_memory_b`` takes the answer cycles given in the
interface specification (section Limits). A B is answered in the cycle after
its handshake on the mesh side of the target's ``m_axi`` B crossing, and a
DECERR in the second cycle after its request head is on the ejection link.
The second figure applies because no other request is in the target when
the DECERR request arrives. The test passes. In 24 of its 32 rounds the
DECERR was queued in its lane with two to five memory Bs. In 12 rounds a B
was answered in the same cycle as the DECERR and left ahead of it, and no
answer left out of order.

Over ``SEED_OFFSET`` 1 to 10, ``tile_reset_lengths_slow`` passed 10 of 10
runs with a 32,768-cycle bound, which the checker has since tightened to
the specification's 32,761. The longest time in the network was 8,826
cycles (offset 10), and three runs went past 4,096 cycles (6,482, 5,424 and
8,826). ``slow_target_network_time``, which is offset 3, passes.


Transaction age
---------------

A response can carry its request's ``TIME`` instead of its own injection
time, so that every arbiter ranks packets by the age of their transaction.
This was built with the source router keeping a response's request stamp
while it is at most 2,048 units old, and measured against the same tree
without it (commit 47fd9aa) with the ``make perf`` tests ``perf_latency``,
``perf_transpose``, ``perf_transpose_oe``, ``perf_transpose_xy``,
``perf_uniform`` and ``perf_uniform_16ids``, run alone through
``dv/tb/run.sh`` with the perf settings.

==============================  ==============  ===============
Measurement                     Own stamp       Request stamp
==============================  ==============  ===============
Transpose, dual-path, lowest    0.147 (21)      0.171 (25)
Transpose, dual-path, mean      0.239           0.206
Transpose, odd-even, lowest     0.153 (21)      0.170 (32)
Transpose, XY, lowest           0.219 (21)      0.231 (23)
Uniform writes, 32 IDs, mean    0.337           0.324
Uniform writes, 16 IDs, mean    0.343           0.327
Zero-load latency               3h + 4          3h + 4
==============================  ==============  ===============

The round trip of the lowest dual-path tile, in mesh cycles (mean):

==============  =======  =========  ===========  ========  =======  ==========
Stamp           Request  Target     Inject wait  Response  Release  Round trip
==============  =======  =========  ===========  ========  =======  ==========
Own (tile 21)   708      419        146          150       39       1,462
Request (25)    776      117        82           229       50       1,253
==============  =======  =========  ===========  ========  =======  ==========

The lowest tile differs between the two runs. With request stamps its wait
for a target read slot fell (entry 354 cycles for tile 21 before, 48 for
tile 25 after), while its request spent longer in the mesh (116 cycles
before, 267 after), and the transpose mean fell. These runs do not show
which arbiter takes the time. The uniform write mean fell too, so the change
was not adopted, and a response keeps its own
injection stamp. Design review row R16-5 records the decision.

Link protection
---------------

The top-level testbench compiles its own ``mar_link_channel`` in place of the
product file, as the RAM models stand in for the macros. It flips one or two
bits of the forward and reverse words of every mesh link at a rate that each
test sets, records every flip, and predicts from the bit positions whether
the receiver sees a corrected or an uncorrectable word. At the default rate
of 0 the links are clean, so the other tests are unchanged. The Mesh
testbench guide, section Link corruption, gives the rules by which the link
counts are compared with that record, and the checks that join the two ends
of each mesh link under the credit invariant of the interface
specification, section Credit invariant.

The link checker and the route checker read each mesh port through the
decoded words and count a flit when a receiver would accept it, so a
replayed or dropped copy is never counted. The link checker matches every
accepted flit with the oldest flit sent on its link and bounds the flits in
flight and the credits owed per VC in every cycle.

The table gives the results of the link tests before the sender and the
receiver registered their words (commits 57413e4 and 86b1924), with
``smoke_rw`` and ``random_dp`` passing on the same build. A corrupted word
is one with one or two bits flipped. ``link_failure_thresh_one``,
``link_failure_later_word`` and the two ``link_log_order`` tests were added
later and have not been run for this table.

==========================  =====================================================
Test                        Result on the integrated design
==========================  =====================================================
link_errors_random_3x3      Pass. 87 corrected and 61 uncorrectable forward words
                            and 145 corrupted reverse words on 24 links. Every
                            count matched, with 61 requests, and 14,707 accepted
                            flits matched their sender
link_errors_mesh_reset      Pass. 18 corrected and 8 uncorrectable forward words
                            after the reset, all counted
link_inject_apb             Pass. Every row of the outcomes table on the four
                            outputs of the centre, idle and under traffic
link_failure_irq            Pass. With the reset threshold the failure showed
                            116 cycles after the first bad word, with the log,
                            ``LINK_FAIL``, ``irq`` and the recovery as
                            specified. With ``FAIL_THRESH`` 1 the log captured
                            the link failure (TYPE 2)
link_capture_order          Pass. In each of the six cases the centre captured
                            the entry first in the capture order, with COUNT 1,
                            3 or 7 and every other log empty
link_errors_random_6x6      Pass in 68 s after a 646 s build. 178 corrected and
                            93 uncorrectable forward words and 307 corrupted
                            reverse words on 120 links. Every count matched,
                            with 93 requests, and 37,186 accepted flits matched
                            their sender
==========================  =====================================================

Seed sweep
----------

The fixed seeds give each test one stimulus. To look for what they miss, the
random and reset tests of the 3x3 set were run with ``SEED_OFFSET`` from 1
to 9 (``SEED_OFFSET=n bash dv/tb/run.sh name``), two tests at a time. The
group of 28 tests is ``random_local``, ``random_dp``, ``random_oe``,
``random_xy``, ``random_slow_tiles``, ``random_fast_tiles``,
``link_errors_random_3x3``, ``link_errors_mesh_reset``,
``both_resets_mid_traffic``, ``mesh_reset_alone``, ``tile_reset_alone``,
``narrow_sparse``, ``burst_kinds``, ``read_interleave_boundaries``,
``slow_memory_read_stamp``, ``isolation_edge``, ``tile_reset_reads``,
``mesh_reset_mid_burst``, ``tile_reset_mid_write``, ``reset_short_pulses``,
``group_reopen_other_lane``, the three regulator tests, the two APB reset
tests, ``error_log`` and ``error_log_severity``.

==========  ==================================================  ====  ======
Offsets     Tests                                               Runs  Failed
==========  ==================================================  ====  ======
1           The group and the four ``tile_reset_lengths`` runs  32    0
2           The whole 3x3 set                                   92    1
3           The group                                           28    1
4 to 8      The group, ``target_lane_turns`` and                150   1
            ``link_capture_order``
3 and 4     ``tile_reset_lengths`` and its ``_slow`` and        6     0
            ``_fast`` runs
9           The whole 3x3 set                                   93    0
==========  ==================================================  ====  ======

No run showed a design fault. Every failure was a check that the case was
reached, which failed because the stimulus did not reach it at that seed.

* ``target_lane_turns`` (offset 2) saw 10 turns between two ready response
  lanes in its 3,000-cycle window, against the 20 it requires. Over offsets
  0 and 2 to 12 the window gave 7 to 52, and 8 of the 11 offsets other than
  0 fell short. The test now keeps its load in steps of 1,000 cycles until
  20 turns are seen, up to 15,000 cycles, and every one of those offsets
  then reached 20 within 7,000 cycles. The target checker also counted turns before
  the power-on reset, from the random initial state, so a test without
  traffic reported 9. It now counts only after the first reset.
* ``reset_short_pulses`` (offset 3) and ``both_resets_mid_traffic`` (offset
  6) found nothing in flight at or toward tile 4 when its reset began,
  because eight transactions per tile had all been answered within the 250
  or 300 cycles before it. Before each of their mid-traffic resets, both
  tests now add a round of random traffic while nothing is in flight, up
  to two more rounds, and both pass at offsets 0, 3 and 6.

The capture order of the error log had no test for several link errors in
one cycle, so ``link_capture_order`` was added (see `Link protection`_). It
passes at offsets 0, 2 to 9, 11 and 12.

Coverage
--------

Line and branch coverage is taken over the router, reorder buffer and
clock-crossing suites and the runs of the 3x3 set, all on coverage
builds, and no file is excluded. The 6x6 runs are built without coverage,
and the data of the target write table testbench is not collected, so
neither adds to the line and branch figures. The cover points are counted over every
top-level run, 6x6 included. The results table of the README gives the line,
branch and cover figures. In the release CI run (commit 12739c5) the
corner-case points were hit as follows.

====================================  ======
Point                                 Hits
====================================  ======
``cc_column_no_split``                11,605
``cc_split_last_first``               23
``cc_group_flip_at_landing``          21
``cc_tile_reset_reads``               405
``cc_narrow_sparse_write``            4,574
``cc_narrow_unaligned_read``          5,549
``fallback_taken``                    7,311
``fallback_refused``                  24,118
``rresp_exokay_beat_at_isolation``    1
====================================  ======

Cover points of the 3x3 set
---------------------------

Before the CI run on commit 86586dc, the 3x3 set without the three
``tile_reset_lengths`` runs was run on a plain build, not a coverage build,
with ``bash dv/tb/run.sh`` and the 48 test names. Its 745 s of test run time
at two tests at a time hit every corner-case point.

* ``cc_group_flip_at_landing`` had 10 hits, 4 in ``group_flip_landing`` and
  6 in ``same_id_read_at_rlast``. Two of the hits in
  ``group_flip_landing`` were accepted in the tile cycle of the last
  handshake, and the same held at seed offsets 1 to 4
  (``SEED_OFFSET=n bash dv/tb/run.sh group_flip_landing``).
* The other corner-case points had ``cc_column_no_split`` 1,217,
  ``cc_split_last_first`` 2, ``cc_tile_reset_reads`` 113,
  ``cc_narrow_sparse_write`` 713 and ``cc_narrow_unaligned_read`` 961 hits.
* ``fallback_taken`` and ``fallback_taken_at_source`` had 15 hits each, all
  at the source router in ``fallback_hotspot``. At the fixed seed that was
  1 of 95 loose two-way hops at THRESH 6, 11 of 107 at THRESH 12 and 3 in
  the drain. At seed offsets 1 to 3 the two phases gave 27 to 35 and 82 to
  85 (``SEED_OFFSET=n bash dv/tb/run.sh fallback_hotspot``).

Mutant table
------------

Every row of the mutant table is a deliberate test bug, a one-line RTL
fault applied to a copy of the repository and never to the product. The
Mutants guide, section Results, gives the outcome of every row in the
release CI run, and section Equivalence proofs the proof of each row that is
not killed.

Row 31 (a group's record written when no group opens) survived once the
remap table grew to 32 entries. The fault overwrites a group in flight only
while every group is taken, which with 32 entries happens only while the
outstanding table is full too, and the loopback tests then saw no response
out of order. The group checker's ``a_group_record_stable`` assertion, which
holds a group's AXI ID, destination, PATH and LANE fixed while the group is
in flight, fired on it in the loopback test ``remap_groups_full`` when it was
added, and the release CI run kills the row in the loopback testbench
(``mar_ni_reqrob_tb``).

Planted group faults
--------------------

``group_flip_landing`` was run against five deliberate test bugs, each
applied to a copy of the request side of commit 7de2a50 and never to the
product, at the fixed seed and at seed offsets 1 and 2. The test uses no
random stimulus, so every seed gave the same result, to the cycle. Before
the check took the cycle in which each burst takes its outstanding entry, it
compared the cycle in which the second burst's head entered the router with
the cycle the group leaves. That head enters 6 cycles after the entry for a
write and 3 for a read, so a group that ended a few cycles early or late
passed.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Fault
     - Check on the router entry
     - Check on the outstanding entry (current)
   * - A read leaves its group at its last landing
     - Fails at read step 8
     - Fails at read step 8, 5 errors
   * - A write leaves its group when its B is queued, before it enters the
       crossing
     - Fails on the bound assertion ``a_wr_group_count`` at the first write
     - The same
   * - A read leaves its group in the cycle its RLAST beat enters the
       crossing
     - Passes
     - Fails at read step 12
   * - Every group leaves one cycle late
     - Passes
     - Fails at write step 10, 2 errors
   * - Every group leaves six cycles late, after the tile's handshake, which
       follows 3 or 4 cycles after the group leaves in this test
     - Fails at read step 18, on a burst accepted at the handshake
     - Fails at write step 10, 12 errors

Another check of ``group_flip_landing``, that a new group does not keep the
LANE of the group before it, was run against two faults in a copy of the
request side of commit c3e5706. In each, the register that alternates the
lane of new groups kept its value, for write groups or for read groups, so
every new group of that direction opened on one lane. At the fixed seed and
at seed offsets 1 and 2 the test failed at step -4 of the sweep concerned,
with the same errors at every seed.

============================  ==============  ============================  ============================
Fault                         First error     New group kept the LANE of    Burst issued after the group
                                              the group before              left not on the other LANE
============================  ==============  ============================  ============================
Write groups on one lane      Write step -4   15                            15
Read groups on one lane       Read step -4    16                            14
============================  ==============  ============================  ============================

AXI rules at the ports
----------------------

The table maps each rule of the interface specification, section AXI
behaviour, that a tile's AXI traffic can see to the top-level tests that
check it. The manager, the memory model and the protocol checkers judge
every test, so the tests named are those that reach the rule on purpose.

=====================================  ================================================
Rule                                   Tests
=====================================  ================================================
R bursts of one ARID in AR order       Every test (the manager matches R by ID), and
                                       ``same_id_read_at_rlast``,
                                       ``split_read_rready_low``,
                                       ``decerr_read_in_group``, ``same_id_two_targets``
Bs of one AWID in AW order             ``same_id_b_order``, ``decerr_then_own_write``,
                                       ``own_write_then_decerr``,
                                       ``same_id_two_targets``
Same-ID stall toward another tile,     ``same_id_two_targets`` (the second tile's memory
seen at ``m_axi``                      takes the request only after the first tile's
                                       memory has answered)
No order between IDs, or between       The model accepts every order the rules allow,
reads and writes                       and ``two_id_same_address`` requires the later
                                       of two writes of two IDs to reach the memory
                                       first at least once
Requests that meet on one address      ``same_id_same_address``, ``two_id_same_address``
                                       and the model in the random tests
One RLAST or one B per split burst,    ``burst_kinds``, ``error_log_severity``,
with the most severe code              ``split_write_b_back_to_back``,
                                       ``split_read_r_back_to_back``
Exclusive access and EXOKAY            ``exclusive_pairs``, ``exclusive_lost``,
                                       ``qos_sideband``, ``isolation_edge``, and for
                                       narrow bursts, bursts up to 128 bytes, SLVERR
                                       and DECERR, ``exclusive_shapes``
DECERR for an unmapped address         ``decerr_then_own_write``,
                                       ``decerr_read_in_group``,
                                       ``address_map_windows``, the random tests, and
                                       split WRAP bursts in ``split_boundary_sweep``
SLVERR, on one piece of a split burst  ``error_log_severity``, ``error_beat_in_packet``,
                                       ``split_write_b_back_to_back``,
                                       ``split_read_r_back_to_back``,
                                       ``same_id_two_targets``
Narrow and unaligned beats, strobes    ``narrow_sparse``, ``burst_kinds``,
                                       ``error_beat_in_packet`` and the memory image
                                       compared at the end of every test
WRAP and INCR bursts across the        ``burst_kinds`` (one start per shape), the random
split boundaries                       tests, and every start beat in
                                       ``split_boundary_sweep``
Outstanding limits                     ``requester_limits``, ``remap_full_table``,
                                       ``target_limits_under_load``,
                                       ``crossing_read_bursts``
QoS priority and side-band fields      ``qos_sideband`` (PRIO from AxQOS and LEVEL, in
                                       the request and the response)
R interleaved only at packet           The protocol checker in every test, and
boundaries                             ``read_interleave_boundaries``
W taken only after its AW              The protocol checker in every test, and
                                       ``mesh_reset_early_w``
=====================================  ================================================

Three rules have no top-level check. The effect of PRIO on arbitration is
checked only in the router testbench. That later requests on a channel wait
behind a request held by the same-ID stall is not checked. An exclusive read that
the memory answers with OKAY is never made, because the memory model
always answers EXOKAY.

Reach checks
------------

The eleven directed tests listed in the Mesh testbench guide, section
Tests, check that their case was reached. Each check was shown to fail
against a deliberate test bug, applied to a plain copy of the testbench of
commit 1ebcb1f and never to the product, that moves the case away. Each bug
was run alone at the test's fixed seed, and the copy with no bug passed. The first-cycle
checks after a reset were run against a bug that offers the access late.

=========================  ===================================  ==============================================
Test                       Deliberate test bug                  Result
=========================  ===================================  ==============================================
stalled_write_responses    BREADY high in every cycle           Fails after three attempts, tile 0 never held
                                                                a B with Bs of its ID waiting behind it
mode_change_mid_burst      CTRL written after both bursts end   Fails after three attempts, no W burst part-way
                                                                with the read in flight
tile_reset_mid_write       Reset after both bursts end          Fails after three attempts, no W burst part-way
mesh_reset_mid_burst       Reset after the write burst ends     Fails after three attempts, no W burst
                                                                part-way on ``s_axi``
target_mode_change         Mode changes after the mesh drains   Fails after three attempts, no group between
                                                                two responses
mesh_reset_alone           Reset after the mesh drains          Fails after three attempts, no transaction in
                                                                flight
tile_reset_alone           Reset after the mesh drains          Fails after three attempts, nothing in flight at
                                                                tile 1
tile_reset_reads           Reset after the mesh drains          Fails after three attempts, no read outstanding
                                                                toward tile 4
same_id_b_order            BREADY raised after 20 cycles        Fails in all six rounds, no B in the crossing
                                                                and BVALID low
same_id_read_at_rlast      Next AR 60 cycles later at every     Fails after three sweeps, no AR in the cycle of
                           offset                               RLAST
split_read_rready_low      RREADY raised after 20 cycles        Fails in all four rounds, no piece answered by
                                                                the memory
tile_reset_alone           AR and AW submitted 10 cycles after  Fails, neither offered in the first tile cycle
                           the reset input is released          after the tile's reset
tile_reset_alone           APB read one mesh cycle late         Fails, no setup phase in the first mesh cycle
                                                                after the tile's reset
mesh_reset_alone           AR submitted one mesh cycle late     Fails on all nine tiles
mesh_reset_alone           APB read and write one mesh cycle    Fails on both tiles
                           late
=========================  ===================================  ==============================================

With their earlier fixed delays, two of these tests did not reach their case
at the fixed seed. ``mesh_reset_mid_burst`` reset the mesh 120 cycles after
the write started, before the target's memory had taken a W beat of it, and
``target_mode_change`` wrote both mode changes before tile 0 had received any
response. Both now wait for their case, as the Mesh testbench guide
describes. On commit 1ebcb1f every one of the eleven passed with its check
at the fixed seed and at seed offsets 1 and 2
(``SEED_OFFSET=n bash dv/tb/run.sh name``), and the release CI run passes
them at the fixed seed.

The AXI rule tests ``same_id_two_targets``, ``exclusive_shapes``,
``split_boundary_sweep`` and ``crossing_read_bursts`` check their case in the
same way. Each was run at its fixed seed against one deliberate test bug, with
the four bugs in one copy of the testbench of commit a99ade5, and the
testbench with no bug passed.

=======================  =====================================  ===============================================
Test                     Deliberate test bug                    Result
=======================  =====================================  ===============================================
same_id_two_targets      Second burst submitted after the       Fails, the second burst accepted while the
                         first has finished                     first was in flight in 0 of 8 pairs
exclusive_shapes         AxLOCK left low                        Fails, RRESP and BRESP OKAY where EXOKAY is
                                                                expected and no locked piece at the memory
split_boundary_sweep     Every WRAP burst started at its        Fails, 0 of 130 WRAP reads off their boundary
                         boundary                               returned whole
crossing_read_bursts     RREADY high                            Fails, 56 reads injected against at most 37,
                                                                35 and 34, and RVALID never waits
=======================  =====================================  ===============================================

Performance
===========

Simulation figures are in mesh cycles, with 40-cycle tile memories, from
the fixed seeds in the test scripts. The Mesh testbench guide, section
Measurements, says how each figure is taken.

The ``make perf`` figures below were measured on commit 7de2a50 unless
another commit is named. The test summaries match those of commit 4ede5a8
(RTL as commit e0ab37f) line for line. The request side's write strobes in
register files, its single isolation register and the target's shared fetch
arbiter therefore changed no rate, link load or round trip. Only the target
checker's count of flits sent while both response lanes could send moved, by
one or two in 4,000 to 9,000.

With ``JOBS=2`` on the shared 8-core machine, beside other builds and a
layout, the two flat testbenches of ``make perf`` built in 1,458 s (2,381 s
CPU, 4.8 GB peak), and the 13 runs took 1,911 s (3,505 s CPU). One of the
6x6 runs reached 4.5 GB, so you should keep them clear of other large jobs.

Link units
----------

On commit 5107c2d, with the link units and clean links, every ``make perf``
test except ``perf_uniform_3x3`` was run through ``dv/tb/run.sh`` on the 6x6
testbench build of ``make test`` (``SKIP_BUILD=1``), two at a time on the
shared 8-core machine. That build keeps the router and the reorder buffer in
libraries and so leaves out their slot and allocation probes. The rates and
the round trip split come from probes that it keeps.

=========================  ==============================================  ========
Test                       Result                                          Run time
=========================  ==============================================  ========
``perf_latency``           3h + 4 for h = 0 to 10                          74 s
``perf_transpose``         0.147 lowest (tile 21), 0.239 mean              585 s
``perf_transpose_oe``      0.153 lowest (tile 21), 0.244 mean              417 s
``perf_transpose_xy``      0.219 lowest (tile 21), 0.279 mean              499 s
``perf_thresh_0``          0.123 lowest (tile 13), 0.240 mean              183 s
``perf_thresh_4``          0.141 lowest (tile 14), 0.226 mean              196 s
``perf_thresh_8``          0.148 lowest (tile 14), 0.236 mean              208 s
``perf_thresh_10``         0.149 lowest (tile 21), 0.239 mean              206 s
``perf_thresh_12``         0.151 lowest (tile 15), 0.243 mean              182 s
``perf_thresh_14``         0.149 lowest (tile 21), 0.240 mean              209 s
``perf_thresh_16``         0.152 lowest (tile 21), 0.240 mean              193 s
``perf_uniform``           0.337 mean, 0.202 lowest (tile 10)              638 s
``perf_uniform_16ids``     0.343 mean, 0.257 lowest (tile 10)              536 s
``perf_uniform_oe``        0.327 mean, 0.142 lowest (tile 28)              367 s
``perf_uniform_xy``        0.408 mean, 0.335 lowest (tile 14)              458 s
``perf_uniform_xy_16ids``  0.396 mean, 0.370 lowest (tile 21)              382 s
=========================  ==============================================  ========

The transpose figures in all three modes and the dual-path uniform means are
those of commit 47fd9aa, before the link units, and the round trip of
tile 21 in ``perf_transpose`` is again 1,462 cycles, of which 354 are spent
waiting for a target read slot. The README gives these figures as the
current ones.

Transpose
---------

Three design changes were made against the missed transpose target, and
``perf_transpose`` (``make perf``) gave these figures after each. The share
counts the two-way loose heads that left their PATH axis. The README gives
the figures of the current tree.

============================================  =======  ===========  =====  =========  ============
Design                                        Commit   Lowest tile  Mean   Off PATH   Busiest link
============================================  =======  ===========  =====  =========  ============
Age arbitration                               ea56df4  0.127 (19)   0.209
Room report, fallback on a floored measure    9c11354  0.112 (13)   0.209  2.5%       0.980
Fallback on free credits below ``THRESH``     0cf3298  0.124 (14)   0.201  39.3%      0.941
============================================  =======  ===========  =====  =========  ============

Age arbitration (injection time in the head, a 5-bit age key in switch and
VC allocation) raised the lowest tile from 0.071 to 0.127. In the room
report each router tells its upstream neighbor the class-1 room of the
output straight ahead, and a loose head that goes on straight takes the
smaller of that and its own room. It did not raise the lowest tile. The
busiest links were then those of columns 2 and 3 across the middle rows, and
few loose heads left their PATH axis, because a measure floored at zero read
zero on both outputs of the column-2 and column-3 routers.

The third change triggers fallback when the preferred output's free class
credits are below ``THRESH`` and judges the other output on the signed
measure (free credits less the flits allocated to the output, not floored).
At (2,2) 458 of 1,210 two-way loose heads then left their PATH axis, against
5 of 243 before, and the busiest link moved to the north link out of (3,2),
with the column-2 links at 0.865 and 0.851. The saturation therefore moved
one column east, as the transpose flow model predicts for any rule that sees
only the router's own outputs (Ordering models, section Transpose flow
model).

Round trip of a read
~~~~~~~~~~~~~~~~~~~~

``make perf`` times every transpose read at the stamps listed in the Mesh
testbench guide (section Measurements) and prints the split per tile, as
mean and 95th percentile. The table below gives the means on commit 7de2a50
for the lowest tile and for a tile near the mean rate, in mesh cycles. Every
tile kept its 128 reorder slots full, so its rate is 128 flits over the slot
trip, from request injection to the last R beat on ``s_axi`` (0.126 and
0.208 by that rule).

=========================================  ================  ================
Segment                                    Tile 14 (2,2)     Tile 23 (5,3)
=========================================  ================  ================
Rate, data flits per cycle                 0.125             0.209
AR to request injection (reorder slots)    699               421
Request injection to target ejection       122               86
Waiting for a target read slot             472               209
Slot to memory AR                          5                 5
Memory AR to last R beat                   56                58
Last R beat back through the crossing      3                 3
Waiting for release in ID and lane order   155               43
Release to the router input                9                 11
Response head through the mesh             152               159
Response ejection to the last R beat       40                42
Slot trip (95th percentile)                1,015 (1,452)     616 (743)
=========================================  ================  ================

The lowest tiles, the requesters of column 2, lose about 60% of the slot
trip at the target, waiting for one of its four read slots and then for
release behind the previous response on the same lane. The memory takes 56
cycles. A read slot is held until the last flit of its response has moved
to the three-flit output queue in front of the router, so these waits are
backpressure from the response network. The target of tile 14 drains at
0.125 flits per cycle, and the response head needs 152 cycles for its two
hops. These responses leave column 3 westward, where the odd-even rules give
one admissible output, so each has exactly one path and a selection rule
can only move other flows off its links. XY mode gives 0.155 lowest and
0.224 mean with the vertical links of columns 2 and 3 at 0.71 or less, and
its lowest tiles still spend 61% of the slot trip at the target. The
measurements therefore point at how the routers share the middle links and
their VCs with these short flows, rather than at the selection rule, the
memory or the sizes of the reorder window and the read table. A larger
window or table would hold a longer queue at the same drain rate, unless it
also changed that share.

Threshold sweep
~~~~~~~~~~~~~~~

The ``perf_thresh_*`` runs of ``make perf`` (Mesh testbench guide, section
Tests) sweep ``THRESH`` in dual-path mode. The table
gives commit 7de2a50.

=============  ============  =====  ========================  ============
THRESH         Lowest tile   Mean   Two-way heads off PATH    Busiest link
=============  ============  =====  ========================  ============
0              0.117 (13)    0.212  0 of 10,272               0.988
4              0.123 (20)    0.199  3,386 of 9,695 (34.9%)    0.949
6 (reset)      0.130 (14)    0.207  3,845 of 9,945 (38.7%)    0.938
8              0.129 (20)    0.205  4,089 of 9,891 (41.3%)    0.944
12             0.122 (20)    0.201  3,848 of 9,617 (40.0%)    0.941
=============  ============  =====  ========================  ============

No threshold reaches the target. Without fallback (0) the mean is highest and
the lowest tile is lowest. From 4 to 12 the lowest tile stays within 0.008,
near the 0.005 by which the 5,000- and 12,000-cycle windows differ at the
reset value, so the sweep gives no reason to change the reset value of 6.
With eight-flit buffers a class holds 16 credits, and the sweep now runs at
0, 4, 8, 10, 12 (the new reset value), 14 and 16 (section VC depth).

VC depth
--------

The VC buffers were first deepened from six to eight flits alone, on a
measurement copy of commit c3e5706 that kept the old packet format, and
measured with the same seeds and windows as ``make perf``. The copy
reproduced the depth-6 figures of ``perf_transpose``, ``perf_uniform`` and
the sweep point at THRESH 6 exactly when built at depth 6, so the
differences below come from the depth alone. Depth 8 raised the uniform mean
and, by a little, the lowest transpose tile, so it was adopted.

======================  ============================  ============================
Run (``make perf``)     Depth 6                       Depth 8
======================  ============================  ============================
``perf_transpose``      0.125 lowest (14), 0.202      0.127 lowest (14), 0.210
``perf_transpose_xy``   0.155 lowest, 0.224           0.152 lowest (14), 0.237
``perf_uniform``        0.319 mean, 0.222 lowest      0.343 mean, 0.249 lowest
``perf_uniform_xy``     0.390 mean                    0.399 mean, 0.371 lowest
THRESH 0                0.117 (13), 0.212             0.125 (15), 0.218
THRESH 4                0.123 (20), 0.199             0.119 (14), 0.206
THRESH 6                0.130 (14), 0.207             0.123 (20), 0.206
THRESH 8                0.129 (20), 0.205             0.123 (20), 0.208
THRESH 10                                             0.124 (14), 0.211
THRESH 12               0.122 (20), 0.201             0.128 (14), 0.216
THRESH 14                                             0.128 (14), 0.215
THRESH 16                                             0.133 (20), 0.216
======================  ============================  ============================

The sweep rows give the lowest tile (with its index) and the mean over
5,000 cycles after 2,000 of warm-up. At depth 8 a busy link keeps about 11
of its 16 class credits free, so thresholds of 8 and below rarely trigger,
and 12 to 16 give the best lowest tile. The differences among 12, 14 and 16
are within the 0.005 to 0.008 by which the measurement windows differ, so
the reset value was set to 12, the lowest threshold that catches a busy
link.

The router step of ``make synth`` gave 45,718 cells at depth 6 and 50,133
at depth 8 (7,663 flop bits against 6,459), with the same 35 register-file
macros and the same worst slack of +147 ps (+219 ps flop to flop against
+174 ps). The input buffer keeps eight rows per VC of its 32-row register
file at both depths, so depth 8 adds no macro.

At depth 8 the round trip of tile 14 moved its wait from release ordering
(155 to 67 cycles) to entering the router (9 to 109 cycles), while the wait
for a target read slot fell only from 472 to 438 cycles.

Packet format without head flits
--------------------------------

Read responses of two or more data flits then lost their head flit, the
remap table grew to 32 groups per direction, and a new group's PATH came
from a count of groups started. The table compares ``make perf`` on commit
54d08e4 with the depth-8 copy of the old format (section VC depth).

======================  ============================  ============================
Run (``make perf``)     Depth 8, old format           New format
======================  ============================  ============================
``perf_transpose``      0.127 lowest (14), 0.210      0.147 lowest (21), 0.241
``perf_transpose_xy``   0.152 lowest (14), 0.237      0.209 lowest (15), 0.278
THRESH 0                0.125 (15), 0.218             0.125 (19), 0.239
THRESH 4                0.119 (14), 0.206             0.146 (14), 0.233
THRESH 8                0.123 (20), 0.208             0.149 (21), 0.239
THRESH 10               0.124 (14), 0.211             0.149 (15), 0.239
THRESH 12               0.128 (14), 0.216             0.149 (14), 0.238
THRESH 14               0.128 (14), 0.215             0.151 (21), 0.239
THRESH 16               0.133 (20), 0.216             0.149 (21), 0.239
======================  ============================  ============================

Dual-path mode still misses 0.22, and XY mode now comes within 5% of it.
From 8 to 16 the threshold moves the lowest tile by 0.002 at most, so the
reset value of 12 stays. The longest time any packet spent in the network
was 490 cycles (``perf_thresh_12``), far below the 4,096 cycles at which
the age of release 1.0 wrapped.

The lowest tiles still lose about half of their slot trip at the target.
The table gives the means of the round trip split for tile 21, the lowest,
and tile 23, near the mean, in mesh cycles.

=========================================  ================  ================
Segment                                    Tile 21 (3,3)     Tile 23 (5,3)
=========================================  ================  ================
AR to request injection (reorder slots)    588               336
Request injection to target ejection       120               122
Waiting for a target read slot             348               59
Slot to memory AR                          5                 5
Memory AR to last R beat                   57                60
Last R beat back through the crossing      3                 3
Waiting for release in ID and lane order   69                14
Release to the router input                73                30
Response head through the mesh             146               160
Response ejection to the last R beat       39                41
Slot trip                                  860               492
=========================================  ================  ================

Reads therefore still wait for one of the target's four read slots while
its memory takes 57 cycles. A copy with eight read slots (``READ_PACKETS``
= 8, commit 2d89947 with the default changed) gave 0.144 lowest (tile 21)
and 0.240 mean in ``perf_transpose`` against 0.147 and 0.241 with four, and
0.338 in ``perf_uniform`` with either. A slot is held until its response has
left for the router, and the response waits for the response network, so
more slots only lengthen the queue at the same drain rate. The target keeps
four slots, which also keeps ``mar_ni_tgt`` at 43,303 cells instead of
49,645 (implementation guide, section Target read slots).

Uniform random writes
---------------------

Before the lane interleaving (commit 9c11354), ``perf_uniform`` gave 0.331
mean and 0.244 at the lowest tile (16). The injection link of a tile was
then busy in 0.89 of cycles in ``make perf`` and a write packet had gaps in
0.63 of them, and commit 8ba8c67 gave the same figures. On the short window
of ``make test`` the busiest link then carried 0.592 flits per cycle.

Two design changes were made against the missed target. The first was the
target's write data store with per-lane response queues. The second fixed
the request side's write data buffer, which sent packets at half rate after
a bank collision. On the 3x3 mesh (``perf_uniform_3x3``) it moved the mean
from 0.469 to 0.501 and the lowest tile from 0.432 to 0.470.

The gaps come from the router's local input, which has no credit while
strict requests wait on their fixed paths, and the request side holds AW in
0.96 of tile cycles behind the packet being split. The mesh links stay well
below one flit per cycle, so the limit is head-of-line blocking of strict
wormhole requests, not link bandwidth. XY mode does better than dual-path
mode on this pattern, so the two paths of dual-path mode do not yet gain on
XY here.

The third change interleaves the two request lanes flit by flit on the
injection link, so a packet whose lane has no credit no longer holds the
link. On commit 9d21bce ``perf_uniform`` gave 0.315 mean and 0.211 lowest in
dual-path mode, 0.391 and 0.334 in XY mode and 0.314 and 0.139 in odd-even
mode. AW waited in 0.965 of cycles (same ID toward another tile 0.51, split
busy 0.46), and the local link refused a request flit for lack of credit in
0.64 of cycles. A tile then keeps about 22 writes in flight, capped by its
16 remap entries and the same-ID stall, over a round trip of about 656
cycles (535 in XY mode), which gives about 0.30 flits per cycle. Class-0
flits wait about 17 cycles per hop beyond the three-cycle hop (12.6 in XY
mode), while the busiest link carries 0.589. On the 3x3 mesh an input with a
ready VC sent nothing while that VC's output was idle in 0.009 of input
cycles, so the switch allocator was left as it is, and strict request heads
waited for their own lane while the other request VC at that output was
free in 0.526 of their waits. The 6x6 counts of the last two are not
available, because the 6x6 build of that commit predates a fix to their
probe.

With read responses of two or more data flits sent without a head flit,
eight-flit VCs and 32 remap groups, ``perf_uniform`` (now over 32 AXI IDs)
gave 0.338 mean and 0.205 lowest on commit 54d08e4, and over 16 IDs
(``perf_uniform_16ids``) the same 0.338 mean with 0.242 lowest. XY mode gave
0.407 over 32 IDs and 0.399 over 16, and odd-even mode 0.329. The remap no
longer limits a tile: a staged AW waited for its ID's group toward another
tile in only 0.007 of cycles. It waited behind the split of the previous
burst in 0.955, because that burst's W beats waited for room in the write
data buffer in 0.395 of cycles, and a write's round trip grew from 599 to
704 cycles with 32 IDs, so the extra writes in flight only lengthened the
queue. The injection link refused a request flit for lack of credit in
0.651 of cycles, and the busiest mesh link carried 0.642 flits per cycle.
