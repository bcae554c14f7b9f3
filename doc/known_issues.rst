Known issues
============

Every failing test, missed target and weakness is listed here with its reason. A listed run still runs in
``make test`` and ``make coverage``, and its entry gives the failure it excuses as a Python regular
expression. The run is reported as a known issue only when it exits with an error and every failure line of
its log is an error report whose message the expression matches. Any other failure of that run fails the
step, and a ``Coverage run`` entry excuses its failure in ``make coverage`` alone.

Tests
-----

- Coverage run ``top:payload:mem_occupancy_rw:1`` fails with ``memory R channel occupancy with writes is 84\.8 %, below 85 %$``:
  the coverage build, whose random stream differs from the simulator's, measures 84.8 % (16,957 of 20,000
  cycles) against the 85 % this load is held to, and fails. The simulator measures 85.1 % and passes. See
  the occupancy entry under Targets.

- Test ``top:payload_x2:lat_pair:1`` fails with ``round \d+: [23] misses sent together, one took 7 cycles to ARVALID$``:
  three filter misses accepted in one cycle reach ARVALID in at most 7 cycles on the two-slice build
  (``make top-test TEST=lat_pair CFG=payload_x2``), against the 6 that this test holds every build to. It
  fails in the rounds where two misses go to one slice and the other slice wins the memory merge's turn. The
  first AR of the two then waits one cycle in its slice's AR register, and the second miss, one F0 slot
  behind, finds that register still held. The slice's read path then sends it through its staging register
  and queue, two cycles slower than the path into a free register, so it raises ARVALID 7 cycles after the
  handshake instead of 6. A cluster read alone meets 6 (see Targets).

- Coverage: the covergroup bin ``cg_request.x_op_state.op[3]_x_state[2]``, a WriteBack sent while another
  cluster already holds the line UC, was hit in release 1.1 and is not hit by the runs of the present RTL.
  It needs a forward from the evicting cluster's buffer to land before the WriteBack leaves, and the
  present REQ timing no longer lines the two up in any run. It is listed in
  ``dv/coverage/bins_excluded.txt`` with that reason until a directed case reaches it.

Targets
-------

- Clock margin. ``make synth`` meets 64 MHz at the slow corner on all three builds, but the two-slice
  build not by the 0.5 ns that we hold synthesis to: payload +1.069 ns and data handling +0.901 ns under a
  late derate of 1.06 while building, and two slices +0.184 ns under 1.10. The two-slice worst path runs
  from the APB address input ``apb_paddr[4]`` through the APB split to the error record registers of slice
  1's error manager, 25 levels, a path that no change since release 1.1 touched. The figure of a path that
  did not change moves by about 1 ns between runs, because synthesis spends spare time on area until its
  layout estimate just meets the clock. The best two-slice figure of the release 1.1 line was +0.609 ns.
  Two attempts at the margin were made before (``syn/README.rst``, Results), and none was made on the
  present RTL. The next cuts are a held-bank mask that the walker registers a cycle ahead, so that the F0
  acceptance reads flops only, and a register after the line buffer's write grant before the DAT up pop.
- Memory read occupancy with dirty evictions. Eight clusters (four in data handling) reading and writing
  random lines keep the R channel 85.1 % busy on the payload build and 86.3 % on the data-handling build
  (``make top-test TEST=mem_occupancy_rw``, seed 1). We hold this load to the 85 % that the requirement
  sets for reads alone, and the payload build clears it by 0.1 %. The router reads every CompData and
  every memory write through one line buffer read port per bank, which is where the margin goes.
- Netlist checks outside CI. The layout (``make pnr``), the equivalence of the routed netlists
  (``make equiv``), the netlist test (``make gate-test``) and the start from X (``make xstart``) need
  synthesis first and run outside the per-landing CI. They were run on the present RTL of all three builds
  (``syn/README.rst``).
- Hold margins after layout. Hold is repaired to a margin of 0.2 ns, which the repair does not reach on
  every path: the layouts meet hold at the fast corner by 0.110 ns (payload), 0.122 ns (data handling)
  and 0.137 ns (two slices), on paths from a line buffer bank's pending write register to its SRAM macro
  and, in data handling, between two registers of the response router (``make pnr``).
- Two-slice build, layout. The layout passes the sign-off check with +0.336 ns setup and +0.137 ns hold at
  worst (``make pnr PNR_BUILDS=payload_x2``). Its worst setup path runs from the ``io_arid`` input through
  the I/O split's pass-through to an open-burst count, a path that now ends in the split's own registers
  in the pin strip. The first layout of the present RTL, with 90 um channels in the line buffer stacks,
  failed in global routing with 3,817 tracks of overflow, worst between tiles 1 and 2 of slice 0's bank 1
  stack, where 1,013 nets had to cross 804 tracks. The channels are now 150 um. The die is 9,600 um by
  4,200 um, with every port in a 1,400 um strip between the slices.
- Two-slice build, netlist checks. The first equivalence step of the two-slice build peaked at 13.9 GB
  (``make equiv EQUIV_BUILDS=payload_x2 EQUIV_STEPS=synth``), so it needs about 14 GB available. A run
  that the kernel stops for lack of memory goes on without the synthesis stages and ends without an
  answer, which counts as a failure.
