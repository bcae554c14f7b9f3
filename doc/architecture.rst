Architecture
============

The home node sits between the cluster caches, the I/O masters and the memory controller, and every
coherence message passes through it. We use that. Messages between two clusters, a forwarded line or an
invalidation acknowledgement, are accepted by the home, kept in the tracker's state or line slot, and sent
on to the requester from there. Upstream channels therefore never wait on another cluster's downstream
credits, and the home can time out, fence and complete the work of a failed cluster on its own.

We took four mechanisms from "DASH: A Scalable Shared-Memory Multiprocessor" (Urushibara). A read of a
line dirty elsewhere is forwarded to the owner, which supplies the requester directly and writes the line
back (section 2.1). An ownership grant carries the number of sharers being invalidated, the sharers
acknowledge to the requester, and the requester acknowledges the home (section 2.1). A request to a line
with a transaction in flight waits, here in a per-line chain of trackers. Fetch-and-op executes at the
home (section 2.3). The article's board-level sizes, cluster buses and queue-based lock are not used.

The whole block runs on one clock at 64 MHz on IHP SG13G2 with one synchronous, active-low reset. All
builds use the same RTL. ``eh_home_node`` takes the numbers of clusters and I/O ports as parameters, and
``eh_hn_payload`` and ``eh_hn_datahandling`` fix them. A third build, ``eh_hn_payload_x2``, joins two
payload slices (see `Two-slice build`_).

Units
-----

Units connect through interfaces, each with a modport per side and a ``monitor`` modport for checkers.
They sit in ``rtl/common``, apart from ``eh_walk_trk_if`` and ``eh_walk_pick_if`` in ``rtl/filter``. The
end of the filter initialization reaches the router, the memory interface, the I/O bridge and the
registers through the ``init`` modport of ``eh_alloc_if``. The agent timer tick and the timeouts of SNP credits and unused
reservations travel in ``eh_fence_if``. At the two-slice top the split units and the slices meet at the
slices' ports, as the one-slice wrappers meet them.

====================  ===========================  ============  ================================================
Unit                  Module                       Directory     Job
====================  ===========================  ============  ================================================
Request ingress       ``eh_req_ingress``           ingress       Agent queues, age order, tracker offers,
                                                                 retries, protocol credit grants, REQ credits
Tracker table         ``eh_tracker_table``         tracker       32 entries, line CAM, same-line chains, busy
                                                                 ways, parking, victim and reclaim entries,
                                                                 re-issue
Filter pipeline       ``eh_filter_pipe``           filter        Banked SECDED arrays, F0 to F3, PLRU, victim
                                                                 choice, initialization, walker (scrub, clear,
                                                                 sweep), injection
Protocol engine       ``eh_protocol_engine``       engine        F2 decision table, flow state per tracker,
                                                                 snoop, message and memory posts
Snoop unit            ``eh_snoop_unit``            snoop         Per-cluster snoop queues and SNP credits,
                                                                 multicast, answer collection
Response router       ``eh_rsp_router``            data          Upstream buffers and credits, downstream
                                                                 queues, CompData reads from the slots
Line buffer           ``eh_line_buffer``           data          One four-beat slot per tracker, two banks,
                                                                 SECDED and poison per beat
Memory interface      ``eh_mem_if``                mem           AXI4 master, read queue, write queues, write
                                                                 data buffer, poison on RUSER and WUSER
I/O bridge            ``eh_io_bridge``             io            AXI4 slave per port, burst split, write
                                                                 staging and merge, per-ID write order, R and B
Error manager         ``eh_err_mgr``               err           Error records and interrupt status
Fence control         ``eh_fence_ctl``             err           Shared agent timer tick, one fence a cycle
                                                                 with its cause, sweep requests, re-admission
Registers             ``eh_regs``                  regs          APB4 slave
Event counters        ``eh_event_counters``        regs          Eight 48-bit counters with event and agent
                                                                 selects
Far atomics           ``eh_atomic_unit``           atomic        Add, swap, CAS, min and max on a slot beat,
                                                                 operand store, old values
====================  ===========================  ============  ================================================

Shared building blocks sit in ``rtl/common``: the flop FIFO ``eh_fifo``, which can keep its head in a
register in front of its other entries (both DAT queues of a cluster link and the ingress request
queues), the SECDED
coder (``eh_secded_enc``, ``eh_secded_dec``) and the RAM wrappers ``eh_sram_1p`` and ``eh_sram_2p``.

===================  ===========================================  ==============================================
Interface            Between                                      Carries
===================  ===========================================  ==============================================
``eh_alloc_if``      ingress, tracker table, filter               The offered head, its tracker and F0 entry in
                                                                  one cycle, agent slots, initialization done
``eh_reissue_if``    tracker table to filter                      Released chain waiters and parked lookups
``eh_busy_if``       filter, tracker table                        Set in F1, busy ways of that set for F2
``eh_f2_if``         filter, protocol engine                      Lookup result and the decision, same cycle
``eh_trk_ctl_if``    protocol engine, tracker table               Decided ways, parks, victims, closes, entries
``eh_snp_if``        protocol engine to snoop unit                Snoops with targets, pending answers
``eh_upev_if``       router to engine, snoop unit and bridge      Accepted responses and data beat headers
``eh_dnmsg_if``      engine and ingress to router                 Downstream descriptors, sent pulses
``eh_memreq_if``     protocol engine, memory interface            Reads, writes, completions
``eh_io_if``         bridge, ingress and engine                   Line requests, allocations, per-tracker events
``eh_mask_if``       bridge to memory interface                   Byte mask of a slot beat, for WSTRB
``eh_lb_wr_if``      memory, router lanes, bridge to line buffer  Beat writes into slots
``eh_lb_rd_if``      router, memory, bridge to line buffer        Beat reads, data two cycles after the grant
``eh_walk_trk_if``   filter walker, tracker table                 Busy ways of the walked set, reclaim opens,
                                                                  clear-pass wakes, ERR parking
