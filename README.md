# Eranthis-HN

Version 1.1

Eranthis-HN is the coherent home node of a radiation-tolerant multi-core payload processor. It sits
between the cluster L2 caches, the I/O-coherent AXI4 ports and the DDR controller, keeps an inclusive
SECDED-protected snoop filter of 32,768 lines, and runs every coherent transaction of the chip through
32 trackers. Lines move directly between caches, relayed whole through the home. A third build runs the
payload configuration on two home slices, each with its own trackers, filter half and line buffer, chosen
by a hash of the line address.

```
             cluster links (REQ, SNP, RSP up/down, DAT up/down, credited)
   cluster 0 ... cluster 7                           I/O port 0 ... 1 (AXI4 slaves)
        |  |  |  |                                         |
   +----v--v--v--v-----------------------------------------v-------------------+
   |  request ingress  --->  tracker table (32, line CAM, chains)               |
   |        |                     |                                              |
   |        v                     v                                              |
   |  snoop filter pipeline F0-F3 (4 banks x 1024 x 8 ways, SECDED, PLRU)        |
   |        |                                                                    |
   |        v                                                                    |
   |  protocol engine (decision table, 32 flows) ---> snoop unit ---> SNP        |
   |        |                    |                                               |
   |        v                    v                                               |
   |  response router <---> line buffer (32 slots) <---> I/O bridge              |
   |        |                    |                                               |
   |  error manager, APB registers            memory interface (AXI4 master)     |
   +-----------------------------------------------------|------------------------+
                                                          v
                                                    DDR controller
```

The two-slice build puts split units between the ports and two such slices:

```
   cluster 0 ... 7 links          I/O port 0 ... 1          APB
        |                               |                     |
   link split (x8)                I/O split (x2)          APB split
   REQ by address hash,           AR/AW by address hash,  PADDR[12]
   responses by htid bit 5,       per-ID order across         |
   SNP/RSP/DAT merged             slices, R/B merged          |
      |          |                   |          |             |
   +--v----------|-------------------v--+    +--v-------------v--+
   |  slice 0 (eh_home_node, SLICE 0)   |    |  slice 1           |
   |  2,048-set filter, 32 trackers     |<-->|  peer fence,       |
   +-----------------|------------------+    |  joint re-admission|
                     |                       +---------|----------+
                     +-------- memory merge ----------+
                               {slice, tracker} IDs
                                        |
                                  DDR controller
```

## Features

- Three builds from one home (`eh_home_node`): payload (`eh_hn_payload`, 8 clusters and 2 I/O ports),
  data-handling (`eh_hn_datahandling`, 4 clusters and 6 I/O ports), and the two-slice payload build
  (`eh_hn_payload_x2`, 8 clusters and 2 I/O ports on two slices).
- Two-slice build: every line belongs to the slice given by the parity of its 4 KiB page number. A link
  split per cluster routes requests by the hash and responses by the htid's slice bit and merges the
  slices' downstream messages, keeping each slice's order and DAT messages whole. An I/O split per port
  sends each burst to one slice and keeps read and write order per AXI ID across the slices. A memory
  merge gives one AXI4 master with {slice, tracker} IDs, and an APB split selects a slice's registers by
  PADDR[12]. A request whose slice holds a credit and has nothing older waiting passes the link split in
  the cycle it arrives, so a lone miss is as fast as on one slice. Protocol credits are per slice, a
  fence in one slice fences the cluster in the other, and re-admission is one event for both slices and
  the link.
- ReadShared, ReadUnique, CleanUnique, WriteBack and Evict flows, with forwards from a unique owner
  relayed as whole lines through the tracker's slot, sharer invalidation with the sharer count in the
  grant, and InvAcks relayed to the requester.
- Far atomics at the home (ADD, SWAP, CAS, signed and unsigned MIN and MAX, 32 and 64 bit) in a pipelined
  unit that works on the tracker's slot, several atomics in flight.
- Request ingress with credited queues per agent, their heads in registers, age-ordered allocation,
  RetryAck and PCrdGrant with reservations served oldest first. A REQ flit sent without a credit is
  discarded at the link.
- Tracker table with a line CAM and same-line chains served in allocation order, busy ways excluded from
  victim choice, and victims and reclaims entered in the CAM.
- Snoop filter of 4,096 sets by 8 ways in four banks of SRAM macros, SECDED correction in place,
  pseudo-LRU replacement and back-invalidation of victims.
