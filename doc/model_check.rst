Model check
===========

We check the coherence protocol and the filter pipeline with three Murphi models, verified by rumur. The
message model (``model/eh_protocol.m``) holds two clusters, one I/O port and one filter set, and checks
ownership, data and progress over every order in which messages can arrive. The pipeline model
(``model/eh_pipeline.m``) runs the filter stages F0 to F3 and the tracker table cycle by cycle and checks
that no lookup works on stale filter contents, that same-line requests stay in order and that no lookup is
left parked or waiting for good. The two-slice model (``model/eh_slices.m``) checks the link split, the
credits of every hop, the protocol credits of each slice, the fence across slices and the joint
re-admission of the two-slice build.

``make model`` runs all three, outside CI. Each configuration is translated to C, compiled with
``-O2 -mcx16``, run under a limit of 300 s and reported as one line. The target fails if a configuration
finds an error, misses a cover, runs out of time or ends without the verifier's verdict. Build products
go to ``build/model``. ``THREADS`` sets the verifier threads (all cores by default).

==========================  ===================================================================
Command                     Runs
==========================  ===================================================================
``make model``              Every configuration below, with the rules of the specification
``make -C model plan``      Each replaced rule of the plan, put back one at a time, and each
                            pipeline mechanism taken out; passes only if every one of them fails
``make -C model <config>``  One configuration
==========================  ===================================================================

Message model
-------------

Every message of the link protocol is modeled with the fields that decide a flow: the request opcode,
line and allow_retry bit, the snoop opcode and tracker, the held, dirty and fwd bits of SnpResp, the
still-valid bit of WriteBack data, the granted state and AckCount of Comp and CompData, and poison on
every data message. A line travels as one data message, so beats and their order are not modeled.

Each cluster link has its six channels as separate FIFOs, one per direction and channel, so RSP down and
DAT down are independent and a FwdData can pass its SnpResp. Every channel holds one message, except
REQ (two in protocol-core and protocol-atomic) and RSP down (two in protocol-core, so that a RetryAck
and a PCrdGrant can be in flight together). The home sinks RSP up and DAT up in every state.

The clusters follow the cluster obligations of the specification. They issue ReadShared, ReadUnique,
CleanUnique, WriteBack, Evict and Atomic, store into lines they hold unique, drop shared lines silently,
keep a WriteBack or Evict line in an eviction buffer until the home answers, send CompAck after the data
or Comp and AckCount InvAcks, and re-send a retried request with allow_retry 0 once they hold a credit.
The I/O port issues reads and full-line writes, with all writes on one AXI ID.

The home runs the flows of the specification: read shared, read unique, clean unique, writeback, evict,
forwards relayed through the home, I/O read and full-line write, and far atomics executed at the home
(modeled as an add). Trackers, same-line chains, victims with back-invalidation, parked lookups,
retries, protocol credits and reservations are all present. Uncorrectable filter errors hit any way at
any time. A cluster may stop answering at any point. Its timers then expire, it is fenced, and the home
completes its snoops, its own requests and the sweep of its lines. Where a cluster can stop, an owner
sends the FwdData and the SnpResp of a forward in two steps, in either order, and may stop between them.
Its timer runs until both are in. The other configurations send the two in one step, which keeps their
state counts. In protocol-fence and protocol-fence2, software then re-admits a fenced cluster once the
sweep has cleared its presence bits and none of its own requests is open. It comes back with an empty
cache and no credit. Only protocol-fence2 lets it stop a second time. In protocol-fence, software may
also fence a stopped cluster with FENCE_FORCE while a clear pass runs. No timer runs on a cluster that
has flushed, so this is how a fence falls inside the pass there.

Software runs the ERR way clear sequence of the specification. Once a set holds an ERR way it starts a
flush, during which each cluster writes back, evicts or drops every line it holds and waits for the
answers. No cluster reads from the start of the flush until the clear. When every live cluster has
flushed, software starts a clear pass. The pass writes the ERR ways of the set as I in a step of its own,
which also re-issues parked lookups, and ends in a later step, so a fence or a filter error can fall
before or after the set's row. If the FILT_UE count moved after the flush began, the sequence starts over.

A fence sets the home's poison state for misses in sets with an ERR way. The end of a clear pass resets it
only if no cluster was fenced when the pass started and none was fenced while it ran, so it outlasts a
re-admission. The poison is decided at the second lookup, and only while the set still holds an ERR way.

An Atomic that misses in a set with an ERR way gets its DBIDResp from the first lookup and broadcasts once
its operand is in. A whole-line I/O write broadcasts SnpInv, and an InvAck that says held counts like a
held SnpResp.

A message that the receiving state does not expect stops the run with an error.

Data values run over 0 to 2 (0 to 1 in protocol-io and the configurations with filter errors). Each store
writes the next value and the model keeps the last written value of every line beside the design state.
Reads, forwards, I/O reads and atomics compare against it. Poisoned data always carries value 0, as the
home sends it, because its value is never compared. A timer may only expire on a cluster that has
stopped, because a healthy cluster answers in bounded time. This is the abstraction under which the timer
rules are checked.

Checks
~~~~~~

- Only a stopped cluster is fenced.
- One writer or many readers per line.
- Every presence vector covers the clusters that hold the line. A line is also covered by an ERR way in
  its set, by a snoop on its way to the holder, or by the holder's own WriteBack or Evict in flight.
- Cached data and data returned to a cluster, on AXI R or by an atomic equal the last written value,
  unless poisoned.
- The AckCount of a grant equals the SnpInvs that were sent or answered on the cluster's behalf, and the
  InvAcks relayed to the requester.
- A parked lookup waits for a decided tracker of its set, which will close, and never for the clear.
- Every request completes exactly once. A second completion is an unexpected message. A state in which
  no rule can fire and some request is still open is a hang. A request budget makes every path finite, so
  this is the same as every request completing.
- Writes of one AXI ID become visible in issue order.

Corner cases are cover statements, and a configuration fails if one of them is never reached:

==========================================================  ==================================
Cover                                                       Configurations
==========================================================  ==================================
Owner's writeback crosses a forwarded snoop                 all
Back-invalidation of a dirty line while a read of the       protocol-core, protocol-atomic and
set waits                                                   every configuration with filter
                                                            errors
RetryAck and PCrdGrant in flight together                   protocol-core
Atomic on a line dirty in another cluster                   protocol-atomic, protocol-err-atomic
Uncorrectable error on a dirty line                         every configuration with filter
                                                            errors
CleanUnique from a cluster that lost its copy, in a set     every configuration with filter
with an ERR way                                             errors
Forward to a cluster that is then fenced                    protocol-fence, protocol-fence2
Owner stops after its SnpResp, before its FwdData           protocol-fence, protocol-fence2,
                                                            protocol-stash