``eh_walk_pick_if``  scrub scheduler, walk row pipeline           The chosen read, the kind of the row in W1,
                                                                  rows in flight, cancels, the pass row
``eh_atomic_if``     protocol engine, far-atomics unit            Operations to run, takes, dones, old values
``eh_err_if``        filter, line buffer, memory to error mgr     Error events
``eh_csr_if``        error manager, registers                     Records, status, enables, clears
``eh_fence_if``      fence control, registers, snoop unit,        Timer limit, timeouts, fence and
                     engine, router, ingress                      re-admission pulses, fenced clusters
``eh_walk_if``       filter walker, registers, fence control      Scrub controls and pulses, clear start and
                                                                  busy, sweep requests and done, ERR parking
``eh_inject_if``     registers to filter and line buffer          Injection targets, bits, arms and done
===================  ===========================================  ==============================================

Request path
------------

A request enters its agent's queue in the ingress. Each cycle the ingress offers the oldest eligible head
to the tracker table and the filter. When the filter can take it (``f0_ready``), the head is allocated a
tracker, compared against the line CAM and sent into F0 in the same cycle. A re-issued lookup that can
enter F0 wins it over a new allocation. One held back by the set interlock or a bank lets the allocation
take F0 in that cycle.

=====  ======================================================================================
Stage  Work
=====  ======================================================================================
F0     Allocation cycle. Set interlock, bank check, SRAM address and read enable.
F1     SRAM read of the set's row in its bank. SECDED syndromes of the 8 ways from the macro
       outputs, registered with the row. The set is sent to the tracker table for its busy ways.
F2     SECDED correction of 8 ways, tag compare, free way, busy mask, PLRU victim
       choice, protocol engine decision, filter write data, memory read issue.
F3     Write of the changed ways (bit mask), corrections folded in, new check bits, PLRU update.
=====  ======================================================================================

The check bits for F3 are encoded in F3 to keep the encoders off the F2 decision path, and the syndromes
are taken in F1 for the same reason. F0 sees only registered stage valids and sets, so F2's outcome never
reaches the SRAM enables in one cycle.

Cycle budget of a filter miss read alone:

=====  ==================================================================
Cycle  Event
=====  ==================================================================
0      REQ flit written into the cluster's queue
1      Head visible, ingress arbitration, allocation, CAM compare, F0
2      F1
3      F2 decision. The read passes the empty read queue into the AR register
4      ARVALID. F3 writes the set
=====  ==================================================================

The target is 6 cycles, so two cycles are left for a lost F0 slot, a bank conflict or the set interlock.

Filter arrays
-------------

The filter has four banks selected by ``set[1:0]``, each with 1,024 rows. A row holds the 8 ways of one set.
The geometry comes from ``eh_pkg``. With ``EH_TWO_SLICE`` defined, as in the two-slice build, each slice
holds 2,048 sets, so a bank has 512 rows and the tag grows to 15 bits, into one of the spare bits.

=====================  ======================  ===========  =========================================
Bits, one slice        Bits, two slices        Field        Meaning
=====================  ======================  ===========  =========================================
7:0                    7:0                     presence     One bit per cluster
9:8                    9:8                     state        I, S, U or ERR
23:10                  24:10                   tag          ``line[25:12]``, or ``line[25:11]``
29:24                  30:25                   check        SECDED over the entry bits
31:30                  31                      spare        Written 0
=====================  ======================  ===========  =========================================

Six check bits cover up to 26 entry bits, so the wider entry keeps the same code.

The PLRU word of a set is a 7-bit tree with an even parity bit. Zero is a valid codeword of both, so
initialization writes zeros to every row of all four banks at once, in one cycle a row (1,024 cycles, or
512 in a slice of the two-slice build).

===============  ===================  ==============  ========================================  ==========
Array            Organisation         Wrapper         Macro                                     Macros
===============  ===================  ==============  ========================================  ==========
Filter entries   4 banks, 1024 x 256  ``eh_sram_1p``  ``RM_IHPSG13_1P_1024x64_c2_bm_bist``      4 a bank
PLRU             4 banks, 1024 x 8    ``eh_sram_1p``  ``RM_IHPSG13_1P_1024x8_c2_bm_bist``       1 a bank
Line buffer      2 banks, 64 x 144    ``eh_sram_2p``  ``RM_IHPSG13_2P_64x32_c2``                5 a bank
===============  ===================  ==============  ========================================  ==========

That is 30 macros in all. Each slice of the two-slice build has its own arrays, with 512-row filter banks:

===============  ===================  ==============  ========================================  ==========
Array            Organisation         Wrapper         Macro                                     Macros
===============  ===================  ==============  ========================================  ==========
Filter entries   4 banks, 512 x 256   ``eh_sram_1p``  ``RM_IHPSG13_1P_512x64_c2_bm_bist``       4 a bank
PLRU             4 banks, 512 x 8     ``eh_sram_1p``  ``RM_IHPSG13_1P_512x8_c3_bm_bist``        1 a bank
Line buffer      2 banks, 64 x 144    ``eh_sram_2p``  ``RM_IHPSG13_2P_64x32_c2``                5 a bank
===============  ===================  ==============  ========================================  ==========