- Recovery from uncorrectable filter errors: a miss in a set with an ERR way broadcasts SnpUnique, keeps
  any dirty data that comes back and looks the line up again. The last ERR way of a set is kept until
  software clears the ERR ways, so no lookup waits for the clear.
- A scrubber beside the lookups, on a fixed grid of one row per bank every 36 cycles (72 in each slice of
  the two-slice build), in banks that no lookup uses and inside the set interlock. A lookup cancels a scrub
  read of its set, which is read again later, so the scrubber does not delay a lone read. A bank that
  lookups keep busy owes its rows until it is 32 rows behind, and then a row takes one lookup slot.
- Agent timers on every wait for a cluster. A cluster that misses one is fenced: its links are isolated,
  its pending snoops are answered on its behalf, lines it owned are poisoned when next used, and a sweep
  clears its presence and writes its unique lines poisoned. Software re-admits it after the sweep.
- I/O coherence bridge for INCR, WRAP and FIXED bursts of every size, narrow and unaligned, with partial
  writes merged over the owner's data or written with WSTRB, and writes of one AXI ID kept in order
  behind the previous write's lookup and snoops.
- AXI4 memory port with the tracker as the transaction ID, poison carried per beat on RUSER and WUSER.
- Error records and interrupts for filter, line buffer, memory, fence and lost-line events, error
  injection into the filter and the line buffer, and eight 48-bit event counters with event and agent
  selects, on an APB4 register block with a C header (`sw/eh_regs.h`).

`doc/known_issues.rst` lists every failing test, missed target and weakness.

Stashing of I/O writes into a named cluster's cache is specified (`doc/interface.rst`, Stashing of I/O
writes) and model-checked (`make -C model protocol-stash protocol-stash-err`), but not built in the RTL
yet.

The BIST ports of the single-port SRAM macros are tied off in the RAM wrapper, and the line buffer's
two-port macros have none. The block has no scan either, so memory test and scan access are left to the
integrator.

## Since release 1.1

The main branch carries these changes over release 1.1:

- the two-slice build meets 64 MHz in synthesis, after cuts in the ingress, tracker table, atomic unit,
  issue stage, DAT down queue, I/O ports and walker, with synthesis built under a late derate that is
  cleared before the reports;
- the link split's bypass of its REQ stage, so a lone miss reaches ARVALID in 4 cycles on every build;
- the REQ credit rule at the ingress and the link split;
- the walker split into its scrub schedule and its row pipeline, a forced row that costs one lookup slot,
  and SCRUB_PERIOD 72 on the two-slice build;
- the line buffer's RAM written a cycle after the grant, so the two-port RAM never reads the row it writes,
  with a checker of that on every build;
- reference model fixes for a late Evict Comp and for a lost line's memory data, and new tests
  (`x2_dr21`, `req_no_credit`, `scrub_starve_pass`);
- CI that runs the proofs beside the other steps and the longest runs first;
- a forward timed until the owner's SnpResp and all four FwdData beats are in, so an owner that stops
  after its SnpResp is fenced and the forward completes with the missing beats poisoned (`fwd_stall`);
- the I/O split's pass-through of a burst that finds its address stage empty, so a lone I/O read miss
  reaches ARVALID in 6 cycles on the two-slice build too;
- bound checkers that hold through a reset of any length (`reset_short`), reference and cluster model
  fixes for answers cut by a fence (`fence_cut_answers`), and known-issue entries that excuse only the
  failure they name.

## Release 1.1

Release 1.1 adds the two-slice payload build (`eh_hn_payload_x2`, file list `rtl/eh_payload_x2.f`) with
its link, I/O, memory and APB split units, per-slice protocol credits, the fence between slices and the
joint re-admission. Every build also gets the scrub cancel, so a lookup never waits behind a scrub read
of its set. The specification, model check, proofs, mutants, coverage and netlist checks of the new build
sit beside those of release 1.0, and the figures below are those of this release's RTL. The two-slice
build misses the clock by -0.625 ns in synthesis, whose wires are estimated from fan-out, while its routed
netlist meets it at both corners. This miss and the others are listed in `doc/known_issues.rst`. The
release is tagged `v1.1`.

## Release 1.0

Release 1.0 is the first release of the block. It contains:

- the RTL of the payload and data-handling builds with their file lists (`rtl/eh_payload.f`,
  `rtl/eh_datahandling.f`) and the register header `sw/eh_regs.h`;
- the interface specification, register map, architecture, verification plan, design review, model check
  and known issues in `doc/`;
- the top-level testbench with its C reference model and golden memory, the bound checkers, the unit
  testbenches, the mutant table, the proofs and the coverage run, all run by `make ci`;
- the Murphi models (`make model`);
- the SDC, the layout's config, floorplan and sign-off check, and the netlist checks (`make synth`,
  `make pnr`, `make equiv`, `make gate-test`, `make xstart`).

It is tagged `v1.0`.

## Measured results

Figures are those of the present RTL of the main branch, past release 1.1. Each names the make target that
measured it. The simulation figures come from `make test` with the seeds of `dv/tests/top_tests.txt`.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Filter-miss read, REQ handshake to ARVALID, read alone, scrubber running | 6 cycles or fewer | 4 cycles (16 reads, both builds) | `make top-test TEST=lat_miss CFG=payload` (part of `make test`) |
| I/O read that misses in the filter, AR handshake to ARVALID, read alone, scrubber running | 6 cycles or fewer | 6 cycles (4 reads payload, 12 data handling, 8 two-slice, one beat and one whole line from every port) | `make top-test TEST=lat_miss` |
| Same as the first row, under load | reported | min 4, mean 9.76, max 39 cycles over 960 reads (payload); min 4, mean 4.86, max 22 over 480 (data handling) | `make top-test TEST=lat_miss` |
| Same, two-slice build | 6 cycles or fewer | 4 cycles (16 reads); under load min 4, mean 5.29, max 48 over 960 reads | `make top-test TEST=lat_miss CFG=payload_x2` |
| Lone filter miss sent at every phase of the scrub grid into the row scrubbed next | 6 cycles or fewer | 4 cycles in 144 of 144 reads (payload, data handling) and in 288 of 288 (two-slice) | `make top-test TEST=scrub_lone` |
| Three misses accepted in one cycle | 6 cycles or fewer (held to the same figure) | 6 (payload, data handling); 7 on the two-slice build, a listed known issue | `make top-test TEST=lat_pair` |
| Memory R channel busy, 8 clusters reading distinct random lines, 24-cycle memory | 85 % or more | 100.0 % over 20,000 cycles (payload), 99.9 % with 4 clusters (data handling) | `make top-test TEST=mem_occupancy` |
| Same, two-slice build, the one memory channel | 85 % or more | 100.0 % | `make top-test TEST=mem_occupancy CFG=payload_x2` |
| Same, clusters reading and writing random lines (dirty evictions) | 85 % or more (held to the same figure) | 85.1 % (payload), 86.3 % (data handling), seed 1 | `make top-test TEST=mem_occupancy_rw` |
| Scrub pass over the whole filter | 40,000 cycles | 36,864 cycles from pass end to pass end, idle and under the eight-cluster read load, on both one-slice builds | `make top-test TEST=scrub_rate` |
| Scrub pass of each slice's filter, two-slice build, SCRUB_PERIOD 72 | 40,000 cycles | 36,864 cycles in each slice idle and under the eight-cluster read load; 0.00 % of each slice's lookup slots | `make top-test TEST=scrub_rate CFG=payload_x2` |
| Lookup slots taken by the scrubber, no errors | 3 % or less | 0.00 % idle and under load on both builds | `make top-test TEST=scrub_rate` |
| Same, one single-bit filter flip every 64 cycles under the read load | 3 % or less, pass within 40,000 cycles | 1.15 % with 423 correction writes (payload), 1.17 % with 431 (data handling); passes of 36,864 cycles on both | `make top-test TEST=scrub_corr` |
| Same, two-slice build, a flip every 64 cycles in each slice at once | 3 % or less in each slice, pass within 40,000 cycles | 1.17 % with 431 correction writes in each slice, passes of 36,866 and 36,869 cycles, and FILT_CE counts 577 of 577 flips in each slice | `make top-test TEST=scrub_corr CFG=payload_x2` |
| Scrub pass after bank 0 was kept busy by lookups for 330 scrub periods | 40,000 cycles, 3 % of slots | 36,864 cycles on both builds, at most 32 rows behind the grid; 0.74 % (payload) and 0.42 % (data handling) of slots | `make top-test TEST=scrub_starve` |
| Same, two-slice build, each slice starved in turn | 40,000 cycles, 3 % of slots | 36,864 cycles (slice 0) and 36,861 (slice 1), at most 32 rows behind the grid, with 0.69 % of the slots in each | `make top-test TEST=scrub_starve CFG=payload_x2` |
| Scrub passes while lookups keep bank 0 busy for a pass and a quarter | 40,000 cycles, 3 % of slots | passes of 38,022 and 35,713 cycles with 2.61 % of slots (payload); 37,967 and 35,768 with 1.31 % (data handling); 39,174 and 34,561 with 1.20 % in slice 0 (two-slice) | `make top-test TEST=scrub_starve_pass` |
| Scrub catch-up at SCRUB_PERIOD 8 after every agent worked on lines of bank 0 for 30,000 cycles | reported; the next idle pass 1,024 periods | deepest lag 35 rows, back on the grid 130 cycles after the agents went idle, next pass 8,192 cycles (payload); 34 rows, 80 cycles and 8,192 cycles (data handling) | `make top-test TEST=scrub_catchup` |
| Same, two-slice build, each slice in turn | reported; the next idle pass 512 periods | deepest lag 34 rows in each slice, back on the grid 138 cycles (slice 0) and 126 (slice 1) after the agents went idle, next pass 4,096 cycles | `make top-test TEST=scrub_catchup CFG=payload_x2` (in `make test-long`) |
| Fenced cluster's work completed after its timeout, 28 trackers waiting on it | 2,000 cycles | 26 cycles (payload), 22 cycles (data handling) | `make top-test TEST=fence_bound` |
| Same, two-slice build, work in both slices after the first timeout | 2,000 cycles | 28 cycles (slice 0) and 29 (slice 1) after the first fence; 23 cycles for the 39 waiting requests of `fence_bound` | `make top-test TEST=fence_slices CFG=payload_x2`, `TEST=fence_bound` |
| Sweep after a fence | reported | 14,742 cycles (payload), 14,739 (data handling), 6,705 on the two-slice build | `make top-test TEST=fence_bound` |
| Far atomic that misses in the filter, operand at the home to AtomicData | reported | 45 cycles | `make top-test TEST=atomic_basic` |
| Atomics on distinct lines | reported | 22.5 per 100 cycles (8 clusters), 21.1 (4 clusters) | `make top-test TEST=atomic_basic` |
| I/O bandwidth, data handling, six ports of whole lines | reported | 15.5 bytes a cycle (993 MB/s) reads and writes | `make top-test TEST=io_bandwidth CFG=datahandling` |
| Same, 4-byte beats on five ports | reported | 15.1 bytes a cycle reads, 15.2 writes | `make top-test TEST=io_bandwidth CFG=datahandling` |
| Six ports streaming reads and writes while clusters run random traffic | reported | 15.7 bytes a cycle | `make top-test TEST=io_dma CFG=datahandling` |
| Clock, 64 MHz at the IHP SG13G2 slow corner, synthesized netlist | no negative slack | met on all three builds: payload +1.069 ns (286,500 cells), data handling +0.901 ns (307,797 cells), two slices +0.184 ns (710,045 cells, 60 macros); synthesis built under a late derate of 1.06 (1.10 for two slices) that it clears before the reports, ideal clock and wires estimated from fan-out, before layout. The 0.5 ns margin that we hold synthesis to is missed on the two-slice build, a listed known issue | `make synth` (outside CI) |
| Layout, payload build, whole block | every net routed, no router DRC violation, no negative setup or hold slack at either corner | 381,438 of 381,438 nets routed, 0 DRC violations; setup +1.208 ns slow, +4.168 ns fast; hold +0.211 ns slow, +0.110 ns fast; 378,345 cells, 64.9 % utilization of a 4.2 x 4.0 mm die | `make pnr PNR_BUILDS=payload` (outside CI) |
| Layout, data-handling build, whole block | the same | 412,530 of 412,530 nets routed, 0 DRC violations; setup +0.244 ns slow, +3.716 ns fast; hold +0.225 ns slow, +0.122 ns fast; 409,121 cells, 67.3 % utilization of a 4.2 x 4.0 mm die | `make pnr PNR_BUILDS=datahandling` (outside CI) |
| Layout, two-slice build, whole block | the same | 869,559 of 869,559 nets routed, 0 DRC violations; setup +0.336 ns slow, +3.937 ns fast; hold +0.251 ns slow, +0.137 ns fast; 865,130 cells, 49.1 % utilization of a 9.6 x 4.2 mm die with the ports in a 1.4 mm strip between the slices and 150 um channels in the line buffer stacks. The first layout of this RTL, with 90 um channels, failed in global routing between two tiles of slice 0's stack nearest the strip | `make pnr PNR_BUILDS=payload_x2` (outside CI) |
| Routed netlist equal to its RTL | proved | proved on all three builds in two steps, the synthesized netlist against the RTL with the SRAM macros compared at their pins (payload 2.5, data handling 1.5 and two slices 5.5 minutes), then the routed netlist against the synthesized one register by register (6 to 16 s) | `make equiv` (outside CI) |
| Synthesized netlist runs a top-level test | passes | `smoke` passes on all three builds (1,313 cycles on the one-slice builds, 807 on the two-slice build) | `make gate-test` (outside CI) |
| Netlist started from X leaves reset with every control output known | every output known | all three builds: 68 of 68 control outputs (payload and two-slice) and 64 of 64 (data handling) known from the first cycle after reset; credits and AXI READY come on their specified cycles, no memory access is made, and 70 of 70 register reads (140 of 140 over both slices) return their reset values | `make xstart` (outside CI) |
| Model check of the protocol and the filter pipeline | no error, no deadlock, every cover reached, each configuration within 300 s | 11 of 11 configurations pass: the nine protocol configurations on the present model, where a forward's owner may stop between its SnpResp and its FwdData (the largest, protocol-fence, 4,297,409 states in 68 s, four threads), and the two pipeline configurations on the release 1.0 pipeline model, which is unchanged (the longest, pipeline-clear, 2,300,300 states in 155 s). With the old timer rule (`PLAN_FWD_TIMER`) protocol-fence deadlocks | `make model`, `make -C model plan` (outside CI) |
| Model check of the two-slice link, per-slice credits, peer fence and joint re-admission | the same | 4 of 4 configurations pass, the largest, slices-credit, 483,959 states in 31 s, the longest, slices-retry, 471,361 states in 50 s (four threads); the four replaced rules of the two-slice review each fail | `make -C model slices slices-err slices-retry slices-credit`, `make -C model plan` (outside CI) |
| Model check of stashing of I/O writes (specified, not built in the RTL) | the same | 2 of 2 configurations pass: protocol-stash, 1,810,014 states in 36 s (four threads), and protocol-stash-err, 458,430 states; the two replaced rules of the stash review (a fill written U, busy marks kept by a write that emptied its way) each fail | `make -C model protocol-stash protocol-stash-err`, `make -C model plan` (outside CI) |
| Regression of unit and top-level tests | every test passes | 225 passed, 1 failed, the listed known issue `lat_pair` on the two-slice build, excused for its listed message only: the unit testbenches, every top-level run of `dv/tests/top_tests.txt` on the three builds, the register header check and the reference model self-test | `make test` (part of `make ci`) |
| Further seeds outside CI | every test passes | 20 of 20 pass: further two-slice seeds of the random, re-admission and backpressure tests, the two-slice scrub catch-up, and nine one-slice seeds that reach nothing new | `make test-long` (outside CI) |
| Mutants killed by their tests | every row, at most 2 waived | 61 of 61 live rows killed; m51 survives and is proved equivalent by eqy (27 partitions), so it is the one waived row. The deliberate test bug of DR-21 (`dv/mutants/planted.tsv`) is killed by the cycle watchdog of `x2_dr21` at cycle 20,539 | `make mutants` (part of `make ci`), `python3 dv/mutants/run.py --planted` |
| Line and branch coverage of the RTL, procedural code | 90 % | lines 99.8 % (3,275 of 3,282), branches 99.5 % (1,403 of 1,410); 45 of 45 cover properties hit; 182 of 203 covergroup bins hit, 20 listed as unreachable and 1 listed as reachable but not reached (a listed known issue); 220 runs passed, and 2 listed known issues fail in this build on their listed messages (`mem_occupancy_rw` payload at 84.8 %, `lat_pair` two-slice); the runs of the step took 2,470 s of processor time | `make coverage` (part of `make ci`) |
| Formal proofs of ingress, snoop unit, tracker table, filter pipeline and the two-slice split units | every proof passes | 14 of 14 tasks pass: ingress, snoop unit with the forward answer timer, the filter set interlock, scrub cancel and forced rows, the tracker-table entry properties, the link split with its REQ bypass and credit drop, the I/O split with its pass-through of lone bursts, and the memory merge unbounded by k-induction (the filter pipe and the split units each with a cover task); tracker-table order and progress bounded at 16 cycles, 12 with reclaims; the longest, the tracker-table order task, took 593 s beside the other CI steps | `make formal` (part of `make ci`) |

