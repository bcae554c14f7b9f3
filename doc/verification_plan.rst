Verification plan
=================

We verify the home node against the interface specification. One top-level testbench runs either build
with behavioral clusters, AXI masters and a memory, and a passive monitor feeds every handshake to a
transaction-level reference model written in C. The hardest units also have testbenches of their own.
Expected values come from the reference model, the golden memory or the testbench's own models, never
from the design. Bound checkers carry the concurrent assertions, and they run in every simulation.

The protocol is also model-checked at message level, outside CI.

Running
-------

====================================================  ==================================================
Command                                               Runs
====================================================  ==================================================
``make test``                                         Every test in ``dv/tests/unit_tests.txt``,
                                                      ``top_tests.txt`` and ``checks.txt``
``make top-test TEST=<name> CFG=<build> SEED=<n>``    One top-level test, ``CFG`` is ``payload``,
                                                      ``datahandling`` or ``payload_x2``
``make unit U=<name> SEED=<n>``                       One unit testbench
``make test-long``                                    The rows of ``dv/tests/top_tests_long.txt``,
                                                      outside CI
``make mutants``                                      Every row of the mutant table against its test
``make formal``                                       The formal proofs of ``dv/formal``
``make coverage``                                     Line and branch coverage under Verilator
``make model``                                        The model check, outside CI
``make gate-test GL_TEST=<name> SEED=<n>``            One top-level test on each build's netlist,
                                                      outside CI
``make xstart``                                       The netlist of each build started from X,
                                                      outside CI
``make equiv EQUIV_COMMIT=<commit>``                  Each routed netlist proved equal to its RTL,
                                                      outside CI
====================================================  ==================================================

A test passes when it ends without an error, a failed assertion or a watchdog expiry. Tests that fail for a
known reason stay in the suite and are listed in the known issues, each with a regular expression of the
failure message it excuses. The runners of ``make test`` and ``make coverage`` count such a run as a known
issue only when it exits with an error and every failure line of its log is a report whose message matches
the expression. Any other failure of that run fails the step, as do a time-out, a crash and a line that the
runner cannot classify, and the runner prints the reason.

CI runs ``make ci``. It runs lint, ``make test``, elaboration, the mutants and coverage in turn, and
``make formal`` beside them. The tracker-table order task takes most of the formal step on one core, so
the proofs are run beside the other steps to avoid leaving the other cores idle.

The suite scripts behind ``make test``, ``make mutants``, ``make coverage`` and ``make formal`` run one job
a core, counting the cores that the process may use (its CPU affinity, capped by a cgroup CPU quota), and
``JOBS`` overrides the count. Each starts its longest work first, so that a long run never starts last:

- ``make test`` writes the time of every run to ``<build>/logs/seconds.txt`` and starts the runs of the
  next suite longest first. Runs without a time go ahead, two-slice rows first and the unit runs and
  checks last.
- ``make coverage`` builds the two-slice testbench first, then the other top-level testbenches, and
  starts the runs of each testbench in the order of the same file.
- ``make formal`` starts its tasks in the order of their last logs in the build folder. Without logs the
  tracker-table order and unique tasks go first.

Runs outside CI
~~~~~~~~~~~~~~~

These rows are in ``dv/tests/top_tests_long.txt`` and run only in ``make test-long``. Each is a further
seed of a test that CI runs on the same build, or is too long for CI.

=============================================  ===================================================================
Run                                            Reason
=============================================  ===================================================================
``top:payload_x2:random:4``                    Further two-slice seed of ``random``
``top:payload_x2:random:5:start=random``       Further two-slice seed of ``random`` from a random start
``top:payload_x2:same_line:2``                 Further two-slice seed of ``same_line``
``top:payload_x2:backpressure:2``              Further two-slice seed of ``backpressure``
``top:payload_x2:backpressure:3``              An Evict's Comp reaches the cluster after a later request of the
                                               line was looked up
``top:payload_x2:backpressure:4``              The same case as seed 3
``top:payload_x2:io_random:2``                 Further two-slice seed of ``io_random``
``top:payload_x2:atomic_random:2``             Further two-slice seed of ``atomic_random``
``top:payload_x2:x2_fence_joint:2``            Further seed of the joint re-admission
``top:payload_x2:x2_readmit_credit:2``         Further seed of the re-admission credits
``top:payload_x2:scrub_catchup:1``             The two-slice scrub catch-up, too long for CI
``top:payload:random:2``                       Repeats seeds 1 and 3 and the random start
``top:datahandling:random:2``                  Repeats seed 1 and the random start
``top:payload:atomic_random:2``                Repeats seed 1
``top:payload:io_random:2``                    Repeats seed 1
``top:datahandling:io_random:2``               Repeats seeds 1 and 5
``top:payload:err_random:2``                   Repeats seed 1
``top:datahandling:err_random:1``              Repeats seed 2
``top:payload:fence_random:2``                 Repeats seed 1
``top:datahandling:fence_random:2``            Repeats seeds 1 and 4
=============================================  ===================================================================

A row "repeats" the others when it reaches no line, branch, cover property or covergroup bin that the kept
rows miss. We ran every row of ``random``, ``atomic_random``, ``io_random``, ``err_random`` and
``fence_random`` on both one-slice builds in the coverage testbenches of ``make coverage`` and compared the
points of each. The nine rows above together reach nothing that the 15 kept rows of those tests miss. The
seeds that found a design error (``io_random`` seed 5 and ``fence_random`` seed 4 on the data-handling
build) and the random starts stay in CI, as do the measurement rows, every row named in the design review
and every row that is the only one of its test on its build.

Top-level testbench
-------------------

``tb_eh`` instantiates one build with these models around it:

- Cluster models follow the cluster obligations and snoop answers of the specification exactly. They write
  unique values, check every read against the golden memory, and can be slowed per channel (credit delay,
  snoop delay, 1 to 4 downstream buffers, RSP down messages seen late). A line waiting in an Evict's
  eviction buffer answers every snoop as not held.
- A cluster model can hang at a chosen point: at once, at its next snoop answer, instead of a CompAck, at
  the DBIDResp of a WriteBack or Atomic, after k beats of a FwdData, or after its SnpResp to a forward and
  then k beats of the FwdData. A hung cluster sends nothing and
  returns no credit. At the hang the golden memory marks poisoned every line the cluster held unique and
  every beat of an owner's answer it never sent. On re-admission the cluster starts with an empty cache
  and returns its downstream credits 16 cycles after the READMIT write.
- Cluster models also send far atomics of every operation and size, and check each old value against the
  golden memory.
- AXI masters issue INCR, WRAP and FIXED bursts of every size and length, at unaligned addresses and with
  random strobes, several at once with random IDs, and hold VALID back on AW, W and AR and READY low on R
  and B. Every byte of a read beat in its lanes is checked against the golden memory.
- The memory slave answers reads after 24 cycles by default and writes after 4, optionally out of order and
  with READY held low, and can poison chosen beats through RUSER. It keeps poison per byte, so a masked
  write leaves the poison of the bytes it does not write.
- The golden memory keeps the last value and poison of every byte the test touched. It applies a far
  atomic when its AtomicData returns, or earlier when another reader sees the result, and applies each run
  of beats of an I/O write in one line as one step.
- The port monitor ``eh_tb_cover`` counts events at the ports for the counter test and samples the
  covergroups.
- The monitor ``eh_tb_monitor`` decodes every handshake of a cycle and calls the reference model, messages
  into the home first and messages out of it second.
- A checker in ``tb_eh`` fails any credit, READY or memory VALID during reset or the 1,024-cycle filter
  initialization, and fails when none comes within 256 cycles after it.

Every test ends with the same check. The clusters flush their caches, every cluster must hold its full home
credits and no unused protocol credit, memory must equal the golden memory on every touched line (poisoned
beats excepted), and the monitor reports every transaction still open.

The suite runs every test on both one-slice builds, and most of them on the two-slice build too. The
seeds are listed in ``dv/tests/top_tests.txt``. Further seeds and the two-slice ``scrub_catchup`` are in
``dv/tests/top_tests_long.txt``, which ``make test-long`` runs outside CI to keep CI near half an hour (see
`Runs outside CI`_).

==========================  ==============================================================================
Test                        Purpose
==========================  ==============================================================================
``init_reset``              Requests and AXI transfers presented during reset (8 cycles, then 1), an APB
                            access set up in the first cycle after reset, every queued request completed
``smoke``                   A read, a write-back, an I/O read and an I/O write
``flows``                   The flow table one step at a time, with memory reads and writes, snoops per
                            cluster, granted state, ack_count and final cache states compared per step
``same_line``               All agents on two lines
``same_set``                20 lines of one set, victims and busy ways. Fails if the set never fills or more
                            than 12 of its lines are held at once
``fwd_wb_cross``            WriteBack or Evict of the owner against a forwarded request, 0 to 3 cycles apart.
                            Fails if no WriteBack was overtaken
``fwd_order``               FwdData first and SnpResp first, forced. Fails if either order was not seen
``backpressure``            Slow credits and snoop answers, few downstream buffers, AXI and memory READY low,
                            memory out of order
``reset_mid``               Reset after 3,000 cycles of traffic, first requests queued across it, traffic
                            after it
``retry``                   Memory latency 300 cycles and 16 requests a cluster, so trackers run out. Fails if
                            nothing was retried
``poison``                  Poisoned beats read by clusters, forwarded, and read on I/O ports
``random``                  Random cluster and memory settings on random and set-conflict lines
``lat_miss``                Filter-miss latency, see `Measurements`_
``mem_occupancy``           Memory R channel occupancy, see `Measurements`_
``scrub_rate``              Scrub pass length and lookup slots taken by the scrubber, idle and under the
                            occupancy read load, see `Measurements`_
``lat_pair``                Two or three misses in one cycle, to one bank or to different banks, each within
                            6 cycles
``io_order``                Writes of one AXI ID seen in order by a cluster that caches the first line, and B
                            only after every snoop of the write is answered
``poison_fwd``              A poisoned beat kept through a shared and a unique forward, an I/O read and a
                            WriteBack, on DAT down, WUSER and RRESP
``reserve_starve``          Trackers full, a retried request of one cluster served within 5,000 cycles while
                            its new requests are retried
``victim_busy``             A ReadUnique waiting for memory while 24 other lines cycle its set, its way never
                            chosen as victim
``fwd_wait``                FwdData 400 cycles ahead of the owner's SnpResp, the next request of the line
                            after the SnpResp
``io_uclean``               I/O read and full-line write of a line held U clean
``relay_stall``             A requester that returns no RSP down credit while three sharers answer SnpInv
``wb_stale``                A WriteBack crossing a forward in both orders, still_valid and the memory writes
``atomic_basic``            Every operation and size on fresh lines, limits and CAS both ways at every aligned
                            offset, a line dirty elsewhere, shared with the requester, dirty in the requester,
                            a poisoned beat and misaligned atomics, then the latency of a filter miss
``atomic_random``           Atomics in 30 % of the random cluster operations, 5 % of them misaligned, with
                            I/O reads of the same lines. Fails unless every operation and size completed and
                            CAS both matched and failed
``atomic_corner``           Atomics on a line dirty elsewhere, clean elsewhere, dirty in the requester, shared
                            with the requester, shared elsewhere and held nowhere, with the snoops, memory
                            reads and writes and final states compared per step. Misaligned atomics with no
                            snoop and no memory access. A poisoned beat returned with poison and written back
                            poisoned. Every operation and size on pairs of 0x8000..., 0x7FFF..., all ones and 1
``atomic_counter``          Every cluster adds 1 sixteen times to one 64-bit counter that starts 32 below a
                            32-bit carry, so both builds cross it. The final value must be exact. The count is
                            kept small because same-line atomics run one after another, and
                            ``+counter_rounds=1000`` gives the full run