That is 30 macros a slice and 60 in all.

The wrappers map an array to macros only when ``EH_SRAM_MACROS`` is defined and the array holds 4,096 bits
or more. Otherwise they hold our own behavioral model, which is what simulation uses. The 512 x 8 PLRU
array is exactly 4,096 bits and is mapped, because as flops it would take about eight times the area of
its macro. No array of the one-slice builds has exactly 4,096 bits, so their mapping is unchanged.

Bank and set rules:

- The filter macros are single-port, so a bank does one read or one write a cycle. An F3 write owns its
  bank, and an F0 read of that bank waits a cycle. Reads and writes of different banks go together.
- The set interlock keeps a read of a set in F0 while an earlier read of the same set is in F1, F2 or F3.
  There is no forwarding, so back-to-back lookups of one set are four cycles apart.
- The interlock covers walk reads in both directions. A walk read waits while a lookup of the set is in
  F1 to F3 or another walk row of the set is in flight. A lookup of a set stays in F0 while a clear or
  sweep row of that set is between its read and its write. A scrub row holds lookups only in W3, unless
  it was forced. A lookup that leaves F0 while a scrub row of its set that was not forced is in W1 or W2
  cancels that row (see `Walker`_), so the scrubber never delays a lone read.

Walker
------

``eh_filter_walk`` sits beside the lookup pipeline and shares the banks with it. It serves three kinds of
rows: scrub rows on the scrub grid, and the rows of a clear pass or a sweep pass, which walk the sets in
order. It has its own decoder and write encoders, so no lookup stage is lent to it.

The walker is two modules joined by ``eh_walk_pick_if``. ``eh_filter_walk_sched`` keeps the scrub grid,
the rows each bank owes, the redo rows and the wait of the pass row, and makes the read choice (W0).
``eh_filter_walk_rows`` runs the clear and sweep passes and carries every row through W1 to W3, with the
scrub cancel and the interlock outputs. ``eh_filter_walk`` only joins the two.

=====  ======================================================================================
Stage  Work
=====  ======================================================================================
W0     Choice among the due scrub rows (one per bank) and the pass row, read enable
W1     SRAM read. The set goes to the tracker table for its busy ways
W2     Macro outputs and busy ways registered. Decode of 8 ways, corrections, ERR and clear
       writes, presence clearing, reclaim choice, injection
W3     Write of the changed ways and PLRU word, with new check bits. A reclaim opens here
=====  ======================================================================================

- A walk read goes only in a cycle in which F0 does not read its bank and F3 does not write it. F0's
  choice arrives late in the cycle, so it only masks the walker's choice at the end, and every other
  input of the choice is registered.
- W1 cannot stall, so a read starts only when its row will find W2 free. W2 holds while a W3 write waits
  for its bank. Rows without writes go two in three cycles, which is four rows in six cycles against a
  shortest scrub period of 8.
- A W3 write waits while F3 writes its bank, and a write with a reclaim also while a victim opens, because
  the table enters one internal entry in the CAM a cycle. While a write waits, F0 reads nothing from its
  bank, so it waits at most three cycles.
- Lookups of one set every four cycles, or of one bank in every cycle, would starve a walk read that
  yields to them, so a row is forced after a while. A bank's scrub row is forced once the bank owes 32
  rows besides it (``LATE_ROWS``), which comes from the grid counters at no cost. The pass row is forced
  once it has waited 16 cycles.
- A forced row claims its bank only in a cycle in which it is ready on every other count, and the choice
  then takes it first, so the claim and the read fall in the same cycle and the row costs one lookup
  slot. The claim is built from registered state (F1 to F3, the walk stages and the grid), the same terms
  that make the row ready, and reaches F0 in the cycle it is made.
- Under lookups of one bank in every cycle the bank stays about 32 rows behind and reads one forced row a
  period, which is 1 in 36 slots of the bank at the one-slice reset period and 1 in 72 on the two-slice
  build.
- The grid counts a due row per bank every period into a counter of up to 1,024 rows, so late rows do not
  move the grid. A full counter moves its bank's row on by one at the next due row, because the oldest
  owed row is then due again. A bank whose row is in W1 offers its next row, so a bank that owes several
  rows reads two in three cycles on its own.
- The choice takes, in order: a forced row, rows that owe only the latest due row (in bank order), then
  owed rows and the pass row in turn. A bank that falls behind therefore moves no
  other bank off its grid.
- SCRUB_ROW pulses when every bank has passed one more row, and SCRUB_PASS when that count wraps. Each bank
  keeps a count of the rows it has passed ahead of the slowest bank, wide enough for a whole pass.
- A pass reads one set at a time and moves to the next set only when its row is done. A sweep row that
  needs a second reclaim, a reclaim of a busy way, or a reclaim while no entry is reserved is read again.
  After a refusal for want of an entry, the pass waits until the table reserves one again.
- Injection is decided in F2 or W2, and the chosen word is flipped after the encoder in F3 or W3. The arm
  is held as taken from then until the registers drop it, so one arm flips one word.

Scrub cancel:

- F0 compares the set of the lookup leaving it with the scrub rows in W1 and W2. A match cancels the row,
  which then reports no error, takes no injection and writes nothing. F0's choice is late, so the cancel
  reaches only registers (the W2 and W3 valids, the grid counters, the redo row and the pass row's wait
  counter), never a read enable.