## Building and testing

The test command is `make ci`, which runs `make lint`, `make test`, `make elab`, `make mutants` and `make coverage` in turn, and `make formal` beside
them, because its longest proof would otherwise hold the step on one core. `.ci/run` installs what these need and calls it. The runs that CI leaves out
are listed with their reasons in `doc/verification_plan.rst` (Runs outside CI). A clean `.ci/run` with an empty HOME took 27 minutes on an 8-core machine.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the three builds, and slang on the top-level testbench of each build with its bound checkers; waivers in `rtl/lint_waivers.vlt`, each with its reason |
| `make test` | every unit testbench, every top-level test of `dv/tests/top_tests.txt` on its build and seed, and the checks of `dv/tests/checks.txt` (register header, reference model self-test); ends with a count of passed and failed tests |
| `make test-long` | the runs of `dv/tests/top_tests.txt`'s companion `dv/tests/top_tests_long.txt`: further seeds that reach nothing the CI rows miss, seeds of the two-slice random and re-admission tests and the two-slice scrub catch-up, which CI leaves out to stay near half an hour (outside CI) |
| `make elab` | synthesis reads the three builds and refuses latches, combinational loops, undriven and multiply driven nets |
| `make top-test TEST=t CFG=payload SEED=n` | one top-level test (`CFG` is `payload`, `datahandling` or `payload_x2`) |
| `make unit U=name SEED=n` | one unit testbench (`dv/unit/name`) |
| `make model` | the Murphi models of the protocol, the filter pipeline and the two-slice link (outside CI) |
| `make synth` | synthesis of the three builds with the IHP SG13G2 SRAM macros and static timing of the netlists (outside CI) |
| `make pnr` | synthesis, then layout of each build whole through the stock OpenROAD flow, and the sign-off check of its reports (outside CI, see `syn/README.rst`) |
| `make pnr-routes` | a trial global route of each placed layout, to see whether it routes before the later stages run (outside CI) |
| `make equiv` | equivalence of each build's routed netlist with its RTL, through the synthesized netlist (outside CI, after `make pnr`) |
| `make gate-test` | the `smoke` test on each build's synthesized netlist, with the kit's cell models and the SRAM models of `dv/gl` (outside CI, after `make synth`) |
| `make xstart` | each synthesized netlist started from X, every control output checked known after reset (outside CI, after `make synth`) |
| `make mutants` | every row of the mutant table applied to a copy and run against its test |
| `make formal` | the SymbiYosys proofs of `dv/formal` |
| `make formal-faults` | every proof against the faulty copies of `dv/formal/faults.tsv`, each of which must fail (outside CI) |
| `make coverage` | Verilator line and branch coverage of every unit test and every top-level test of the three builds, less the two-slice rows of `dv/coverage/runs_left_out.txt` |

The tool commands live in `tools/`, whose README gives the versions and the step each tool runs.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one folder a unit, shared package and interfaces in `rtl/common`, top and build wrappers in `rtl/top`, the two-slice split units in `rtl/split`, file lists `eh_payload.f`, `eh_datahandling.f` and `eh_payload_x2.f` |
| `dv/` | top-level testbench (`dv/tb`), C reference model (`dv/model`), bound checkers (`dv/sva`), unit testbenches (`dv/unit`), test lists (`dv/tests`), mutants (`dv/mutants`), proofs (`dv/formal`), coverage (`dv/coverage`), SRAM models and X-start bench for netlist runs (`dv/gl`) |
| `doc/` | interface specification, register map, architecture, verification plan, design review, model check, known issues |
| `model/` | Murphi models |
| `sw/` | register header |
| `syn/` | the SDC shared by synthesis and layout, static timing script, the layout's config, floorplan and sign-off check (`syn/pnr`) |
| `tools/` | tool commands and versions |