``io_random``               Random AXI shapes on every port over lines first held shared, unique clean and
                            unique dirty, while the clusters run random traffic. Fails unless every burst type
                            and size completed
``io_dma``                  Data-handling build. Six ports stream INCR bursts through pages of their own while
                            the clusters run random traffic on lines of those pages. Prints the bytes moved a
                            cycle
``io_rules``                Each AXI4 rule break of the specification, read and write, on every port, answered
                            SLVERR with zero read data and no byte written, and exclusive accesses of every size
                            answered OKAY
``mem_occupancy_rw``        Memory R channel occupancy with dirty evictions, see `Measurements`_
``regs_counters``           An APB write set up in the first cycle after reset, unmapped addresses, partial
                            PSTRB, then all eight counters against the events seen at the ports in a directed
                            and two random phases, with a disabled counter, an agent mask, a clear and a freeze.
                            CNT_CLEAR and the IRQ_STATUS W1C swept cycle by cycle across a poisoned memory beat
``err_ce``                  A single-bit filter flip found by a lookup and one found by the scrubber alone. Each
                            is corrected in place, counted once with its set and way, and sets IRQ_STATUS.CE
``err_ue``                  Two dirty and two shared lines of one set lost with every way to double-bit flips,
                            then read by a cluster and by an I/O port. Fails if a lost line is read without a
                            broadcast
``err_corner``              CleanUnique of a lost line answered with CompData, a WriteBack into an ERR set
                            written to memory, and a broadcast meeting an Evict whose Comp the cluster sees
                            400 cycles late. Fails if the broadcast misses the eviction buffer
``err_allway``              Seven ways of a set held by long reads and the last ERR way free, two misses parked
                            with ERR_WAY_STATUS.PARKED and IRQ_STATUS.UE, then released by the software clear
                            sequence before any held read returns
``err_random``              Random traffic of all clusters and I/O ports on eight sets, with single and double
                            flips injected every 200 to 600 cycles and the ERR ways cleared after each burst
``victim_dirty``            A miss whose victim is dirty at an owner that answers 300 cycles late must finish
                            within 200 cycles, and a read of the victim's line gets the written-back data
``fence_hang``              A hung sharer, an owner hung after two FwdData beats, a requester hung before
                            CompAck, a requester hung with full RSP down buffers, a WriteBack without data, a
                            retried requester hung on its unused credit, and an atomic granted over a dirty
                            owner whose operand never comes, with reads of its line and of others waiting
                            behind it and ERR_FENCE_LINE naming the line. Only the hung cluster is fenced, with
                            its cause, nothing reaches it once FENCE_STATUS shows it, every healthy request
                            completes, and the cluster is re-admitted. Case 7 stops a cluster as it sends the
                            Evict of a clean unique line and forces its fence 1 to 8 cycles after the REQ, so
                            the REQ is dropped, looked up after the fence or looked up before it. Each line is
                            read once the sweep is done. Fails unless at least one Evict was looked up after
                            the fence, seen as a poisoned write within 300 cycles of it. The suite runs case n
                            on its own with ``+fence_case=n`` and seed n + 1
``fence_dirty``             A fenced owner of 14 unique lines. Each of them reads poisoned afterwards, by access
                            or after the sweep's reclaim, ERR_LOST counts 14, and every other line reads clean
``fence_random``            Random traffic with one cluster hanging at a random point, then the fence, the
                            sweep, re-admission and traffic that includes the re-admitted cluster
``fence_err``               A dirty line lost with its way whose owner is then fenced, and a line never cached
                            in that set, both served poisoned until software clears the ERR ways
``fence_bound``             Fenced work and sweep time, see `Measurements`_
``fwd_stall``               Shared and unique forwards whose owner sends its SnpResp in the cycle after
                            the snoop, then 0 to 3 FwdData beats, and stops, with TIMEOUT 64 and, on the
                            two-slice build, lines of both slices. The owner's answer timer must run out
                            64 to 96 cycles after the snoop and fence it with cause 0 and the line. The
                            requester gets the beats received as sent and the others poisoned with zero
                            data, memory is written once with the same beats and poison, and ERR_LOST
                            names the line. Reads of the other clusters complete, and the owner is
                            re-admitted after the sweep. A control forward with all four beats after the
                            SnpResp must complete with no fence. ``+fwd_stall_case=n`` runs case n alone
``fence_cut_answers``       A dirty owner stops after 1 to 3 beats of its SnpRespData for an I/O read, with
                            TIMEOUT 64, and must be fenced with cause 0 and the line. The read must end
                            SLVERR, and memory must be written once with all four beats poisoned. Then
                            shared and unique forwards whose owner sends its SnpResp, 0 to 3 FwdData beats
                            and stops, fenced by FENCE_FORCE. The SnpResp must reach the link once, the
                            requester and memory get the beats sent and the others poisoned, and the
                            reference model must accept the memory write after the unique grant. Each
                            case logs the line in ERR_LOST and re-admits the owner.
                            ``+fence_cut_case=n`` runs case n alone
``io_part_poison``          Partial I/O writes over beats that memory returns poisoned, on a line held by no
                            cluster, shared, unique clean and unique dirty. A beat written whole reads clean
                            with the new data, and a beat written in part stays poisoned in memory, on CompData
                            and on AXI R until its other bytes are written. Where a dirty owner's line was
                            merged, the beat stays poisoned until a third write has covered the bytes of the
                            first one again. The golden memory finds the merge from the owner's answer
``scrub_corr``              Scrub slots with correctable errors, see `Measurements`_. Every single-bit flip
                            must be counted once in FILT_CE by the end of the next pass, and none as FILT_UE
                            or PLRU
``scrub_starve``            Every cluster reads lines of bank 0 only for 330 scrub periods. The rows read must
                            be back on the scrub grid within 1,000 cycles of the end of the load, and the pass
                            must read every row within 40,000 cycles, with at most 3 % of lookup slots taken
``scrub_starve_pass``       The ``scrub_starve`` load on bank 0 of slice 0 from the end of the initialization
                            for a pass and a quarter (1,280 periods, 640 on two slices), so the first pass is
                            starved from its first row to its last. The walker may take at most 3 % of the
                            lookup slots over the load, and the first two passes must each end within 40,000
                            cycles with every row read
``scrub_catchup``           SCRUB_PERIOD at 8, then 30,000 cycles in which every agent works on lines of bank 0
                            only, half the clusters on fresh lines and the others and the I/O ports on a pool
                            of 16 lines. Prints the deepest lag behind the scrub grid and the rows that fell
                            due on a full count. Once the agents are idle, the lag must fall to those rows within
                            the time bank 0 alone needs at two walk rows in three cycles, and the next idle
                            pass must take exactly 1,024 periods (8,192 cycles) and read every row
``lb_ce_burst``             Single-bit flips put into slot beats while the reads are held, eight lines of
                            several clusters released together, then sixteen rounds in which a cluster's
                            CompData and two I/O reads, every beat flipped, leave the line buffer side by side
                            at different offsets. ERR_LB_CE_COUNT must equal the flips read in every round
``timeout_write``           TIMEOUT lowered from 512 to 128 a few cycles into a slow snoop and raised back in a
                            second one, 128 trials that step the write across every phase of the tick, then
                            4,096 lowered to 1,024 during 900-cycle answers at eight phases. No healthy cluster
                            may be fenced. A cluster hung at a snoop across a drop from 4,096 to 1,024 and across
                            a rise from 1,024 to 4,096 must run out between the smaller limit and 1.25 times the
                            larger plus 16 cycles, while the other clusters and the I/O ports run traffic
``clear_twice``             A cluster fenced by FENCE_FORCE, an ERR-way clear started while it is fenced and
                            the cluster re-admitted during the pass. A later miss with no live holder in a new
                            ERR set must still be poisoned and logged. Then the same with a second START after
                            the re-admission, after which such a miss must read memory clean with no LOST event
``io_partial``              Partial I/O writes of every size over lines held by no cluster, shared, unique
                            clean and unique dirty, with and without owner data
``io_bandwidth``            Data-handling and payload builds. Whole-line and 4-byte streams on the I/O ports,
                            reads and writes, with the bytes moved a cycle printed
``cover_points``            The cover points that other tests reach only by chance, see `Cover points`_
``model_readmit_poison``    A dirty line lost with its way, its owner fenced and re-admitted, then reads of
                            the lost line and of a line never cached in the set before the ERR-way clear
                            (poisoned) and after it (clean), from the model check's counterexample
``req_no_credit``           Cluster 1 sends REQ flits of every non-atomic opcode during the filter
                            initialization, up to the cycle of the first REQ credit, then in each of 12
                            rounds a ReadUnique or CleanUnique of a line that cluster 2 shares while all its
                            REQ credits are in use, behind older requests of every other agent. Each flit
                            takes a txn ID that is kept out of use, so any answer to it fails, and the home
                            must not snoop, read or write its line or return a credit for it. The credited
                            requests of all clusters, and eight later ones of cluster 1, must complete
                            normally, and memory must match the golden memory. Fails unless at least 8
                            early flits and one round's flit went out without a credit
``reset_short``             One-cycle resets 4, 5, 17 and 60 cycles after a FENCE_FORCE of a stopped
                            cluster, during its sweep, in mid-traffic, in the filter initialization, and twice
                            two cycles apart, with every bound assertion on. After each, FENCE_STATUS is
                            read from cycle 1 with no wait state and must read 0, every register must read
                            its reset value after the initialization, the requests and AR queued at the
                            release must complete, and every cluster, the fenced one first, must be served.
                            The golden memory takes the memory image at each reset
==========================  ==============================================================================

A test prints its PASS line only when the testbench, the reference model and every bound assertion report
no error. A VPI callback counts every error the simulator reports, failed assertions included, as it
happens, and the count must be zero.

The monitor counts the REQ credits each cluster holds and keeps a REQ flit sent without one from the
reference model, because the home discards such a flit. Its count is capped at 4, so after a re-admission
it may run above the cluster's own count for a few cycles, which can only let a flit through.

Counter overflow cannot be reached in simulation at 48 bits, so ``regs_counters`` only checks that
CNT_OVERFLOW stays clear, and the wrap is left to the ``regs`` unit testbench.

Three runs start every register and array of the home node from random values (``START=random`` in
``dv/tests/top_tests.txt``), in two-state simulation, so control state must reach its defined value
through reset alone.

Two-slice build
---------------

The same testbench runs the two-slice top ``eh_hn_payload_x2`` with ``CFG=payload_x2``. The first line of
its RTL file list defines ``EH_TWO_SLICE`` for the whole compile, so the package gives the half-size
filter and the testbench widens the htids and memory IDs to 6 bits and PADDR to 13. The bound checkers of
``dv/sva/top.f`` bind to ``eh_home_node`` and so check both slices. The checkers of the split units are
added from ``dv/sva/top_x2.f`` once that list exists. The models change as follows.

- The cluster models keep their protocol credits per slice. A RetryAck must come from the slice of its
  request's line (the top htid bit), a PCrdGrant is a credit of the slice in its htid, and a retried request
  is re-sent with allow_retry 0 only once a credit of its own slice is held, the oldest such credit first.
  Every other htid goes back on the link with its slice bit.
- The memory slave takes 6-bit IDs and fails an AR or AW whose top ID bit is not the slice of its line.
  Reads are still answered after 24 cycles.
- Register tasks take a slice (``csr_read_at``, ``csr_write_at``, ``csr_write_slices``, ``wait_csr_at``
  and ``expect_csr_at``). PADDR[12] follows the slice only inside such a transfer, so the plain register
  tasks reach slice 0.