- Two-slice build, coverage. ``make coverage`` runs 49 of the 51 two-slice rows of
  ``dv/tests/top_tests.txt``. ``scrub_rate`` and ``mem_occupancy`` are left out for time, as listed in
  ``dv/coverage/runs_left_out.txt``, so their measurements are checked in the simulator only. The
  two-slice runs reach no line or branch that the one-slice runs and the unit benches miss, so the line
  and branch figures do not tell how well the two-slice top is exercised, and only its cover points do.
- Two-slice build, scrub tests. ``scrub_starve`` and ``scrub_catchup`` load one slice at a time, because
  both slices share the memory port and a load split between them would not keep either bank 0 busy. No
  run starves bank 0 of both slices together. ``scrub_corr`` flips bits in both slices at once.

Weaknesses found by reading the design or by the model check
------------------------------------------------------------

- The software sequence that clears ERR ways needs every cluster's reads stopped from the flush to the
  end of the clear. The model check found that a read between them can bring back a line whose new entry
  an error then makes ERR, and the clear would release it while the line is still cached.
- The last ERR way of a set is kept until software clears the ERR ways, so every miss in such a set
  broadcasts SnpUnique to all clusters until then.
- A partial I/O write waits in one of its port's two staging lines until its snoops are answered, so a
  slow owner stalls that port's W channel. Each port also answers its R and B in burst order for all IDs,
  which AXI4 allows, so one slow line delays the port's later answers.
- The memory must keep poison per byte, as the memory port section of the specification says, because a
  masked write beat carries WUSER for the bytes it writes only and leaves the poison of the others to the
  memory. A controller that keeps poison per beat would lose it on a partial write.
- The snoops and memory read of an atomic wait for its operand, so an atomic takes the round trip from
  DBIDResp to the operand longer than a read. An atomic whose broadcast finds dirty data writes memory
  twice, first the returned line and then the result.
- A lookup parked because no internal tracker was free is woken only by the close of an internal tracker,
  not by a close in its own set.
- Two downstream messages of one tracker discarded for a fenced cluster in the same cycle share one sent
  pulse, so the tracker's count of messages in flight stays above zero until the tracker is next
  allocated, which clears it. The count only holds back the CompAck, WriteData and operand timer, which the
  requester's fence has already cleared. The tracker still closes, and no credit or counter uses the pulse
  (``make unit U=pe_flow``).
- A flit chosen in the cycle before a fence still leaves in the first fenced cycle, as the specification
  allows. It uses a credit the cluster had granted, and the cluster must come back as after its own reset.
- A ReadShared forward whose whole line is in the slot when its owner is fenced writes the line to memory
  even if it was clean, because the answer that says so never comes.
- The event counter POISON_BEAT also counts the SLVERR beats of AXI bursts that break a rule, and a snoop,
  RetryAck or PCrdGrant counted before its cluster is fenced stays counted when the fence discards it. Both
  are as the register map specifies, so a count is not the number of messages that left the home.
- The tracker-table entry properties (no entry given out twice, the internal and reclaim limits) are
  proved unbounded by k-induction, so they hold with a full table. The same-line order and the re-issue
  progress are still bounded at 16 cycles after reset, 12 with reclaims, so they never reach a table with
  all 28 agent entries taken, and that case is left to simulation, where the bound checker asserts the
  chain invariants. A k-induction of the order gave no verdict within 19 minutes. The proof's re-issue
  bound of 6 cycles is checked up to cycle 14 after reset, because entries released together at cycle 15
  can already wait longer, one re-issue offer a cycle. The order task is the longest proof. With the registered
  queue heads it took 1,344 seconds on a heavily loaded machine, and ``make ci`` now runs the proofs beside
  the other steps, so the limit of a proof is 3,000 seconds.
- The model check puts one filter error beside atomics (protocol-err-atomic) and one beside the I/O port
  (protocol-err-io). It never puts errors beside both, never two errors beside either, and never a
  stopped cluster beside either, so an atomic or I/O request that releases an ERR way, and a timer fence
  from an I/O broadcast during a clear pass, are not checked. protocol-err-io and protocol-fence2 (the
  only configuration with a second stop) have a budget of two requests, pipeline-clear writes START at
  most twice, and the pipeline model has no fences. A fence inside a clear pass is checked only in
  protocol-fence, through FENCE_FORCE. The replaced rules ``PLAN_CU_ERR`` and ``PLAN_EVICT_HELD`` fail no
  check, because the last ERR way of a set is never taken. ``PLAN_EVICT_HELD`` passed protocol-err2 and
  protocol-fence, and gave no verdict with a budget of three requests (14,850,000 states in 600 s, no
  error found).
- The golden memory takes a partial I/O write as merged when an owner's SnpRespData to a SnpUnique of the
  line began after the write began and while the write's data was in. A victim's or a broadcast's
  SnpUnique that brings dirty data in that window would be taken the same way. Only poisoned beats are
  affected, and only ``io_part_poison`` sends partial I/O writes to poisoned lines.