- The cancel arrives after the ingress pick, the allocation and the F0 fire, so we keep what follows it
  short. The sets of the re-issue and the allocation offered to F0 are both compared with W1 and W2
  before F0 chooses, and the fires only enable the matches. The walker keeps its grid (rows owed, row
  and next row of each bank) in two registered copies, one for each outcome of the row in W1, and one
  flop set by the cancel selects the copy that holds in the next cycle. The read choice is made in
  advance from both copies, for each bank F0 may read and for no F0 read, and the fires and that flop
  only select one of these results at the end. W3 loads its data whenever W2 advances, and only the W3
  valid waits for the cancel.
- The grid counts a row in W1. A row cancelled there is not counted and stays owed. In the cancel cycle
  F0 reads that bank, so the bank's offer of its next row is masked anyway.
- A row cancelled in W2 was counted, so it becomes its bank's redo row, which the bank offers ahead of the
  rows it owes, as a row on time. A scrub row of the same bank in W1 that was not forced is dropped with
  it and stays owed. While a redo row is pending its bank reads no other scrub row, so a bank never owes two.
- Forced rows and pass rows are never cancelled and hold lookups of their sets in W1 and W2. Without
  that, lookups of one set every four cycles could cancel a forced row each time. A cancelled read and a
  redo read leave the bank's owed count unchanged, so its next row stays forced.
- A redo row is dropped when SCRUB_CTRL.EN falls, as are the rows a bank owes.

Tracker table
-------------

The table holds 32 entries. Each entry keeps the request record, open and waiting flags, a successor
pointer, the way it holds busy, and parking state.

- Agent requests hold at most 28 entries. The other 4 are kept for home-internal transactions. Victims may
  use all four, and reclaims at most two.
- The ingress is offered the lowest free entry and a victim gets the highest, so the two never meet.
- At allocation the line is compared with every open entry that has no successor. A match makes the new
  entry that one's successor, and it waits. Closing an entry releases its successor into the re-issue
  queue, so same-line requests are looked up in allocation order.
- A lookup of an entry that is waiting when it reaches F2 is cancelled. It changes nothing in the filter
  apart from corrections. An entry released while its own lookup is in F1 goes on in F2 and is not queued
  again.
- A victim chosen in F2 is registered and entered in the CAM in the F3 cycle. It goes ahead of the
  undecided head of a chain of its line, which is put back to waiting. The set interlock keeps every
  allocation of the victim's set out of F0 in the F2 and F3 cycles, so no allocation of its line can meet
  it there. Registering the victim keeps the F2 decision off the table's free search and counters.
- An entry that proceeds holding a way (hit or allocated) keeps that way busy until it closes. The busy
  ways of the set in F1 are computed from the table and registered for F2, where they are taken out of the
  victim choice.
- A lookup that needs a victim and finds no candidate is parked, and the entries holding busy ways of its
  set are watched. The close of a watched entry re-issues it.
- A lookup that finds no internal entry free is parked for one. Each internal close wakes one such lookup,
  round robin. A woken lookup that takes no internal entry in F2 hands the wake on, so a freed entry is
  never left unused while lookups wait for it.
- Re-issues are chosen round-robin into an offer register, a cycle after the entry becomes ready. An
  offer that can enter F0 wins it over a new allocation, and an offer that cannot is held until F0 takes it.
  The lowest ready entry above the last one taken and the lowest ready entry overall are found at once,
  each by a tree of halves, and the wrap selects between them.
- The offered request is written into the entry at ``alloc.trk`` whenever the offer is valid, and an
  entry without a successor that matches the offered line takes ``alloc.trk`` as its successor. Neither is
  read before the open or the successor flag, which wait for ``alloc.fire``, so only the entry flags
  wait for the late fire.
- The flags of an entry that neither opens nor closes are formed apart from the open values, and the
  late fire and close select between the two last.
- A relook pulse from the engine queues a tracker for a second lookup after its broadcast, as a released
  waiter is queued.
- A lookup parked on an all-ERR set waits for a busy way of its set like any way park, and never for an
  internal entry. Every such lookup is also re-issued when a clear pass ends.
- While a sweep runs, the table keeps one internal entry reserved for the next reclaim. It is taken as a
  victim's entry is, in a cycle without a victim, and counts as internal from then on. The walker opens it
  in the W3 write of the reclaimed set, which puts the reclaim in the CAM ahead of the undecided head of its
  line, as for a victim. Open reclaims and the reservation are at most two. The reservation is dropped when
  the sweep ends.

Request ingress
---------------

Cluster queues are 4 deep, one per REQ credit, and I/O queues are 2 deep and fed by the bridge. Each
queue keeps its head in a register in front of its other entries, so the offer starts from flip-flops and
a flit reaches the head in the cycle after it arrives, as before. Two age matrices order the agents, one by
the cycle a head appeared and one by the cycle an agent joined the owed order.

- A cluster queue takes a flit only while the cluster holds a REQ credit. The ingress counts the credits
  each cluster holds from the credit pulses and the flits taken, and clears the count while the cluster is
  fenced. Any other flit is discarded at the link, so the head register and the 3 entries behind it never
  overflow.
- ``alloc.fire`` comes back from the filter's set interlock late in the cycle. The reservation, link
  credit and port counts are formed with and without the allocation beforehand, and the fire only selects.

- A cluster head is offered if a tracker is free beyond the reservations and nothing is owed, or if it has
  allow_retry = 0 and its cluster holds a reservation.