- The walker probe keeps its figures per slice. A tag bound into each ``eh_home_node`` records its scope
  and ``SLICE`` parameter, and each probe takes the slice of the node around it. We do not use an upward
  reference to ``SLICE`` because Verilator resolves it to one instance for both.
- ``same_set`` takes its twenty lines from one set of slice 0, because the hash uses the top five set bits
  and a set index alone would spread the lines over both slices.
- The scrub tests take SCRUB_PERIOD at its two-slice reset value of 72, so a slice's pass of 512 rows
  takes 36,864 cycles, as a one-slice pass of 1,024 rows at 36 does.
- ``scrub_rate`` checks the pass pulses, rows and slot share of every slice. The PASSES edges are read in
  slice 0 on the grid of that build, and PASSES of slice 1 must read 2 after the two idle passes.
- ``scrub_corr`` runs a stream of flips in each slice at once, armed through that slice's registers. Each
  kick line takes tag 0x3A5 of its set, or 0x3A4 where the hash puts 0x3A5 in the other slice, and the
  read load takes its lines from the two slices in turn. FILT_CE, FILT_UE, PLRU and PASSES are read in
  each slice and checked against that slice's flips.
- ``scrub_starve`` and ``scrub_catchup`` load one slice at a time, slice 0 first, with lines that the hash
  puts in that slice. Both slices share the memory port, whose R channel bounds the misses, so a load
  split between them would give each bank 0 only half the lookups of a one-slice run. The starve of
  slice 1 falls in its second pass, which is timed from its first PASSES edge. That edge is read in turn
  with the edge of slice 0, so it can be seen a few cycles late and the pass then reads a few cycles
  short. The catch-up writes SCRUB_PERIOD in the slice under test only and sets it back to 72 before the
  next slice, and the next idle pass must take 512 periods (4,096 cycles). The catch-up is the longest
  two-slice run, so it runs in ``make test-long``.
- ``scrub_starve_pass`` loads slice 0 alone, because one starved slice is enough for the requirement.

The two-slice rows of ``dv/tests/top_tests.txt`` are ``init_reset``, ``smoke``, ``flows``, ``same_line``,
``same_set``, ``random`` (seeds 1 and 2, and seed 3 from a random start), ``retry``, ``backpressure``,
``reset_mid``, ``atomic_random``, ``io_random``, ``poison``, ``lat_miss``, ``mem_occupancy``,
``scrub_rate``, ``scrub_corr``, ``scrub_starve``, ``scrub_starve_pass``, ``scrub_lone``, ``req_no_credit``,
``reset_short``, ``fence_bound``, ``fence_slices`` and ``regs_slices``. The directed tests of the split
units are added beside them. The last two also run on the one-slice builds.

==================  ========================================================================================
Test                Purpose
==================  ========================================================================================
``fence_slices``    ``fence_bound`` with lines taken from each slice in turn and twice the waiting
                    requests. The bound is timed per slice from the first cycle of ``irq_fence``. Both
                    slices must sweep and record the fence. READMIT written in slice 0 alone must leave the
                    cluster fenced in both slices and without a credit, and the write in slice 1 re-admits
                    it
``regs_slices``     Both slices count the same eight events over all agents under light traffic on lines of
                    both. Each counter must equal the events of its own slice at the ports (a request by
                    its line, a snoop, RetryAck or PCrdGrant by its htid, a memory access by its ID), and
                    SLICE_ID must give the slice and the slice count
``x2_merge_order``  One cluster returns its single SNP, RSP down and DAT down buffer up to 40 cycles late
                    while it reads, is snooped on and evicts lines of both slices at once. One I/O port
                    holds BREADY and RREADY low for 300 cycles while writes and then reads of both slices
                    complete, and then bursts of one ID alternate between the slices. Fails unless each
                    of the five merges turns from slice 0 to 1 and from 1 to 0, and the port takes a write
                    and a read burst while the latest burst of its ID is for the other slice and open.
                    See `Cover points`_
``x2_dr21``         Eight rounds on one port, alternating ports: RA reads a whole page of slice 0 (64
                    lines) and RB at least 8 lines of slice 1, sent once RA's first R beat is out, so the R
                    merge holds RB until RA's RLAST. WB writes 4 lines of slice 1 and WA 16 of slice 0 once
                    RB has read 8 lines from memory while RA still has 8 or more lines without a tracker.
                    Memory answers reads after 60 cycles, and RREADY is low in 30 % of cycles in half the
                    rounds. Every burst must complete with the golden data, RA must hold all 8 of the
                    port's slice-0 trackers at some point, and a round still open after 20,000 cycles
                    fails the test at once as a deadlock
==================  ========================================================================================

Every two-slice row above runs in ``make test`` with its listed seed. The ones that fail are listed in
``doc/known_issues.rst`` with their reasons. Further seeds of the random, re-admission and scrub catch-up
tests are in ``dv/tests/top_tests_long.txt`` and run in ``make test-long``, outside CI.

These figures were measured on the two-slice top with ``make test`` (``scrub_catchup`` with ``make
test-long``).

=======================================  ======================================================  =================
Target                                   Measured                                                Test
=======================================  ======================================================  =================
Filter miss to ARVALID, alone            4 cycles in each of 16 reads, both slices               ``lat_miss``
I/O read miss, AR to ARVALID, alone      6 cycles in each of 8 reads, both slices                ``lat_miss``
Filter miss to ARVALID, under load       min 4, mean 5.29, max 48 cycles over 960 reads          ``lat_miss``
Memory R channel busy, 8 clusters        100.0 % of 20,000 cycles                                ``mem_occupancy``
Idle scrub pass                          36,864 cycles and 512 rows in each slice                ``scrub_rate``
Scrub pass under load                    36,864 cycles in each slice                             ``scrub_rate``
Lookup slots taken by the walker         0.00 % in each slice under load                         ``scrub_rate``
Same, a flip every 64 cycles             1.17 % in each slice, 431 correction writes each        ``scrub_corr``
Flips counted by the next pass end       577 of 577 in FILT_CE in each slice, none as FILT_UE    ``scrub_corr``
                                         or PLRU
Scrub pass after a starve of bank 0      36,864 cycles (slice 0) and 36,861 (slice 1), at most   ``scrub_starve``
                                         32 rows behind the grid
Lookup slots after a starve of bank 0    0.69 % in each slice                                    ``scrub_starve``
Scrub catch-up at SCRUB_PERIOD 8         deepest lag 34 rows in each slice, back on the grid     ``scrub_catchup``
                                         138 and 126 cycles after the agents went idle, next
                                         pass 4,096 cycles
Starve of a pass and a quarter           passes of 39,174 and 34,561 cycles, 1.20 % of slice     ``scrub_starve_pass``
                                         0's slots
Fenced work after the first fence        28 cycles (slice 0) and 29 (slice 1)                    ``fence_slices``
Port trackers of RA in the DR-21 case    all 8 of slice 0, every burst done, at most 911 cycles  ``x2_dr21``
                                         a round
=======================================  ======================================================  =================

Netlist tests
-------------

The synthesized netlist of each build runs in four-state simulation with the PDK's cell models, timing
off. The three SRAM macros are simulated by models of our own in ``dv/gl``, written from the pins and arcs
of their Liberty files. A read returns the word after the clock edge, a write takes the bit mask, and a
word that was never written reads as X. An enable, write enable or address at X spoils every word it could
reach and the read data. The two ports of the 64 x 32 macro have no conflict handling, so a word written by
one port and accessed by the other in the same cycle is X.

``make gate-test`` runs ``smoke`` of ``tb_eh`` on each netlist (``GL_TEST`` names another test and
``GL_NETLIST`` another netlist). The bound checkers are left out of its file list, and the walker probe's
bind and the count of bound assertions are left out under ``EH_GATE_LEVEL``, because the netlist keeps
none of the modules they reach into. The monitor, the reference model and the golden memory check the run
at the ports as they do on the RTL.

``make xstart`` starts every flop and every macro word and output of the netlist at X, with the clusters,
I/O masters and memory idle and known. Reset is held for 8 cycles (``+reset_cycles=<n>`` sets another
count). Outputs are read 1 ns after each falling edge, and cycle 1 is the first with ``rst_n`` high. The
run covers reset, the filter initialization and 256 idle cycles after it, to cycle 1,280.

The control outputs are not listed by hand. The bench reads the declarations of ``dv/tb/eh_tb_dut.svh``
for names and widths and the build's top module in ``rtl/top`` for directions, and takes every output
VALID, READY and credit, PSLVERR and the three interrupts. That gives 68 bits on the payload build and 64
on the data-handling build. A control output that the per-cycle check leaves out, or checks at another
width, fails the run, as does a file that cannot be read.

The checks are these:

- In reset, from the first falling edge on (one rising edge has then seen ``rst_n`` low), every REQ, RSP
  up and DAT up credit, AWREADY, WREADY and ARREADY of every I/O port, the three memory VALIDs and PREADY
  must be low.
- From cycle 1, every control output bit must be known. Each bit found at X or Z is named once.
- In every cycle, no snoop, RSP down or DAT down VALID, no I/O BVALID or RVALID, no memory AWVALID,
  WVALID or ARVALID and no interrupt may be high, and WREADY stays low because no AW is sent.
- AWREADY and ARREADY are low to cycle 1,024 and high on every port from cycle 1,025. BREADY and RREADY of
  the memory port are high from cycle 2.
- Every cluster receives 4 REQ credits in cycles 1,025 to 1,028, 4 RSP up credits in cycles 1,026 to
  1,029 and 8 DAT up credits in cycles 1,026 to 1,033, one a cycle, and no other credit.
- PREADY is low in cycle 1. STATUS is read with its setup phase in cycles 1, 1,024 and 1,026, and must
  read 0, 0 and 1.
- From cycle 1,088, every register of ``sw/eh_regs.h`` is read once, back to back. Each read must complete
  without wait states and without PSLVERR, and return the reset value of the register summary in
  ``doc/registers.rst``, with every bit known. STATUS is the one exception and reads 1 (INIT_DONE). A
  register in the header without a row in the summary, or the reverse, fails the run.

``make gl-models`` runs first. It checks the models against the operation tables of the data sheets: a
word never written, masked writes, a hold without enable, write-through, an unknown write enable, and a
read of the word the other port writes in the same cycle. It also drives the single-port RAM wrapper at
each size the design uses, with the macros in place, and reads back the top word, the word one top address
bit below it and a masked write, which checks the models' address ranges and the wrapper's mapping of
tiles, masks and data.

The ``smoke`` and ``make xstart`` rows were run (seed 1) on the netlists that the layout of the release
RTL started from, revision ``51d780b``. The ``flows`` row ran on the netlist of an earlier RTL. The
X-start times are with the compiled netlist already in the simulator's cache. Both tests need ``make synth`` first, which takes about 9 minutes for both builds,
so they stay outside CI.

==================================  ==============  ==========================================  ===========
Target                              Build           Result                                      Time
==================================  ==============  ==========================================  ===========
``make gate-test``                  payload         ``smoke`` passes, 1,313 cycles              3.4 CPU-min
``make gate-test``                  data handling   ``smoke`` passes, 1,313 cycles              3.3 CPU-min
``make gate-test GL_TEST=flows``    payload         ``flows`` passes, 3,688 cycles              8.0 CPU-min
``make xstart``                     payload         68 of 68 bits known from cycle 1, credits   1.2 s
                                                    and READY on their cycles, 69 reads right
``make xstart``                     data handling   64 of 64 bits known from cycle 1, credits   1.3 s
                                                    and READY on their cycles, 69 reads right
==================================  ==============  ==========================================  ===========

