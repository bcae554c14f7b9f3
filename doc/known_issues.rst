Known issues
============

Every failing test, missed target and weakness is listed here with its reason. A test listed here still
runs in ``make test``; its failure is reported but does not fail the suite.

Tests
-----

- Test ``top:payload:mem_occupancy_rw:1``: the coverage build, whose random stream differs from the
  simulator's, measures 84.8 % (16,957 of 20,000 cycles) against the 85 % this load is held to, and
  fails. The simulator measures 85.1 % and passes. See the occupancy entry under Targets.

Targets
-------

- Clock. Both builds meet 64 MHz at the slow corner before layout (``make synth``), with little margin.
  The payload build has +0.357 ns, on the path from the filter's F2 row to the tracker table's park
  flags, and the data-handling build has +0.391 ns, on the path from a cluster's upstream DAT queue to
  the atomic unit's operand store. Slack on unchanged paths moves by about 1 ns between runs, and the
  layout estimate of the payload build leaves +0.046 ns.
- Memory read occupancy with dirty evictions. Eight clusters (four in data handling) reading and writing
  random lines keep the R channel 85.1 % busy on the payload build and 86.3 % on the data-handling build
  (``make top-test TEST=mem_occupancy_rw``, seed 1). We hold this load to the 85 % that the requirement
  sets for reads alone, and the payload build clears it by 0.1 %. The router reads every CompData and
  every memory write through one line buffer read port per bank, which is where the margin goes.
- Scrub slot use. The 0.00 % figures of ``scrub_rate`` were measured without correctable
  errors, so they contain no correction writes. Each correction takes one write slot in its bank, and
  errors at the rate of a radiation environment add far less than the 3 % budget, but that was not
  measured at the top level.
- Model check. The settled ERR-way rules were checked by the pipeline model (868,035 states, every cover
  reached). The protocol-err configuration explored more than 9.9 million states without an error but
  gave no verdict within 600 seconds on a loaded machine, and protocol-fence was not rerun with the new
  rules (``make model``, outside CI, see doc/model_check.rst).

Not done for a release
----------------------

- Layout (``make pnr``), the equivalence check of the routed netlists and the gate-level test of the
  synthesized netlist have not been run. Before placement the hold slack is negative at the SRAM macro
  pins and at outputs driven straight from flip-flops, which the clock tree and hold repair must fix.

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
- A masked memory write beat with any strobe set carries WUSER 0, so the unwritten bytes of a poisoned
  memory beat lose their poison.
- The snoops and memory read of an atomic wait for its operand, so an atomic takes the round trip from
  DBIDResp to the operand longer than a read. An atomic whose broadcast finds dirty data writes memory
  twice, first the returned line and then the result.
- A lookup parked because no internal tracker was free is woken only by the close of an internal tracker,
  not by a close in its own set.
- The scrubber's count of rows due per bank saturates at 1,023, a whole pass of the bank. No test keeps
  a bank from the scrubber for more than seven periods, so the catch-up after a long starve was not run.
- Two downstream messages of one tracker discarded for a fenced cluster in the same cycle share one sent
  pulse. A flit chosen in the cycle before a fence still leaves in the first fenced cycle.
- A ReadShared forward whose whole line is in the slot when its owner is fenced writes the line to memory
  even if it was clean, because the answer that says so never comes.
- Line buffer correctable-error reports can be lost when three come within two cycles.
- The event counter POISON_BEAT also counts the SLVERR beats of AXI bursts that break a rule, and a
  message already queued when its cluster is fenced still counts.
- The tracker-table proofs are bounded at 16 cycles after reset, 12 with reclaims. At most one entry is
  allocated a cycle, so they never reach a table with all 28 agent entries taken, and that case is left
  to simulation. The order task is the longest proof, at 808 seconds on a heavily loaded machine against
  a limit of 1,200 seconds a proof.
- The reference model takes a line of a multi-line I/O write burst as complete only when the next line's
  first beat comes or the burst ends, while the port may ask for the line as soon as its own beats are
  in. A port stopped by a slow owner in its other staging line could then make the model miss the
  match. No run has shown it.
- The reference model closes a partial I/O write's SnpUnique to a clean owner as if it were a victim's
  snoop, and accepts the memory write because it matches a pending I/O write. It does not check that the
  write uses the tracker of the snoop.
- The testbench judges a run by the errors the simulator reports through a callback, so its FAIL line
  counts the testbench's own ``$error`` calls together with failed assertions.
- When a hung cluster's Evict is looked up after its fence, the home rightly writes the line poisoned,
  but the testbench's golden memory does not hold such a line as uncertain and could flag it. The
  reference model keeps the line uncertain until the Evict's Comp leaves the home. No run has hit the
  case.