Second I/O write looked up while the first waits            protocol-io, protocol-err-io
Fenced cluster with an ERR way in the set                   protocol-fence, protocol-fence2
Miss in an ERR set served poisoned after the fenced         protocol-fence, protocol-fence2
cluster is re-admitted
Held miss takes an ERR way                                  protocol-err2
Miss without a holder takes an ERR way for room             protocol-err2
Lookup parked beside the last ERR way, no holder found      protocol-err2, protocol-err-io
Flush repeated after a new error                            protocol-err2
Atomic broadcast after its operand reaches a holder         protocol-err-atomic
Whole-line I/O write broadcasts SnpInv to a holder          protocol-err-io
Clear pass between a held broadcast and its second lookup   protocol-err-io
Cluster fenced while a clear pass runs                      protocol-fence
Re-admitted cluster stops and is fenced again               protocol-fence2
==========================================================  ==================================

A cover whose feature is switched off in a configuration (or that needs victims, a second RSP down
entry, a second filter error or a second agent tracker that the configuration does not have) is written
as true there.

Configurations
~~~~~~~~~~~~~~

Every configuration has two clusters and two lines in one set. With one way every second line is a
victim. The configurations with filter errors have two ways, because the rule for the last ERR way
assumes that the set has other ways. A single ERR way then still leaves room for one line, and a second
error can make both ways ERR. Each run has a budget of requests. WriteBack and Evict count against it, and
past it they are allowed only during a flush. "One read per cluster" means one ReadShared, ReadUnique,
CleanUnique or Atomic outstanding per cluster, with WriteBack and Evict allowed beside it.

.. list-table::
   :header-rows: 1
   :widths: 18 30 52

   * - Configuration
     - Features
     - Trackers and requests
   * - protocol-core
     - Cluster flows, victims, retry
     - 1 agent, 1 internal. One request per line. Budget 4.
   * - protocol-atomic
     - As core, with atomics
     - 1 agent, 1 internal. One read per cluster. Budget 4.
   * - protocol-io
     - As core, with the I/O port
     - 2 agent, 1 internal. One read per cluster. Budget 3. Two ways, so no victims. Values 0 to 1.
   * - protocol-err
     - As core, with one filter error
     - 1 agent, 1 internal. One read per cluster. Budget 3. Two ways. Values 0 to 1. Shared lines are
       dropped only in a flush.
   * - protocol-err2
     - As core, with two filter errors
     - 2 agent, 1 internal. One read per cluster. Budget 2. Two ways. Values 0 to 1. Shared lines are
       dropped only in a flush.
   * - protocol-err-atomic
     - As core, with atomics and one filter error
     - 1 agent, 1 internal. One read per cluster. Budget 3. Two ways. Values 0 to 1. Shared lines are
       dropped only in a flush.
   * - protocol-err-io
     - As core, with the I/O port and one filter error
     - 2 agent, 1 internal. One read per cluster. Budget 2. Two ways. Values 0 to 1. Shared lines are
       dropped only in a flush.
   * - protocol-fence
     - As core, with one filter error, one stopped cluster, FENCE_FORCE and re-admission
     - 1 agent, 1 internal. One read per cluster. Budget 3. Two ways. Values 0 to 1. Shared lines are
       dropped only in a flush.
   * - protocol-fence2
     - As protocol-fence without FENCE_FORCE, with a second stop
     - 1 agent, 1 internal. One read per cluster. Budget 2. Two ways. Values 0 to 1. Shared lines are
       dropped only in a flush. Two stops in a run.

Cuts
~~~~

The configurations were cut so that each gives a verdict within the 300 s limit of ``make model``. The
earlier protocol-err (two errors, budget 3) explored more than 9.9 million states without a verdict. The
development runs named below used four threads on the shared machine, so their times depend on its load.

- Clusters and lines are scalarsets, and rumur keeps one state for states that differ only by a
  permutation of clusters or of lines (its heuristic reduction, so a class may still be stored more than
  once). The clusters behave alike, the I/O port is an agent of its own, and both lines start equal in the
  one set, so the reduction leaves nothing out. Trackers and ways are not symmetric, because the home
  takes the lowest free one. protocol-core drops from 2,195,424 to 641,835 states.
- Poisoned data carries value 0, a fenced cluster's cache is emptied at the fence, and a tracker's held
  bit is set only by answers to its own broadcast. No check reads any of these, so nothing is left out.
- The run with filter errors is split in two. protocol-err has one error and a budget of three requests.
  protocol-err2 has two errors and a budget of two, and two agent trackers, so that a decided tracker
  can hold the other way while a lookup parks beside the last ERR way. With one agent tracker that
  park cannot arise, so its cover is required in protocol-err2 only. Left out are runs with two errors
  and a third request, for example a third miss after both ERR ways have been used for room or taken
  over by a held line. With two errors, one agent tracker and a budget of three, the symmetric model had
  explored 1,640,000 states with a growing queue when it was stopped after 103 s.
- The pipeline model runs the clear pass in a configuration of its own, pipeline-clear, without scrub
  or sweep reads. The pipeline configuration keeps its scrub reads and has no clear pass. pipeline-clear
  writes START at most twice, so a third clear is left out.
- protocol-fence has one message in its REQ channel and drops shared lines only in a flush. Left out are
  two requests queued on one link together with a fence, and a silent drop that races a snoop in a run
  with a fence. protocol-core and protocol-atomic check both without a fence. With two REQ entries and
  silent drops, the symmetric model with re-admission had explored 1,650,000 states with a growing queue
  when it was stopped after 104 s.
- protocol-fence takes FENCE_FORCE only while a clear pass runs. Elsewhere the timers fence a stopped
  cluster soon enough, and a forced fence at any time gave 5,072,337 states in 196 s, too near the limit.
  That run passed with every cover reached.
- protocol-fence2 has a budget of two and no FENCE_FORCE. Left out is a second stop in a run with a third
  request. With a budget of three the model passed with 8,138,104 states in 243 s, which is too near the
  limit to keep.
- protocol-err-atomic and protocol-err-io each put one filter error beside atomics or the I/O port. With
  one error no held answer can take or release an ERR way, so an Atomic or I/O request that releases one
  is left out, and so is a stopped cluster beside either of them. A timer fence from an I/O broadcast
  during a clear pass is therefore not checked. protocol-err-io has a budget of two. With three it had
  explored 4,510,000 states without a verdict when the 300 s limit stopped it. A misaligned Atomic,
  which never broadcasts, is not modeled.

Decisions taken to write the model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The model needed these rules, which the interface specification must state:

- A miss in a set with an ERR way takes two passes. The first lookup only starts the SnpUnique broadcast
  and writes nothing. When every answer is in, the tracker is looked up again. If an answer said held and
  the set has two or more ERR ways, one of them becomes the line's entry (or returns to I for a request
  that does not allocate). Otherwise the line allocates as a normal miss.
- The last ERR way of a set is never taken, so every miss of the set broadcasts until the clear. A miss
  that finds no I way and no victim takes an ERR way that is not busy when the set has two or more.