Both tests also pass on the routed netlists of both builds (``GL_NETLIST`` set to the router's results),
where the clock tree runs without delays. The X-start checks described above have not yet been run on the
routed netlists. The X-start run also passes with a reset of one cycle (``PLUSARGS=+reset_cycles=1``),
where no cycle is sampled in reset. With no reset at all (``+reset_cycles=0``) it fails with 218 errors
on the payload build and 198 on the data-handling build. It names all 68 and 64 control bits as X in
cycle 1, finds the credits off their cycles and 61 of the 69 register reads wrong.

``make equiv`` proves each routed netlist equal to the RTL of the commit it was built from, with the 30
SRAM macros compared at their pins. It proves the synthesized netlist against the RTL, guided by the
stages that ``make synth`` writes, then the routed netlist against the synthesized one register by
register. An x that the RTL leaves (a case without a default) may take any value, and the first proof
lets the RTL's registers start in any state that matches the netlist's. A run that ends without an
answer fails. The routed netlists of the release RTL (revision ``51d780b``, whose ``rtl/`` the release
keeps) gave these results, with the stages written by the synthesis that the layout started from. The
wall times are those of the proof jobs, from their start to the verdict.

==============  ===========================================  ===========  ===========
Build           Proof                                        Result       Wall time
==============  ===========================================  ===========  ===========
payload         synthesized netlist against the RTL          equivalent   331 s
payload         routed netlist against the synthesized one   equivalent   9 s
data handling   synthesized netlist against the RTL          equivalent   146 s
data handling   routed netlist against the synthesized one   equivalent   8 s
==============  ===========================================  ===========  ===========

A single job of a routed netlist against the RTL, with the same hints, also passes. On the routed payload
netlist of an earlier RTL it took 2,262 s, against 662 s for the two steps, so ``make equiv`` keeps the two
steps.

Unit testbenches
----------------

Each unit testbench checks its unit against a model of its own and fails if a listed scenario was never
reached.

=================  ===================================================================================
Unit testbench     Scope
=================  ===================================================================================
``req_ingress``    Both builds side by side against an ingress model: age order, retries, grants,
                   reservations, the port limit, reset in mid-traffic
``tracker_table``  Against a model in allocation ranks: chains, cancels, victims ahead of chains, busy
                   ways, parking, slot limits, reset in mid-traffic
``filter_pipe``    Against a model of the filter contents: initialization length, set interlock, bank
                   rule, re-issue priority, fill and victim, injected single and double bit errors, PLRU
                   parity, random traffic. The walker's reports, clear_pass over a queued clear pass and
                   one shared with a sweep, and a scrub catch-up: bank 0 read by lookups in every cycle
                   at period 8 until 300 rows have fallen due on a full count, then the rows read in
                   each bank and their order, the other banks on their grid, the claim gap, the catch-up
                   rate, the offsets and the pass length after it
``pe_decide``      The F2 decision table, directed flows and random lookups against the flow rules
``pe_flow``        Protocol engine and snoop unit with behavioral clusters, memory, router and bridge,
                   one directed case per flow
``line_buffer``    Against a slot model, with errors injected into the RAM array
``mem_if``         Against an AXI4 memory model and a slot model
``io_bridge``      AXI masters, a behavioral home and a golden memory
``regs``           Register block and error manager of both builds, map read from the header
``atomic``         Far-atomics unit on a line buffer against a C model of the operations: every operation,
                   size and aligned offset, corner values, poison, 16 atomics asked in one cycle for the
                   rate, random operations beside bank traffic of the other ports
``fence_ctl``      Fence control: tick period, TIMEOUT written during a wait, one fence a cycle with its
                   cause and line, repeated timeouts ignored, sweep and re-admission
=================  ===================================================================================

Cover points
------------

A cover point counts only where a test fails when it is not reached, or where a covergroup or a cover
property records it in the coverage database. The status below names the tests that require the point, or
says why no test is needed. ``make coverage`` fails when a status names no test of
``dv/tests/top_tests.txt`` or ``dv/tests/unit_tests.txt`` and gives no such reason.

The directed test ``cover_points`` requires the points that other tests reached only by chance or not at
all. It fills a set with S, clean U and dirty U lines to force each kind of victim, and holds back the
sharers' snoops so that InvAcks are relayed after the CompData. It lets a CleanUnique lose its copy to a
ReadUnique sent a cycle earlier, writes part of a line in each line state and checks the WSTRB of the
memory write, reads and writes FIXED bursts at unaligned addresses, and sends two writes of one AXI ID
while a cluster holds back the CompAck of the first line.

The covergroups of ``eh_tb_cover`` are sampled from the ports and the cluster models' view of each line.
The requester's own state is taken when its REQ flit is sent, and the target's state when the SNP flit
arrives. Each test prints the figures on a ``COVER`` line in the simulator. Verilator returns 0 from
``get_coverage()`` and does not apply ``ignore_bins``, so ``make coverage`` reads every bin from the
coverage database instead.

================  =========================  ==========================================  =====  ===========
Covergroup        Sampled at                 Crosses                                     Bins   Unreachable
================  =========================  ==========================================  =====  ===========
``cg_request``    Every REQ flit             Opcode by line state (I, S, U clean,        62     9
                                             U dirty), opcode by the requester's own
                                             state
``cg_atomic``     Every Atomic REQ flit      Operation by size, line state by alignment  37     0
``cg_snoop``      Every SNP flit             Snoop by the target's state                 29     6
``cg_io_burst``   Every AR and AW handshake  Direction by burst type by size, burst      51     1
                                             type by alignment
``cg_io_state``   Every AR and AW handshake  Direction by whole or part line by line     24     4
                                             state
================  =========================  ==========================================  =====  ===========

A bin that no legal stimulus can reach is listed in ``dv/coverage/bins_excluded.txt`` with its reason.
``make coverage`` fails on a bin that is neither hit nor listed, and on a listed bin that was hit.

=============================================  ============================================================
Unreachable bins                               Reason
=============================================  ============================================================
``cg_request``, ReadShared from SC, UC, UD     A cluster sends ReadShared only for a line it does not hold
``cg_request``, ReadUnique from UC, UD         ReadUnique is sent only for a line not held or held SC
``cg_request``, CleanUnique from UC, UD        CleanUnique is sent only for a line held SC, and a snoop can
                                               only take that copy to I before it leaves
``cg_request``, WriteBack from UC              A WriteBack leaves a UD line, and a snoop takes a dirty copy
                                               to SC or I, never to UC
``cg_request``, Evict from UD                  An Evict leaves a clean line, and a line in the eviction
                                               buffer is never written
``cg_snoop``, SnpShared to I and SC            SnpShared goes only to the U owner, which holds UC or UD until
                                               its own WriteBack or Evict completes
``cg_snoop``, SnpFwdShared and SnpFwdUnique    A forward goes only to the U owner, which still holds the line
to I and SC                                    when the forward arrives
``cg_io_state``, reads of part of a line in    Reads are sampled as whole lines. The cross names these bins
every state                                    in ``ignore_bins``, which Verilator does not apply
``cg_io_burst``, WRAP not aligned              An unaligned WRAP breaks an AXI4 rule and is answered SLVERR
                                               by the port. Only legal bursts are sampled
=============================================  ============================================================

Some bins are still reached only by the random tests, for example a misaligned Atomic on a line held U
dirty, or a WriteBack sent after a snoop took its line to SC. If one of them is missed, the step fails
and a directed test is due.

Flows
~~~~~

=======  ========================================================  ==========================================
ID       Point                                                     Status
=======  ========================================================  ==========================================
CP-F01   ReadShared of an I line, of an S line                     ``flows``
CP-F02   ReadShared forwarded by a dirty owner, with memory write  ``flows``, ``pe_flow``
CP-F03   ReadShared forwarded by a clean owner                     ``flows``, ``pe_flow``
CP-F04   Forward answered held 0, memory read instead              ``pe_flow``
CP-F05   ReadUnique of I, of S, of S held by the requester         ``flows``
CP-F06   ReadUnique forwarded, UC and UD granted                   ``flows``
CP-F07   CleanUnique with a copy, n other sharers                  ``flows``
CP-F08   CleanUnique without a copy, line I and line S             ``flows``
CP-F09   CleanUnique without a copy, line U elsewhere              ``cover_points``
CP-F10   WriteBack with still_valid 1 and 0                        ``flows``, ``fwd_wb_cross``
CP-F11   Evict of UC and of SC                                     ``flows``
CP-F12   Atomic, every operation and size, aligned                 ``atomic_random``, ``atomic_corner``
CP-F13   Atomic misaligned                                         ``atomic_corner``
CP-F14   I/O read of I, S, U clean, U dirty                        ``flows``
CP-F15   I/O write of a whole line to I, S, U dirty                ``flows``
CP-F16   I/O partial write, owner returns data, owner returns      ``cover_points``, ``io_partial``
         none, line I or S
CP-F17   Victim of an S line, a clean U line, a dirty U line       ``cover_points``, dirty U also ``pe_flow``
CP-F18   Lookup parked with every way busy, parked for want of an  ``tracker_table``
         internal tracker, released
=======  ========================================================  ==========================================

Corner cases
~~~~~~~~~~~~

=======  ========================================================  ==========================================
ID       Point                                                     Status
=======  ========================================================  ==========================================
CP-C01   Owner's WriteBack crossing a forwarded snoop              ``fwd_wb_cross``
CP-C02   Back-invalidation of a dirty line while a read to the     ``victim_dirty``
         same set waits
CP-C03   RetryAck and PCrdGrant to one cluster in flight together  not required in simulation, left to the
                                                                   request ingress proof
CP-C04   Far atomic on a line dirty in another cluster             ``atomic_corner``, ``atomic_basic``
CP-C05   Uncorrectable filter error on a dirty line                ``err_ue``, ``fence_err``
CP-C06   FwdData before SnpResp and after it                       ``fwd_order``
CP-C07   InvAcks before and after the CompData                     ``cover_points``
CP-C08   Victim entered ahead of a waiting chain and of a          ``tracker_table``
         released head
CP-C09   New request retried while its cluster holds a             ``req_ingress``
         reservation
CP-C10   I/O head using its reservation, port at its limit         ``req_ingress``
CP-C11   Two I/O writes of one ID, the first behind an open        ``cover_points``
         cluster request
CP-C12   Poison from memory to a cluster, through a forward, to    ``poison``
         an I/O read
CP-C13   Reset in mid-traffic                                      ``reset_mid``, ``tracker_table``,
                                                                   ``req_ingress``
CP-C14   A transfer presented in the first cycle after reset and   ``init_reset``, ``filter_pipe``
         after initialization
=======  ========================================================  ==========================================

Two-slice build
~~~~~~~~~~~~~~~

These points are cover properties of the checkers of the split units, of ``eh_slice_sva`` and of
``eh_filter_pipe_sva``, and ``make coverage`` fails when one is not hit or not in the data. A merge order
counts only when the flit, message, burst or B of one slice leaves while the other slice has one waiting
in the split, and the other slice's goes next. A burst of an ID counts as waiting when the port takes it
while the latest burst of that ID is for the other slice and still open at the port.

=======  ========================================================  ==========================================
ID       Point                                                     Status
=======  ========================================================  ==========================================
CP-X01   A cluster's REQs of consecutive cycles to slice 0 then 1  ``x2_merge_order``, ``link_split``
         and 1 then 0 (``c_req_slice_0_then_1``,
         ``c_req_slice_1_then_0``)
CP-X02   SNP merge, slice 0 then 1 and 1 then 0                    ``x2_merge_order``, ``link_split``
         (``c_snp_merge_0_then_1``, ``c_snp_merge_1_then_0``)
CP-X03   RSP down merge, both orders (``c_rspd_merge_0_then_1``,   ``x2_merge_order``, ``link_split``
         ``c_rspd_merge_1_then_0``)
CP-X04   DAT down merge of whole messages, both orders             ``x2_merge_order``, ``link_split``
         (``c_datd_merge_0_then_1``, ``c_datd_merge_1_then_0``)
CP-X05   I/O R merge of whole bursts, both orders                  ``x2_merge_order``, ``io_split``
         (``c_r_merge_0_then_1``, ``c_r_merge_1_then_0``)
CP-X06   I/O B merge, both orders (``c_b_merge_0_then_1``,         ``x2_merge_order``, ``io_split``
         ``c_b_merge_1_then_0``)
CP-X07   A write and a read burst of an ID for one slice while     ``x2_merge_order``, ``x2_io_alternate``,
         that ID is open at the other (``c_aw_id_wait``,           ``io_split``
         ``c_ar_id_wait``)
CP-X08   Joint re-admission: armed in one slice only, armed in     ``x2_fence_joint``, ``fence_slices``
         both, the link reopened and a REQ sent after it
         (``c_armed_alone``, ``c_joint_readmit``,
         ``c_link_reopened``, ``c_req_after_reopen``)
CP-X09   Scrub read of the lookup's set cancelled in F1            ``scrub_lone``, ``filter_pipe``
         (``c_scrub_cancel_w1``)
CP-X10   Scrub read of the lookup's set cancelled in F2            ``scrub_lone``, ``filter_pipe``
         (``c_scrub_cancel_w2_set``)
=======  ========================================================  ==========================================

Design review findings
~~~~~~~~~~~~~~~~~~~~~~

Each finding of the design review gets the cover point below. The status is kept in the review table.

======  =========================================================================================
ID      Point
======  =========================================================================================
DR-01   A victim chosen in a set where another way is held by an open tracker
DR-02   A forward whose data arrives before the owner's SnpResp, with a request of the line waiting
DR-03   An I/O request owed a tracker while clusters are being retried
DR-04   A scrub or sweep read of a set that a lookup is writing
DR-05   A snoop answered without data for an I/O read and for a partial I/O write
DR-06   A requester that never sends CompAck, WriteData or its operand
DR-07   A requester with full RSP down buffers while a sharer's InvAck arrives
DR-08   A WriteBack missing in a set with an ERR way, and a stale WriteBack
DR-09   A full scrub pass under the occupancy load
DR-10   A filter miss under load, timed
DR-11   A fenced cluster with dirty lines and open trackers
DR-12   A sweep with more U lines than reclaim trackers
DR-13   A hung sharer while a healthy requester waits for its InvAck
DR-14   Two writes of one AXI ID, the first waiting behind a cluster request
DR-15   A CleanUnique that lost its copy, in a set with an ERR way
DR-16   A poisoned line forwarded, and written back
DR-17   A new request at the head while its cluster holds a reservation
DR-18   A miss in a set with an ERR way after the owner was fenced
======  =========================================================================================

Stashing
--------

Stashing of I/O writes is specified and model-checked but not yet built, so its tests are planned with
its RTL. The cluster models will then follow the target obligations of the specification and accept or
decline each SnpStash as a test asks, or at random. The reference model will check that SnpStash goes
only after every snoop answer of its write and only to a target that was live and enabled at the write's
lookup, that the stash CompData is SC with ack_count 0 and the written line, that B never waits for the
stash, and that no fence of a target poisons a stashed line. Each test below comes from a case that the
model check or the review found.

==========================  ====================================================================  =======
Test                        Purpose                                                               Status
==========================  ====================================================================  =======
``stash_evict_cross``       SnpStash reaches a target whose Evict of the line waits for a         planned
                            delayed Comp. The target must decline and drop the line, and the
                            write's line must stay out of its cache (model check)
``stash_fill_evict``        A fill looks up while another cluster's Evict of the line waits for   planned
                            a delayed Comp. The fill must send no snoop and the other cluster
                            drops the line at its Comp (model check)
``stash_flush_clear``       A stash accepted just before software stops reads for an ERR-way      planned
                            clear, and a SnpStash while they are stopped. The flush must wait
                            for the accepted stash, the later one must be declined, and no line
                            may stay cached after the clear without an entry (model check)
``stash_fence_clean``       The target fenced after its StashAck, before and after the fill's     planned
                            lookup. The line must read clean afterwards, memory must stay
                            unpoisoned through the sweep, and no LOST event is logged (ST-1)
``stash_fill_park``         The case of ST-2 on one set, with eight stash writes over lines       planned
                            shared by one cluster and reads of eight other lines of the set
                            while the fills wait. Every fill and every read must complete (ST-2)
==========================  ====================================================================  =======

Reference model
---------------

The reference model (``dv/model/eh_ref.c``) follows every transaction from the messages at the ports. It
knows the specification and nothing of the RTL.

It checks these properties:

- Every message is legal for its channel. Opcode, tracker, txn_id and credits are checked, and so are a
  second request to one line and allow_retry 0 without a credit.
- The snoops of each flow match the holders when the transaction started, the requester is never snooped,
  and ack_count equals the SnpInv sent and the InvAcks relayed.
- There is one writer or many readers. CompData, FwdData and I/O read data equal the last written value,
  memory writes equal the expected line, and poison is right per beat.
- Every request gets exactly one completion, with the right state, and CompAck follows the data and the
  InvAcks. A WriteBack writes memory exactly when still_valid is 1, and an Evict or WriteBack never reads
  memory.
- An atomic executes after its operand and line are in, and returns the right old value, error and poison.
- Memory and I/O AXI traffic is one line per memory access, with the right IDs, beat counts, LAST and
  responses.
- At the end, no transaction is left open. Each open one is reported with what it is missing.

The testbench tells the model four things it cannot see at the ports: a set where it injected a double-bit
filter error, a cluster it hung, a re-admission and the software clear of the ERR ways. The model then
checks the following.

- A SnpUnique to a cluster that is not the owner is a broadcast. It is legal only in a set with an injected
  error, and it must reach every live cluster other than the requester, the requester too for CleanUnique
  and Atomic. Data and poison of the recovered line are checked as for any other read.
- From two cycles after a hang, the model takes the fence as done. Snoops pending at the hung cluster count
  as answered with held 0, its own trackers need nothing more from it, and every line it held unique, or
  the beats of an owner's answer it never sent, are lost. Each copy of a lost beat must be poisoned until
  the beat is written again, and a reclaim may write it poisoned on a tracker of its own.
- After a fence and until the ERR clear, a broadcast that no live cluster answers held must serve poison.
- Where the hang leaves open whether a line was lost (a ReadUnique not answered yet, an Evict in flight),
  the first copy seen decides.

On the two-slice build the monitor tells the model the slice count. The model then takes 64 htids, slice 1
holding 32 to 63, and the memory IDs are the same numbers. It checks these rules as well.

- Every tracker serves only lines of its own slice, whether it is first seen on a snoop, a completion or a
  memory access.
- Protocol credits are counted per slice. A RetryAck must come from the slice of the request's line, a
  PCrdGrant must answer a RetryAck of its own slice, and a request sent with allow_retry 0 must hold a
  credit of the slice of its line.
- The ERR-way sets are kept per slice, so a broadcast is legal only where the same slice had an injected
  error. The testbench names such a set by a line of it (``eh_ref_err_line``) or by its index over the
  slice number.
- A hang fences the cluster in both slices, and a re-admission is the joint one.

It does not follow filter contents, PLRU choices, arbitration order or timing, and it does not check that
an I/O write's B waits for its snoop answers.

Assertions
----------

Concurrent assertions sit in checker modules under ``dv/sva``, bound into the RTL, and run with every test.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Checker
     - Bound into
     - Checks
   * - ``eh_link_sva``
     - each cluster link
     - Valid, credit and fields known. The home holds at most 4 REQ, 4 RSP up and 8 DAT up buffers. Every
       flit in either direction uses a credit returned earlier. Downstream counts stay within 15
   * - ``eh_axi_sva``
     - each I/O port and the memory port
     - Signals known. VALID held with a stable payload until READY on all five channels. WLAST and RLAST on
       beat LEN, W may lead AW. B and R only for open IDs, B only after the last W beat
   * - ``eh_apb_sva``
     - APB port
     - Setup then access, stable until PREADY, PENABLE drops after a transfer, PSTRB 0 on reads, signals
       known
   * - ``eh_regs_sva``
     - ``eh_regs``
     - No wait states, PREADY low in reset, read data stable, known responses
   * - ``eh_req_ingress_sva``
     - ``eh_req_ingress``
     - REQ credits at most 4 and only after initialization. Offers and retries only after initialization.
       Reservations within the agent slots. Retry path room. A port holds at most 8 trackers
   * - ``eh_tracker_table_sva``
     - ``eh_tracker_table``
     - Allocation and victims only to closed entries. Agent slots plus agent entries equal 28, internal
       entries at most 4. One chain head per line, successors of the same line, at most one predecessor.
       Closes, re-issues, decisions and parks only of open entries that do not wait
   * - ``eh_filter_pipe_sva``
     - ``eh_filter_pipe``
     - Nothing before initialization, which takes 1,024 cycles on all banks. A re-issue that can enter wins F0. Set
       interlock. An F3 write owns its bank. One read a cycle. One tag match, hits and free ways never ERR,
       legal victims
   * - ``eh_protocol_engine_sva``
     - ``eh_protocol_engine``
     - A tracker closes only after its snoops, memory accesses, forward, CompAck, WriteData, operand and
       I/O events. Order pulses after the snoops. Messages only to the requester, CompData only with the
       line in the slot, one read and one write per tracker, held write offers, consistent decisions and
       filter writes
   * - ``eh_snoop_unit_sva``
     - ``eh_snoop_unit``
     - A multicast only with room at every target. Credits counted and bounded, a flit only with a credit.
       Queue order and bounds. One post and one answer per tracker and cluster
   * - ``eh_line_buffer_sva``
     - ``eh_line_buffer``
     - Memory data always taken. One write and one read per bank a cycle. Nothing taken in reset. Read data
       two cycles after each grant and only then
   * - ``eh_sram_2p_sva``
     - every ``eh_sram_2p``
     - No read of the row that is written in the same cycle
   * - ``eh_mem_if_sva``
     - ``eh_mem_if``
     - One-line INCR bursts, WLAST on the fourth beat, no second read or write of an open ID, RREADY and
       BREADY high, R and B only for open IDs, nothing before initialization, slot writes never wait,
       poison reported with its beat
   * - ``eh_io_bridge_sva``
     - ``eh_io_bridge``
     - No READY in reset or initialization. AXI stability per channel, B after W, no EXOKAY. Stable slot
       requests and line requests. W only for an accepted AW, R only for an accepted AR, LAST placed
   * - ``eh_err_mgr_sva``
     - ``eh_err_mgr``
     - Registered interrupts, records kept and saturating, the fence line kept with its record and a fence setting IRQ_STATUS.FENCE
   * - ``eh_fifo_sva``
     - every ``eh_fifo``
     - No push into a full FIFO without a pop, no pop from an empty one, count, empty and full consistent.
       With the head register: entries only behind a full head, head loaded from the push or the oldest
       entry and held until popped
   * - ``eh_rsp_router_sva``
     - ``eh_rsp_router``
     - Upstream credits within the buffers and none before initialization, flits only on a held credit.
       Lanes by tracker parity, slot read data on time, nothing to or from a fenced cluster, sent pulses
   * - ``eh_atomic_unit_sva``
     - ``eh_atomic_unit``
     - One take and one done a cycle, takes only of requesting trackers, dones only of taken ones, result
       queue bounds
   * - ``eh_fence_ctl_sva``
     - ``eh_fence_ctl``
     - Ticks never in consecutive cycles, and each gap between ticks within the quarters of the limits in
       force since the last tick
   * - ``eh_event_counters_sva``
     - ``eh_event_counters``
     - A clear empties the counter and its overflow bit. Bounded steps, a stable value once frozen, a wrap
       sets the overflow bit
   * - ``eh_link_split_sva``
     - ``eh_link_split``
     - Valid and credit known, no credit before initialization. Credits and buffers counted at both ends.
       Every flit reaches the slice of its address hash or the cluster unchanged and in order. DAT down
       messages whole and from beat 0. From the first fenced cycle in either slice no flit and no credit
       passes either way. A REQ sent without a cluster credit reaches no slice. A credited REQ leaves in
       its arrival cycle when the split holds a credit of its slice and nothing of that slice waits. The
       split's credit counts toward each slice equal the slice's pulses since the link opened and never
       exceed the slice's buffers (DR-19)
   * - ``eh_link_up_buffer_sva``
     - every ``eh_link_up_buffer``
     - No flit into a full buffer, one free entry written a cycle. A slice gets a flit only on a held
       credit and only its own oldest entry, which then leaves. Entries wait for their slice's credit and
       are dropped in the first fenced cycle. Every flit on an open link is passed or stored, never both,
       and the REQ bypass is taken exactly when its slice is credited and holds no entry
   * - ``eh_link_down_merge_sva``
     - every ``eh_link_down_merge``
     - A flit goes to the cluster only on a held credit and from a FIFO head, and frees that head alone. A
       waiting slice is passed over at most once. The FIFOs take nothing while fenced and are empty after their depth
       plus one fenced cycles. DAT down messages leave whole
   * - ``eh_io_split_sva``
     - ``eh_io_split``
     - Every AW, W, AR, R and B item leaves in the order it was taken and unchanged, at most one slice
       handshake per channel and cycle. AR and AW to the slice of the address hash, W beats to the slice of
       the oldest burst still owed beats. R bursts whole at the port and taken whole from each slice, R and
       B merges take turns. A burst goes to a slice only while no burst of its ID is open at the other, open
       meaning from the address handshake at the slice to RLAST or B at the port. An R beat is taken from
       a slice only in the cycle it leaves the port (``a_r_through``), so a slice frees an I/O read's
       tracker only when the line's last beat has left. No READY in reset or before initialization, held
       payloads
   * - ``eh_mem_merge_sva``
     - ``eh_mem_merge``
     - Each memory handshake on AR, AW, R and B is exactly one at the slice named by the top ID bit, with
       its fields unchanged. W beats come unchanged from the slice of the oldest AW shown at the memory whose
       burst is not complete. AR and AW take turns, held requests, RREADY and BREADY high, R and B only for
       open trackers

Coverage
--------

``make coverage`` builds the top-level testbench of each of the three builds and every unit testbench with
Verilator, runs every row of ``dv/tests/unit_tests.txt`` and every row of ``dv/tests/top_tests.txt`` except
the two-slice rows listed in ``dv/coverage/runs_left_out.txt``, and merges the results with
``verilator_coverage``. ``JOBS`` sets the parallel runs, and each build compiles with half of them. The runs
of a testbench start as soon as it is built. The step prints the wall time and the processor time of every
build and run. The figures count the RTL under ``rtl/`` only, because the testbench and the checkers are
built with their line points turned off.

We count what Verilator instruments, which is procedural code. Continuous assignments, instances and
packages carry no points, so the figures speak for 3,171 of the roughly 16,100 lines of RTL.

- A line is a source line named by a statement point. It is covered when every point on it was hit.
- A branch is one arm of an ``if`` (an implicit ``else`` included), an ``else if`` chain, a ``case``
  item (``default`` included) or a procedural ``?:``.
- Points are summed over instances, builds and runs.

The run fails when either figure is under 90 %, when any build fails, when a run fails that is not listed
in ``doc/known_issues.rst``, when a covergroup bin or a cover point is left open as described below, or
when a line of the coverage data, of ``dv/coverage/exclusions.txt``, of ``dv/coverage/bins_excluded.txt``
or of ``dv/coverage/runs_left_out.txt`` cannot be read. A run listed as left out that is no row of the test
lists also fails it. A listed run that fails only with its listed failure is reported as a known issue, as
in ``make test``, and a ``Coverage run`` entry excuses its failure in this step alone. An exclusion names
the file, a line range or a pattern, and the reason. It is only for code that no input can reach.

A failed run adds its data only when it reached its end. Verilator writes the data at ``$finish``, and the
first ``$error`` of a run stops it, so a run stopped by an error or by its time limit adds nothing. The
points it went through before it stopped are then missing from the figures.

``python3 dv/coverage/run.py --rank`` orders the runs of the last full run by the RTL points and cover
properties each adds to those before it, and names the runs that add none. It is the measure for choosing
runs to drop when the step grows too long.

``python3 dv/coverage/run.py --only REGEX`` builds only the testbenches of the runs whose name matches and
runs only those, to read the bins of a few tests. Its figures are partial, so the step then always fails.

Two-slice runs
~~~~~~~~~~~~~~

The two-slice top is the one-slice RTL twice with the split units, and the unit testbenches of the split
units reach every line and branch of those units on their own. In a run of ``make coverage`` with every
two-slice row, before the list existed, no two-slice run reached a line or branch that the one-slice runs
and the unit testbenches missed, and the only cover properties that two-slice runs alone reached were
``c_armed_alone`` and ``c_joint_readmit``. We run the two-slice rows to check the split units and their
checkers inside the whole top, and keep as many as the time allows.

CI must stay near half an hour, so the two-slice part may add about 6 minutes to the step. Its testbench is
by far the longest build, at 1,184 s of processor time against 454 s for the payload testbench. Run one at
a time on that testbench, the 40 two-slice rows then in the list took 892 s of processor time together,
and two of them 186 s. Both are measurements whose targets ``make test`` checks in the simulator, and
neither reaches a point that the other runs miss, so we leave them out:

=====================================  ==============  ====================================================
Run left out                           Processor time  Reason
=====================================  ==============  ====================================================
``top:payload_x2:scrub_rate:1``        128 s           The scrub pass of each slice over three passes. The
                                                       longest two-slice run by far
``top:payload_x2:mem_occupancy:1``     58 s            The memory R channel over 23,000 cycles of reads
=====================================  ==============  ====================================================

The 39 two-slice runs kept, ``x2_merge_order`` included, took 567 s of processor time in the last run, the
longest 44 s (``x2_readmit_armed_err``). With the build, the two-slice part is 1,751 s of the step's
6,704 s of processor time, which is about 220 s, or 3.7 minutes, on 8 free cores. The two-slice build
starts with the first builds and, on its 4 jobs, takes at least 300 s, while the one-slice runs fill the
other cores, so it does not hold up the step.

On the shared machine the wall time follows the load. The last run took 1,677 s while the load average
rose from 8 to 35, and the two-slice build alone 1,252 s of it. An earlier run of the same rows, with every
run started after the last build, took 1,535 s at a load average of 4 to 20.

Results
~~~~~~~

The figures below come from the last run of ``make coverage`` (``JOBS`` at its default of 8), in a clean
``.ci/run``. 220 runs passed and two failed, each on the message that its known-issue entry lists.
``top:payload:mem_occupancy_rw:1`` measures 84.8 % under Verilator, in a random stream that the simulator
does not draw, and ``top:payload_x2:lat_pair:1`` fails in the simulator as well. Neither adds data,
because the first error stops the run.

==========  ===============  ======  ===============  ======
Unit        Lines            %       Branches         %
==========  ===============  ======  ===============  ======
atomic      142/142          100.0   60/60            100.0
common      69/69            100.0   40/40            100.0
data        291/291          100.0   109/109          100.0
engine      750/751          99.9    292/293          99.7
err         168/168          100.0   76/76            100.0
filter      417/417          100.0   213/213          100.0
ingress     161/167          96.4    58/64            90.6
io          380/380          100.0   188/188          100.0
mem         77/77            100.0   34/34            100.0
regs        245/245          100.0   131/131          100.0
snoop       122/122          100.0   38/38            100.0
split       163/163          100.0   80/80            100.0
tracker     290/290          100.0   84/84            100.0
total       3,275/3,282      99.8    1,403/1,410      99.5
==========  ===============  ======  ===============  ======

No code is excluded. The arms of ``op_of`` in ``eh_req_ingress.sv`` make up six of the seven missed
branches. Verilator counts no ``case`` arm that ends in ``return`` inside a function, so they read 0
even though the flows run through them.

In that run 182 of the 203 covergroup bins were hit. The other 21 are listed in
``dv/coverage/bins_excluded.txt``: 20 unreachable bins, and one reachable bin that no run reaches, which
is a listed known issue. All 45 cover properties of the checkers were hit, every cover
point of the plan named a test of the suites or a reason, and ``cover_points`` passed on both one-slice
builds.

The bins of the covergroups of ``eh_tb_cover`` are read from the same database. ``make coverage`` prints
the bins hit per covergroup and lists every bin in ``build/coverage/covergroups.txt``, each unreachable one
with its reason. The step fails on a bin that is neither hit nor listed in
``dv/coverage/bins_excluded.txt``, on a listed bin that was hit or that the data does not hold, on a cover
point whose status names no test, and on a cover point that names a cover property the data does not hold
(see `Cover points`_).

``c_b_slverr`` and ``c_error_response`` are hit only by the ``io_bridge`` and ``regs`` unit testbenches
and by ``io_rules``, ``regs_counters``, ``x2_io_rule_order`` and ``x2_apb_slices``. ``c_b_merge_0_then_1``
and ``c_b_merge_1_then_0`` are hit at the top level by ``x2_merge_order`` alone. Under Verilator a
``START=random`` run randomizes the testbench as well as the home node, and the first ``$error`` stops the
run.

Measurements
------------

Each target is measured in simulation against the memory slave with its 24-cycle read latency.

=====================  ==========================================  ===================================================
Target                 Method                                      Make target
=====================  ==========================================  ===================================================
Filter miss to the     The testbench records the cycle of each     ``make top-test TEST=lat_miss CFG=payload`` and
memory port within     read-type REQ handshake and the first       ``CFG=datahandling``
6 cycles               cycle of ARVALID for its line. Sixteen
                       reads alone must all take 6 cycles or
                       less. Every I/O port then reads a fresh
                       line alone into each slice, one beat and
                       one whole line, each timed from its AR
                       handshake and held to 6 cycles. Then every
                       cluster reads 120 fresh lines with 6
                       outstanding, and the minimum, mean and
                       maximum are printed
R channel at least     Every cluster reads distinct random lines   ``make top-test TEST=mem_occupancy CFG=payload``
85 % busy              with 32/N + 2 outstanding and keeps at
                       most 4 lines, evicting the rest. After
                       3,000 cycles of warm-up we count the
                       cycles with RVALID over 20,000 cycles
R channel at least     As above, but half the reads are            ``make top-test TEST=mem_occupancy_rw CFG=payload``
85 % busy with         ReadUnique and their lines are stored to,
writes                 so most evictions are WriteBacks
Scrub pass within      A pass is timed from the end of the pass    ``make top-test TEST=scrub_rate CFG=payload`` and
40,000 cycles, at      before, by the probe's pass pulses and by   ``CFG=datahandling``
most 3 % of slots      the first SCRUB_STATUS read that shows it.
                       Two idle passes must be exactly 36,864
                       cycles, with PASSES read on both sides of
                       cycles 37,896 and 74,760, then one pass
                       runs under the occupancy read load. Each
                       lookup slot the walker takes or holds is
                       counted
Fenced work done       Every agent tracker waits for the InvAck    ``make top-test TEST=fence_bound CFG=payload`` and
within 2,000 cycles    of a hung sharer. We time from the fence    ``CFG=datahandling``
                       (IRQ_STATUS.FENCE polled, less 4 cycles)
                       to the completion of the last request
                       that waited on it. The sweep is timed from
                       the fence to FENCE_STATUS.SWEPT
Scrub slots with       The ``scrub_rate`` load runs on half of     ``make top-test TEST=scrub_corr CFG=payload`` and
correctable errors     the sets for one pass while a single-bit    ``CFG=datahandling``
within 3 %, pass       flip is put into a set of the other half
within 40,000 cycles   every 64 cycles (``+inject_gap=n``). The
                       probe of ``scrub_rate`` counts the
                       correction writes and held lookups, which
                       no port or register shows
Scrub pass within      Every cluster reads fresh lines of bank 0   ``make top-test TEST=scrub_starve_pass CFG=payload``,
40,000 cycles and at   for a pass and a quarter from the end of    ``CFG=datahandling`` and ``CFG=payload_x2``
most 3 % of slots      the initialization. The slot share is
under a starve of a    taken over the load, and the first two
whole pass             passes are timed by the probe's pulses
=====================  ==========================================  ===================================================

The two-slice top has the same targets, with these differences. A filter miss passes the link split and
the memory merge, and an I/O read passes the I/O split, and each must still reach ARVALID within 6
cycles (``make top-test TEST=lat_miss CFG=payload_x2``). The 85 % applies to the one memory read channel that both slices share
(``TEST=mem_occupancy CFG=payload_x2``). Each slice's idle scrub pass must be exactly 36,864 cycles, and
each slice must end a pass under load within 40,000 cycles while its walker takes at most 3 % of that
slice's lookup slots (``TEST=scrub_rate CFG=payload_x2``). The limits of ``scrub_corr`` and
``scrub_starve`` and the catch-up checks of ``scrub_catchup`` apply to each slice in the same way. The
fenced cluster's work in both slices must end within 2,000 cycles of the fence (``TEST=fence_bound
CFG=payload_x2``).