- A cluster head with allow_retry = 1 that cannot be offered is answered RetryAck and leaves the queue,
  which returns its REQ credit.
- An I/O head that cannot be offered stays and joins the owed order. It is also held below its port's limit
  of 8 trackers.
- Grants reserve freed trackers for the oldest owed agent. A grant to a cluster takes the retry path ahead
  of any RetryAck, so owed credits keep moving.
- RetryAck and PCrdGrant go to the router on their own path (``eh_dnmsg_if``), into a per-cluster queue
  that keeps their order.

Protocol engine
---------------

``eh_pe_decide`` is the F2 decision table. It reads the hit entry, the free way and the victim, picks
PROCEED, CANCEL or PARK, produces the filter write, the busy way, the victim and the memory read, and fills
a launch record for the tracker. The memory read leaves in F2. The launch record is registered and loaded
into the tracker's flow one cycle later, to keep the 32-way fan-out off the F2 path. Nothing a new flow
waits for can arrive that early, except I/O write data, which each tracker records from its allocation.

``eh_pe_tracker`` keeps per tracker what is still to be posted (snoop, downstream message, memory read,
memory write, the I/O order pulse) and what is still awaited (snoop answers, forwarded beats, CompAck,
WriteData, operand, read data, write response, the I/O read leaving on R). The tracker closes in the cycle
both sets are empty. ``eh_pe_issue`` picks one snoop, one downstream message, one memory read and one
memory write a cycle, round-robin over the trackers. Each is chosen a cycle ahead into an offer register,
so it leaves from flops. The fields of a downstream message (the AtomicData value and poison, the CompData
poison mask) are settled per tracker beside the pick, which then only selects them. The F2 read has the
read port whenever it issues, and a read offer then waits for the next free cycle. A memory write offer
that was not taken stays unchanged until it is. A snoop or downstream offer whose queue has lost its room
in the meantime is dropped and chosen again, so that a full queue does not hold up the other clusters.
The snoop pick reads whether each tracker's targets had room in the cycle before. Targets loaded in that
cycle are not seen yet, which at worst costs a dropped offer or a cycle. The downstream offer records whether it is the tracker's main
message or a relayed InvAck, and the grant tells the tracker which one was posted.

Snoop unit
----------

A snoop is taken only when every target cluster's queue has room, so a multicast is never split. Each
cluster has a 4-deep queue drained by its SNP credits, which start at zero after reset. One bit per tracker
and cluster records an outstanding answer. It is set when the snoop is taken and cleared by the SnpResp,
the InvAck or the last beat of SnpRespData. A forward's bit is cleared a cycle after both the owner's
SnpResp and, when it says fwd 1, all four FwdData beats are in.

Data path
---------

Router
~~~~~~

Each cluster has a 4-entry RSP up FIFO and an 8-beat DAT up FIFO. Their credits are returned as entries
leave. RSP up drains one message a cycle across all clusters, and the drained message reaches the
trackers and the snoop unit from a register in the next cycle. DAT up drains in two lanes, one per line
buffer bank chosen by ``htid[0]``, so the beats of one tracker always use one lane. The DAT up head is a
register in front of the FIFO, so the lane choice starts from flip-flops. A beat that arrives at an empty
queue is at the head in the next cycle, and the queue holds one beat more than its credits.

Downstream, each cluster has an engine queue of 4 RSP messages, a retry queue of 4 and a queue of 5 DAT
descriptors. The DAT queue is a head register in front of a 4-entry FIFO, so the CompData read request
starts from a flip-flop and the shared read choice fits in the cycle. Only the fields of the read request
(kind, tracker and poison bits) pass through that head register. The rest of the descriptor waits in 5
entries beside it, read through a one-hot pointer, because the pop comes through the line buffer's grant
and could not enable the whole descriptor in the same cycle. RSP down takes the two queues in
turn. A CompData descriptor reads its four beats from the slot, and a DAT down credit is taken when each
beat's read is granted, so the beat goes straight onto the link when it returns. The descriptor leaves
the queue in the cycle after its last beat's grant and asks for nothing in that cycle, because the grant
arrives too late to move the queue in its own cycle. An AtomicData beat waits
until no read of that cluster is in flight. A sent pulse per tracker tells the engine when the last flit
of each message has left.

Store-and-forward relay
~~~~~~~~~~~~~~~~~~~~~~~

A forwarded line is written into the tracker's slot and relayed as CompData only when all four beats are
in. InvAcks are counted per tracker and relayed one descriptor per InvAck as RSP down room allows. A sharer
or owner is therefore never held by the requester's credits, and a missing beat of a fenced owner can be
poisoned in the slot.

Line buffer
~~~~~~~~~~~

The line buffer has one slot of four beats per tracker, in two banks on ``trk[0]``. A bank is a 2-port RAM
of 64 words, each beat stored as two 64-bit halves with 8 check bits each, and a poison flop per beat.

- Writers are memory read data, the two router lanes, the I/O bridge and the far-atomics unit. Memory read
  data always wins its bank, because RREADY is always high. The others take turns.
- Readers are DAT down, memory write data, AXI R and the far-atomics unit. They take turns.
- Read data follows the grant by two cycles. A correctable error is corrected on the way out and reported
  with the tracker. An uncorrectable one poisons the beat and is reported the same way.
- A read granted in the same cycle as a write of its beat returns the word from before the write. A read
  granted in any later cycle returns the written word.
