Design review
=============

Each row is a fault of the design as first proposed, shown with a concrete failing case. Every fix is
part of the interface specification and the architecture.

The last column names the test or run that covers the case. Top-level and unit tests run in ``make test``,
proofs in ``make formal``, and the model check in ``make model``. ``make -C model plan`` puts each
replaced rule back into the model and passes only if every one of them fails a check.

.. list-table::
   :header-rows: 1
   :widths: 6 40 12 30 12

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-01
     - A's ReadUnique of V (S {B}) writes U {A} and waits for memory. Later hits turn the PLRU to V's way,
       and C's miss in the set picks V as its victim. The victim snoops A, which has no data yet and
       answers I, and closes. A then receives the line and writes it untracked, so a later reader gets
       stale memory.
     - Data corruption
     - A way looked up by a tracker that is still open is busy and never a victim. With no candidate the
       lookup parks until a tracker of that set closes.
     - Top ``victim_busy``, unit ``tracker_table``
   * - DR-02
     - Owner O sends the forwarded line before its answer. Counting the data as O's answer lets R's
       CompAck close the tracker, a waiting ReadUnique reads stale memory, and O's late answer lands on a
       reused tracker.
     - Data corruption
     - A forward completes only when the owner's SnpResp and all four beats are in, and then after the
       write response of any dirty write.
     - Top ``fwd_wait``, ``fwd_order``
   * - DR-03
     - Clusters keep more requests outstanding than 28 trackers. Every freed tracker goes to an owed
       cluster and an I/O request, never retried, never allocates. Taken literally, the I/O head becomes
       the oldest and blocks the re-sent cluster requests that hold reservations.
     - Starvation, deadlock
     - I/O requests join the owed order and use their reservation without a message. Heads waiting for a
       reservation or their port limit are passed over.
     - Top ``reserve_starve``, unit ``req_ingress``
   * - DR-04
     - A sweep reads a set between a lookup's read and its write, then writes the stale entry back and
       deletes the lookup's new presence bit. A later ReadUnique does not invalidate that sharer.
     - Data corruption
     - The set interlock covers scrub and sweep reads as well as lookups, in both directions.
     - Unit ``filter_pipe`` (a scrub read and a lookup of one set in both orders) with the bound checker of
       the filter pipeline, top ``scrub_rate`` and ``err_ce``, and the unbounded proof of the set interlock
       in ``make formal``
   * - DR-05
     - O holds a line clean in U. A 4-byte AXI write snoops O, which answers without data, and 60 undefined
       bytes are written to memory. An I/O read of such a line returns garbage.
     - Data corruption
     - A snoop answered without data means memory is current. The flow reads memory or makes a masked
       write.
     - I/O read and full-line write: top ``io_uclean``, unit ``pe_flow``. Partial writes with and without
       owner data: top ``io_partial``, unit ``io_bridge``
   * - DR-06
     - F's ReadUnique gets its data and F hangs before CompAck. No snoop is outstanding, so nothing times
       out, and every other request to the line waits forever. WriteData and atomic operands that never
       come do the same.
     - Hang of healthy agents
     - Every wait on a cluster's message runs the agent timer, and expiry fences that cluster.
     - CompAck withheld: top ``fence_hang`` case 2. WriteData withheld: case 4. An atomic operand withheld:
       unit ``pe_flow`` and top ``fence_hang`` case 6
   * - DR-07
     - Requester R hangs with its RSP down buffers full. A sharer's InvAck to R cannot move, blocks that
       sharer's RSP up, and the timeout fences the healthy sharer. An owner fenced after two of four
       forwarded beats leaves R's DAT down in mid-message.
     - Wrong cluster fenced, hang
     - Every upstream message is accepted into tracker state or the slot. Forwarded lines are relayed whole
       from the slot and InvAcks from a count. Missing beats of a fenced owner are poisoned.
     - Relay to a stalled requester: top ``relay_stall``. Requester hung with full RSP down buffers: top
       ``fence_hang`` case 3. An owner fenced after two beats: case 1
   * - DR-08
     - O holds a line dirty and its way becomes ERR. O's WriteBack misses and is answered as stale, so the
       dirty data is lost. A stale WriteBack, whose data a forward took earlier, could instead overwrite
       newer data.
     - Silent data loss
     - Every WriteBack gets DBIDResp, its data carries still_valid, and memory is written only with valid
       data.
     - Stale WriteBacks: top ``wb_stale``, ``fwd_wb_cross``. WriteBack into an ERR set: top ``err_corner``
   * - DR-09
     - A scrub slot of four sets loses bank conflicts to F3 writes and costs 1.6 to 3 slots at 85 % load,
       4 to 8 % of all slots. Restarting its interval pushes a pass past 40,000 cycles.
     - Target missed
     - Scrub reads use free banks with their own decoder on a fixed grid of one row per bank every 36
       cycles, 36,864 cycles a pass, and take lookup slots only for corrections.
     - Top ``scrub_rate``: 0.00 % of lookup slots under the eight-cluster read load without errors. Top
       ``scrub_corr``: a flip every 64 cycles, correction writes included. Top ``scrub_starve``: one bank
       kept busy for 330 scrub periods. Top ``scrub_catchup`` and unit ``filter_pipe``: one bank kept
       busy at the shortest period until it owes a whole pass, then its catch-up with the other banks on
       their grid
   * - DR-10
     - The stage sum was exactly 6 cycles. A scrub slot, a same-cycle arrival or a bank conflict made about
       a quarter of loaded misses take 7.
     - Target missed
     - F0 runs in the allocation cycle and a lookup whose CAM check matches is cancelled in F2. ARVALID
       comes in cycle 4, leaving two cycles of slack.
     - Top ``lat_miss``, ``lat_pair``, with the scrubber running
   * - DR-11
     - A fenced cluster can own 2,048 dirty lines, 8,192 poisoned write beats, four times the 2,000-cycle
       budget. The review estimated the sweep alone at about 1,900 cycles.
     - Target missed
     - Lookups ignore the fenced cluster's presence and treat its U lines as lost on access. The 2,000
       cycles cover its snoops and open trackers, and the sweep is measured separately.
     - Top ``fence_bound``: 26 cycles (payload) and 22 cycles (data handling) from the fence to the last of
       28 waiting requests, the sweep reported apart. Top ``fence_dirty`` for the lines lost on access
   * - DR-12
     - 2,048 reclaims occupy the four internal trackers for about 15,000 cycles. Every lookup that needs a
       victim holds F2 meanwhile and stops the other clusters.
     - Other clusters stop
     - Reclaims use at most two internal trackers. A sweep read that finds none is repeated later and
       never holds F2.
     - Units ``filter_pipe`` and ``tracker_table`` (a sweep read repeated when no reclaim tracker is free, at
       most two reclaims), the formal reclaim task of the tracker table, top ``fence_bound``
   * - DR-13
     - H is a hung sharer and R a healthy ReadUnique requester, which cannot send CompAck without H's
       InvAck. With one timer per tracker, or a CompAck timer started at the CompData, R's wait expires
       first and R is fenced. A forward to a hung owner does the same.
     - Wrong cluster fenced
     - Each cluster's snoop answer is timed from its own snoop. R's CompAck timer starts only after the
       home has sent the data or Comp and the last relayed InvAck.
     - Top ``fence_hang`` case 0. ``make model`` holds with the rule, and ``make -C model plan`` fails
       with ``PLAN_TIMER``
   * - DR-14
     - I/O write W1 (line A) waits behind C1's open ReadShared of A. W2 of the same ID (line B) is looked
       up, invalidates and closes. C0 reads the new B while it still holds the old A, because W1's SnpInv
       has not been sent yet.
     - Ordering violation, stale data
     - The next write of an ID is sent only after the previous one has been looked up and all its snoop
       answers have arrived.
     - Top ``io_order``. ``make model`` holds with the rule, and ``make -C model plan`` fails with
       ``PLAN_IO_ORDER``
   * - DR-15
     - C0 holds L1 SC and sends CleanUnique. C1's ReadShared of L0 takes L1's way as victim, and C0 loses
       L1. The way now holds L0 U {C1} and takes an uncorrectable error. C0's CleanUnique misses, and
       counting C0 as a holder releases the ERR way that stood for C1's dirty L0 and sends Comp without
       data to a cluster in I.
     - Data corruption
     - CleanUnique includes the requester in the broadcast and returns data as ReadUnique. An ERR way is
       released only when a snoop answer says the line was held.
     - Top ``err_corner``, where the requester is in the broadcast and gets CompData. ``make model`` holds
       with the rule. The rule without the requester (``PLAN_CU_ERR``) fails no check in the model, because
       the last ERR way of a set is never taken, so it is not part of ``make -C model plan``
   * - DR-16
     - A poisoned line is forwarded from one cluster to another, or written back. Without poison on DAT
       up, the poison is dropped and the bad data is used as good.
     - Silent data corruption
     - DAT up carries a poison bit per beat, which is stored in the slot. Clusters keep poison with the
       line.
     - Top ``poison_fwd``
   * - DR-17
     - C0's request A is retried and PCrdGrant reserves a tracker for C0. C0's new request B, with
       allow_retry 1, reaches the head first and takes the reservation. A arrives with allow_retry 0,
       finds no reservation and no free tracker, and cannot be retried.
     - Deadlock
     - Only a request with allow_retry 0 may use a cluster's reservation.
     - Top ``reserve_starve``, unit ``req_ingress``. ``make model`` holds with the rule, and
       ``make -C model plan`` fails with ``PLAN_RESERVATION``
   * - DR-18
     - F holds L0 dirty, the way of L0 takes an uncorrectable error, and F hangs and is fenced. R's
       ReadShared of L0 misses, the broadcast finds no holder, and memory returns the old value without
       poison.
     - Silent data corruption
     - When a cluster is fenced, every ERR way counts as possibly its dirty line. Until software clears the
       ERR ways, a miss in such a set that no live cluster holds returns poison, writes poison and is
       logged.
     - Top ``fence_err``. ``make model`` holds with the rule, and ``make -C model plan`` fails with
       ``PLAN_FENCE_ERR``