- The broadcast goes to every unfenced cluster other than the requester, except for CleanUnique and
  Atomic, which include the requester because their final state removes its copy.
- An ERR way goes back to I only for a snoop answer that says held, and never as the last one. A
  CleanUnique and a WriteBack with still-valid data release nothing. The WriteBack still writes its data.
- A miss parks only when the last ERR way is its only way not busy and its broadcast found no holder. It
  raises the ERR interrupt and goes on when a tracker of the set closes. Every other way is then held by
  a decided tracker, so no lookup waits for the clear.
- No cluster reads a line from the start of the flush until the ERR ways are cleared. A line read in
  that time gets an entry, a later error can turn that entry into an ERR way, and the clear then releases
  it while the line is still cached. Repeating the flush afterwards comes too late, because a miss of
  another cluster in between no longer broadcasts.
- After a fence, a miss in a set with an ERR way that no live cluster holds returns poison, writes poison
  to memory and is logged, until a clear that started while no cluster was fenced has finished its pass.
  This outlasts the fenced cluster's re-admission. An ERR way may still stand for a dirty line the
  cluster lost, and memory holds that line's old value until its next access poisons it.
- A cluster re-admitted during the clear sequence holds nothing, so it counts as flushed, and its reads
  stay stopped until the clear.
- A clean line in a cluster's eviction buffer (an Evict waiting for its Comp) answers every snoop as not
  held and is dropped. The home closes an Evict when it sends Comp, so a held answer from that buffer
  would come after the line has left the filter and would release an ERR way wrongly.
- A WriteBack whose data never comes because its cluster was fenced writes poison only if the filter
  showed the cluster as the U owner at lookup, or if the lookup missed in a set with an ERR way.
  Otherwise a forward has already written the data and memory is current.
- A forward to a fenced owner completes on its behalf whenever its line is not all in the slot, even if
  the owner's SnpResp has already arrived.
- A snoop to a fenced cluster that was already sent is answered on its behalf without being counted
  again for the AckCount. One InvAck is relayed to the requester.
- A timer runs for each cluster a tracker waits on, from the moment the snoop or message is queued for
  that cluster, including while a downstream message waits for that cluster's credit. The requester's
  CompAck timer starts only once the home has sent the data or Comp and the last relayed InvAck.
- Only a request with allow_retry 0 uses a reservation, and a re-sent request always finds one.
- An unused reservation, and a PCrdGrant waiting to be sent, run the agent timer of their cluster. A
  cluster that stops after it was granted a credit is fenced and its reservation released. Without this,
  nothing waits on that cluster and the reservation is held for good.
- A cluster keeps its shared copy while its CleanUnique is outstanding, unless a snoop takes it. A silent
  drop would make the home send Comp without data to a cluster that no longer holds the line.
- The I/O bridge sends the next write of an AXI ID only after the previous one is looked up and every
  snoop answer is in (``ordered`` on the bridge interface).

Parking on ERR ways
~~~~~~~~~~~~~~~~~~~

A lookup parked on a set whose ways are all ERR must not keep its agent tracker until software clears the
ERR ways, because the flush that software needs before the clear could wait behind it. The
specification settles this as follows.

- The last ERR way of a set is kept until software clears it, so every miss in the set goes on
  broadcasting.
- A lookup parks with park_err only when the last ERR way is its only way not busy and its broadcast
  found no holder. Every other way of the set is then held by a decided tracker.
- Such a lookup is woken by a close in its set, as well as by the end of a clear pass.

A parked lookup therefore waits only for decided trackers, which never wait for the clear, and the
flush's requests always find a tracker. Both models follow this rule. protocol-err2 reaches a lookup
parked beside the last ERR way and finds no hang, and ``PLAN_ERR_PARK``, which lets such a lookup keep its
tracker, fails in both models.

What the message model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- Beats, their order and per-beat poison. A line is one message with one poison bit.
- More than one set, PLRU choice and bank timing. The filter is read and written in one step, which is
  what the set interlock provides (checked in the pipeline model).
- I/O partial writes and AXI read ordering per ID.
- Memory latency. Memory reads and writes take effect in one step, which holds because a tracker keeps
  its line until the write response.
- Reclaim trackers. The sweep clears a fenced cluster's presence bits and poisons its U lines in one step
  when no tracker holds the line. The limit of two reclaim trackers is not modeled.
- Link credits as counters. A full channel simply holds its sender.
- Other sets of a clear pass. The pass reads the one set in one step between its start and its end, and
  a cluster's flush is taken as done once it holds nothing and has no request open. If a fence happened
  since the last clear with no cluster fenced, the model stops comparing data on lines of the set that
  are not in the filter when the pass starts, because software has been told that data may be lost.
- Requests of a fenced cluster that are not yet looked up are dropped at the fence. The specification
  looks them up later without an answer. The poison that such a WriteBack would write is written by the
  sweep for a line the cluster owned, and a miss in an ERR set after the fence is poisoned anyway.
- Filter errors together with both atomics and the I/O port, two filter errors beside either of them,
  and a stopped cluster beside either of them (see the cuts above).
- Sets of one way. With one way the last ERR way leaves no other way whose close could wake a parked
  miss, and such a miss would wait for the clear.
- A third stop, and a second stop beside FENCE_FORCE. Only protocol-fence2 stops a cluster twice.
- Each configuration limits the requests in a run (two to four) and the outstanding requests per
  cluster. At most two filter errors (two only in protocol-err2) and one stopped cluster (two in
  protocol-fence2) occur in a run. The cuts above say what each configuration leaves out beyond this.

Pipeline model
--------------

The pipeline model runs one clock rule per cycle with F0, F1, F2 and F3 as registers and the tracker table
beside them. Each cycle may bring a new request for one of three lines, the close of one decided tracker
and a scrub or sweep read. The set has two ways, so a miss finds a free way, a victim or nothing.

- F0 takes a re-issue first, then a new allocation, then a scrub or sweep read. It takes nothing while a
  read of the set is in F1 to F3 (the set interlock), and the allocation's CAM compare sets the
  tracker's waiting bit.
- F1 reads the set. Its data and the busy ways are registered at the end of F1.
- F2 decides on the registered copy: CANCEL when the tracker is waiting, PROCEED on a hit, a free way, a
  victim or an ERR way that is not busy while another ERR way stays, and PARK when every other way is
  busy or the internal tracker is taken. A victim opens on the
  internal tracker and is in the CAM from the next cycle. Undecided entries of the victim's line are put
  behind it.
- F3 writes only the way that changed. There is no forwarding.
- A close releases the oldest waiter of its line and re-issues every parked lookup of the set. Another
  set's victim or reclaim may hold the internal tracker and free it at any time.
- In pipeline-clear, software may write ERR_WAY_CLEAR.START once the set holds an ERR way, after its
  flush, so no line is cached then. The pass row of the set enters F0 like a scrub read, under the set
  interlock, and its F3 write turns every ERR way it read into I and re-issues every parked lookup. Until
  that write no lookup caches a line, because the clusters' reads are stopped. START may be written twice
  in a run, the second time after a new error or while the first pass row is still in F1 to F3.