- The RAM is written one cycle after the grant, from a register that holds the row and the encoded word.
  A read of the row in that register takes the word from the register and leaves the RAM idle. The RAM
  therefore never reads and writes one row in the same cycle, which the macro would answer with X.
- An armed injection flips its bits in the encoded word of the next write of its row, after the check
  bits are made. The arm is then ignored until the registers drop it, so one arming flips one write.

Memory interface
~~~~~~~~~~~~~~~~

The read queue has one entry per tracker and never refuses. When it is empty the F2 read goes straight into
the AR register. R beats are registered, counted per ID and written into the slot of that tracker, with
poison from RUSER or an error response. Writes go into an AW queue and a W queue of 8 each, in the same
order. W beats are read from the slot into a 4-beat buffer, reading only while the buffer has room for the
reads in flight. A masked write reads each beat's byte mask beside its slot read and sends it as WSTRB.

I/O bridge
~~~~~~~~~~

Each port has a write side and a read side, built on one shared address module, ``eh_io_cmd``. It keeps 4
burst commands, splits the oldest one not yet split into line requests, holds a table of 8 line entries
with their trackers, and walks the beats of the burst whose data moves next. The beat count of each line
request comes from its address and AxSIZE by a shift, so a line request can leave every cycle. Line
requests enter one request register that takes reads and writes in turn while the port holds fewer than 8
lines. The ingress answers a port's requests in order, so a one-bit queue tells which side each tracker is
for.

The write side merges W beats byte by byte into one of two staging lines, each with its 64-bit byte mask.
We request a line only once all its data is staged. A tracker therefore never waits on the AXI master, and
the request already knows whether the line is whole.

- A whole line goes into the slot as soon as its tracker is known.
- A partial line waits for the engine's order pulse, which says that the lookup is done and every snoop
  answered. The bridge watches the DAT up headers for the owner's last SnpRespData beat. If it came, each
  partly written beat is read from the slot, merged and written back, else the beats are written as they
  are.
- Unstrobed bytes are written as zero, and the byte mask of every slot beat is kept per tracker in
  ``eh_io_mask``, 2,048 flops that the memory write path reads for WSTRB.
- A write line waits until every earlier write line of its ID has been ordered by the engine.

The read side registers each line entry's data-ready flag, so a read line starts a cycle after the engine
reports its data. R beats are read from the slot only while the R buffer has room for them, so the line
buffer read never waits for RREADY. A narrow beat inside the slot beat of the beat before reuses that
data, and the shared line buffer port is read once per slot beat. No lane shift is needed, because AXI
carries each byte on the lane of its address, which is where the slot beat holds it.

Both sides ask the line buffer from registers, slot writes and R beat reads through two-entry offer
queues. The line buffer's read choice and poison flops follow a request in the same cycle, so the request
must leave from flops, and the grant reaches only the queue heads. For the same reason reset gates only
the READY outputs of a port. The slot write queue keeps the valid, tracker and beat of its head in a
narrow head register beside the data. The R beat queue keeps its whole head in a register in front of its
FIFO, and a beat is queued only while that FIFO is empty, so the queue still holds two. The read mux of a
plain queue, the shared read arbitration and the router's DAT head register behind it did not fit in one
cycle. A queued beat still reaches the head in the next cycle, so an I/O read takes no extra cycle.

Far atomics
-----------

We run the operation at the home on the tracker's slot. The engine brings the line in as for any other
flow and then hands the tracker to ``eh_atomic_unit``, which reads the addressed beat, applies the
operation and writes the beat back. The memory write then takes the whole line from the slot, and the
old value waits in the unit for the AtomicData message.

The operand is the hazard. The router writes it into beat 0 of the slot, where the line will land later.
The unit copies it from the router lane into an operand store of one 128-bit entry per tracker, two
16-entry RAMs by ``trk[0]`` like the lanes. Both lanes' data are registered every cycle, and the store
is written from that register one cycle after the lane carries the operand. This keeps the router's lane
choice and the line buffer's write ready off the store's write enables and off the data flops. The engine posts the
snoops and the memory read only after the operand, so the line always overwrites it and the operation
never looks for it in the slot. The store is read many cycles after that write.

=====  ==============================================================================================
Cycle  Work
=====  ==============================================================================================
0      One requesting tracker picked round robin into the request register, take pulse to the engine
1      Slot read on the unit's own port, asked only while the result FIFO has room for it and for
       every read in flight, because read data cannot wait
2      RAM read in the bank, operand store read
3      Corrected beat and operand in, word selected and registered
4      Compare, and 8-bit block sums for carry 0 and carry 1
5      Block carries chained, result chosen and merged into the beat, new beat into an 8-entry FIFO,
       old value and poison into the tracker's flops
6      Slot write on the unit's own writer port, waiting its turn in the bank
7      Done to the engine
=====  ==============================================================================================

A burst of 16 atomics on different trackers is done at 1.00 a cycle in the unit testbench. Done is
registered after the slot write, so the memory write of the tracker can never read the beat before the
new value is in. The old value is written when the result enters the FIFO rather than when the slot
write leaves it. The slot write's ready comes from the line buffer's write arbitration, which the I/O
write offers reach in the same cycle, and the enable of all 32 old values did not fit behind it on the
two-slice build. A tracker has one operation in the unit at a time and reads its old value only after
done, so the earlier write is never seen.

- In the engine, the decision writes the entry I and records whether the line comes from memory (I or S)
  or from the owner. The tracker posts the snoops and, for I or S, the memory read when the operand
  arrives. For an owner, memory is read only if its answer brought no data.