The under-load miss latency is reported as minimum, mean and maximum only.
The occupancy requirement names eight clusters, so the payload run measures it. The test applies the same
limit to the data-handling build with its four clusters.

Mutants
-------

``dv/mutants/draw.py`` draws one-line faults once, with ``shuf`` and a fixed random source, from the logic
lines of every unit, fifteen in control lines (conditions, state, valid and ready, counters, flags) and
fifteen in datapath lines. Each fault is picked from a fixed list of operators:

- ``==`` and ``!=`` swapped, ``&&`` and ``||`` swapped
- ``<`` and ``<=``, ``>`` and ``>=`` swapped, ``+`` and ``-`` swapped
- a ``!`` dropped, or added to an ``if`` condition
- ``1'b1`` and ``1'b0`` swapped, a constant index moved by one
- the two arms of a ``?:`` swapped

``dv/mutants/mutants.tsv`` keeps each row as old text, new text and the test that catches it, and it was
committed before any run. A row leaves the table only if it does not build or its line is gone, with a
comment that keeps its id and line from being drawn again, and later draws only add rows. Five rows have
left because timing changes rewrote their lines, and five more were drawn. Row m59 left when the line
buffer's error reports were split per bank.

The split units of the two-slice build were added to the draw as the unit ``split``. A split file is run
against the unit testbench named after it, and the APB split, which no unit testbench compiles, against
``x2_apb_slices`` on the two-slice build. ``--files`` limits a draw to the named files, and ``--rows``
then gives the number of rows, half of them control. Rows m64 to m71 were drawn from the I/O split, the
memory merge and the APB split, four control and four data. Five fell on the I/O split and three on the
memory merge. The APB split has only two candidate lines, and neither was drawn.