Two-slice build
---------------

The two-slice build was reviewed in the same way, against the requirements and its plan alone. Its rows
continue the numbering above.

.. list-table::
   :header-rows: 1
   :widths: 6 40 12 30 12

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-19
     - F hangs and both slices fence it. Software re-admits F in slice 0, which returns its full REQ count
       to the link split, and later in slice 1, when the split restarts its credits. If the restart zeroes
       the counts toward slice 0, F's next request to slice 0 waits for good at the head of the split's
       queue. If it keeps them, the split holds 8 credits for a 4-deep queue and overflows it.
     - Hang or lost request
     - Re-admission is one event. READMIT only arms a slice. In the first cycle in which both slices are
       armed, both re-admit and the split reopens, and every credit count of the link restarts as after
       reset.
     - Top ``x2_fence_joint``, ``fence_slices``, ``fence_bound``, ``x2_readmit_credit`` (payload_x2), unit
       ``link_split``. The link split's checker is bound in every two-slice top-level run, where
       ``a_up_held_bounded`` and ``a_up_held_exact`` hold the REQ credits toward each slice to its queue.
       With the slice counts kept across a fence, on a copy, ``x2_readmit_credit`` fails on both.
       ``make model`` holds with the rule, and ``make -C model plan`` fails with ``PLAN_READMIT_KEEP``
       and ``PLAN_READMIT_ZERO``
   * - DR-20
     - After slice 0 alone re-admits F, a miss in a set with an ERR way broadcasts SnpUnique to F. The
       split, still closed, discards it, slice 0 times out and fences the healthy F again, and F's new
       unique lines are treated as lost.
     - Poisoned lines, repeated fence
     - As DR-19. Until the joint re-admission both slices treat F as fenced: no snoop, ERR-way
       broadcasts included, no grant and no timer.
     - Top ``x2_readmit_armed_err``, where a miss in a set with an ERR way meets a cluster armed in one
       slice, and ``x2_fence_joint``. ``make model`` holds with the rule, and ``make -C model plan`` fails
       with ``PLAN_EARLY_LIVE``
   * - DR-21
     - Reads RA (slice 0) and RB (slice 1, holding all 8 of the port's slice-1 trackers), then writes WB
       (slice 1) and WA (slice 0), all on one port. The R merge keeps RA's burst whole. If slice 0 had
       given trackers to WA's lines before their data, RA waits on the port limit, WB's beats wait for
       slice-1 trackers held by RB, and WA's beats are behind them.
     - Deadlock
     - A slice's bridge asks for a write line's tracker only once all the line's data is in, so a write
       that waits for W beats holds no tracker in either slice.
     - Top ``x2_dr21``, which reaches the failing case with RA at the port's limit of 8 slice-0 trackers
       and RB holding all 8 slice-1 trackers when WB and WA are sent, and ends a round open for 20,000
       cycles as a deadlock. The deliberate test bug ``p01`` of ``dv/mutants/planted.tsv`` (the bridge asks
       for a write line's tracker before its data is in, on a copy) ends ``x2_dr21`` seed 1 by that
       watchdog in cycle 20,539 (``python3 dv/mutants/run.py --planted``). Also ``x2_dr15`` and
       ``x2_io_alternate``, which stay within the limit
   * - DR-22
     - A scrub read of set s enters F1 as a lone read of s reaches F0. The set interlock holds the read
       through the scrub's F1 to F3, and ARVALID rises in cycle 8 on the two-slice build (7 on one slice)
       against 6.
     - Target missed, all builds
     - A lookup cancels an unclaimed scrub read of its set in F1 or F2, which makes no write and is read
       again later. A lookup held by a scrub correction of its bank also cancels the bank's next unclaimed
       scrub read, so a correction costs it at most one cycle.
     - Top ``scrub_lone`` on all three builds, unit ``filter_pipe``, the filter-pipe proof
       (``lookup_not_held_by_scrub``, ``lookup_waits_one_walk_write``)
   * - DR-23
     - The requirements name one 128-bit AXI4 master to the DDR controller. Two masters with colliding
       tracker IDs would need an interconnect outside the block, and 85 % on each would be 170 % of the
       controller's one channel.
     - Requirement broken
     - A memory merge gives one master. IDs are the slice over the tracker, AR and AW take turns, W follows
       the AW order, and R and B return by the top ID bit. The split and the merge together add one cycle
       to a miss, and the occupancy target is 85 % of the one channel.
     - Unit ``mem_merge``, the memory-merge proof, top ``mem_occupancy`` and ``lat_miss`` (payload_x2)

Stashing
--------

Stashing of I/O writes was reviewed in the same way, against the requirements and its plan alone, before
its RTL. Its rows are numbered on their own. The model check covers each of them now, and the top-level
tests named here are planned with the RTL (see the verification plan).

.. list-table::
   :header-rows: 1
   :widths: 6 40 12 30 12

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - ST-1
     - Port 0 writes line L with a stash into cluster 3, which accepts. The fill writes U {3}, memory is
       written and B OKAY is sent. Cluster 3 then stops and is fenced. A fenced cluster's U lines count as
       possibly dirty, so the next access of L is served poisoned and the sweep writes poison over the
       correct line in memory.
     - Data loss
     - The fill writes S {T} and sends CompData SC. T may drop the line silently and needs CleanUnique to
       write it, and a fence of T only clears its presence bit.
     - ``make -C model protocol-stash`` holds with the rule, and ``make -C model plan`` fails with
       ``PLAN_STASH_U``. Top ``stash_fence_clean`` is planned
   * - ST-2
     - Set S holds L1 to L8, shared by cluster A. Eight partial writes of one port, one to each Li, each
       with a stash into T, hit, write their ways I and stay open, so all eight ways stay busy. T accepts
       every stash and each fill waits for its memory write response. Meanwhile cluster C's reads of M1 to
       M8 take the eight I ways. The fills then find eight valid ways, all busy through the stash trackers'
       own marks, and park until a tracker of S closes, which none can do without its fill.
     - Deadlock
     - A way is busy only while it holds the line of an open tracker. An I/O write's mark ends when its
       lookup writes the way I, and the fill marks the way it takes.
     - ``make -C model protocol-stash`` holds with the rule, and ``make -C model plan`` fails with
       ``PLAN_STASH_BUSY``. Top ``stash_fill_park`` is planned