- The tracker asks the unit when the line is in and every snoop is answered. On done it posts AtomicData
  and the memory write together.
- The ALU extracts the 32-bit word or 64-bit half, compares and adds in 64 bits and merges the result
  back. Signed order uses the same comparator as unsigned, with the sign bits inverted.
- Synthesis maps a 64-bit add to a ripple carry, also when the RTL writes it as carry select, and that
  misses the clock at the slow corner. The ALU therefore registers its chosen operands, sums 8-bit
  blocks for both carries in, and chains the block carries after a register, where they cannot be
  merged back.
- A poisoned beat is written back poisoned, and its poison goes out with the old value.
- A misaligned atomic never reaches the unit. Its AtomicData carries err 1 and data 0.
- In a set with an ERR way, the first lookup posts DBIDResp and holds the broadcast until the operand is
  in. The second lookup loads the flow with the operand already taken, and either the broadcast's line in
  the slot or a memory read issued at F2.
- A lost line never reaches the unit either. The tracker sets its CompData poison mask for the line, and
  the issue stage sends AtomicData with data 0 and poison 1 whenever that mask is set, so the unit's
  stale old value is never used. The poisoned memory write is the lost-line write of the tracker.

The operand store and the old values take about 6,200 flops without check bits. They hold a value for the
life of one atomic, as the tracker flow flops hold their state.

Errors and registers
--------------------

The filter reports correctable and uncorrectable way errors and PLRU parity errors, those of lookups and
those of walk rows apart. The line buffer reports correctable and uncorrectable errors, and the memory
interface poisoned beats. The error manager keeps one record per kind and the interrupt status. The
register block is an APB4 slave without wait states.

Flow control
------------

===============================  ===========  ===================================
Buffer                           Depth        Drained by
===============================  ===========  ===================================
REQ queue, per cluster           4            allocation or RetryAck
I/O request queue, per port      2            allocation
SNP queue, per cluster           4            SNP credits of the cluster
RSP up FIFO, per cluster         4            engine, one message a cycle
DAT up queue, per cluster        9 beats      line buffer lanes
RSP down queues, per cluster     4 and 4      RSP down credits
DAT down queue, per cluster      5 messages   DAT down credits
Memory read queue                32           AR handshakes
Memory AW and W queues           8 each       AW handshakes, slot reads
Memory write data buffer         4 beats      W handshakes
I/O commands, per port and side  4            responses
I/O lines, per port and side     8            R or B sent
I/O write staging, per port      2 lines      slot writes
I/O R buffer, per port           4 beats      R handshakes
===============================  ===========  ===================================

Why it cannot deadlock
----------------------

We order the waits so that no cycle can close.

- RSP up and DAT up are always sunk. Every upstream message lands in its tracker's flags, a relay count or
  the tracker's slot, which exists from allocation. Upstream buffers wait only for the one-a-cycle drain and
  the line buffer bank, and never for a request, a tracker or a downstream credit.
- Snoops and responses never wait behind requests. SNP, RSP down and DAT down have their own queues and
  credits, and every cluster sinks them whatever its own requests are doing.
- A tracker is allocated before any snoop is sent for it, and a victim gets an internal tracker in the F2
  cycle that chooses it. A lookup that finds no internal tracker parks instead of snooping.
- The four internal trackers cannot be taken by agents, which hold at most 28. A victim therefore always
  finds a tracker once an internal one closes, and internal trackers wait only on clusters and memory.
- A tracker waits only on cluster answers, memory and downstream credits, never on a later tracker. A
  same-line waiter waits only for earlier trackers of its line, and a victim, which goes ahead of undecided
  waiters, waits on none of them.
- A parked lookup waits for a tracker of its set to close. The trackers that hold busy ways have all been
  decided and progress on their own.
- A cluster request that cannot allocate is retried and leaves its queue, so REQ buffers never fill with
  requests that wait for trackers. A re-sent request holds a reservation and always allocates. An I/O
  request waits, but a head that waits is passed over and blocks no other agent.
- RetryAck and PCrdGrant share one ordered path, and a grant wins it over a new RetryAck, so owed credits
  keep moving while clusters are being retried.
- The memory read queue has room for every tracker, and memory read data is never stalled.

The remaining dependence is on the clusters themselves. A hung cluster holds every tracker that waits on
it. The agent timeout and fencing break that wait.

Two-slice build
---------------

``eh_hn_payload_x2`` places two ``eh_home_node`` slices side by side, with the slice index as the parameter
``SLICE``. The package takes the filter geometry from the build (``EH_TWO_SLICE``, set by the build's file
list), so each slice has 2,048 sets in four banks of 512 rows. Every line belongs to one slice by
``slice_of(addr)``, so nothing inside a slice knows about the other except the fence wires below. Split
units in ``rtl/split`` join the flat ports of the top to the two slices.

========================  ===================  ==============================================================
Unit                      Module               Job
========================  ===================  ==============================================================
Link split, per cluster   ``eh_link_split``    REQ by hash, RSP up and DAT up by htid bit 5, downstream merge
                                               per channel, credits on both sides, isolation
I/O split, per port       ``eh_io_split``      AR and AW by the start address, per-ID order across slices,
                                               W in AW order, R and B merge
Memory merge              ``eh_mem_merge``     One AXI4 master, IDs {slice, tracker}, AR and AW in turns, W in
                                               AW order, R and B by ID bit 5
APB split                 ``eh_apb_split``     PADDR[12] selects the slice's register block
========================  ===================  ==============================================================

