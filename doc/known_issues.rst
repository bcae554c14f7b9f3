Known issues
============

Every failing test, missed target and feature not yet built is listed here with its reason. A test
listed here still runs in ``make test``; its failure is reported but does not fail the suite.

Tests
-----

No test of ``make test`` fails.

Targets
-------

- Clock at sign-off. Setup of the synthesized netlists meets 64 MHz at the slow corner (``make synth``:
  +0.082 ns payload, +0.689 ns data-handling), but with thin margins, and no layout, hold repair or
  equivalence check has been run (``make pnr`` does not exist yet). Before placement the hold slack is
  negative at the SRAM macro pins and at outputs driven straight from flip-flops (-0.174 ns at the fast
  corner), which the clock tree and hold repair of the layout must fix.
- Scrub coverage and slot use (40,000 cycles, 3 %). Not measured, the scrubber is not built.
- Fenced cluster's work completed within 2,000 cycles. Not measured, fencing is not built.

Features not built yet
----------------------

- Far atomics. An Atomic is answered DBIDResp, its operand is taken, and AtomicData returns err 1 with
  nothing changed.
- ERR-way broadcast recovery. An uncorrectable filter error marks the way ERR, but a later miss in that set
  is served as an ordinary miss without the broadcast, so a line that was lost with the way can be read
  from stale memory. This is a data-corruption risk after an uncorrectable filter error.
- Agent timeouts, fencing, the sweep and re-admission. A hung cluster holds every tracker that waits on it,
  and the ingress and router have no fence input. The FENCE interrupt is never set.
- Scrubber.
- I/O bridge shapes other than whole-line INCR bursts of 16-byte beats. Narrow, unaligned, WRAP, FIXED and
  part-line bursts are answered SLVERR. A write beat with WSTRB not all ones in a served burst is written
  poisoned and answered SLVERR, because the slot byte mask and masked memory writes are not built.
- Event counters, error injection and the register that clears ERR ways.
- Correctable line buffer errors are corrected but not counted or recorded.
- No covergroups. The cover points of the verification plan are reached through the tests named beside
  them, and line and branch coverage counts only procedural code.

Weaknesses found by reading the design
--------------------------------------

- The model check settled two questions that the specification leaves to software and the ERR-way
  recovery, neither built yet. Lookups parked on a set whose ways are all ERR keep their agent trackers,
  so a cluster's CleanUnique needed for the flush that precedes the software clear can wait for a tracker
  (doc/model_check.rst). The testbench's cluster model still answers snoops from an Evict's eviction
  buffer as held, where the specification now asks for not held.

- The router reads every CompData through one line buffer read port, which serves at most one beat a
  cycle. The 85 % memory read target is met with clean evictions (``make top-test TEST=mem_occupancy``),
  but traffic with many dirty evictions, whose memory writes compete for the same banks, was not
  measured and may fall short.
- The top-level testbench prints its PASS line before the simulator counts a failed bound assertion. The
  run still fails, through the simulator's exit code, so ``make test`` is not misled, but a log must be
  read for its ``ERROR`` lines as well as the PASS line.
