=============
Design review
=============

Each row below is a fault that a review showed with a failing case, with its
severity, the fix in the design or the reason for none, and the test or run
that covers it. Rows DR-1 to DR-15 come from the review of the plan before
any design work, and rows R2-1 onward from the reviews of later changes,
numbered by review. Rows R7-1 and R10-1 were found by top-level tests. Rows
R12-1 to R12-5 come from the review of the change to the packet format, the
VC depth and the remap table, and rows R13-1 to R13-7 from the review of the
specification and shared definitions written for that change. Row R14-1 was
found by a read of the interface RTL before release, and rows R15-1 to R15-3
by a read of the router RTL, a seed sweep of the top-level tests and a check
of the specification against the RTL. Rows R16-1 to R16-5 come from the
review of the corrections after release 1.0 and of link-level ECC with
retry. Rows R17-1 onward come from a review of the specification's
corrections after release 1.0 and of its link protection section, which
worked cases through the text. A test name refers to the top-level testbench
unless the router, reorder buffer, request-side loopback, target write
table, clock-crossing or link-pair testbench is named. A router test is
named by its test task, which runs at two or more nodes.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 30 18

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - Transpose in dual-path mode, with no fallback at the source. The
       column-1 responses on path 1 go east and are then forced north in
       column 3, and column 2 carries 4.5 flows. The middle-row cut links of
       columns 2 and 3 would need more than their full bandwidth at 0.22
       data flits per tile per cycle.
     - High
     - Loose packets can fall back at every router, the source included.
       The budget states the load of each cut link.
     - Top-level ``perf_transpose``, which still misses its target (README,
       section Known issues)
   * - DR-2
     - An exclusive read and its exclusive write get different remapped
       IDs. The memory monitor sees two IDs, answers OKAY and drops the
       write on every retry.
     - High
     - The ``m_axi`` ID is the requester's tile index joined to the AXI ID
       (14 bits), and the AXI ID travels in the head.
     - Top-level ``exclusive_pairs``
   * - DR-3
     - The units count data flits differently. An 8-beat FIXED read of 16
       bytes reserves 8 flits but gets 1, and a 16-beat INCR write of 4
       bytes is 8 flits by one reading and 2 by another.
     - Medium
     - One counting rule for every unit. A FIXED burst has one flit per
       beat, and any other burst one flit per 32-byte word it touches.
     - Top-level ``burst_kinds`` and ``narrow_sparse``, reorder buffer
       ``narrow_fixed_wrap``
   * - DR-4
     - Two same-ID writes to one target. The second B is injected first
       after a credit stall, and the requester returns the Bs out of order.
     - Medium
     - The target injects write responses through a FIFO in the order the
       memory returned them, and the requester releases the Bs of one ID
       in issue order.
     - Top-level ``stalled_write_responses`` and ``same_id_b_order``,
       which check the B order of each ID. Neither checks that the
       target's response injection stalled between the two Bs.
   * - DR-5
     - Two saturating high-priority streams share an output with a
       low-priority read. Priority outranks age, and the read never wins.
     - Medium
     - Arbitration ranks packets by their age since injection, and high
       priority only adds 64 cycles to the age, so an older low-priority
       packet wins (see R3-3). R4-1 later moved the priority bonus onto
       the key.
     - Router ``aging`` and ``aging_long``
   * - DR-6
     - Router stage 1 takes about 3.4 ns, with the congestion compare in
       series with a 10-bit key compare over two arbitration levels.
     - High
     - The congestion flags are registered one cycle ahead, and the
       ranking key is 3 bits wide. R3-3 later widened the key to 5 bits.
     - ``make synth``
   * - DR-7
     - Laying out the whole router or the whole interface needs about
       29 GB and over three hours, on 24 GB machines.
     - High
     - ``make pnr`` lays out the units one by one at full width from one
       config and SDC. The router and the interface are synthesized and
       timed whole.
     - ``make pnr`` and ``make synth``
   * - DR-8
     - A stream of single-flit read responses needs one row write and one
       row read per packet, which is one access per cycle on a one-port
       reorder buffer.
     - Medium
     - Two independent 64x256 banks give 128 slots, and consecutive slots
       alternate banks.
     - Reorder buffer ``stream_16_byte`` and ``stream_32_byte``
   * - DR-9
     - The credit loop takes six cycles when the credit leaves only after
       the flit has left the buffer and is registered twice, so six-flit
       buffers cannot stream one VC.
     - Medium
     - The credit leaves at the switch grant and is added at the end of
       the cycle it arrives, which gives a five-cycle loop.
     - Router ``stream`` and ``stream_single``
   * - DR-10
     - A mode write during a 1 KB read that is split into four packets
       stops issue after the first packet. The entry never completes, the
       interface never goes idle and the change never applies.
     - High
     - A pending change stops only the acceptance of new AW and AR.
       Accepted requests finish.
     - Top-level ``mode_change_mid_burst``, which fails unless the CTRL
       write completes while a 4 KB write has taken some of its W beats and
       not all and a 4 KB read has not returned RLAST, and fails when the
       change never applies
   * - DR-11
     - The requester tile resets during the W beats of a write's second
       packet. The partial packet is never injected and its entry never
       completes, or the next master's beats complete the old packet.
     - High
     - On isolation the request side drops everything not yet injected
       and counts those packets as answered.
     - Top-level ``tile_reset_mid_write``, which resets the tile only while
       an accepted burst has taken some of its 64 W beats and not all, and
       writes in the first cycle after the reset
   * - DR-12
     - After a mesh reset the memory still waits for 12 W beats of an old
       AW, and an old R with a reused ID is taken as new data.
     - High
     - The tile halves keep a record of owed W beats and owed R and B that
       only a tile reset clears. They finish owed W bursts with zero
       strobes, absorb old responses and drop owed ``s_axi`` W beats
       through WLAST.
     - Clock crossing ``cdc.mesh_reset_w_owed``,
       ``cdc.mesh_reset_r_absorbed`` and ``cdc.mesh_reset_s_w_dropped``,
       top-level ``mesh_reset_mid_burst``, which resets the mesh only while
       W bursts are part-way on ``s_axi`` and ``m_axi`` and a read is
       outstanding
   * - DR-13
     - One side of an asynchronous FIFO clears its Gray pointer, so two
       bits change at once. The other side samples a torn value and pops
       an entry that was never pushed.
     - High
     - The other side freezes its half and acknowledges before both
       pointer sets are cleared together.
     - Clock-crossing FIFO steps ``fifo.<ratio>.write_reset_<n>``,
       ``fifo.<ratio>.read_reset_<n>``, ``fifo.<ratio>.long_read_reset``,
       ``fifo.<ratio>.long_write_reset`` and
       ``fifo.<ratio>.overlapping_resets`` at six clock ratios, each with
       the FIFO filled first. The testbench fails a pop of an entry that was
       never pushed.
   * - DR-14
     - A same-ID write to the tile's own aperture is pending at the memory
       when the next write goes to an unmapped address. Its DECERR
       returns first and the Bs leave out of order.
     - Medium
     - A decode error counts as a destination of its own under the same-ID
       stall.
     - Top-level ``own_write_then_decerr`` and ``decerr_then_own_write``
   * - DR-15
     - The target's mode changes between two Bs of one group. The second
       B takes the other path and overtakes the first.
     - Medium
     - The requester's mode travels in the request and is copied into the
       response.
     - Top-level ``target_mode_change``, which writes each change while a
       group of tile 0 has had a response and still waits for an older
       transaction, and checks the order of every response. That group can be
       a read group, so the test does not require two Bs of one group on
       either side of a change
   * - R2-1
     - A mesh reset comes while the tile memory has taken a write's W
       beats but not its AW. AWVALID drops without a handshake, and the
       memory pairs the next AW with the old data.
     - High
     - Each transfer presented on ``m_axi`` is held in a tile-domain
       register until it is accepted, through a mesh reset. W beats start
       only once their AW is presented or accepted, and both count as
       owed.
     - Top-level ``mesh_reset_aw_held``, clock crossing
       ``cdc.mesh_reset_aw_held``
   * - R2-2
     - The congestion measure cannot see a saturated link, because its
       free credits stay high while the downstream router drains it.
       Transpose then cannot reach 0.22.
     - High
     - The measure subtracts the flits already waiting in the router for
       that output, and a packet falls back only when the other output is
       less congested.
     - Router ``fallback_parked`` and ``fallback_parked_other``,
       top-level ``perf_transpose``, which still misses its target (README,
       section Known issues)
   * - R2-3
     - The AXI port reopens while the mesh is still held in reset, because
       the crossing's handshake completes before the reset ends.
     - High
     - The tile half stays frozen until it has seen the cleared pointer
       and, through a synchronizer, the end of the mesh reset. The same
       holds when the tile leaves its own reset first.
     - Top-level ``mesh_reset_hold``, clock crossing
       ``cdc.long_mesh_reset``
   * - R2-4
     - Software drains the fabric but moves only one tile to XY mode, or
       moves the tiles one by one under traffic. XY and odd-even packets
       then share the network and can deadlock.
     - High
     - Every tile is in XY mode or none is. The fabric stays drained until
       every tile's change has applied, which ``STATUS.CHANGE_PENDING``
       shows.
     - Top-level ``address_map_windows`` checks that
       ``STATUS.CHANGE_PENDING`` reads 1 while a change waits, and
       ``registers`` that it clears. The drain rule is a software rule, and
       no test mixes the modes.
   * - R3-1
     - The tile memory holds AWREADY low after it has taken a write's W
       beats, and the mesh alone resets. If the crossing froze its output,
       AWVALID would fall without a handshake and the next AW would be
       paired with the old beats. The same freeze could withdraw RVALID or
       BVALID on ``s_axi`` while READY is low.
     - High
     - Every transfer presented on an AXI port stays valid with a stable
       payload until it is accepted, through a reset of the other domain.
       W is never presented ahead of its AW, and owed beats count from
       the presentation of the AW.
     - Clock crossing ``cdc.mesh_reset_aw_held`` and
       ``cdc.mesh_reset_valid_held``, both under the bound AXI checks for
       stable payload, no withdrawn VALID and W after its AW. Top-level
       ``mesh_reset_rvalid_held``
   * - R3-2
     - A two-cycle tile reset ends before the acknowledgement arrives, and
       an AR taken in the tile's first cycle after the reset is erased by
       the later pointer clear. A short mesh reset leaves the read pointer
       where it was and pops old entries again before the clear.
     - High
     - The side that was reset keeps its ports closed after its reset
       until it has the acknowledgement and sees the other side's cleared
       pointer. The interface specification states the window in which
       the other side can still accept, and what happens to such a
       transfer.
     - Clock crossing ``cdc.short_mesh_reset_1``,
       ``cdc.short_mesh_reset_2``, ``cdc.short_tile_reset_1``,
       ``cdc.short_tile_reset_2`` and the sweeps
       ``cdc.window_mesh_reset.<channel>`` and
       ``cdc.window_tile_reset.<channel>``, top-level
       ``reset_short_pulses``
   * - R3-3
     - Age counted as hops travelled ranks a local injection at a
       saturated merge last every time, so its ordering group never
       drains and its tile stops. Age counted as a 4-bit wait at one
       input saturates at the first congested hop, and arbitration falls
       back to round robin.
     - High
     - The age is the number of mesh cycles since injection, from the
       TIME field that the source router writes. It is bucketed into a
       5-bit key that keeps rising up to 49,152 cycles, high priority adds
       64 cycles, and each key is registered a cycle ahead. The VC
       allocator uses the same key. R4-1 later replaced the 64 cycles
       with a bonus of two keys.
     - Router ``local_injection``, ``merge_fairness``, ``aging`` and
       ``aging_long``, top-level ``perf_transpose`` lowest-tile rate
   * - R3-4
     - The loose cells of the routing table still named free credits and
       an absolute threshold, while the selection rule subtracts waiting
       flits and compares the two outputs. A design built from the table
       passes every check and loses the transpose margin.
     - Medium
     - The table and the rule name one measure and one comparison. The
       measure is floored at 0, and a threshold of 0 disables fallback.
       Row R8-4 later changed the trigger and the comparison.
     - Router ``fallback_saturated``, ``fallback_dp``,
       ``fallback_parked`` and ``fallback_parked_other``
   * - R3-5
     - With one response queue per lane, lane 0's write response queue is
       full during a credit stall on lane 0. The memory presents a lane-0
       B, BREADY drops, and the lane-1 Bs behind it wait.
     - Medium
     - A write reserves its place in its lane's response queue when the
       target accepts its request, as a read reserves its packet space. A
       lane holds at most three of the four read packets. BREADY and
       RREADY stay high, and the target injects from whichever lane has a
       credit.
     - Top-level ``response_lane_stall``
   * - R4-1
     - The QoS bonus is added to the age before bucketing, and above an
       age of 128 a bucket spans more than 64 cycles. A PRIO 1 head of age
       959 then gets the same key as a PRIO 0 head of age 959, and a PRIO
       1 head of age 1,000 ties a PRIO 0 head of age 1,500. At a saturated
       merge where both flows wait about 300 cycles, priority has no
       effect.
     - Medium
     - Fixed. The bonus is added to the key after bucketing (two keys,
       one octave of age), saturating at key 31, and the specification
       states the rule as a key comparison. The PRIO 1 head of age 1,000
       now has key 21 and wins against the PRIO 0 head of age 1,500 (key
       20). Starvation freedom holds, because a waiting key keeps rising
       and equal keys fall to round robin.
     - Router ``aging_prio_old``, ``aging`` and ``aging_long``
   * - R4-2
     - Reads of ID 1 (32 bytes) to a slow tile alternate with reads of
       ID 2 (224 bytes), 16 of each. Each read took a contiguous run of
       slots, so ID 1 holds every eighth slot. Once ID 2 has been read
       out, 112 slots are free, but no run of eight is, and a 256-byte read
       of ID 3 waits for ID 1's tile, with every read behind it on AR.
     - Medium
     - Each bank keeps a list of its free slots. A packet takes any free
       slots from the two banks in turn and links them in a per-slot table,
       and each slot is returned as read-out passes it.
     - Reorder buffer ``fragmented_free_slots``, with ID 1 held for 2,000
       cycles and ID 3 bound to issue within 8 cycles
   * - R4-3
     - A master offers W beats 1 to 3 of a four-beat burst ahead of its
       AW, and the tile half takes them, because WREADY followed only the
       room in the W FIFO. The mesh alone resets before the AW is taken.
       No burst is owed, since the count moves only on an accepted AW or
       WLAST, so the port reopens without dropping. The AW is then paired
       with beat 4 and three beats of the next burst, and every later
       burst is written at shifted addresses.
     - High
     - ``s_axi_wready`` stays low until the burst's AW has been accepted,
       in that cycle or earlier, so W is taken only while an accepted AW
       still owes beats. AXI lets a subordinate wait for AW before W, and
       AW never waits for W. The interface specification states the rule
       under the subordinate port and in the reset window table.
     - Clock crossing ``cdc.mesh_reset_s_w_early``, top-level
       ``mesh_reset_early_w``
   * - R4-4
     - The tile reset input reaches two synchronizers, one per clock. With
       a slow tile clock, a pulse one tile cycle long spans a single tile
       edge, which can fall on the pulse edge and miss it, while the mesh
       side still samples the pulse and isolates the tile. The tile half
       never resets and never freezes, so the isolation never ends and
       ``s_axi`` stays closed until the next reset.
     - High
     - The interface specification sets the minimum for a reset of one
       domain alone at two rising edges of that domain's clock, or one
       cycle for an input driven from that clock, and explains why. The
       design is unchanged.
     - Clock crossing ``cdc.short_tile_reset_1`` and
       ``cdc.short_tile_reset_2`` (pulses driven from the tile clock),
       top-level ``reset_short_pulses`` (tile pulses of two and three
       edges). No test pulses a reset below the minimum.
   * - R4-5
     - The target's write table registers a B taken from the crossing in
       the cycle before the tile is isolated. The match is gated by the
       isolation, so the registered B is dropped and its write is answered
       SLVERR, although the memory returned OKAY and the reset window table
       says a response passed before isolation is passed on. The last R
       beat of a read can be dropped the same way.
     - Low
     - Fixed. The target's write and read tables match a registered B or R
       beat whatever the isolation, and a matched B or last R beat takes
       precedence over the SLVERR that isolation gives the entry.
     - Top-level ``isolation_edge``, which sweeps the target's reset until a
       B or a last R beat is registered in the cycle isolation rises, and
       checks that the response carries the memory's RESP. It fails on the
       design before the fix.
   * - R5-1
     - Dual-path, ``THRESH`` 6, a loose PATH 0 read response at (2,1) from
       (2,1) to (3,4). North has a local measure of 3, so Y measures 3. East
       has a local measure of 12, but the report of (3,1) for its east
       output is 2, so X measures 2 and the packet stays on the congested
       column-2 link, although it turns north at (3,1) and never uses that
       east output.
     - Medium
     - A report counts toward the measure of an output only when the
       packet has two or more hops left on that output's axis, and the
       local measure alone counts otherwise. The route unit registers the
       class-1 flags of every output pair in four variants, with and without
       each report.
       Each input VC registers two straight-ahead bits with its front flit,
       and they pick the variant.
     - Router ``fallback_straight_even`` and ``fallback_straight_edge``
       (turning heads ignore the report on either axis, straight heads take
       it into account)
   * - R5-2
     - The requirements ask for fallback when downstream free credits drop
       below a threshold. The Selection section described the measure as a
       combination of local and neighbor counts, and did not say that both
       are free credits downstream or why two buffers are counted.
     - Low
     - The Selection section states that the measure counts free credits in
       the next router's input buffer and in the one after it, because a
       link two hops on saturates before the next buffer fills.
       Row R8-4 later changed the trigger to the free credits alone.
     - Router ``fallback_remote`` and ``fallback_remote_local``
   * - R5-3
     - The Selection section placed the report of output o on the link that
       enters the router from the neighbor behind o. It is the reverse wire
       of the link that leaves through o, driven by the neighbor at the far
       end of o. The Link signals section also said that a link at the mesh
       edge has no sender.
     - Medium
     - Both sections corrected. An output at the mesh edge has no neighbor
       and reads its report as 12, and the report a router sends for its
       own edge output is always 12. At the depth of R12-4 both read 16.
     - Router ``congestion_report_centre`` and
       ``congestion_report_corner``, and the link checker's report bounds
       in the top-level set
   * - R5-4
     - The router constraints matched the link ports with
       ``{s_flit_* m_credit_*}`` and ``{m_flit_* s_credit_*}``, so
       ``m_congestion`` got the unit budget instead of the link budget and
       ``s_congestion`` was not held to the send budget.
     - Medium
     - ``m_congestion*`` and ``s_congestion*`` added to the link globs of
       the router constraints.
     - Router synthesis (``syn/synth.sh mar_router rtl/router.f
       syn/mar_router.sdc``)
   * - R5-5
     - Every class-0 packet (requests and write responses) is strict, so
       the class-0 half of the 8-bit report never affected a choice and
       cost four wires and four flops per link.
     - Low
     - The ``congestion`` wire carries the class-1 local measure only, in
       4 bits (5 bits at the depth of R12-4). Class-0 selection uses the
       local measure.
     - Router ``congestion_report_centre`` and
       ``congestion_report_corner``, ``make lint``, ``make elab`` and the
       3x3 top-level set
   * - R6-1
     - After the router's flit buffers moved onto register-file macros, the
       gate-level flow had no model for the macro, and its own router
       synthesis rule left out the macro define, so it mapped the
       behavioural model to 46,080 flops. The Icarus start from X could no
       longer run on the shipped router.
     - Medium
     - The gate-level rule synthesizes the router as ``make synth`` does,
       and the gate-level script builds a corrected copy of the macro's
       model (stored word under its mask, unknown read data without a read
       enable).
     - ``make gates``
   * - R6-2
     - The register file's simulation model held its read data in a cycle
       without a read, where the macro drives it unknown. Nothing reads the
       data in such a cycle today (the crossbar selects it only after a
       grant), but a later reader relying on the hold would pass in
       simulation and fail in silicon.
     - Low
     - The model drives its read data unknown after a cycle without a
       read.
     - Router testbench and the 3x3 top-level set, which run with unknown
       values randomized
   * - R7-1
     - The centre tile of the 3x3 mesh is reset for one tile cycle at a
       tile clock ratio of 1.7 while the other eight tiles each keep four
       reads and writes queued toward it. The isolation ended only when the
       whole interface was idle, and the target never was, because every
       new request to the isolated tile was taken and answered with SLVERR.
       ``STATUS.ISOLATED`` still read 1 about 14,000 mesh cycles later, and
       later requests got SLVERR until the load stopped.
     - High
     - The isolation now waits for the request side to be idle and for the
       target to hold no request that still owes something to the memory
       (a read or write entry waiting for its response, a queued AR or AW,
       or a write packet taken into the write store, whole or still
       arriving). The target registers this flag and sets it only while
       the tile is isolated, when no new work for the memory is taken.
       SLVERR responses formed during the isolation can still be sent
       after it ends.
     - Top-level ``tile_reset_lengths``, ``tile_reset_lengths_slow`` and
       ``tile_reset_lengths_fast``, and the target checker's
       ``a_memory_clear_holds``
   * - R7-2
     - An exclusive INCR read of two 16-byte beats from the start of a
       window waits at the memory of a tile whose reset input is asserted.
       The memory returns beat 0 with EXOKAY, and the target's read table
       registers it in the first cycle of isolation, while the entry still
       waits for the memory. The isolation sets the entry's RESP to SLVERR,
       but in the same cycle the beat raises RESP from OKAY to EXOKAY, and
       that later assignment wins. The entry is done with EXOKAY although
       beat 0 never closed its word, so the response packet carries a data
       flit read from a RAM row that this read did not write. The requester
       returns EXOKAY with stale data on both beats, where SLVERR with zero
       data is expected. The fault is older than the change, which leaves
       these lines as they were.
     - Medium
     - Fixed. The read table forms the next RESP of an entry in one place.
       It is the most severe of the entry's RESP, the RESP of a beat matched
       in that cycle and, when the isolation cuts the entry off, SLVERR, so
       a DECERR stays DECERR and a last beat still completes its read with
       its own RESP as in R4-5. The write table has no such case, because a
       B is the whole response of its write and takes precedence over the
       isolation as R4-5 asks. The request side's B merge and the reorder
       buffer take one RESP per landing packet, with no second assignment
       in the same cycle.
     - Top-level ``isolation_edge``, whose third pass sweeps the reset
       under an exclusive two-beat read until beat 0 (EXOKAY) is matched in
       the first cycle of isolation (cover point
       ``rresp_exokay_beat_at_isolation``), and checks SLVERR with zero
       data on both beats. It fails when no step reaches the case. The
       target checker's ``a_read_cut_slverr`` checks the RESP of every
       entry cut off by isolation, and both fail on a copy of the RTL with
       the old lines.
   * - R7-3
     - A write head from another tile reaches the target's ejection buffer
       in the last cycle of isolation, or waits there during the isolation
       because the response queue of its lane is fully reserved by SLVERR
       responses held back by a credit stall. The isolation ends, the target
       takes the head in a later cycle, and the write goes to the memory and
       returns OKAY. The new text of the interface specification under
       Tile reset alone says that requests that arrive during the isolation
       never reach the memory and are answered with SLVERR, so a model
       written from it expects SLVERR for this write and reports the OKAY
       as an error.
     - Medium
     - The specification states under Isolated tiles, to which Tile reset
       alone points, that the target decides when it takes a request head
       from the ejection buffer. A head taken while the tile is isolated is
       answered with SLVERR without a memory access, and a head taken after
       the isolation ends is served normally. A request that reaches the
       tile near the end of the isolation, or waits there across it, can
       therefore get either outcome.
     - Top-level ``tile_reset_lengths``, ``tile_reset_lengths_slow`` and
       ``tile_reset_lengths_fast``, whose model accepts SLVERR or the
       memory's response for a transaction that overlaps the isolation
       window
   * - R7-4
     - A copy of the target whose ``memory_clear`` flag never rises, which
       is the fault R7-1 removes, passes every assertion, because
       ``a_memory_clear_holds`` checks only that a raised flag means nothing
       is owed to the memory. The tests that measure the end of the
       isolation under load were known failures at the time, so their
       failure did not fail CI.
     - Medium
     - The target checker's ``a_memory_clear_rises`` asserts the converse.
       The flag must be set within two cycles after one in which the tile
       is isolated and the read and write tables, the AR and AW queues and
       the write store's packet queue hold nothing for the memory. A copy
       of the RTL with the flag tied to 0 fails it in ``tile_reset_reads``.
       The two testbench faults that these tests then exposed are fixed
       (verification guide, section Testbench faults found by short
       resets), and the three tests are no longer known failures.
     - Target checker ``a_memory_clear_rises``, top-level
       ``tile_reset_lengths``, ``tile_reset_lengths_slow`` and
       ``tile_reset_lengths_fast``
   * - R8-1
     - At (2,2) with north saturated, the tail on VC0 leaves while a head
       300 cycles old on the south input and one 20 cycles old on the east
       input both ask for VC0. A round-robin VC allocator gives VC0 to the
       young head, and the old head's switch grant is thrown away every time
       a tail leaves.
     - High
     - The VC allocator ranks the heads asking for one output VC by the
       same age key as the switch allocator, QoS bonus included, with round
       robin only on ties. The RTL already did so.
     - Router ``aging_prio_old`` and ``vca_oldest_first``, proof
       ``vca_fair``
   * - R8-2
     - (3,2) sends two nine-flit responses H1 and H2 that must go north at
       (2,2), then P that goes west. H1's tail leaves (3,2), which
       reallocates VC0 while six H1 flits still wait in (2,2)'s east input.
       A rule that only avoids the last free VC sees two free VCs and lets H2
       take VC1, so both class-1 VCs of that input hold north-bound packets
       and P waits behind them.
     - High
     - Not fixed. A rule was built in which a loose class-1 head whose
       every admissible output at the next router is flagged busy takes an
       output VC only while the other class-1 VC there stays clean
       (unallocated, all credits back), for at most 64 cycles of waiting.
       It passed the router testbench, the router proofs and the 3x3 set,
       but it lowered the transpose on the short window of ``make test``
       from 0.123 to 0.096 at the lowest tile and from 0.202 to 0.170 mean,
       because bound heads wait out the 64 cycles when neither VC of a
       loaded output is ever clean. The rule was left out.
     - None, the rule is not in the design
   * - R8-3
     - Two Bs of one split write (SLVERR, then OKAY) arrive in consecutive
       cycles. With the entry's answered count and response in a register
       file read a cycle late, the second read misses the first write, so
       the count never completes or the SLVERR is lost. The same holds for
       the R beats of one burst updating a fill pointer, and for an R beat
       and a B that want the target's one read port in one cycle.
     - High
     - Only fields written once and read by index moved into register
       files. Counts, fill state and the worst response stay in flops, and
       the target's read and write tables use separate register files.
       Checker assertions forbid reading a row in the cycle it is written.
     - Reorder buffer ``write_slverr_then_okay_back_to_back``,
       ``write_okay_then_slverr_back_to_back`` and
       ``burst_beats_back_to_back``, loopback ``split_write_b_back_to_back``,
       top-level ``split_write_b_back_to_back``,
       ``split_read_r_back_to_back`` and ``target_r_and_b_same_edge``
   * - R8-4
     - With fallback triggered on the signed measure, a threshold of 0 still
       falls back (a north measure of -4 is below 0). At 10 free credits, 4
       waiting flits and a threshold of 8 it falls back where the
       requirements' test (free credits below the threshold) says not.
     - Medium
     - Fallback triggers when the preferred output's free credits in the
       class are below ``THRESH``. The signed measure (free credits less
       waiting flits, not floored) only judges that the other output is
       better. The VC rule of R8-2 uses its own fixed test.
     - Router ``no_fallback_at_threshold_zero``,
       ``fallback_below_threshold_eight`` and
       ``fallback_below_threshold_twelve``, top-level
       ``thresh_zero_no_fallback``
   * - R8-5
     - Fallback at (2,y) sends column 2's PATH 0 halves east, onto column
       3's cut links, which then saturate in their turn. The parity split of
       strict requests puts the column-2 vertical cut links at 3.94 flits
       per unit of per-tile rate, so the dual-path bound is 0.254, not
       0.267 as first budgeted.
     - High
     - Budget corrected. The transpose flow model (``make model``) compares
       selection rules. It finds that no rule that sees only the router's
       own outputs reaches 0.22 at every tile, one hop of flags from the
       neighbor reaches about 0.22 with no margin, and congestion along
       the whole remaining route reaches 0.240.
     - ``model/transpose_flow.py``, the link load table of ``make perf``
   * - R9-1
     - A first build of the R8-2 rule computed the busy test inside stage 1.
       ``make synth`` of the router at 2.353 ns gave -247 ps with 1,030
       failing endpoints, from an input VC's front register through the
       onward set and busy compare into the VC allocator, the switch
       allocator and back into an input.
     - Medium
     - The bound bits were then registered a cycle ahead per input VC, one
       for each axis, and the VC allocator worked out its lane and request
       for every output ahead of the route. That build met the clock (+252
       ps flop to flop, 51,228 cells), but the rule was left out for the
       throughput reason given under R8-2.
     - ``make synth`` router timing
   * - R9-2
     - With the request lanes interleaved, the write data buffer holds 32
       flits per lane. With the injection link held, 12 writes of 16 beats
       with distinct IDs put 128 W beats (2 KB) into one tile, while the
       Limits table gave 1 KB per tile.
     - Medium
     - The Limits table gives 1 KB per request lane.
     - None, the fix is in the specification
   * - R9-3
     - Interleaving doubles the request side's strobe flops, look-ahead
       registers and packet queues. ``mar_ni_req_pack`` grows from 14,213 to
       26,847 cells and the request side from 53,419 to 67,127, before the
       outstanding tables moved to register files.
     - Medium
     - The write strobes moved into two 32x46 register files, one beside
       each write data bank. A strobe is written when its flit is stored and
       read with the bank, so it reaches the look-ahead registers in the same
       cycle as before. A lane reads only while it holds a stored flit and
       stores only while it has room, so no strobe row is read in the cycle
       it is written. The packet records stay in flops, because the next head
       is formed from them in the cycle it is sent and they are written in
       the same cycle as the packet's last strobes. Synthesized alone,
       ``mar_ni_req`` fell from 54,004 to 44,155 cells and still meets
       2.353 ns (implementation guide, section Cells per unit).
     - Request-side loopback testbench (``back_to_back_accept`` with 64 W
       beats in 64 cycles, ``lane_stall_passing``) with the bound assertion
       that no strobe row is read as it is written, the 3x3 set
       (``narrow_sparse``), synthesis of ``mar_ni_req`` alone
   * - R9-4
     - The specification gave a new group's PATH as bit 0 of its first
       packet's PKT_NUM. The RTL takes the parity of the destination's packet
       count when the group is admitted, and the next group can be admitted
       before the previous packet toward that destination issues. Four reads
       with IDs 1 to 4 from (0,0) to tile 7 get PKT_NUM 0 to 3 and PATH 0,
       0, 1, 0.
     - Medium
     - A new group now takes PATH from a count of groups started toward its
       destination in its direction, which advances at each group start,
       so groups started back to back split whatever their packets do.
     - Request-side loopback ``group_path_split``, top-level ``path_split``
   * - R9-5
     - The Path and lane section still said that LANE alternates between
       group starts, while the RTL takes the lane with the shorter queue and
       its turn changes at every group start, whichever rule chose it.
     - Low
     - The section states both rules as the RTL keeps them.
     - Top-level ``group_lane_reopen``
   * - R9-6
     - Several documents still described the old fallback rule (a measure
       floored at 0 and compared with ``THRESH``), and the design review had
       no rows for R8-1 to R8-5.
     - Low
     - Rows R3-4 and R5-2 point to R8-4, the rows above are added, and the
       guides describe the trigger on free credits.
     - None, the fix is in the documents
   * - R10-1
     - Tile 0 offers 40 single-beat reads over two IDs with RREADY held low.
       The specification allowed 32 outstanding reads, with a transaction in
       its group until its RLAST handshake on ``s_axi``. All 40 were
       injected, and with 20 IDs all 20 were injected against 16 IDs in
       flight. The table entry and the group are freed when the RLAST beat
       or B enters the clock crossing toward the tile, whose FIFO of eight
       and output register hold nine more finished responses.
     - Medium
     - The specification is corrected, not the RTL, because freeing at the
       tile handshake would need a return path across the crossing and
       would lengthen every round trip. The limits apply to the tables, a
       transaction leaves its group when its last response enters the
       crossing, and the same-ID stall is released then. Up to 41
       transactions and 25 IDs per direction can be injected and
       unanswered.
     - Top-level ``requester_limits``
   * - R11-1
     - The specification said a transaction joins its group when its first
       packet issues, while the RTL decides the group when the transaction
       takes its outstanding entry, one cycle or more earlier. Against five
       deliberate test bugs applied to copies, ``group_flip_landing`` then
       missed a read group that ends in the cycle its RLAST beat enters the
       crossing and groups that end one cycle late, because it timed the
       second burst by its head at the router, 3 to 6 cycles after the
       entry.
     - Medium
     - The specification now states the entry as the start. The test times
       each burst by its entry, through the crossing probe, and fails on all
       five bugs (verification guide, section Planted group faults).
     - Top-level ``group_flip_landing``
   * - R11-2
     - The first read piece is now cut when the AR is accepted. The admission
       net, which follows the send decision and so the link credits, also
       enables the 124 new piece flops of the head and spare slots, and the
       write head's record still follows the write lane choice built from
       the credits, so the send decision is not yet a bare select for the
       write head. The new assertion ``a_ar_first_piece`` compares the
       staged piece with the same split module, so a fault in the split
       itself is not seen by it, and PKT_NUM is checked only for steps of 1
       to 64 in the loopback testbench.
     - Low
     - None yet. The layout of ``mar_ni_req`` with this RTL reached +75 ps
       after global routing (README, section Results). Loading the spare
       slot without the pop term, forming the write head per lane, and an
       exact PKT_NUM reference are listed as later work.
     - Review only
   * - R12-1
     - Read A (one data flit, with its head flit) and read B (two data flits,
       no head flit) both reach the reorder buffer as a head and then a
       tail on class 1. Nothing in the router fields says whether the first
       flit's data field is a header or data, so B's data is read as a tag
       and written into another transaction's slots.
     - High
     - The router fields carry a HEADER bit, set when the data field of the
       flit holds a header.
     - Reorder buffer ``headless_back_to_back``, ``headless_gaps``,
       ``headless_packet_alternate``, ``split_last_first_headless`` and
       ``headless_rate``, top-level ``mixed_read_sizes``
   * - R12-2
     - A response from (1,0) to (4,2) without a head flit carries no source.
       Router (1,0) must give (2,0) the set {E}. A router that assumes
       c.x = s.x gives {N, E}, and north at (2,0) is an east-to-north turn
       in an even column. The route checker cannot recompute the set either.
     - High
     - The source column is a router field.
     - Router ``headless_source_column``, route checker on every hop
       (top-level ``headless_route_every_hop``)
   * - R12-3
     - Credit counters count to 8 while the interface keeps six-flit
       ejection buffers. A 9-flit write packet ejects into a full write
       store, and flits 6 and 7 reach a full buffer and are lost.
     - High
     - Every output's counters reset to the depth of the buffer behind it,
       and the interface's ejection buffers take the router's depth from
       one shared definition.
     - Link and local-port credit checkers (``mar_link_checker`` and
       ``mar_ni_port_checker``) at depth 8, top-level
       ``target_store_full_ejection``
   * - R12-4
     - At depth 8 a link that is busy every cycle keeps 11 of its 16 class
       credits free, so a threshold of 8 never flags it, fallback stops,
       and the depth-8 build would be judged with selection switched off.
     - High
     - The depth-8 copy was measured over a THRESH sweep to 16, and the
       reset THRESH is set for the depth built.
     - ``make perf`` THRESH sweep at both depths (verification guide,
       section VC depth)
   * - R12-5
     - The budget gave the flit buffers as 34,560 flop bits, so depth 8
       would cost about 30,000 cells per router.
     - Low
     - The buffers are 32-row register files with eight rows per VC, so
       depth 8 adds no macro. The depth comparison reports cell counts.
     - ``make synth`` router cells at both depths (verification guide,
       section VC depth)
   * - R13-1
     - A memory holds AWREADY low for 5,000 mesh cycles while another tile
       streams writes to it. The 17th packet waits in the network for more
       than 4,096 cycles, and its 12-bit age wraps, so it ranks below
       packets injected after it.
     - Medium
     - TIME counts in units of 8 mesh cycles against a 15-bit time in
       every router, so an age wraps only after 32,767 cycles. The
       specification states that bound, that the arbitration order among
       packets held longer is free, and that the key rises again, so no
       packet waits forever. Every top-level test reports the longest time
       a packet spent in the network.
     - Router ``age_key_table`` and top-level
       ``slow_target_network_time``
   * - R13-2
     - The arbitration section still gave the largest age key as 31, for
       ages up to 65,535.
     - Low
     - With 12-bit ages the largest age key is 23, and 25 with PRIO. The
       section is corrected. With the 15-bit ages of row R13-1 it is 29,
       and 31 with PRIO.
     - Router ``age_key_table``, which checks the key of every TIME at
       20 router times with and without PRIO
   * - R13-3
     - With 32 remap entries, 50 single-beat reads on 50 ARIDs with RREADY
       held low inject 41 transactions, but the Limits table still gave 25
       for one transaction per ID.
     - Medium
     - The table gives 41 for any number of IDs.
     - Top-level ``requester_limits``
   * - R13-4
     - The packet counters counted "heads", and a read response of two or
       more data flits has no head flit in the old sense, so a model could
       count four 256-byte reads as no packets.
     - Low
     - A packet counter counts flits with ``flit_head`` set, one per packet.
     - Top-level ``counters``
   * - R13-5
     - THRESH said that a write above 16 stores 16, but a write of 0x20
       stores 0, because only bits 4:0 are compared.
     - Low
     - The register table states that bits 31:5 are ignored and that a
       field value above 16 stores 16.
     - Top-level ``registers`` (writes of 0x1F and 17 against the model).
       No test writes bits above bit 4
   * - R13-6
     - With one group count per destination shared by reads and writes, a
       copy loop within tile 7 that starts a read group and then a write
       group each time gives every read PATH 0 and every write PATH 1, so
       its writes never split. An AR and an AW that start groups in one
       cycle also need a rule for the order.
     - Low
     - One count per destination and direction, because a group never holds
       both reads and writes.
     - Request-side loopback ``group_path_split``, top-level ``path_split``
   * - R13-7
     - Testbench checks still took a new group's PATH as bit 0 of its
       PKT_NUM and compared PKT_NUM modulo 256.
     - Medium
     - The checks follow the per-direction group count and compare PKT_NUM
       modulo 64.
     - Top-level ``group_flip``, ``group_flip_landing`` and
       ``path_split``, loopback ``group_path_split``
   * - R14-1
     - Four writes wait on one response lane of a target. Slot 1 is a
       DECERR answered at once, behind a memory write of the same ID in
       slot 0. The memory returns B for slot 0, then slot 3 and then slot 2
       (other IDs) in consecutive cycles. The lane carries slot 2 before
       slot 3, because done entries are released by a round-robin arbiter
       among IDs rather than in the order the memory answered them.
     - Low
     - The write table records each answered entry in a per-lane queue of
       slot indices in the cycle it is answered, and the lane reads its
       heads from that queue. The queue takes up to three entries per
       cycle: a memory B, then a generated DECERR or SLVERR, then one
       waiting answer. An answer behind an unanswered older write of its
       ID, or a SLVERR given by a tile reset, waits and is recorded on the
       third port, lowest slot first, so it never starves. The
       specification states the rule for same-cycle and waiting answers.
       The B place is still reserved at AW issue, and BREADY stays high.
     - Target write table testbench ``write_responses_in_memory_order``,
       ``decerr_and_b_same_cycle`` and ``decerr_between_memory_bs``,
       top-level ``lane_order_decerr_and_memory_b``
   * - R15-1
     - An input VC holds the tail of packet A, allocated to output north,
       and behind it the six flits of packet B for another output. The
       held flits of north count all eight flits, where the specification
       subtracts only A's two, so the measure of north and the report sent
       to the neighbor read 6 lower than they should.
     - Low
     - Each input VC keeps the number of buffered flits of its front
       packet, up to and including that packet's tail, and an output sums
       these counts over the VCs allocated to it. When a tail wins the
       switch, the count is reloaded with the buffered flits of the next
       packet, found from the registers and the link ahead of the grant,
       so the measure keeps its register stage. The specification states
       the cycles in which a flit counts.
     - Router ``held_flits_behind_tail``, and the router checker's recount
       of the held flits of every output and class in every router and
       top-level test
   * - R15-2
     - With the tile clock 1.7 times the mesh period, every tile loads
       node (1,1), whose memory is 30% not ready, while node (1,1) takes
       the reset pulses of ``tile_reset_lengths``. In 3 of 10 seeds some
       packets stay 4,312 to 8,826 cycles in the network, so their age
       wraps.
     - Medium
     - TIME counts in units of 8 mesh cycles (row R13-1), so these waits
       stay well inside the 32,768 cycles over which an age is exact.
       Every packet is delivered and every response is correct.
     - Router ``age_key_table`` and top-level
       ``slow_target_network_time``
   * - R15-3
     - A write to ``TILE_SHIFT`` or ``ILV_SHIFT`` with SHIFT in range and
       a bit of 31:6 set is refused with PSLVERR by the register block,
       while the specification said that bits outside a field are ignored.
     - Low
     - The specification now states that such a write is refused, and the
       testbench model predicts it.
     - None yet. No test writes those bits.
   * - R16-1
     - VC2 of a mesh input is full. Data flit 4 of a write on VC0, with
       sequence number 9, arrives with one VC bit flipped, so it reads VC2.
       If the correction waits for the buffer read, the flit is written
       into full VC2 by its raw VC. The packet on VC0 loses a flit and a
       credit for good, and VC2 gains a ninth flit and a corrupted
       response. A flipped sequence bit likewise starts a needless replay
       or drops the flit as a duplicate.
     - High
     - VALID, VC, HEAD, TAIL, SEQ and the strobe field, which holds the
       router fields that stage 1 reads, have a code of their own and are
       corrected in the link cycle, before the buffer write. Only the data
       field may be corrected on the buffer read.
     - Link-pair ``control_bit_errors_full_vcs`` with the credit checker
   * - R16-2
     - An idle link takes a double-bit error from ``LINK_INJECT`` or at
       random. The receiver waits for a replay, the sender has nothing
       unacknowledged to resend, and every timeout raises another request
       until the link is reported failed. Likewise, a three-bit error
       miscorrected into a word with VALID cleared loses the last flit sent
       on a link, no later flit shows the gap, and its packet hangs.
     - Medium
     - An idle word carries the number of the sender's next flit. A good
       idle word with the expected number ends the wait without counting
       toward a failure, and one with a later number starts a wait.
     - Link-pair ``idle_double_error`` and ``last_flit_valid_cleared``
   * - R16-3
     - Flits 20 to 23 are unacknowledged and flit 20 arrives uncorrectable.
       The sender replays 20 to 23 while flit 24 is granted and written
       into the replay buffer. A one-port buffer loses either the write or
       the read. A buffer whose read misses the write of the cycle before
       resends flit 16, the old content of that slot, which the receiver
       drops as a duplicate, so flit 24 is never sent.
     - Medium
     - The replay buffer is a 1R1W register file or flops, and a read of
       the slot written in the cycle before returns the new flit.
     - Link-pair ``replay_with_new_grant``
   * - R16-4
     - A data wire is stuck at 0, and the data code corrects every word
       that needs a 1 there. A transient second error starts a replay of a
       flit with that bit set, and every copy of it arrives corrected,
       never clean. A wait that ends only on a clean copy never ends, and
       the link is reported failed although the code masks the fault.
     - Medium
     - A wait ends when the expected flit decodes clean or corrected.
     - Link-pair ``stuck_bit_with_transient``
   * - R16-5
     - With responses stamped by their transaction, a memory that holds a
       read for more than 16,384 cycles returns it with most of the
       stamp's range used. The response then has little range left for its
       wait in the network before its age wraps and it ranks as a young
       packet.
     - Low
     - Transaction stamps were built with the clamp (the source router
       keeps a response's request stamp while it is at most 2,048 units
       old) and measured with ``make perf``. The lowest dual-path transpose
       tile rose from 0.147 to 0.171, but the transpose mean fell from
       0.239 to 0.206 and the uniform write mean from 0.337 to 0.324 (0.343
       to 0.327 over 16 IDs), so they were not adopted. A response keeps
       its own injection stamp, and the row's case does not arise.
     - Top-level ``slow_memory_read_stamp`` (a read held 17,500 cycles,
       whose response carries its own injection stamp) and router
       ``age_key_table``. The ``make perf`` figures are in the verification
       guide, section Transaction age
   * - R17-1
     - A head enters from the injection link at router time 7, so TIME is
       0, and still waits in a router 32,762 cycles later, at router time 1.
       Its age is 1, so it has wrapped and ranks as new, yet the route
       checker passes it, because it fails only packets of 32,768 cycles or
       more. A memory that holds AWREADY low for 40,000 cycles, which the
       specification allows, fails every test through the same checker
       although each packet is delivered. The bound reads 32,761 cycles in
       the router fields, about 32,767 in the arbitration section and
       32,768 in the testbench guides.
     - Low
     - The router fields give the bound once, as 32,761 cycles in the
       network, and the arbitration section refers to it. The route checker
       now fails a packet at 32,761 cycles, the specification's bound. No
       test stalls a memory that long (the longest hold is 17,500 cycles in
       ``slow_memory_read_stamp``). A test that stalls a memory for longer
       must check delivery and data, and leave the arbitration order free.
     - Router ``age_key_table`` for the key of every TIME. A top-level test
       must hold one packet between 32,761 and 32,767 cycles after an
       injection at a router time of 7 modulo 8, and one for more than
       32,768 cycles, and expect the bound's outcome for each. It is not
       yet written.
   * - R17-2
     - Proposed rule, not yet in the specification, that a response carries
       its request's TIME, clamped to at most 2,048 units old when it
       enters the network. A read waits 20,000 cycles at its target and its
       response crosses the network in 14,000 cycles. The response enters
       16,384 to 16,391 cycles old and meets a fresh request at an age of
       30,384 to 30,391 (age key 29, key 31 with PRIO) against a key of at
       most 7, so it wins as intended. With 17,000 cycles in the network
       instead, its age wraps to 616 to 623 (age key 18) and it loses to a
       packet 1,000 cycles old, while the route checker passes it, because a
       clamped response has only 16,377 cycles before its age wraps. The
       router fields still say that the interface sends TIME as zero and
       the source router writes its own time, and the route checker fails
       every response whose TIME differs from that time. A read held 36,000
       cycles is 4,500 units old, which the 12-bit TIME shows as 404, so
       the clamp leaves the response 3,232 cycles old instead of 16,384.
     - Medium
     - The clamp was measured and not adopted (row R16-5), so a response
       keeps its own injection stamp and this case does not arise. Had it
       been adopted, the router fields would have to say who writes a
       response's TIME and against which time the clamp is taken, and give
       a response's age and its bound of 16,377 cycles in the network. The
       route checker must check a response's TIME against the clamp and
       bound the age rather than the time in the network. The target must
       count the wait of each held request itself, saturating at 2,048
       units, or the text must state that a wait of 4,096 units or more is
       taken modulo.
     - None, as the clamp is not in the design. Top-level
       ``slow_memory_read_stamp`` checks that a held read's response carries
       its own injection stamp.
   * - R17-3
     - A memory write X of one ID and a DECERR write Y of another ID share
       response lane 0 of a target. The B of X is taken on ``m_axi`` in the
       tile cycle that overlaps mesh cycle T - 1, and the head of Y is on
       the ejection link in mesh cycle T - 1. Read at the ports, the text
       answers both in cycle T, so X must leave first. The B reaches the
       target only through the clock crossing, several mesh cycles later,
       and the target takes Y from its ejection buffer when it decides,
       behind any request heads ahead of it, so a correct target can answer
       Y first. Neither answer cycle is visible at a port, so the order
       that the text calls fixed cannot be predicted, and the top-level test
       assumes a slack of 4 cycles that the text does not give.
     - Medium
     - The specification now gives each answer cycle from a signal that
       the testbench observes in the node. A B is answered in the cycle
       after its handshake on the mesh side of the ``m_axi`` B crossing. A
       generated answer comes in the cycle after the target takes its head
       from the ejection buffer, which is the second cycle after the head
       is on the ejection link when no older flit of its VC is in the
       target, the write has an entry and a place in its response lane,
       and the other lane does not have the turn. The order rules and the
       design are unchanged. The top-level ports still do not show these
       cycles, so the order across ``m_axi`` IDs is checked on the internal
       links and the crossing.
     - Target write table ``decerr_and_b_same_cycle`` at the unit ports.
       Top-level ``lane_order_decerr_and_memory_b`` checks the full lane
       order with the stated cycles, from the ejection link and the mesh
       side of the B crossing.
   * - R17-4
     - ``FAIL_THRESH`` is 1, and ``LINK_INJECT`` flips two bits of one code
       in an idle word of a quiet link. The uncorrectable word starts a
       wait, and its replay request brings the requests for E to 1, so
       ``LINK_STATUS.FAILED`` is set, a link failure is logged with TYPE 2
       and ``irq`` is asserted when ``IRQ_ENABLE.LINK`` is 1. The next good
       idle word ends the wait. The text says that errors on a quiet link
       never report a failure, and the error injection table gives only an
       uncorrectable word and a replay. A quiet link whose every idle word
       is uncorrectable also reports a failure, at its eighth request with
       the reset threshold, as the link failure section states. At a
       threshold of 15, one double error gives one request and no failure.
     - Low
     - The rule is kept and the sentence corrected. Ending a wait clears
       the requests for E, so separate errors never add up to a failure,
       and the receiver section now states that a single uncorrectable word
       on a quiet link reports a failure only when ``FAIL_THRESH`` is 1.
     - Link-pair ``random_threshold_1`` and
       ``stuck_bits_failure_threshold_15`` check the receiver's outcome at
       both thresholds. No top-level test flips an idle word with
       ``LINK_INJECT`` at ``FAIL_THRESH`` 1 and checks ``ERR_STATUS`` and
       ``irq``.