Checks:

- An F3 write finds its way as F1 read it, so no read-modify-write is lost.
- A line sits in at most one way.
- A decided tracker keeps its way until it closes, unless a clear pass turned that way from ERR into I,
  and a victim is never a way held by an open tracker.
- At most one decided tracker per line, and requests of a line proceed in allocation order.
- A tracker is never re-issued while it is decided or its lookup is in flight.
- Every line granted to a cluster is in the filter, in an ERR way's set or under an open victim.
- A waiting tracker has an entry of its line ahead of it, and a parked lookup has a close that will wake
  it.
- From every state, a state with every tracker closed and the pipeline empty can be reached.

Covers: a lookup parked behind a victim of its line, parked on busy ways, parked for lack of an internal
tracker, a lookup that takes an ERR way, a scrub read in F2 while a re-issue waits (pipeline only), a
request chained behind an open one, a close in the set while a lookup is in flight, the clear pass row in
F2 while a lookup is parked, and a pass row in F2 after a START that followed a new error (both
pipeline-clear only).

Decisions taken for the pipeline:

- A lookup whose tracker sees a close in its set between F1 and its F2 decision is re-issued at once if
  it parks, because the close it waits for has already happened.
- A park for lack of an internal tracker is woken by the close of any internal tracker, of any set.
- A waiter released while its own lookup is in F0 to F2 is not queued for re-issue. Its F2 reads the
  cleared waiting bit and proceeds. If its F2 cancels in the cycle of the release, it is re-issued.
- The allocation CAM compare leaves out a tracker that closes in the same cycle.
- The clear pass turns an ERR way into I even while an open tracker holds it busy, for example an I/O
  request whose way took an error after its lookup. The tracker writes nothing more to the way, and the
  way may be allocated as a free way before the tracker closes.

What the pipeline model leaves out:

- Protocol contents. An entry is a tag and a state (I, valid or ERR), and the ERR broadcast pass is not
  modeled.
- Other sets and banks. Bank conflicts, the free-bank rule of scrub reads and PLRU are not modeled, and
  the first valid way that is not busy is the victim.
- Upsets while a read of the set is in flight. The masked F3 write overwrites such an upset, so it changes
  nothing that the checks look at.
- The clear pass in pipeline, and scrub and sweep reads in pipeline-clear. With both in one run the
  model passed 2,010,000 states in 90 s with two threads and was stopped. A scrub row and the pass row
  are both walker rows, which the walker serves one at a time.
- Fences. The poison state that a fence sets lives in the message model, which checks a fence inside a
  clear pass in protocol-fence. The pass row writes the set the same way whether or not a cluster is
  fenced.
- At most one close a cycle, two scrub reads and two filter errors in a run.

Results
-------

These are from ``make model THREADS=4``, which passed. The machine was shared with other jobs, at a load
average of 10 to 16 on eight cores, so the times depend on that load and only the state counts compare
between runs. Each configuration runs alone with its four threads, one after another. protocol-core,
protocol-atomic, protocol-io and pipeline give the same state counts as before the clear pass was split
into steps. The pipeline configurations spend most of their time after the search, in the check that the
drain is reachable (pipeline-clear searched its states in 45 s). The message model's rows were run again
with four threads after the forward answer was split, at a load average of 2 to 18. Only protocol-fence
and protocol-fence2 changed their state counts, from 4,061,235 and 376,256.

.. list-table::
   :header-rows: 1
   :widths: 24 20 14 42

   * - Configuration
     - States
     - Time (s)
     - Verdict
   * - protocol-core
     - 641,835
     - 11
     - No error, every cover reached
   * - protocol-atomic
     - 909,113
     - 14
     - No error, every cover reached
   * - protocol-io
     - 116,787
     - 3
     - No error, every cover reached
   * - protocol-err
     - 1,046,918
     - 16
     - No error, every cover reached
   * - protocol-err2
     - 749,845
     - 13
     - No error, every cover reached
   * - protocol-err-atomic
     - 1,634,155
     - 26
     - No error, every cover reached
   * - protocol-err-io
     - 249,718
     - 4
     - No error, every cover reached
   * - protocol-fence
     - 4,297,409
     - 68
     - No error, every cover reached
   * - protocol-fence2
     - 382,724
     - 6
     - No error, every cover reached
   * - pipeline
     - 868,037
     - 52
     - No error, every cover reached, drain reachable from every state
   * - pipeline-clear
     - 2,300,300
     - 155
     - No error, every cover reached, drain reachable from every state

Counterexamples
---------------

Each row is a rule of the plan, or of an earlier version of the model, that fails. ``make -C model plan``
puts each back with its switch and passes only if every one of them fails a check. A cover that is not
reached does not count. With the rules of the decisions above, every configuration passes. The last two
rows take a mechanism out of the pipeline, to show that those checks can fail. The state counts are from
``make -C model THREADS=4 plan`` on the present models, which passed. With several threads the search
order varies, so the count at which a failure is found differs from run to run (an earlier run with two
threads found ``PLAN_READMIT`` at 122,168 states and ``PLAN_RESV_TIMER`` at 105,442). ``PLAN_FWD_TIMER``
is from its own target of the plan, run alone after the forward answer was split. The other
protocol-fence rows and the two rows of the stash section, run the same way then, fail the same checks
at other counts.