- The slot shares of ``scrub_rate``, ``scrub_corr``, ``scrub_starve`` and ``scrub_catchup``, and the lag of
  ``scrub_catchup``, are read from a probe inside the filter pipeline, because no port or register shows
  them.
- The reference model takes a SnpUnique to the owner, sent while a partial I/O write of the line has all
  its data, as that write's snoop, and requires the write's memory write on the same tracker. A victim's
  SnpUnique looks the same at the ports, so the rule is applied only where no ReadShared, ReadUnique or
  CleanUnique of another line of the set has been open since the owner's last unique grant. Elsewhere the
  write is still accepted on any tracker.
- The testbench judges a run by the errors the simulator reports through a callback, so its FAIL line
  counts the testbench's own ``$error`` calls together with failed assertions.
- The golden memory holds a line uncertain while a hung cluster's Evict of it is undecided, and the first
  copy seen settles it. The final memory check does not settle it, so a test that hangs a cluster with an
  Evict open must read the line before the end (``fence_hang`` case 7 and ``fence_random`` do). A unique
  line whose Evict had not left the cluster when the cluster hung is counted only as possibly lost by the
  cluster model, and the golden memory is not told, although the home poisons it. No run has hit it.
- The equivalence check takes values that the RTL leaves unknown (case statements without a default) as
  free, so it proves the netlists equal wherever the RTL defines a value. The netlist tests run with zero
  cell and wire delays, clock tree included, so they check the logic and the reset, not the timing.
- Two-slice build: a flit that waits in the link split for a cluster credit runs no timer, as the
  specification states. A cluster that withholds its credits is fenced only through a wait that a slice
  times, so an AtomicData or the Comp of an Evict can wait there for good while nothing else waits on it
  (``x2_atomic_credit_wait``).
- Two-slice build: a burst whose AXI ID still has bursts open at the other slice waits at the head of its
  port's two-entry address stage in the I/O split, and holds back the bursts of other IDs behind it.
- Two-slice build: the cluster's 4 REQ credits are shared by both slices. Requests waiting in the link
  split for one slice's credits can hold all four, and a request to the other slice then waits for a
  credit too. The model check ran with one-message buffers and does not measure this.
- Two-slice build: the reference model sets aside a transaction whose htid serves a newer one while its
  AtomicData still waits in the link split. While a cluster's Evict waits for its Comp, the model accepts
  a later transaction of the line that leaves the cluster out and takes the Evict as looked up first. It
  reports this only if that Evict is then retried or never completed, so a later transaction allocated
  ahead of the Evict that wrongly skips the evicting cluster is not caught. A memory read on the htid of an
  Evict whose Comp has not yet arrived is taken as a later transaction's while a request that reads the
  line waits for its tracker, so an Evict that reads memory is reported only when no such request waits.
- The reference model forgets the value of a beat that a hang may have lost once the beat is seen
  poisoned, and the value of a lost beat that a memory read returns. A later copy of such a beat is then
  checked for its poison only, not against its value from before the hang, which the specification
  gives no meaning once the beat is lost.
- The link-split proof narrows data to bits 7:0 and assumes fences of at least 4 cycles, and the I/O-split
  proof uses two AXI IDs. The I/O-split checker's queues are not checked empty at the end of a run, so a
  loss of the very last item of a run is seen only by the testbench.
- Scrubber: a forced row waits until 32 more rows of its bank are owed, so under a starve the pass ends
  close to its bound on the two-slice build. In ``scrub_starve_pass`` the first pass of slice 0 took
  39,174 cycles against 40,000 (``make top-test TEST=scrub_starve_pass CFG=payload_x2``), and 38,022 on the
  payload build. The bound under a bank that lookups use in every cycle is checked by the filter_pipe bench
  (37,846 cycles at period 36), not by the proof, whose bounded-wait property failed induction at depths
  12 and 20. A bank that owes a whole pass, and the rule that then makes its oldest row its newest, can
  no longer be reached by the bench, because rows are forced long before.
- Mutants: no rows have been drawn from the lines changed since release 1.1, so the walker's two new
  files, the line buffer's write lag, the ingress queue heads, the link split's bypass, the forward answer
  flags of the snoop collection and the I/O split's pass-through are tested by their benches, checkers and
  proofs but have no mutant row of their own yet.
- A probe that stopped a cluster after two of the four WriteData beats of its WriteBack saw the reader's
  CompData poisoned on all four beats, as the specification requires, while the golden memory expected no
  poison. The cluster model does not take a WriteBack cut in mid-message as losing its line. No test of
  the suite stops a cluster there, and the case was not examined further.
- A known-issue entry can excuse a top-level run only. A unit testbench ends with a line that the runners
  do not read as an error report, so a listed unit run would still fail the step.

Not built
---------

- Stashing of I/O writes is specified and model-checked (``make -C model protocol-stash
  protocol-stash-err``), but not built in the RTL yet. The present RTL has no ``io_awuser`` or
  ``cl_datd_stash`` port, no STASH_ENABLE register and none of the four stash events, and its busy ways
  follow the rule given under Victims. The C header does not have the new register either, and the
  stash tests of the verification plan wait for the RTL.