Each slice has these ports beside those of the one-slice builds, which tie ``peer_fenced`` to 0 and
``peer_readmit_armed`` to all ones:

=======================  =========  ==========================================================
Port                     Direction  Meaning
=======================  =========  ==========================================================
``init_done``            out        The slice's filter initialization has ended
``cl_fenced``            out        Clusters this slice holds fenced, a register
``peer_fenced``          in         The other slice's ``cl_fenced``
``readmit_armed``        out        READMIT accepted, waiting for the other slice, a register
``peer_readmit_armed``   in         The other slice's ``readmit_armed``
=======================  =========  ==========================================================

The top ANDs the two ``init_done`` outputs for the split units and gives each link split the two
``cl_fenced`` bits of its cluster. A slice fences a cluster that its peer holds fenced, with the cause
"peer slice". Both slices re-admit in the first cycle in which both armed registers are set, so both
``cl_fenced`` bits fall together and the link split sees one reopening.

Link split
~~~~~~~~~~

The split is a credited receiver toward the cluster on the upstream channels and a credited sender on the
downstream ones, and it is the same toward each slice in the other direction. Each direction has one
register stage, which a REQ can pass. Each upstream channel is an ``eh_link_up_buffer`` and each
downstream channel an ``eh_link_down_merge``, both sized by the flit width and depth of their channel.
``eh_link_split`` holds the credit counts of both sides, the isolation and the restart after a
re-admission.

Upstream, each channel has one buffer whose size is the cluster's credit count. An entry stores the flit
and its slice, taken from ``slice_of(addr)`` for REQ and from the cluster-side slice bit otherwise. An
age matrix keeps the entries in arrival order, and each slice takes its oldest entry whenever the split
holds a credit of that slice's buffer, so one slice's missing credit never holds up the other slice's
flits. A freed entry owes the cluster a credit, and the owed credits go out one a cycle. On RSP up and
DAT up a flit that reaches an empty buffer is offered to its slice in the next cycle.

The REQ buffer has a bypass, so the split adds no cycle to a filter-miss read. A request goes straight to
its slice when the split holds a credit of that slice and the buffer holds no entry of that slice, and it
is written into the buffer otherwise. A bypassed request owes the cluster its credit at once, as an entry
freed in its arrival cycle. The output mux of each slice is selected by the buffer's own registers, so
the path from the cluster's REQ port into the slice's request ingress is the slice hash, one compare and
the valid gate. Nothing more should go on this path, because it continues into the ingress in the same
cycle.

The split also counts the REQ credits the cluster holds, raised by each credit pulse and lowered by each
request taken. A REQ flit that arrives while the count is zero is dropped before the bypass and the
buffer, and it frees no entry. The count is zero until the first credit after reset or a re-admission.

Downstream, each slice has its own FIFO per channel, and the split returns its depth to that slice as
credits once the slice's first credit has come, after reset as after a re-admission. The heads of the two FIFOs of a channel take turns toward the cluster whenever the split holds a
credit of the cluster. A DAT down message locks the merge to its slice from its first beat until its last
(beat 3 of CompData, the only beat of AtomicData). A freed entry returns its credit to the slice in the
same cycle.

==============================  ========  ==============================================
Buffer or count                 Size      Notes
==============================  ========  ==============================================
REQ buffer                      4         Shared by both slices, with a bypass
RSP up buffer                   4         Shared by both slices
DAT up buffer                   8 beats   Shared by both slices
SNP FIFO, per slice             4         4 SNP credits to the slice after reset
RSP down FIFO, per slice        4         4 RSP down credits to the slice after reset
DAT down FIFO, per slice        4 beats   4 DAT down credits to the slice after reset
Slice credits held, per slice   4, 4, 8   REQ, RSP up, DAT up, returned by the slice
Cluster credits held            1-15      SNP, RSP down, DAT down, returned by the cluster
Cluster REQ credits, counted    0-4       REQ credits the cluster holds, to drop a REQ without one
==============================  ========  ==============================================

With a round trip of four cycles from a slice's flit to the credit it gets back, a FIFO of 4 lets one slice
send at the full link rate. The buffers take about 3,200 flops a cluster, most of them the 8 DAT up beats
and the 8 DAT down beats, so about 26,000 for the eight clusters.

While either slice holds the cluster fenced, the split drops the cluster's flits, ignores every credit
pulse, and holds every count in its reset state. The upstream buffers are emptied at once, and the
downstream FIFOs lose one entry a cycle, so they are empty within 4 cycles of the fence, long before the
sweeps allow a re-admission. In the reopening cycle the counts start again as after reset, and the
credits to the cluster start a cycle later, in the one-slice order. The model check of the two-slice
protocol found every order of the four credit returns after the reopening safe, so the split needs no
order between them.

Why two slices cannot deadlock
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

No wait in one slice depends on the other slice, apart from the shared buffers of the split units.

- Upstream, RSP up and DAT up are always sunk by the slices, so the split's shared buffers drain. A REQ
  held in the split waits only for its own slice's queue, which drains as that slice allocates or retries.
- Downstream, each slice has its own FIFO and credits in the split, and the cluster sinks every channel.
  A DAT down message that holds the merge waits only for beats its slice is already sending.
- At the memory port, RREADY and BREADY stay high, and W follows the AW order of the one master.
- At an I/O port, an R burst holds the merge only until RLAST, and a write line asks for its tracker only
  with all its data in, so the R merge cannot wait on a tracker held by a write waiting for W beats.