.. list-table::
   :header-rows: 1
   :widths: 20 14 22 44

   * - Switch, configuration
     - States to failure
     - Check that fails
     - Case and rule that removes it
   * - ``PLAN_RESERVATION``, protocol-core
     - 11,681
     - Re-sent request found no reservation
     - A new request with allow_retry 1 takes the reservation made for a retried one, and the re-sent
       request with allow_retry 0 finds none. Rule: only allow_retry 0 uses a reservation.
   * - ``PLAN_IO_ORDER``, protocol-io
     - 1,166
     - Write of one AXI ID visible before an earlier one
     - W2 is sent once W1 is allocated, and W2 is looked up and performed while W1 still waits for its
       lookup (behind an open tracker of its line, in the plan's case). Rule: W2 waits for ``ordered``
       of W1.
   * - ``PLAN_TIMER``, protocol-fence
     - 43,506
     - Only a stopped cluster is fenced
     - A sharer stops before its InvAck. The healthy requester's CompAck timer runs from its CompData and
       expires, and the requester is fenced. Rule: time each cluster's snoop answer on its own and start
       the CompAck timer after the data or Comp and the last InvAck have been sent.
   * - ``PLAN_FENCE_ERR``, protocol-fence
     - 142,732
     - Stale data returned to a cluster
     - C1 holds L0 dirty, L0's way becomes ERR, C1 stops and is fenced. C0's ReadShared of L0 misses, the
       broadcast finds no holder and memory returns the old value unpoisoned. Rule: after a fence, such a
       miss returns poison and writes poison.
   * - ``PLAN_RESV_TIMER``, protocol-fence
     - 13,248
     - Hang (stuck state)
     - C0's request is retried, the home reserves a tracker and sends PCrdGrant, and C0 stops. Nothing
       waits on C0, so it is never fenced and the reservation is never released. Rule: an unused
       reservation runs the agent timer.
   * - ``PLAN_READMIT``, protocol-fence
     - 212,861
     - Stale data returned to a cluster
     - C1 takes L1 unique and stores, and L1's way becomes ERR. C1 stops, and C0's ReadShared of L1
       broadcasts to it, so C1 is fenced. Software re-admits C1 before C0's second lookup, which finds no
       holder. With the poison state ended by the re-admission, memory returns the old value unpoisoned.
       Rule: the poison state outlasts the re-admission and ends only with a clear pass that started
       while no cluster was fenced. The test ``model_readmit_poison`` reads such a lost line after the
       re-admission.
   * - ``PLAN_FWD_TIMER``, protocol-fence
     - 66,716
     - Hang (deadlock)
     - C1 holds L0 unique, and C0's ReadShared sends it SnpFwdShared. C1 sends its SnpResp and stops
       before its FwdData. The owner's timer ended at the SnpResp, so C1 is never fenced and the read
       waits for good. Rule: the owner's timer runs until the SnpResp and all four FwdData beats are in.
   * - ``PLAN_ERR_PARK``, protocol-err2
     - 320
     - Hang (stuck state)
     - C1's ReadShared of L1 misses in a set with one ERR way, and its broadcast finds no holder. A
       second error makes both ways ERR before the second lookup, which takes neither and parks until the
       clear. Software cannot clear, because C1's flush waits for its own read. Rule: a miss that finds
       no I way and no victim takes an ERR way when two or more stand, and parks only beside the last
       one, to be woken by a close in its set.
   * - ``PLAN_FLUSH_RUN``, protocol-err2
     - 86,361
     - Presence covers every cached copy
     - An error starts the flush and C1 has flushed. C1 then reads L0 shared and gets an entry, a second
       error turns that entry into an ERR way, C0 flushes and the clear releases both ERR ways while C1
       still holds L0. FILT_UE moved, so software repeats the flush, but in between a miss on L0 would
       not broadcast. Rule: no cluster reads from the start of the flush until the clear.
   * - ``PLAN_WAKE``, pipeline
     - 1,175
     - A parked lookup has a close to wake it
     - The only open tracker of the set closes while B's lookup is in F1 or F2. B parks on the busy mask
       read before the close and nothing is left to wake it. Rule: a lookup that saw a close of its set
       in flight is re-issued at once if it parks.
   * - ``PLAN_RELEASE``, pipeline
     - 2,121
     - Re-issue of a tracker already decided or in flight
     - A waiter is released while its first lookup is in F1. Its F2 proceeds and the release also queues
       it for re-issue. Rule: a release re-issues only a tracker that is not in flight, or one cancelled
       in the cycle of the release.
   * - ``PLAN_INT_WAKE``, pipeline
     - 891
     - A parked lookup has a close to wake it
     - A lookup parks because another set's victim or reclaim holds the internal tracker. That tracker
       closes without a close in this set. Rule: any internal tracker's close wakes lookups parked for
       lack of one.
   * - ``PLAN_CAM_CLOSE``, pipeline
     - 1,417
     - A waiting tracker has something ahead of it
     - A request is allocated in the cycle in which the only open tracker of its line closes. The CAM
       still matches it, so the new tracker waits behind an entry that is gone. Rule: the allocation CAM
       compare masks trackers closing in that cycle.
   * - ``PLAN_ERR_PARK``, pipeline
     - 293
     - A parked lookup has a close to wake it
     - Both ways of the set are ERR and a miss parks with no open tracker in the set. Rule: with two or
       more ERR ways, a miss takes one that is not busy.
   * - ``CUT_INTERLOCK``, pipeline
     - 93
     - F3 write over an entry changed since its read
     - Without the set interlock, a second read of the set writes back an entry read before the first
       one's write.
   * - ``CUT_BUSY``, pipeline
     - 427
     - Victim chosen on a way held by an open tracker
     - Without the busy mask, a victim is chosen on a way that an open tracker looked up.

``PLAN_READMIT`` is the only new counterexample. Its test, ``model_readmit_poison``, passes on both builds
(``make top-test TEST=model_readmit_poison`` with ``CFG=payload`` and ``CFG=datahandling``, seed 1), so
the design keeps the poison state over a re-admission. No configuration found an error under the rules of
the specification.

Two replaced rules fail no check under the present model, so ``make -C model plan`` leaves them out.
``PLAN_CU_ERR`` (CleanUnique counted as held and left out of its own broadcast) and ``PLAN_EVICT_HELD``
(an Evict's buffered line answering held) both make a held answer take an ERR way wrongly. With the last
ERR way kept, at least one ERR way stays in the set and covers every cached line until the clear, and the
clear follows a flush of every cluster, so neither can uncover a line. ``PLAN_CU_ERR`` on protocol-err2
explored 711,043 states and failed no check. Only its cover, the CleanUnique whose requester loses its
copy to its own broadcast, was not reached, because the switch leaves the requester out. Both switches
stay in the model, and the rules that replaced them stay in the specification.

We looked for the smallest configuration in which ``PLAN_EVICT_HELD`` fails, with four threads. The
protocol-err2 runs used the model before its clear pass was split into steps:

.. list-table::
   :header-rows: 1
   :widths: 40 20 12 28

   * - Configuration
     - States
     - Time (s)
     - Verdict
   * - protocol-err2 (two errors, budget 2)
     - 714,343
     - 28
     - No error, every cover reached
   * - protocol-err2 with a budget of 3
     - 14,850,000 explored
     - 600
     - No verdict, no error found
   * - protocol-fence (one error, a stop, re-admission, budget 3)
     - 4,295,944
     - 69
     - No error, every cover reached

None of them fails. A held answer from an Evict's buffer can also keep a miss from being poisoned after a
fence, but the evicting cluster holds the line clean and is its last holder, so memory holds the current
value or poison. We do not expect a larger configuration to fail either.

``PLAN_PASS_FENCE`` ends the poison state with a clear pass that started while no cluster was fenced, even
if a cluster is fenced while the pass runs. On protocol-fence with FENCE_FORCE at any time it explored
5,108,916 states in 126 s and failed no check. A cluster fenced inside the pass has flushed and holds
nothing, so no line is lost by that fence. The specification's rule, which also waits for a pass with no
fence on the way, is the safer one and stays. The switch stays in the model.

The model's own checks also found two faults, whose fixes are part of the decisions above. A snoop to a fenced cluster that had been sent was counted twice for the AckCount.
A forward whose owner was fenced after its SnpResp but before its data never completed, so the tracker
hung.

Taking out the parking of undecided entries behind a new victim (``CUT_VICTIM_CAM``) does not fail. With
the set interlock and the busy mask registered in F1, no undecided entry of the victim's line can exist
when the victim is chosen. The rule is kept because it costs little.

Two-slice model
---------------

The two-slice model holds two clusters and two homes (slices). Each home owns one line, so the hash puts
every line in exactly one home, and homes and lines form one symmetric set. Each cluster has one link,
joined to both homes by its link split.

- REQ goes to the home of its line. RSP up and DAT up go to the home named in the message, which stands
  for the top htid bit.
- SNP, RSP down and DAT down of the two homes wait in one buffer per home and channel in the split, and
  the split passes any home's head next, so every merge order is explored and each home's order is kept.
- Every channel is credited at both hops, between the cluster and the split and between the split and
  each home. Every buffer holds one message. A credit goes back in the step that frees its buffer.

The cluster issues ReadShared and ReadUnique for lines it does not hold, stores once into a line it
holds unique, answers SnpShared and SnpUnique (with SnpRespData on DAT up for a dirty line) and sends
CompAck after CompData. A retried request is re-sent with allow_retry 0 once the cluster holds a protocol
credit of that request's home. The cluster counts credits and unanswered RetryAcks per home.

Each home has one agent tracker, so two requests to one home collide there and the second is retried.
The home keeps the owed order, reservations and PCrdGrant of the specification, with RetryAck and
PCrdGrant on RSP down. A request with allow_retry 0 uses its cluster's reservation. Without one it is
never retried. It waits at the head of that cluster's buffer until no agent is owed a tracker and one is
free beyond the reservations. A ReadShared that finds the line unique snoops the owner with SnpShared, and
a ReadUnique snoops every other holder with SnpUnique. The home collects every answer before it sends
CompData. An uncorrectable error turns the home's entry into ERR, and the next lookup broadcasts
SnpUnique to every live cluster except the requester before it allocates as a miss. That miss is poisoned
if no answer said held and a fence has happened.

A cluster may stop answering at any point. A home's timer expires when the home waits on a cluster that
has stopped or that the split has isolated, for a snoop answer, a CompData or CompAck of the cluster's own
request, an unused reservation or a PCrdGrant that cannot leave. Fencing then runs as follows:

- The first fence isolates the link. The split drops the flits it holds both ways, discards downstream
  flits that reach it later without returning their credits, holds its counts at zero and ignores
  credit pulses. The cluster's state is cleared, because nothing reads it until it is restarted.
- The other home fences the cluster in a later step with cause "peer slice", unless its own timer comes
  first.
- Each home answers snoops on the cluster's behalf, poisons a line whose owner was the fenced cluster,
  ends the cluster's request, drops the cluster's flits in its buffers, releases its reservation and owed
  place and sweeps its own entry.
- Software restarts the cluster once both homes have fenced it, and then writes READMIT to each home. A
  write arms the home when the cluster is fenced there, swept and has no request of its own open.
- In the step after both homes are armed, both re-admit the cluster and the split reopens. Every count of
  the link starts again as after reset. The split's counts toward the homes and the cluster and the
  homes' counts toward the split start at zero. Each receiver then returns its full counts in a later
  step of its own, and the cluster returns its SNP, RSP down and DAT down counts once it has seen a
  credit from the split. These returns come in any order.

Checks
~~~~~~

- One writer or many readers per line, and a U entry names one owner.
- The presence bits of each home cover every holder of its line. A holder is also covered by an ERR
  entry or by a snoop to it that is pending or in flight.
- Cached data and CompData equal the last written value, unless poisoned.
- Every request completes exactly once. A message that the receiving state does not expect is an error,
  and a state without an enabled rule that is not drained is a hang. The request budget makes every path
  finite.
- Each RetryAck of home h is answered by exactly one PCrdGrant of home h. A PCrdGrant without an
  unanswered RetryAck of its home is an error, and a cluster's credits and unanswered RetryAcks of home h
  always equal its retried requests to h. A re-send must spend a credit of its own home, which the home
  checks.
- On every open hop and channel, the sender's count, the message in the receiver's buffer and the count
  still to be returned add up to the buffer depth, and a return past the depth is an error. No credit is
  lost or gained, before or after the reopening.
- Every message reaches the home it names. The split discards messages only while it isolates the
  cluster, a duplicate would be an unexpected message and a lost one a hang.
- A timer fences only a cluster that has stopped, and a peer fence only follows a fence at the other home.
- The split isolates the cluster exactly while a home fences it, a home is armed only while fenced and
  swept, and each home's buffers for the cluster are empty when the split reopens.

=============================================================  ==================================
Cover                                                          Configurations
=============================================================  ==================================
RetryAck from one home and PCrdGrant from the other in flight  slices-retry, slices-credit
to one cluster
Cluster fenced by a home on its own timeout                    slices, slices-err
Peer fence                                                     slices, slices-err
Both homes fence on their own timeouts                         slices, slices-err
Armed at one home while the other has not armed                slices, slices-err
Armed at both homes, before the re-admission                   slices, slices-err
Broadcast while a cluster is armed                             slices-err
Re-admitted cluster holds a line again                         slices, slices-err
Re-sent request waits at a home where it holds no reservation  slices-credit
=============================================================  ==================================

Homes are symmetric, so a cover reached at one home stands for both. A fence from either home, and
re-admission armed first in either home, are one case each.

Configurations
~~~~~~~~~~~~~~

Every configuration has two clusters, two homes of one line each, values 0 to 1 and at most one request
per line and cluster. Clusters drop shared lines silently only in slices-retry and slices-credit.

.. list-table::
   :header-rows: 1
   :widths: 18 50 32

   * - Configuration
     - Features
     - Requests
   * - slices
     - A cluster stops, fences, peer fence, sweep, joint re-admission
     - Budget 3
   * - slices-err
     - As slices, with one uncorrectable filter error
     - Budget 2
   * - slices-retry
     - Retries and protocol credits, no stop
     - Budget 4
   * - slices-credit
     - As slices-retry, and a cluster may re-send with the other home's credit
     - Budget 4

What the two-slice model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- Flows other than ReadShared and ReadUnique, forwards and InvAck relays. The home collects the snoop
  answers and grants with AckCount 0. The one-slice flows are checked by the message model, and the split
  routes every opcode of a channel alike.
- Sets, ways, victims and the ERR-way clear sequence. A home's entry is exact again after its broadcast,
  because its set holds one line, and the poison state that a fence sets is never ended.
- More than one agent tracker per home, internal trackers and same-line chains.
- Buffer depths and credit counts above one (4 REQ, 4 RSP up and 8 DAT up, 1 to 15 downstream). The
  counts follow the same rules at any depth. After a restart each hop returns the full counts of its
  three channels in one step.
- Cycle timing. The split's register stage, its round robin and the limit of two cycles for the peer fence
  are not modeled.
- Reset and initialization. The run starts after the credit exchange that follows reset, and the
  reopening runs the same exchange.
- A second stop in one run, so a re-admitted cluster does not stop again.
- Starvation. A re-send waiting at a home without a reservation is only shown to go on in every finite
  run.
- slices has a budget of three, so a retry at one home while the other grants is reached only in the
  runs without a stop. With a budget of four it had explored 2,880,000 states without an error when it
  was stopped after 354 s.
- slices-err has a budget of two. With three requests it passed with 2,113,557 states in 256 s, which is
  too near the limit to keep.

Results
~~~~~~~

These are from ``make -C model THREADS=4 slices slices-err slices-retry slices-credit``, one run after
another on the shared machine at a load average of 14 to 18 on eight cores.

.. list-table::
   :header-rows: 1
   :widths: 24 20 14 42

   * - Configuration
     - States
     - Time (s)
     - Verdict
   * - slices
     - 374,167
     - 46
     - No error, every cover reached
   * - slices-err
     - 90,342
     - 5
     - No error, every cover reached
   * - slices-retry
     - 471,361
     - 50
     - No error, every cover reached
   * - slices-credit
     - 483,959
     - 31
     - No error, every cover reached

slices-credit shows what a home does when a cluster breaks the rule of protocol credits per slice. A
re-send that spends the other home's credit reaches a home where its cluster holds no reservation and
waits there (the cover), behind which that cluster's later requests to the home wait too. It is never
retried. It goes once the home grants the cluster the tracker it is owed, or once no agent is owed and a
tracker is free. No check fails and no run hangs.

Counterexamples
~~~~~~~~~~~~~~~

Each switch puts back a rule that was replaced, and ``make -C model plan`` passes only if each of them
fails a check. The first three are the rules that the review of the two-slice plan replaced, the last one
a way of carrying the peer fence that the model showed to fail. The state counts are from one run of the
four results with four threads, so they vary from run to run with the search order.

.. list-table::
   :header-rows: 1
   :widths: 22 12 22 44

   * - Switch, configuration
     - States to failure
     - Check that fails
     - Case and rule that removes it
   * - ``PLAN_READMIT_KEEP``, slices
     - 3,620
     - Credit count exceeds the buffers
     - C1 stops with a read open in home 1. Home 1 fences it on its timeout and home 0 as peer, and home 0
       sweeps. Software restarts C1 and writes READMIT to home 0 alone, which re-admits it and returns its
       REQ, RSP up and DAT up counts. The split still holds its own counts toward home 0, so it holds
       twice the buffer. Rule: re-admission is one event, and the split's counts restart with it.
   * - ``PLAN_READMIT_ZERO``, slices
     - 5,116
     - Link credits of an open link add up to the buffers
     - As above, but the isolated split ignores the counts that the first home returns. When the second
       home re-admits, the split reopens with no REQ credit toward the first, which has none left to
       return. With that check switched off, the run ends in a hang: the cluster's next request to the
       first home waits in the split for good. Rule: as above.
   * - ``PLAN_EARLY_LIVE``, slices-err
     - 8,219
     - Timeout of a cluster that has not stopped
     - C1 stops with a read open in home 1, and home 0's entry takes an uncorrectable error. Home 1 fences
       C1 on its timeout, home 0 as peer, and home 0 sweeps. Software restarts C1 and writes READMIT to
       home 0, which re-admits it alone. C0 reads home 0's line, the broadcast includes C1, the isolated
       link cannot deliver it and home 0's timer fences the healthy C1 again. Rule: an armed home treats
       the cluster as fenced until the joint re-admission.
   * - ``PLAN_PEER_DELAY``, slices
     - 5,143
     - Peer fence without a fence at the other home
     - Home 1 fences C0 on its timeout and home 0 follows as peer. Both sweep and re-admit C0 jointly,
       and home 0's registered copy of home 1's fence, still set, fences the healthy C0 again. Rule: the
       peer fence uses the other slice's fence register directly, or a copy of it is cleared in the
       re-admission cycle.

Decisions taken for the two-slice build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- Re-admission is one event. In the cycle both armed bits are set, both slices re-admit the cluster and
  the split reopens, and every count of the link restarts from its reset value in that cycle. The four
  returns that follow (the split's to the cluster and to each slice, each slice's to the split, and the
  cluster's) need no order among them.
- While the link is isolated, the split holds its counts toward both slices at zero and ignores their
  credit pulses, and no slice returns credits for the cluster before the reopening.
- An armed slice treats the cluster as fenced. It sends it no snoop, ERR-way broadcasts included, grants
  it no credit and runs no timer on it.
- A copy of the other slice's fence that a slice registers must not fence the cluster after the joint
  re-admission, because in the first cycle after it the copy is still set while the slice's own fence is
  already clear.

Stashing
--------

The message model carries the stash of I/O writes under ``USE_STASH``, which only protocol-stash and
protocol-stash-err set. The I/O port may ask any full-line write to stash into either cluster. A target
out of range or outside STASH_ENABLE is dropped before the offer, which leaves the plain write that the
port also issues, so the model drops a stash at the lookup only for a fenced target.

- Once the write is performed and every snoop answer is in, the home offers the stash with SnpStash. The
  I/O request leaves the port at the same step, which stands for its B, so the port can issue its next
  request while the stash is open.
- The target accepts when it has no request of the line open and its reads are not stopped for a flush,
  and it may always decline. It takes the stash CompData, installs the line and sends CompAck in one step.
- The accept puts the tracker back to its lookup. The fill takes a way by the rule of a read miss, with no
  broadcast, writes S {T} and grants SC from the slot.
- A fence of the target drops a stash that has not reached its fill and ends a granted fill as for a
  fenced ReadShared requester.
- With stashing on, a way is busy only while it holds the line of the tracker that looked it up.

StashAck travels as a SnpResp with fwd set, the stash CompData as a DAT down opcode of its own, and the
target's open accepts sit in an array beside the cluster records. rumur's heuristic symmetry reduction
compares the fields of a record in an order that a new field or a wider one changes, and with it the
states kept for each class. A field added to the cluster's line record moved protocol-io off its state
count although the model explored the same states without symmetry reduction. These encodings keep
every other configuration at its state count.

Checks
~~~~~~

Besides the checks of the message model, which all hold with stashing on:

- A stashed line is never poisoned by its target's fence. From the fill's lookup until the line is next
  granted unique or written, memory holds it without poison.
- Memory and the stashed copy agree. In that span every live SC copy of the line equals memory, value and
  poison.
- A fill is taken at most once and only after an accept. A pending fill needs its target's open accept, an
  open accept needs a stash tracker that has offered to that target, and the target takes a stash
  CompData only while its accept is open.
- The target holds no copy of the line when SnpStash arrives, apart from an Evict's clean line that waits
  for its Comp, and the fill finds the line out of the filter and held nowhere but in such a buffer.
- The CompAck of a fill comes from its target, and the stash CompData has AckCount 0 and the written value.

================================================================  ==================================
Cover                                                             Configurations
================================================================  ==================================
SnpStash reaches a target with a request of the line open         both
Request of the line waits behind a granted fill                   both
I/O request issued while a stash is open                          both
Fill parked on a busy way                                         protocol-stash
Fill opens a victim                                               protocol-stash
Stash target stops before its answer                              protocol-stash
Stash target stops after its accept, before its CompAck           protocol-stash
SnpStash reaches a target whose Evict of the line waits for its   protocol-stash
Comp
Fill while another cluster's Evict of the line waits for its      protocol-stash
Comp
Fill in a set with an ERR way                                     protocol-stash-err
SnpStash reaches a cluster whose reads are stopped for the flush  protocol-stash-err
================================================================  ==================================

The covers of the message model that need a feature these configurations do not have are written as true
there, as before.

Configurations
~~~~~~~~~~~~~~

protocol-stash is the smallest size at which a stash meets a request of its line and a fence, with two
clusters, one I/O port on one AXI ID and three requests. It has one way, so that a fill can find no free
way and either park or open a victim.

.. list-table::
   :header-rows: 1
   :widths: 18 30 52

   * - Configuration
     - Features
     - Trackers and requests
   * - protocol-stash
     - The I/O port with stashing and one stopped cluster, no filter error
     - 2 agent, 1 internal. One read per cluster. Budget 3. One way. Values 0 to 1.
   * - protocol-stash-err
     - The I/O port with stashing and one filter error, no stop
     - 2 agent, 1 internal. One read per cluster. Budget 2. Two ways. Values 0 to 1. Shared lines are
       dropped only in a flush.

Results
~~~~~~~

These are from runs with four threads after the forward answer was split, on the shared machine at a
load average of 2 to 18 on eight cores, so only the state counts compare between runs. The split took
protocol-stash from 1,737,887 states to the count below and left protocol-stash-err unchanged.

.. list-table::
   :header-rows: 1
   :widths: 24 20 14 42

   * - Configuration
     - States
     - Time (s)
     - Verdict
   * - protocol-stash
     - 1,810,014
     - 36
     - No error, every cover reached
   * - protocol-stash-err
     - 458,430
     - 9
     - No error, every cover reached

Counterexamples
~~~~~~~~~~~~~~~

The two rules that the review of the stash plan replaced are switches of protocol-stash, and ``make -C
model plan`` fails each. The state counts are from their two targets of that plan
(``protocol-stash.PLAN_STASH_U.result`` and ``protocol-stash.PLAN_STASH_BUSY.result``) with two threads,
so they vary with the search order. A whole ``make -C model THREADS=2 plan``, which passed with every one
of its 21 rows failing, found them at 207,102 and 105,314 states.

.. list-table::
   :header-rows: 1
   :widths: 20 14 22 44

   * - Switch, configuration
     - States to failure
     - Check that fails
     - Case and rule that removes it
   * - ``PLAN_STASH_U``, protocol-stash
     - 30,564
     - A stashed line is never poisoned by its target's fence
     - C1 accepts a stash of L0 and stops, and the fill writes U {C1}. The CompAck timer fences C1, the
       tracker closes, and the sweep finds C1 the U owner of L0 and writes poison over the line that
       memory holds. Rule: the fill writes S {T} and grants SC (ST-1). Test ``stash_fence_clean``.
   * - ``PLAN_STASH_BUSY``, protocol-stash
     - 131,897
     - A parked lookup waits for a decided tracker of its set
     - A write of L1 with a stash into C0 hits the one way and writes it I, keeping its mark. C0's
       ReadShared of L0 takes the way and completes, and C0 accepts the stash. The fill finds the way busy
       through the write's own mark and parks with no decided tracker left to wake it. Rule: a way is busy
       only while it holds the line of an open tracker (ST-2). Test ``stash_fill_park``.

Writing the model found three more cases, each a check that failed on the first version of the model and
a rule of the specification now:

- SnpStash reached C1 while C1's Evict of the line waited for its Comp. The home closes an Evict when it
  sends Comp, and the write had been looked up and answered in between, so C1 still held the clean line in
  its eviction buffer. Rule: the target declines and drops that line, as at any snoop. Test
  ``stash_evict_cross``.
- For the same reason the fill can find another cluster's clean line waiting for its Evict's Comp. That
  cluster drops the line at the Comp or at any snoop, so the fill has no holder to snoop and the model's
  check allows such a line. Test ``stash_fill_evict``.
- C1 accepted a stash, and software started the ERR-way flush while the stash CompData was on its way.
  C1 counted as flushed, took the line, and the clear released the ERR way that covered it (presence
  covers every cached copy). Rule: a cluster whose reads are stopped declines every stash, and its flush
  waits for a stash it accepted before. Test ``stash_flush_clear``.

Decisions taken to write the model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The specification states each of these:

- SnpStash goes once every snoop answer of the write is in, and the write's B does not wait for the
  stash.
- A decline is a SnpResp with held 0. A fence answers SnpStash on the target's behalf as declined, whether
  it was sent or not.
- The fill is a second lookup of the write's tracker, through the line chain, so a later request of the
  line waits behind it. It finds the line missing and held nowhere, sends no snoop and never broadcasts.
- A held answer to the write's own broadcast already released its ERR way at the write's second lookup, so
  the fill does not use it to take an ERR way.
- A fill whose target is fenced before the fill's lookup takes no way and sends nothing. After the lookup
  the target is a fenced ReadShared requester.
- The stash CompData and its CompAck are timed as any CompData and CompAck, so a stopped target is fenced
  from the fill as well as from SnpStash.

What the model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~

- Partial writes, so a fill never reads memory and SnpStash never waits for a write response. Memory
  latency is left out as in the rest of the message model.
- Atomics, re-admission and FENCE_FORCE. An armed target is a fenced one.
- A stop together with a filter error. protocol-stash has no error and protocol-stash-err no stop, so the
  ERR-set poison of a stashed line after a fence is not checked. With one error the last ERR way is never
  taken or released, so neither a held answer to the write's broadcast next to its fill nor a fill that
  takes an ERR way for room is reached.
- protocol-stash-err has a budget of two requests, so its write meets one other request. With a budget of
  three (``MAX_REQ=3`` in its settings, ``make -C model THREADS=2 protocol-stash-err``) it had explored
  6,940,000 states without a verdict when the 300 s limit stopped it. The cases of three requests are left
  to protocol-stash, which has no filter error.
- More than one way in protocol-stash, so the eight-way case of ST-2 becomes a fill parked behind its own
  tracker's mark. The new busy rule is checked with two ways only beside a filter error.
- The pipeline model. Its lookups all keep their lines in their ways, so the busy mask marks the same ways
  under both rules except a way that turned ERR, and the fill's re-issue through F0 and the cycle in which
  a mark ends are not modeled there.