Rows m72 to m77 were drawn from the link split and its two channel modules, the upstream buffer and the
downstream merge. All three files are compiled by ``tb_link_split``, and each maps to it. These files hold
only one candidate line that the draw classes as data, so the six rows are five control and one data.
``--fill`` allows this. When the named files hold too few lines of one class, the draw takes the rest
from the other class and prints how many it moved. Four rows fell on the link split and two on the
downstream merge. None fell on the upstream buffer.

No rows have been drawn yet from the lines changed since release 1.1 (the walker's two new files, the
line buffer's write lag, the ingress queue heads, the link split's bypass, the forward answer flags of the
snoop collection and the I/O split's pass-through). Rows whose lines moved keep
their text and got their new line numbers.

``dv/mutants/planted.tsv`` holds deliberate test bugs apart from the drawn rows. Each rebuilds the flawed
design of a review finding in a copy of the tree, and the rows of one id are applied together. ``python3
dv/mutants/run.py --planted`` runs each against its test, which must then fail by the testbench's cycle
watchdog. ``p01`` is the flaw of DR-21, killed by ``x2_dr21``. It takes about a minute and runs outside CI.

``make mutants`` applies every row to a copy of the tree and runs its test, after that test has passed once
on the unchanged copy. A failure reported by the testbench, an assertion or the cycle watchdog kills the
fault; a build error or a wall-clock time-out does not. One row is waived as equivalent. Row m51 resets ``data_write`` of a protocol-engine tracker to 1 instead of 0, and no
output can see the difference, because the load that makes a tracker active rewrites the register.
``dv/mutants/equiv.py`` proves it with eqy. The original and the mutated tracker are each wrapped so that
reset is applied in the first cycle and the outputs are compared from the second on. Only the ports are
matched, so every output's partition holds its whole cone, and abc pdr proved all 27 partitions in 49 s.
``make mutants`` runs the proof whenever the row survives and counts the row as failed unless it passes.

The eight rows of the first split draw were run with
``make mutants MUTANT_ARGS="--ids m64,m65,m66,m67,m68,m69,m70,m71"``, and the six link split rows with
``make mutants MUTANT_ARGS="--ids m72,m73,m74,m75,m76,m77 --jobs 2"``. All fourteen were killed, so none
needed a new test or a proof:

=====  ============  ========  ==================================================
Row    Unit file     Class     Killed by
=====  ============  ========  ==================================================
m64    I/O split     control   FIFO checker (``count_in_range``)
m65    I/O split     control   I/O split checker (``a_no_x``)
m66    I/O split     control   I/O split checker (``a_no_x``)
m67    I/O split     control   FIFO checker (``count_in_range``)
m68    I/O split     data      cycle watchdog of ``tb_io_split``
m69    memory merge  data      W beat compare of ``tb_mem_merge``
m70    memory merge  data      lone-read check of ``tb_mem_merge``
m71    memory merge  data      cycle watchdog of ``tb_mem_merge``
m72    link split    control   cluster REQ credit count of ``tb_link_split``
m73    link split    control   link split checker (``a_up_held_exact``)
m74    down merge    control   down merge checker (``a_message_whole``)
m75    down merge    control   down merge checker (``a_message_whole``)
m76    link split    control   link split checker (``a_cl_down_credit``)
m77    down merge    data      down merge checker (``a_freed_is_sent``)
m78    link split    control   REQ compare of ``tb_link_split``
m79    up buffer     control   up buffer checker (``a_send_or_pass``)
=====  ============  ========  ==================================================

Rows m78 and m79 were written by hand for the REQ bypass. m78 lets a REQ without a cluster credit into
the split, and m79 lets a request pass while an older one of its slice waits. The eight link split rows
were run again after the bypass with ``make mutants MUTANT_ARGS="--ids m72,m73,m74,m75,m76,m77,m78,m79
--jobs 2"``, and all eight were killed.

Formal
------

We prove with SymbiYosys the properties that random simulation reaches least often. Each unit has a
harness in ``dv/formal`` that drives it from free inputs, limited only by the rules its neighbours keep,
and holds each property as an assertion of one expression. The same properties are written as
concurrent assertions in the unit's bound checker, so every simulation runs them as well. ``make formal``
fails unless every proof ends in PASS.

===============  ==================================================  ==================================================
Unit             Size                                                Method
===============  ==================================================  ==================================================
Request ingress  2 clusters, 1 I/O port, 4 REQ credits, 28 slots     k-induction, unbounded
Snoop unit       2 clusters, 32 trackers                             k-induction, unbounded
Tracker table    32 entries, four lines in two sets                  entries by k-induction, unbounded, order and
                                                                     progress bounded, 16 cycles after reset
Filter pipeline  4,096 sets with the walker, RAM contents free       k-induction, unbounded
Link split       1 cluster, 2 slices, cluster buffers 1 to 15 free   k-induction, unbounded
I/O split        1 port, 2 slices, two free AXI IDs                  k-induction, unbounded
Memory merge     2 slices of 32 trackers                             k-induction, unbounded
===============  ==================================================  ==================================================

The tracker table's sizes are fixed by the package, so it is checked at full size. Its properties are
split over four tasks. The unique task asserts the entry properties, assumes nothing and enables the
walker. It is proved by k-induction, so the entry properties hold in every reachable state, a full table
included. The order task asserts the same-line order and assumes the entry properties. The progress task
assumes both groups and asserts only the re-issue bound, because its F0 is one of the behaviours the other
two tasks allow. The reclaim task enables the walker and asserts the order. These three are BMC runs from
reset, 16 cycles deep and 12 with reclaims. A bug that breaks an assumed property still fails the task
that asserts it.

Properties:

- Tracker table: an allocation or a victim never gets an open entry, and the two never share one. Of
  two open entries of one line, the later one waits, a victim counting as ahead of undecided entries.
  No entry is offered for re-issue while an entry ahead of it on its line is open. A released entry
  re-enters F0 within 6 cycles when F0 takes every re-issue that the set interlock allows.
- Request ingress: a REQ credit is returned only for a freed buffer, so a cluster never holds more than
  4. Every request is answered once, by an allocation or a RetryAck, in queue order. A PCrdGrant goes
  only to a cluster with an unanswered RetryAck. A reservation is used only by allow_retry = 0, and the
  reservation count equals grants less the re-sends allocated.
- Snoop unit: an outstanding bit is set only by a post and cleared only by that cluster's answer.
  Pending is high exactly while an answer is owed.
- Filter pipeline (DR-04): a lookup holds its set from its F0 read to its F3 write, and a scrub, ERR way
  clear or sweep row holds its set from its read to its W3 write, or to W2 if it writes nothing. No
  lookup or walk row reads a set that another operation holds, in either order. Every write of a set
  after initialization ends a hold of that set, and a walk read never shares its bank with a lookup read.

The harnesses assume the neighbours' rules. A cluster sends only with a credit, a RetryAck'd request
comes back only with a protocol credit, and a cluster answers only a snoop it was sent. The engine
cancels a waiting lookup in F2 and takes victims only from proceeding lookups, and the filter keeps
the set interlock. Reset is applied once at the start. Reset in mid-traffic is left to simulation.

The filter pipeline's harness assumes nothing, because the interlock must hold whatever the tracker
table, the engine, the registers and the fence control do. It watches one set chosen freely at the
start, so the proof covers every set. The RAM wrapper is replaced by a stand-in whose read data is free
in every cycle, which covers every content of the arrays, and the initialization sequencer by one that
ends after any number of cycles, so the proof reaches traffic soon after reset. The proof script drives
both free values before any optimization, because the reader gives them x, which later passes may fold
to a constant. The reader also lacks ``$onehot``, so the script rewrites the walker's one use of it as a
count of ones in its own copy of the file. A cover task shows that lookups and walk rows of the watched
set are read, written and held off by each other within 16 cycles. The induction closes in one step
with invariants that tie the harness's count of holds to F1 to F3 and W1 to W3. On an earlier version
of the harness, yices gave no verdict on that step within 10 minutes. Bitwuzla decides it in seconds.

The unique induction closes in one step with the following invariants, asserted in the same task:

- The agent slot count is 28 less the open agent entries. The internal count equals the open internal
  entries plus the victim being entered and the reservation, it is at most 4, and int_free_valid is
  high exactly while it is below 4. The reclaim count covers the open reclaims and the reservation in
  the same way, it is at most 2, and every open reclaim is internal.
- alloc.trk (while agent slots remain), int_free_trk (while it is valid), the entry of the victim being
  entered and the reserved entry are closed and differ from each other.
- The harness's copy of the victim being entered matches the table's.

The same invariants are concurrent assertions of the bound checker. Most of the proof's time goes into
the one induction step, because the solver has to relate the counts to the free entries.

The 6-cycle progress bound holds only within the 16 checked cycles, where few entries wait for
re-issue at once. The assertion is sampled a cycle late, so the run checks it up to cycle 14. Checked
in cycle 15 as well, it fails, because an entry released there has already waited 6 cycles. In simulation
the same assertion allows 512 cycles, because the filter also holds offers for bank conflicts.

We timed each proof with ``python3 dv/formal/run.py --jobs 2``, the script behind ``make formal``, on
the 8-core machine while other engineers' jobs ran, at a 15-minute load average of 7.2 just after. All
eight tasks took 9 min 1 s together. The order task is the longest, and it alone sets the time of the step.

==================================  ======  =====  ================  ==========
Proof                               Mode    Depth  Engine            Time (s)
==================================  ======  =====  ================  ==========
``eh_req_ingress``                  prove   6      smtbmc yices      5
``eh_snoop_unit``                   prove   4      smtbmc yices      7
``eh_tracker_table_unique``         prove   1      smtbmc bitwuzla   316
``eh_tracker_table_order``          bmc     16     smtbmc bitwuzla   490
``eh_tracker_table_progress``       bmc     16     smtbmc bitwuzla   56
``eh_tracker_table_reclaim``        bmc     12     smtbmc bitwuzla   74
``eh_filter_pipe_prove``            prove   2      smtbmc bitwuzla   6
``eh_filter_pipe_cover``            cover   16     smtbmc bitwuzla   50
``eh_link_split_prove``             prove   2      smtbmc bitwuzla   90
``eh_link_split_cover``             cover   12     smtbmc yices      7
``eh_io_split_prove``               prove   3      smtbmc yices      105
``eh_io_split_cover``               cover   12     smtbmc yices      6
``eh_mem_merge_prove``              prove   2      smtbmc yices      8
``eh_mem_merge_cover``              cover   12     smtbmc yices      3
==================================  ======  =====  ================  ==========

The tracker table's assertions are immediate assertions in combinational blocks, except the progress
bound, so each is checked on the state of its own step and the induction needs a depth of 1.

Before the split, the tracker table's safety and progress tasks each asserted every property and took
1,481 s and 1,378 s under the same kind of load. Yices, boolector and ABC's bmc3 were slower than bitwuzla
on the order task, and ABC's pdr gave no verdict on the old safety task within 6 minutes.
A k-induction of the safety properties, with a rank per entry kept by the harness and count invariants,
did not decide its 4-step induction within 10 minutes.

The order task was tried by k-induction as well. The harness keeps a depth for each open entry, its
distance from the head of its line. The invariants state that an entry waits exactly when its depth is
not 0, that a successor is open on the same line and one deeper, that every line with an open entry has
one head and one tail, that the tail's depth is the number of open entries of its line less one, that no
entry has two predecessors, and that a watched entry ahead of another is open and less deep. Further
invariants cover the harness's model of F1 to F3 and of the engine: the sets in F1 to F3 differ, a
lookup in flight is neither decided nor queued, and a pending victim's line has no decided entry.
Bitwuzla gave no verdict on the one induction step within 19 minutes with the line counts taken as
counts of ones, nor within 17 minutes with the counts kept as harness registers. A BMC from a state left
free under all the invariants took 3 minutes for its second cycle and was stopped in its third. The
order, progress and reclaim tasks therefore stay bounded. The order invariants on table state are
concurrent assertions of the bound checker, and they hold in ``make top-test`` with ``TEST=smoke`` and
``TEST=reserve_starve`` on both builds. Those on the harness's own model have no counterpart there.

``make formal-faults`` applies each row of ``dv/formal/faults.tsv`` to a copy of the RTL in the build
folder and requires every property to fail on at least one copy. A row may give its own BMC depth and
harness parameters in two more columns. The table has 29 rows. The 21 rows of release 1.0 all failed
their proofs in the run for that release, two at a time through the fault runner of ``run.py``. The filter
rows and the four split-unit rows were run again with ``run.py --faults`` on the present RTL when they
were added or their unit changed, and each fails its proof. The whole table has not been run together on
the present RTL.

Row 8 makes the allocation's free search skip entry 31. That matters only when entry 31 is the last free
entry, so at least 31 entries must be taken, which reset cannot reach within 16 cycles. The row runs the
unique task for 3 cycles from a state left free under every invariant of the harness
(``FREE_START=1``). alloc_unique fails in the second cycle, when 30 entries are open and entry 31 is
the only one an allocation may take. The same fault passes a 16-cycle BMC from reset.

Two rows break the filter interlock, one in each direction: the walker checks only F1 for lookups of
its candidate, or F0 checks only W1 for walk rows of an allocation. Both fail their BMC at 16 cycles
(``run.py --faults eh_filter_pipe``), and each fires the interlock assertions of the bound checker in
``make unit U=filter_pipe``. A third candidate, dropping the W3 check for allocations, was not kept,
because the bank hold of a waiting walk write already keeps those lookups out.

Split units
~~~~~~~~~~~

The link split, the I/O split and the memory merge of the two-slice build each have a harness that is
read with ``EH_TWO_SLICE``, so the package gives two slices. The link split is checked for one cluster
link and the I/O split for one port. All three are proved by k-induction, with invariants that tie the
harness's counts to the unit's buffers, FIFOs, age matrices and arbiters.

Instead of a model of every buffer, the harnesses follow single items. On each channel one flit or beat
is chosen freely as it enters the unit, and the harness counts the items of the same slice that are
ahead of it. When that count is zero, the next item of the slice to leave must equal the chosen one.
Because any item can be chosen, this covers every position of the stream, so an item that is lost,
repeated, reordered within its slice, altered or sent to the wrong slice fails. A second check fails any
item that leaves while none of its slice is in flight.

Properties:

- Link split: a REQ, RSP up or DAT up flit goes to a slice only while the split holds a credit of that
  slice, and a SNP, RSP down or DAT down flit goes to the cluster only while the split holds one of the
  cluster's credits. The credits out at the cluster plus the flits the split holds for the slices never
  exceed 4 REQ, 4 RSP up and 8 DAT up. The credits out at a slice plus the flits the split holds from it
  never exceed the split's buffer of 4 for that slice and channel. Every upstream flit reaches the slice
  of its address (REQ) or htid bit (RSP up, DAT up), and every downstream flit reaches the cluster with
  its slice bit, each in its slice's order. A DAT down message is never interleaved. From the first
  fenced cycle nothing is sent either way and no credit goes to the cluster, and no credit goes to it
  before ``init_done``.
- I/O split: AR and AW reach the slice of their start address unchanged and in port order. An address
  handshake at a slice never finds a burst of the same ID and direction open at the other slice, a burst
  being open from its handshake at a slice to its RLAST or B at the port. A W beat goes to the slice of
  the oldest burst still owed beats, once that burst's AW has gone there. R bursts are taken whole from a
  slice and leave the port whole, and R beats and B responses leave in the order they were taken. W beats
  reach the slices in port order. Outputs stay stable while they wait, and no READY is high before
  ``init_done`` or in reset.
- Memory merge: every AR and AW handshake at the memory is exactly one at the slice of the top ID bit,
  carrying that slice's ID and fields. Every W beat at the memory is exactly one beat of the slice of the
  oldest AW whose burst is not complete. R and B go to the slice of the top ID bit, with the lower ID bits,
  and only for a read or write that this slice issued and has not seen closed. AR, AW and W stay stable
  while they wait, the slices take turns when both wait, and RREADY and BREADY are high from the second
  cycle out of reset.

The harnesses assume the neighbours' rules:

- The cluster sends only with a credit and lends the split at most its own buffers downstream, a free
  constant from 1 to 15 per channel. A slice lends the split at most the one-slice counts upstream and
  sends downstream only with a credit, each DAT down message whole and in beat order. Every count
  restarts at the re-admission, and the cluster then returns its credits only after its first credit from
  the split. While the link is closed, the cluster and the slices may send and pulse anything.
- Each slice's fence rises freely, and both fall together after at least 4 closed cycles. The split
  drains its downstream FIFOs one flit a cycle while closed, so shorter fences are not covered. The
  sweeps before a re-admission take far longer.
- The I/O master keeps a shown request or beat until it is taken and uses two IDs, each a free constant.
  The split treats every ID alike, and two IDs are enough for one to wait behind the other at a stage
  head. A slice sends R bursts whole and answers only bursts open at it.
- A memory-side slice keeps a shown request until it is taken, has at most one read and one write per
  tracker, and takes R and B from the second cycle out of reset. The memory answers only IDs it holds
  open.

The link split never looks at data, so its harness keeps bits 127:8 of every DAT beat at zero. A fault
that touches only those bits is not seen by the proof. The same harness without its invariants took
4 minutes for a 10-cycle BMC from reset, so the induction is also the quicker check. Yices gave no
verdict on its induction step at depth 3 within 9 minutes, and bitwuzla proves it at depth 2 in under
2 minutes. The six tasks of the split units, timed the same way at a 15-minute load average of 17.5,
took 1 min 37 s together, and their times are in the table above. Each of the three proofs has a cover
task that reaches traffic on both slices within 12 cycles, the link split's including a REQ delivered
after a re-admission in cycle 10.

One fault row per unit is in ``dv/formal/faults.tsv``, and each fails its proof. The memory merge row
queues a waiting AW's slice again in every cycle it waits (p_w_routed fails). The I/O split row lets a
burst leave for one slice while its ID is open at the other (p_aw_id_order). The link split row drops the
owner check of the DAT down merge, and p_datd_whole fails within its 10-cycle BMC.

Every harness property of the split units has a concurrent twin in its bound checker. The I/O split's
checker closes a burst at the port's RLAST or B, as the harness does, and the link split's checker allows
no flit from the first fenced cycle.

Model check
-----------

``make model`` runs two Murphi models under rumur, outside CI. The message model (``model/eh_protocol.m``)
runs in nine configurations and the pipeline model of the filter stages and the tracker table
(``model/eh_pipeline.m``) in two. Each configuration must end without an error or a deadlock and reach
every cover within 300 s. The message model has two clusters and two lines in one filter set, and it
leaves out partial I/O writes and the data-handling build. The sizes, cuts and checks of both models and
the results of every run are given in the model check document.

``make -C model plan`` puts back, one at a time, each of 13 replaced rules that the model showed to fail,
and takes out two mechanisms of the pipeline. It passes only if every one of the 15 runs fails a check.
The counterexamples of ``PLAN_RESERVATION``, ``PLAN_IO_ORDER``, ``PLAN_TIMER`` and ``PLAN_FENCE_ERR`` each
have a top-level test, named in the design review. The CleanUnique rule of DR-15 (``PLAN_CU_ERR``) fails
no check in the present model, because the last ERR way of a set is never taken, so it is not among them.

Not covered
-----------

- A counter that wraps at 48 bits, at the top level.
- A cluster reset without the home, other than as a hang followed by re-admission.
