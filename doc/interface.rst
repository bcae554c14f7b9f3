Interface
=========

Eranthis-HN is the home node of one coherent memory system. Every coherent cluster, every I/O-coherent
AXI4 master and the memory controller connect to it and to nothing else, so every message of the
coherence protocol passes through it. The home keeps an inclusive snoop filter of 4,096 sets of 8 ways,
serves requests on 32 transaction trackers, and talks to memory through one AXI4 master port.

This document covers everything seen at the ports and registers.

Builds
------

Three builds are defined. They differ in the numbers of clusters, I/O ports and home slices, so the port
tables below use N for the number of clusters and M for the number of I/O ports.

=====================  ========================  =====  =====  ======  ======
Build                  Top module                N      M      Agents  Slices
=====================  ========================  =====  =====  ======  ======
Payload                ``eh_hn_payload``         8      2      10      1
Data handling          ``eh_hn_datahandling``    4      6      10      1
Payload, two slices    ``eh_hn_payload_x2``      8      2      10      2
=====================  ========================  =====  =====  ======  ======

The two-slice build splits the home into two slices by address. Its ports and the rules that differ are
given under `Two-slice build`_, and everything else in this document holds for each of its slices.

Cluster c is agent c. I/O port p is agent N + p. Sizes shared by all builds:

- Byte addresses are 32 bits and lines are 64 bytes, so a line address is ``addr[31:6]`` (26 bits).
- The filter set of a line is ``line[11:0]`` and its tag is ``line[25:12]``, in the one-slice builds.
- Data beats are 128 bits. Beat b of a line holds bytes 16b to 16b+15, little-endian.
- Tracker numbers (htid) run from 0 to 31. A tracker number also names the tracker's line slot and is
  the AXI ID of its memory accesses.

Top-level ports
---------------

All ports are synchronous to ``clk``. A port written as N x 3 is a packed array ``[N-1:0][2:0]`` whose
element c belongs to cluster c, and M x 4 likewise belongs to I/O port p.

Clock and reset
~~~~~~~~~~~~~~~

=========  =========  =====  ===========================================================
Port       Direction  Width  Meaning
=========  =========  =====  ===========================================================
``clk``    in         1      The one clock of the home node and all its ports, 64 MHz
``rst_n``  in         1      Synchronous reset, active low
=========  =========  =====  ===========================================================

Cluster links
~~~~~~~~~~~~~

Each cluster link has six channels. Every channel is a valid bit, its fields and a credit pulse from the
receiver. Field meanings and encodings are given under `Link messages`_.

=========================  =========  ==============  ====================================
Port                       Direction  Width           Meaning
=========================  =========  ==============  ====================================
``cl_req_valid``           in         N               REQ flit
``cl_req_opcode``          in         N x 3           Request opcode
``cl_req_txn_id``          in         N x 5           Cluster transaction ID
``cl_req_addr``            in         N x 32          Byte address
``cl_req_allow_retry``     in         N               The request may be retried
``cl_req_atomic_op``       in         N x 3           Atomic operation
``cl_req_atomic_size``     in         N               Atomic operand size, 0 for 32 bit, 1 for 64
``cl_req_credit``          out        N               One REQ buffer freed
``cl_snp_valid``           out        N               SNP flit
``cl_snp_opcode``          out        N x 3           Snoop opcode
``cl_snp_htid``            out        N x 5           Tracker of the snoop
``cl_snp_line``            out        N x 26          Line address
``cl_snp_req_agent``       out        N x 4           Requesting agent
``cl_snp_req_txn``         out        N x 5           Requester's transaction ID
``cl_snp_credit``          in         N               One SNP buffer freed
``cl_rspu_valid``          in         N               RSP up flit
``cl_rspu_opcode``         in         N x 2           Response opcode
``cl_rspu_htid``           in         N x 5           Tracker answered
``cl_rspu_held``           in         N               A copy was held
``cl_rspu_dirty``          in         N               The copy was dirty
``cl_rspu_fwd``            in         N               The line went to the requester
``cl_rspu_shared``         in         N               A clean copy is kept
``cl_rspu_credit``         out        N               One RSP up buffer freed
``cl_rspd_valid``          out        N               RSP down flit
``cl_rspd_opcode``         out        N x 3           Response opcode
``cl_rspd_txn_id``         out        N x 5           Requester's transaction ID
``cl_rspd_htid``           out        N x 5           Tracker
``cl_rspd_ack_count``      out        N x 3           InvAcks the requester must collect
``cl_rspd_state``          out        N x 2           Cache state granted
``cl_rspd_credit``         in         N               One RSP down buffer freed
``cl_datu_valid``          in         N               DAT up beat
``cl_datu_opcode``         in         N x 2           Data opcode
``cl_datu_htid``           in         N x 5           Tracker the beat belongs to
``cl_datu_beat``           in         N x 2           Beat index
``cl_datu_state``          in         N x 2           FwdData: state for the requester
``cl_datu_dirty``          in         N               SnpRespData: the copy was dirty
``cl_datu_shared``         in         N               SnpRespData: a clean copy is kept
``cl_datu_still_valid``    in         N               WriteData: the copy was still dirty unique
``cl_datu_poison``         in         N               The beat is poisoned
``cl_datu_data``           in         N x 128         Beat data
``cl_datu_credit``         out        N               One DAT up beat buffer freed
``cl_datd_valid``          out        N               DAT down beat
``cl_datd_opcode``         out        N               Data opcode
``cl_datd_txn_id``         out        N x 5           Requester's transaction ID
``cl_datd_htid``           out        N x 5           Tracker
``cl_datd_beat``           out        N x 2           Beat index
``cl_datd_state``          out        N x 2           Cache state granted
``cl_datd_ack_count``      out        N x 3           InvAcks the requester must collect
``cl_datd_err``            out        N               AtomicData: the atomic failed
``cl_datd_stash``          out        N               CompData: a stash fill (not built yet)
``cl_datd_poison``         out        N               The beat is poisoned
``cl_datd_data``           out        N x 128         Beat data
``cl_datd_credit``         in         N               One DAT down beat buffer freed
=========================  =========  ==============  ====================================

I/O ports
~~~~~~~~~

Each I/O port is an AXI4 slave with 4-bit IDs and 128-bit data. Its one user signal, ``io_awuser``, asks
for a stash (see `Stashing of I/O writes`_).

=================  =========  =======  ==========================================
Port               Direction  Width    Meaning
=================  =========  =======  ==========================================
``io_awid``        in         M x 4    Write ID
``io_awaddr``      in         M x 32   Write address
``io_awlen``       in         M x 8    Beats less one
``io_awsize``      in         M x 3    Bytes per beat, log2
``io_awburst``     in         M x 2    Burst type
``io_awlock``      in         M        Exclusive access, served as normal
``io_awcache``     in         M x 4    Ignored
``io_awprot``      in         M x 3    Ignored
``io_awuser``      in         M x 4    Stash request and target cluster (not built yet)
``io_awvalid``     in         M
``io_awready``     out        M
``io_wdata``       in         M x 128
``io_wstrb``       in         M x 16   Ignored outside the beat's byte lanes
``io_wlast``       in         M        Ignored, the beat count follows from AWLEN
``io_wvalid``      in         M
``io_wready``      out        M
``io_bid``         out        M x 4
``io_bresp``       out        M x 2    OKAY or SLVERR
``io_bvalid``      out        M
``io_bready``      in         M
``io_arid``        in         M x 4    Read ID
``io_araddr``      in         M x 32
``io_arlen``       in         M x 8
``io_arsize``      in         M x 3
``io_arburst``     in         M x 2
``io_arlock``      in         M        Exclusive access, served as normal
``io_arcache``     in         M x 4    Ignored
``io_arprot``      in         M x 3    Ignored
``io_arvalid``     in         M
``io_arready``     out        M
``io_rid``         out        M x 4
``io_rdata``       out        M x 128
``io_rresp``       out        M x 2    OKAY or SLVERR
``io_rlast``       out        M
``io_rvalid``      out        M
``io_rready``      in         M
=================  =========  =======  ==========================================

Memory port
~~~~~~~~~~~

The memory port is one AXI4 master with 5-bit IDs and 128-bit data. One user bit per beat carries poison
in each direction.

=================  =========  =====  ==========================================
Port               Direction  Width  Meaning
=================  =========  =====  ==========================================
``mem_awid``       out        5      Tracker
``mem_awaddr``     out        32     Line aligned
``mem_awlen``      out        8      Always 3
``mem_awsize``     out        3      Always 4 (16 bytes)
``mem_awburst``    out        2      Always INCR
``mem_awlock``     out        1      Always 0
``mem_awcache``    out        4      Always 0b0011
``mem_awprot``     out        3      Always 0
``mem_awvalid``    out        1
``mem_awready``    in         1
``mem_wdata``      out        128
``mem_wstrb``      out        16     All ones but on masked writes
``mem_wlast``      out        1
``mem_wuser``      out        1      The beat is poisoned
``mem_wvalid``     out        1
``mem_wready``     in         1
``mem_bid``        in         5
``mem_bresp``      in         2
``mem_bvalid``     in         1
``mem_bready``     out        1      High after the first cycle out of reset
``mem_arid``       out        5      Tracker
``mem_araddr``     out        32     Line aligned
``mem_arlen``      out        8      Always 3
``mem_arsize``     out        3      Always 4
``mem_arburst``    out        2      Always INCR
``mem_arlock``     out        1      Always 0
``mem_arcache``    out        4      Always 0b0011
``mem_arprot``     out        3      Always 0
``mem_arvalid``    out        1
``mem_arready``    in         1
``mem_rid``        in         5
``mem_rdata``      in         128
``mem_rresp``      in         2      SLVERR or DECERR poisons the beat
``mem_rlast``      in         1      Not used, beats are counted per ID
``mem_ruser``      in         1      The beat is poisoned
``mem_rvalid``     in         1
``mem_rready``     out        1      High after the first cycle out of reset
=================  =========  =====  ==========================================

Registers and interrupts
~~~~~~~~~~~~~~~~~~~~~~~~

=================  =========  =====  ==========================================
Port               Direction  Width  Meaning
=================  =========  =====  ==========================================
``apb_psel``       in         1      APB4 slave, see `Registers`_
``apb_penable``    in         1
``apb_pwrite``     in         1
``apb_paddr``      in         12     Byte address
``apb_pwdata``     in         32
``apb_pstrb``      in         4
``apb_pprot``      in         3      Ignored
``apb_prdata``     out        32
``apb_pready``     out        1
``apb_pslverr``    out        1
``irq_ce``         out        1      Corrected errors, level
``irq_ue``         out        1      Uncorrectable errors and poison, level
``irq_fence``      out        1      A cluster was fenced, level
=================  =========  =====  ==========================================

Link messages
-------------

A flit is transferred in every cycle its valid bit is high. There is no ready signal. A sender may send a
flit only while it holds a credit for that channel, and each flit uses one credit. A data message is four
beats, or one beat for AtomicData, and each beat is a flit.

Credits
~~~~~~~

The receiver of each channel owns its buffers and returns one credit pulse for each buffer entry it frees.
At most one credit is returned per channel and cycle.

=========  =============  ===============  ============================  ========================
Channel    Direction      Buffers held by  Count                         Credit pulse
=========  =============  ===============  ============================  ========================
REQ        cluster, home  home             4 requests                    ``cl_req_credit``
SNP        home, cluster  cluster          chosen by the cluster, 1-15   ``cl_snp_credit``
RSP up     cluster, home  home             4 messages                    ``cl_rspu_credit``
RSP down   home, cluster  cluster          chosen by the cluster, 1-15   ``cl_rspd_credit``
DAT up     cluster, home  home             8 beats                       ``cl_datu_credit``
DAT down   home, cluster  cluster          chosen by the cluster, 1-15   ``cl_datd_credit``
=========  =============  ===============  ============================  ========================

- After reset the home holds no credit for SNP, RSP down or DAT down. The cluster returns its full count
  on each, one pulse a cycle. Pulses while ``rst_n`` is low are lost. Pulses from the first cycle with
  ``rst_n`` high are counted, also during the filter initialization. A cluster never has more than 15
  credits outstanding on a channel.
- After reset and the filter initialization the home returns 4 REQ, 4 RSP up and 8 DAT up credits to each
  cluster, one pulse a cycle on each channel. No credit is returned before that (see `Reset`_).
- A cluster holds the REQ credits the home has returned less the REQ flits it has sent with one. A credit
  pulse can be used from the cycle after it, and a fence voids the credits the cluster holds. A REQ flit
  that arrives while its cluster holds no REQ credit is discarded at the link. This happens when every
  credit returned has been used, and when none has been returned since reset or re-admission, which
  includes the filter initialization. A discarded flit changes no other state and gets no answer.
- The home frees a REQ entry when the request is allocated a tracker or answered with RetryAck, an RSP up
  entry when the message has been applied to its tracker, and a DAT up entry when the beat has been written
  into its tracker's slot. RSP up and DAT up entries never wait for a request, a tracker or another
  cluster.

Encodings
~~~~~~~~~

======  ===========  ==========  ============  ========  =========
Code    REQ          Atomic      SNP           RSP up    RSP down
======  ===========  ==========  ============  ========  =========
0       ReadShared   ADD         SnpInv        SnpResp   Comp
1       ReadUnique   SWAP        SnpUnique     CompAck   DBIDResp
2       CleanUnique  CAS         SnpShared     InvAck    RetryAck
3       WriteBack    SMIN        SnpFwdShared  StashAck  PCrdGrant
4       Evict        SMAX        SnpFwdUnique            InvAck
5       Atomic       UMIN        SnpStash                reserved
6       reserved     UMAX        reserved                reserved
7       reserved     reserved    reserved                reserved
======  ===========  ==========  ============  ========  =========

======  =============  ==========  =================
Code    DAT up         DAT down    Cache state
======  =============  ==========  =================
0       SnpRespData    CompData    I
1       WriteData      AtomicData  SC (shared clean)
2       AtomicData                 UC (unique clean)
3       FwdData                    UD (unique dirty)
======  =============  ==========  =================

Reserved codes must not be sent. SMIN and SMAX compare signed, UMIN and UMAX unsigned, and ADD wraps.

Fields
~~~~~~

A field not listed for a message is 0 when the home sends it and ignored when the home receives it.

REQ (45 bits):

=================  =====  ==============================================================
Field              Width  Meaning
=================  =====  ==============================================================
opcode             3      Request
txn_id             5      The cluster's own ID, unique among its outstanding requests
addr               32     Byte address. Bits 5:0 are ignored except for Atomic, whose address
                          is naturally aligned to its operand size
allow_retry        1      1 on a first send, 0 on a re-send that uses a protocol credit
atomic_op          3      Atomic only
atomic_size        1      Atomic only, 0 for 32 bit and 1 for 64 bit
=================  =====  ==============================================================

SNP (43 bits):

=================  =====  ==============================================================
Field              Width  Meaning
=================  =====  ==============================================================
opcode             3      Snoop
htid               5      Tracker, echoed in every answer
line               26     Line address
req_agent          4      Agent of the request being served, meaningful for forwards and for
                          SnpInv sent for ReadUnique or CleanUnique
req_txn            5      That request's txn_id, same rule
=================  =====  ==============================================================

RSP up (11 bits):

=================  =====  ==============================================================
Field              Width  Meaning
=================  =====  ==============================================================
opcode             2      SnpResp, CompAck, InvAck or StashAck
htid               5      Tracker of the snoop, or of the CompData or Comp being acknowledged
held               1      SnpResp and InvAck: the cluster held a copy when the snoop arrived
dirty              1      SnpResp: that copy was dirty
fwd                1      SnpResp: the line was sent on DAT up as FwdData
shared             1      SnpResp: the cluster keeps a clean copy
=================  =====  ==============================================================

RSP down (18 bits):

=================  =====  ==============================================================
Field              Width  Meaning
=================  =====  ==============================================================
opcode             3      Comp, DBIDResp, RetryAck, PCrdGrant or InvAck
txn_id             5      The request's txn_id. 0 on PCrdGrant
htid               5      Tracker. 0 on RetryAck and PCrdGrant
ack_count          3      Comp: InvAcks the requester must collect
state              2      Comp: UC for CleanUnique, I for Evict
=================  =====  ==============================================================

DAT up (143 bits):

=================  =====  ==============================================================
Field              Width  Meaning
=================  =====  ==============================================================
opcode             2      SnpRespData, WriteData, AtomicData or FwdData
htid               5      Tracker of the snoop, or of the DBIDResp being answered
beat               2      Beat index, 0 for AtomicData
state              2      FwdData: state for the requester, SC, UC or UD
dirty              1      SnpRespData: the copy was dirty
shared             1      SnpRespData: the cluster keeps a clean copy
still_valid        1      WriteData: the same on all four beats, see `Cluster obligations`_
poison             1      The beat is poisoned
data               128    Beat data
=================  =====  ==============================================================

DAT down (149 bits):

=================  =====  ==============================================================
Field              Width  Meaning
=================  =====  ==============================================================
opcode             1      CompData or AtomicData
txn_id             5      The request's txn_id
htid               5      Tracker, echoed in CompAck
beat               2      Beat index, 0 for AtomicData
state              2      CompData: state granted, the same on all four beats
ack_count          3      CompData: InvAcks the requester must collect
err                1      AtomicData: the atomic was not performed
stash              1      CompData: a stash fill, see `Stashing of I/O writes`_
poison             1      The beat is poisoned
data               128    Beat data
=================  =====  ==============================================================

Channel rules
~~~~~~~~~~~~~

- Snoops to one cluster arrive in the order the home issued them. A multicast snoop is one flit on each
  target link.
- Every downstream message of a tracker goes to that tracker's requester. RSP down messages of one tracker
  arrive in the order the home issued them, and so do DAT down messages. RSP down and DAT down are
  independent, so an InvAck can arrive before or after the CompData it belongs to.
- A DAT down message goes out whole, with beats 0 to 3 in order and no beat of another message between
  them.
- The beats of one DAT up message are sent in order 0 to 3. They may interleave with beats of other DAT up
  messages of the same cluster, because every beat carries its htid and index.
- RetryAck and PCrdGrant to one cluster travel on one ordered path, separate from the tracker messages.
  Their order relative to other RSP down messages is free.
- The AtomicData operand is in bits 63:0, with the CAS swap value in bits 127:64 and the CAS compare value
  in bits 63:0. A 32-bit operand is in the low 32 bits of each half. Bits that the operation does not use
  are ignored, which are bits 127:64 for every operation but CAS and the upper 32 bits of each half for a
  32-bit atomic. The old value returned on DAT down is in bits 63:0, or in bits 31:0 for a 32-bit atomic.

Cluster obligations
-------------------

The home relies on every cluster to do the following. The cluster models of the testbench implement
exactly this.

- A cluster has at most one outstanding request per line. Its txn_id values are unique among its
  outstanding requests.
- SNP, RSP down and DAT down are always accepted and credited, and never wait for the cluster's own
  requests.
- A cluster sends ReadShared only for a line it does not hold, ReadUnique for a line it does not hold or
  holds SC, and CleanUnique only for a line it holds SC.
- A Shared line may be dropped silently, or leave by Evict. A Unique line leaves only by WriteBack (dirty)
  or Evict (clean). The line stays in the cluster's eviction buffer, and answers snoops from there, until
  the home completes that request.
- A clean line waiting in the eviction buffer for its Evict's Comp answers every snoop as not held, with
  no data, and is dropped. The home may already have closed the Evict and cleared the cluster's bit, so a
  held answer could release an ERR way that stands for another line (found by the model check). Memory
  holds the line, so every flow serves the request from memory after such an answer.
- The still_valid bit of WriteData is 1 only if the copy was still dirty unique when the data was sent,
  that is, no snoop has invalidated or downgraded it since the WriteBack was sent.
- Every ReadShared, ReadUnique and CleanUnique ends with one CompAck, sent after the CompData or Comp and
  all ack_count InvAcks have arrived. CompAck carries the htid of the CompData or Comp.
- A request answered with RetryAck is dropped by the home. The cluster re-sends it with allow_retry = 0
  once it holds a protocol credit, and each such re-send uses one credit. Credits are not tied to a
  particular request. A cluster never sends allow_retry = 0 without a credit.
- Snoops are answered from the cluster's current state, including the eviction buffer and lines with a
  request of its own outstanding.
- Poison is kept per beat with the line and returned on FwdData, SnpRespData and WriteData. A cluster never
  clears poison by forwarding or writing back.
- A cluster may be reset on its own only while it is fenced. Software writes FENCE_FORCE and waits until
  FENCE_STATUS shows the cluster fenced, and the cluster is re-admitted after the sweep as in `Sweep and
  re-admission`_.

Snoop answers
~~~~~~~~~~~~~

========================  ==========================  =====================================================  =============
Snoop                     Cluster holds               Answer                                                 Final state
========================  ==========================  =====================================================  =============
SnpInv                    any or nothing              InvAck with held. Never data, a dirty copy is dropped  I
SnpUnique                 dirty copy                  SnpRespData x4, dirty 1, shared 0                      I
SnpUnique                 clean copy or nothing       SnpResp with held, dirty 0, shared 0                   I
SnpShared                 dirty copy                  SnpRespData x4, dirty 1, shared 1                      SC
SnpShared                 clean copy or nothing       SnpResp with held, shared = held                       SC or I
SnpFwdShared              a copy                      FwdData x4 state SC, and SnpResp held 1, fwd 1,        SC
                                                      dirty as held, shared 1
SnpFwdShared              nothing                     SnpResp held 0, fwd 0                                  I
SnpFwdUnique              a copy                      FwdData x4 state UD if dirty else UC, and SnpResp      I
                                                      held 1, fwd 1, dirty as held, shared 0
SnpFwdUnique              nothing                     SnpResp held 0, fwd 0                                  I
========================  ==========================  =====================================================  =============

FwdData goes to the home, which relays it to the requester. The FwdData beats and the SnpResp of a forward
may be sent in either order. A snoop answered without data means that memory holds the current line.

Flows
-----

The filter keeps one entry per tracked line with a state and an 8-bit presence vector (the data-handling
build uses the low four bits). The states are I, S (presence lists the sharers), U (one owner, possibly
dirty) and ERR (a way lost to an uncorrectable error). Below, R is the requester and O the owner. The home
treats a U line as dirty wherever data could otherwise be lost.

Every request is allocated a tracker before anything is sent for it, and the filter is updated at the
lookup. A read-type request (ReadShared, ReadUnique, CleanUnique) that misses allocates a way. The I/O
requests, WriteBack, Evict and Atomic never allocate.

ReadShared
~~~~~~~~~~

Line I, or S without R:

1. R sends ReadShared.
2. The home reads the line from memory.
3. The home sends CompData x4 to R, state SC, ack_count 0.
4. R sends CompAck.

Final state S, presence with R added.

Line U at O:

1. R sends ReadShared.
2. The home sends SnpFwdShared to O.
3. O sends FwdData x4 (state SC) and SnpResp (held 1, fwd 1, shared 1), in either order.
4. When all four beats are in, the home sends them to R as CompData, state SC, ack_count 0.
5. If the SnpResp says dirty, the home writes the line to memory.
6. R sends CompAck.

Final state S {O, R}. If O answers held 0, the home reads memory and sends CompData SC instead. The final
entry is still S {O, R}, which is allowed because presence may list more clusters than hold the line.

ReadUnique
~~~~~~~~~~

Line I:

1. R sends ReadUnique.
2. The home reads memory and sends CompData x4, state UC, ack_count 0.
3. R sends CompAck.

Line S, with n sharers other than R:

1. R sends ReadUnique.
2. The home sends SnpInv to each of the n sharers and reads memory at the same time.
3. Each sharer sends InvAck to the home, and the home sends one InvAck to R (RSP down, R's txn_id) for
   each InvAck it receives.
4. The home sends CompData x4, state UC, ack_count n.
5. R sends CompAck after the CompData and n InvAcks.

Line U at O:

1. R sends ReadUnique.
2. The home sends SnpFwdUnique to O.
3. O sends FwdData x4 (UC, or UD if its copy was dirty) and SnpResp (held 1, fwd 1, shared 0).
4. When all four beats are in, the home sends them to R as CompData with the FwdData state, ack_count 0.
   Memory is not written.
5. R sends CompAck.

If O answers held 0, the home reads memory and sends CompData UC. Final state U {R} in every case.

CleanUnique
~~~~~~~~~~~

Line S with R present, n other sharers:

1. R sends CleanUnique.
2. The home sends SnpInv to the n other sharers and Comp to R, state UC, ack_count n. Memory is not
   accessed.
3. InvAcks are relayed to R as for ReadUnique.
4. R sends CompAck after the Comp and n InvAcks.

If the filter does not show R as a holder (R lost its copy to a snoop while the CleanUnique was on its
way), the request is served exactly as a ReadUnique of the state found, with CompData. R must accept
CompData in answer to CleanUnique. Final state U {R}.

WriteBack and Evict
~~~~~~~~~~~~~~~~~~~

WriteBack:

1. R sends WriteBack.
2. The home sends DBIDResp, which carries the htid.
3. R sends WriteData x4 with still_valid. The WriteBack is then complete for R, and no CompAck follows.
4. The home writes the line to memory only if still_valid is 1.

Evict:

1. R sends Evict.
2. The home sends Comp, state I. The Evict is complete.

In both cases the entry becomes I if R was the U owner. Otherwise R's presence bit is cleared, and the
entry becomes I when no bit is left. A WriteBack or Evict that misses in the filter changes nothing.

Atomic
~~~~~~

1. R sends Atomic with the operand address, operation and size.
2. The home sends DBIDResp.
3. R sends one AtomicData beat with the operand.
4. The home sends SnpUnique to the U owner, or SnpInv to every sharer, R included in both cases. Answers
   go to the home only.
5. The line comes into the tracker's slot from SnpRespData, or else from memory.
6. When every snoop is answered and the line is in, the home performs the operation on the addressed 32
   or 64 bits and sends one AtomicData beat to R with the old value, err 0.
7. The home writes the line to memory. No CompAck follows.

Final state I. The filter entry is written I at the lookup. Atomics to one line are served in allocation
order through the line chains, like any other request.

The operand is written into beat 0 of the tracker's slot, and the line read into the slot replaces it.
The home therefore posts the snoops and the memory read only after the operand has arrived, and keeps its
own copy of the operand from that moment. The memory read goes out with the SnpInv to sharers, or after
the owner's answer when the owner returned no data. The home never reads the operand back from the slot.

The old value is zero-extended to 64 bits in the data field. Results follow the usual rules:

- ADD wraps at the operand size.
- SWAP writes the operand.
- CAS writes the swap value if the old value equals the compare value, and leaves the line unchanged
  otherwise. The old value is returned in both cases.
- SMIN and SMAX compare as two's complement numbers of the operand size, UMIN and UMAX as unsigned ones.

A misaligned atomic, whose address is not a multiple of its operand size, is answered AtomicData err 1
after the operand, with data 0, no snoop, no memory access and no change to the filter. If the addressed
beat is poisoned, the operation is still applied to the stored bits, the old value is returned with
poison 1 and the beat stays poisoned in memory. The other beats keep their own poison.

An aligned atomic that misses in a set with an ERR way is served in two passes, as in `Broadcast
recovery`_. DBIDResp goes out on the first lookup, and the broadcast is sent only once the operand has
arrived, so that a returned line lands over the operand. The second lookup sends no second DBIDResp. It
takes the line from the slot when the broadcast brought it dirty, and reads memory otherwise. A dirty line
is written to memory during the broadcast, and the result is written again after the operation.

The line of an atomic is lost when its U owner was fenced before the lookup, when the owner's SnpUnique
is answered on its behalf, or when the second lookup after a fence finds no holder (see `Agent timeout
and fencing`_). The home then neither reads memory nor performs the operation. After the operand it
sends AtomicData with data 0 and poison 1, writes the whole line poisoned and logs it in the LOST record.

If R is fenced before its operand arrives, the home still sends the snoops, because the entry was written
I at the lookup. A dirty line returned is written to memory as it was. No operation is performed and no
AtomicData is sent.

I/O requests
~~~~~~~~~~~~

Each AXI burst is split into line requests, and each line request is a tracker of its own. Snoop answers
for I/O requests go to the home only.

I/O read, line U at O:

1. The home sends SnpShared to O.
2. O answers SnpRespData (dirty) or SnpResp. Without data, the home reads memory.
3. The line is returned on AXI R from the slot.
4. Dirty data is also written to memory.

Final state S {O}.

I/O read, line I or S: the home reads memory and returns the line. The filter is unchanged.

A line request writes a whole line when its burst strobed all 64 bytes, and part of a line otherwise. A run
of beats that strobes no byte of its line is still a line request. It is served as a write of part of
a line that writes no byte, so it snoops, and its memory write has WSTRB 0 on every beat unless an owner
returned the line.

I/O write of a whole line:

1. The home sends SnpInv to every holder. A dirty copy at a U owner is dropped, because the write replaces
   the whole line.
2. The AXI data is written to memory. The write may be issued before the snoop answers are in.
3. The line is complete when every snoop is answered and the write response is in.

Final state I.

I/O write of part of a line, line U at O:

1. The home sends SnpUnique to O.
2. When O has answered, the written bytes are placed in the slot. If O returned the line, they are merged
   over its data and the whole line is written to memory. If O answered without data, memory holds the
   current line, and only the written bytes go to memory (WSTRB from the byte mask).

Final state I.

I/O write of part of a line, line I or S: SnpInv to every sharer, then a masked write of the written bytes.
Final state I.

A merged beat keeps the owner's poison unless the write strobed all 16 of its bytes.

Victims
~~~~~~~

A read-type miss in a set with no I way takes the pseudo-LRU choice among the ways that are valid, not ERR
and not busy. A way is busy while a tracker that looked it up is open. The victim's line moves at once to a
home-internal victim transaction on a tracker of its own:

1. The home sends SnpUnique to a U owner, or SnpInv to every sharer. Answers go to the home only.
2. Dirty data returned on SnpRespData is written to memory.
3. The victim closes on the write response, or on the last answer when nothing is written.

A victim whose line is lost writes it to memory poisoned on all four beats and logs it in the LOST
record, as any access to a lost line does. This is the case when the U owner is fenced before the lookup,
or when its SnpUnique is answered on its behalf (see `Agent timeout and fencing`_).

The request that needed the way goes on in parallel and takes the way at once. If every candidate way is
busy, or no internal tracker is free, the lookup waits and is repeated when a tracker of that set closes.

Close rule
~~~~~~~~~~

A tracker closes when every event it waits for has arrived. These are the CompAck (ReadShared, ReadUnique,
CleanUnique), an answer from every cluster snooped (for a forward, the owner's SnpResp and all four FwdData
beats), the memory read data sent on, the write response of any memory write the tracker made, the
WriteData of a WriteBack, the AtomicData operand, and for an I/O read the line sent on R. The tracker and
its slot are then freed and the next request waiting on the line is released.

Retries and protocol credits
----------------------------

The home keeps 28 trackers for agent requests and 4 for its own transactions. Requests from all agents are
taken in age order, the age of a request counting from the cycle it reached the head of its agent's queue.

- A request allocates a tracker if one is free beyond those reserved and no agent is owed one, or if it has
  allow_retry = 0 and its agent holds a reservation.
- A cluster request with allow_retry = 1 that cannot allocate is answered RetryAck, and its cluster joins
  the owed order. A cluster already in the owed order keeps its place when another of its requests is
  answered RetryAck. While any agent is owed a tracker, every new cluster request with allow_retry = 1 is
  retried.
- An I/O request is never retried. It joins the owed order without a message and waits at the head of its
  port's queue.
- A freed tracker is reserved for the oldest owed agent. A cluster is sent PCrdGrant for it. An I/O port
  uses its reservation directly. An agent still owed after a grant goes to the back of the owed order.
- Only a request with allow_retry = 0 may use a cluster's reservation. A new request therefore never takes
  the tracker reserved for a retried one.
- A head that waits for a reservation, or for its port's limit of 8 trackers, is passed over, so it never
  blocks other agents.
- Each RetryAck is answered by exactly one PCrdGrant. The grant follows its RetryAck on the same ordered
  path, at the earliest in the next cycle.

When a cluster is fenced, its reservations and its place in the owed order are released, and the trackers
go to the next owed agents. An unused reservation, and a PCrdGrant that cannot leave because the cluster's
RetryAck and PCrdGrant path stays full, run the agent timer of that cluster (see `Agent timeout and
fencing`_). A cluster that stops after a grant is therefore fenced rather than holding a tracker for good.

Requests that meet
------------------

Where two requests can meet on one line, set, tracker or port, the outcome is as follows.

- Requests of one line, from any agents, are served in allocation order. A request allocated while another
  tracker of its line is open waits until that tracker closes, and is looked up then.
- Heads of different agents that reached the heads of their queues in the same cycle are of equal age.
  The order in which they are allocated or retried is free.
- A victim is entered in the line CAM in the cycle its set is written. A request for the victim's line that
  is allocated but not yet decided is put back to wait and is looked up after the victim closes. A reclaim
  of the sweep is entered the same way, so such a request of its line waits for the reclaim.
- Lookups of one set are serialized, and each sees the entry written by the one before. Lookups that wait
  for a busy way are repeated in no fixed order.
- When a read of a set waits while a dirty line of that set is back-invalidated, the victim and the read
  run on separate trackers. The read is not delayed by the victim's snoop. A later read of the victim's
  line waits until the victim has written its data.
- A PCrdGrant never arrives before the RetryAck it answers, but it can arrive in the next cycle. A cluster
  must accept a credit at any time and may use it for any of its retried requests.
- A new request of a cluster that is owed a credit is retried, and never uses the reservation of a retried
  one.
- When a forward crosses a WriteBack or Evict of the owner O, the allocation order decides. If R's request
  came first, O answers the forward from its eviction buffer, and its WriteData then carries still_valid 0
  and is not written. If the WriteBack came first, it completes and writes memory, and R's request then
  misses and reads memory. O always still holds the line when a forward reaches it.
- Any other snoop of the line (from a victim, an atomic, a broadcast or an I/O request) that crosses a
  WriteBack or Evict of O is decided the same way. A victim goes ahead of a WriteBack or Evict that is
  not yet decided. When the snooping tracker is served first, O answers from its eviction buffer as the
  cluster obligations require, a WriteBack's data carries still_valid 0 and is not written, and the
  snooping flow writes any dirty data it was given.
- FwdData and the owner's SnpResp arrive in either order. The forward completes when both are in.
- InvAcks and the CompData or Comp reach R in either order. R sends CompAck after both.
- A snoop to a cluster that has its own request outstanding for the line is answered from the cluster's
  current state. A CleanUnique whose copy is invalidated this way is served as a ReadUnique.
- A far atomic on a line dirty in another cluster sends SnpUnique to the owner, which returns SnpRespData.
  The operation is done on that data, the line is written to memory and the owner ends in I.
- The next write line of an AXI ID is sent to the home only after the previous write line of that ID has
  been looked up and all its snoop answers have arrived. A cluster that caches the first line therefore
  never sees the second write first.
- An I/O read and an I/O write of one line, from one port or from two, are served in allocation order like
  any two requests of one line. Which of them is allocated first is free while neither has been answered,
  so a read that overlaps a write without waiting for its B may return the old or the new bytes. A read
  whose AR follows the B of a write returns the written bytes.
- Two I/O writes, or an I/O write and a cluster request, to one line are served in allocation order.
  Writes of one ID on one port are allocated in AW order. For writes of different IDs or ports, which is
  allocated first is free while neither has had its B, and a write whose AW follows the B of the other is
  allocated after it. A byte written by both holds the value of the write allocated later, and within one
  line every such byte comes from the same write.
- The line requests of one WRAP burst may name one line twice, first and last. They are served in order,
  like two requests of one line.
- Memory reads and writes of one line never overlap, because a tracker holds its line until its write
  response and each tracker makes at most one read and one write.
- Upstream messages of a tracker land only in its own state and slot, and a tracker closes only after
  every answer it waits for, so late messages of a closed tracker cannot exist.

I/O ports (AXI4 slave)
----------------------

Each port serves INCR, WRAP and FIXED bursts of every size from 1 to 16 bytes, at any address that the
burst type allows, with any strobes. A burst is split into one line request for each run of consecutive
beats in one line, and each line request is served as in `I/O requests`_.

- Every byte travels on the lane of its address, as AXI4 defines. A narrow or unaligned read beat carries
  its whole 16-byte slot beat, and the bytes outside the beat's lanes must be ignored.
- Strobes outside a write beat's lanes are ignored. When beats of one burst write the same byte, as in a
  FIXED burst, the later beat wins.
- Read data returns in order per ID, and so do B responses. Each port answers its bursts in the order of
  their address handshakes, but a master must not rely on order across IDs, which AXI4 leaves free.
- Exclusive accesses (AxLOCK 1) are served as normal accesses and answered OKAY, never EXOKAY. AxCACHE and
  AxPROT are ignored.
- A poisoned read beat is answered SLVERR. A write answers SLVERR if any of its memory writes got an error
  response.
- A port holds at most 8 trackers. Up to 4 read bursts and 4 write bursts are open, each from its address
  handshake to its last R beat or its B handshake. ARREADY and AWREADY are low beyond that.
- Write data is accepted only after its burst's AW. The port keeps the data of two lines and requests a line
  only when all its data is in, so WREADY is low while both are waiting for their trackers.
- Writes of one ID are ordered as in `Requests that meet`_.
- B for a burst is sent only after every line of it has its memory write response and all its snoop
  answers.

A burst that breaks an AXI4 rule is answered SLVERR without reaching the home. Its data beats are taken and
dropped and one B SLVERR is sent, or a read returns AxLEN + 1 beats of zero data with SLVERR and RLAST on
the last beat. The rules checked are:

==========================================  ============================================
Rule break                                  Example
==========================================  ============================================
INCR that crosses a 4 KiB boundary          AxADDR 0x0FF0, AxSIZE 4, AxLEN 1
WRAP with AxLEN other than 1, 3, 7 or 15    AxLEN 2
WRAP address not aligned to AxSIZE          AxADDR 0x1002, AxSIZE 2
FIXED longer than 16 beats                  AxLEN 16
AxSIZE wider than the 16-byte data bus      AxSIZE 5
Reserved burst type                         AxBURST 0b11
==========================================  ============================================

WLAST is not checked, because the beat count follows from AWLEN.


Memory port (AXI4 master)
-------------------------

- ARID and AWID are the tracker number. Each tracker has at most one read and one write outstanding, so an
  ID is never reused before its response has arrived.
- Every access is one line: AxLEN 3, AxSIZE 4, INCR, line-aligned address, AxLOCK 0, AxCACHE 0b0011,
  AxPROT 0.
- Reads complete in any order across IDs, and R beats of different IDs may interleave. Beats of one ID come
  in order. Write responses may also come in any order across IDs.
- RREADY and BREADY are high in every cycle after the first cycle out of reset. The memory never needs to
  wait, because every read has its slot.
- W beats follow AW order and may be sent before their AW.
- RUSER[0], or RRESP SLVERR or DECERR, marks a read beat poisoned. WUSER[0] marks a written beat poisoned.
- A write response other than OKAY is passed to the I/O port for an I/O write, and is otherwise not
  reported.
- A read and a write of the same line are never outstanding together.
- A read that misses in the filter is issued from the lookup with no queue wait when no earlier read is
  waiting. ARVALID then rises in the fourth cycle after the REQ handshake. The target is 6 cycles.
- The 6-cycle target also holds for an I/O read, counted from its AR handshake. A lone I/O read that
  misses in the filter raises ARVALID in the sixth cycle after its AR handshake.
- WSTRB is all ones, except on the masked write of a partial I/O write that no owner returned data for.
  Each beat's WSTRB then names the bytes the I/O write wrote, and may be zero. The memory must keep the
  other bytes.
- The memory keeps poison per byte. WUSER poisons the bytes a beat writes, and the bytes it does not
  write keep their poison, as the read-modify-write of a DDR controller's ECC does. A read beat carries
  RUSER 1 when any of its bytes is poisoned. The written bytes of a masked write are I/O data, so they go
  with WUSER 0 unless the line is lost, and a poisoned beat reads clean again only once all 16 of its
  bytes have been written clean. A memory that keeps poison in coarser granules, such as the 8-byte ECC
  word, must keep a granule poisoned until one write covers all of it with WUSER 0.

Errors
------

Filter errors
~~~~~~~~~~~~~

Every filter way holds its entry and 6 SECDED check bits. The PLRU bits of a set carry one parity bit.

- A single-bit error found by a lookup is corrected in that lookup, and the corrected way is written back.
  The event is counted in the FILT_CE record with its set and way and sets IRQ_STATUS.CE.
- A double-bit error makes the way unknown. The way is written as ERR with valid check bits and stands for
  a line possibly held by every cluster. The event is counted in FILT_UE and sets IRQ_STATUS.UE.
- A PLRU parity error resets that set's PLRU bits. It is counted in PLRU and sets IRQ_STATUS.CE.
- One event of each kind is reported per lookup, naming the lowest way affected.

An ERR way is never a hit, a free way or a victim.

Broadcast recovery
~~~~~~~~~~~~~~~~~~

A read-type request, an Atomic or an I/O request whose line misses the valid ways of a set that holds an
ERR way is served in two passes.

1. The first lookup only decides a broadcast and writes nothing. The home sends SnpUnique to every
   unfenced cluster other than R. For CleanUnique and Atomic, R is included. An I/O write of a whole line
   sends SnpInv instead, because the write replaces whatever a cluster held. An Atomic broadcasts only
   after its operand, and a misaligned one never does.
2. Dirty data returned is written to memory and kept in the slot, where it serves the request. For an
   I/O write it is merged under the written bytes and reaches memory with them.
3. When every answer is in and that write has its response, the tracker is looked up again. If an answer
   (SnpResp, SnpRespData or InvAck) said held 1, the line was one of the lost ones. One ERR way then
   becomes the line's entry, or returns to I for a request that does not allocate. Otherwise the line
   allocates as a normal miss.

Rules for the corner cases:

- Only a whole snoop answer counts as held. Part of a SnpRespData from a cluster fenced in mid-message
  does not. A CleanUnique in such a set is answered with CompData as a ReadUnique, because R may have lost
  its copy while its request was on the way, and the ERR way may stand for another line.
- The last ERR way of a set is never taken. While it stands, every miss in the set broadcasts, so a line
  whose entry was lost is still found however many of the set's ERR ways have become entries. A held
  answer in a set with one ERR way allocates as a normal miss.
- A miss that finds no I way and no victim takes an ERR way when the set has two or more.
- A miss whose only way not busy is the last ERR way of its set, and whose broadcast found no holder,
  waits and raises IRQ_STATUS.UE, with ERR_WAY_STATUS.PARKED set. Every other way of the set is then held
  by a decided tracker, so the miss goes on when one of them closes, or when software clears the ERR ways.
- A WriteBack that misses in a set with an ERR way writes data that is still valid, and releases no ERR
  way.
- Software clears the ERR ways after a flush of every cluster's cache, by writing ERR_WAY_CLEAR.START.
  A clear pass then reads every set in order, inside the set interlock, and writes each ERR way as I.
  ERR_WAY_STATUS.BUSY reads 1 for every read whose setup phase follows the access phase of the write,
  until the pass has ended. A START written during a pass starts another pass after it.
- ERR_WAY_STATUS.PARKED reads 1 while a lookup waits on a set whose ways not busy are all ERR. Such a
  lookup is looked up again when a tracker of its set closes or when a clear pass ends.
- A clear pass can cross a broadcast, because the clear sequence does not stop I/O requests. The set
  interlock makes the second lookup see the set either before or after the pass's write of it. If the
  pass has already written the set's ERR ways as I, the request is served as a normal miss even when an
  answer said held 1. An I/O request then writes no entry and goes to memory as on a miss, with the dirty
  data the broadcast brought. The fence rule that poisons a miss with no live holder (see `Agent timeout
  and fencing`_) is also taken at the second lookup. It applies only if the set still holds an ERR way at
  that lookup and the rule has not ended, whenever the broadcast was decided.

Software clears the ERR ways with this sequence:

1. Stop new reads in every cluster, then flush every cluster's cache. Each cluster writes back or evicts
   every line it holds and waits for the home's answers. Reads stay stopped until step 2 ends.
2. Write ERR_WAY_CLEAR.START and wait until ERR_WAY_STATUS.BUSY reads 0.
3. If the FILT_UE count changed after the flush began, repeat from step 1, because the new ERR way may
   stand for a line that the flush did not cover.

Reads must stay stopped from the flush to the end of the clear. Otherwise a cluster that has flushed can
read a line again, an uncorrectable error can then turn that line's new entry into an ERR way, and the
clear would release the way while the cluster still holds the line (the model check finds this case).
A cluster re-admitted while the sequence runs holds nothing, so it counts as flushed, and its reads stay
stopped like the others' until step 2 ends. The clear pass also turns an ERR way into I while an open
tracker holds it busy (an I/O request whose way took an error after its lookup). That tracker writes
nothing more to the way, and the way may be allocated as a free way before the tracker closes.

The sequence always completes. No lookup waits for the clear itself, only for trackers of its set that
are already decided, so no tracker is held for good, and the flush's WriteBack, Evict and CleanUnique
requests always find one.

Agent timeout and fencing
~~~~~~~~~~~~~~~~~~~~~~~~~

Every wait of a tracker on a cluster runs a timer, by default 1,024 cycles and set by the TIMEOUT register.
When a timer expires, that cluster is fenced and IRQ_STATUS.FENCE is set. Timers are kept so that a hung
cluster never gets a healthy one fenced:

- Each cluster's snoop answer has its own timer, started when the snoop is sent on that cluster's link.
- The answer to a forward is the owner's SnpResp and all four FwdData beats, which may come in either
  order. The owner's timer runs from the snoop until both are in, and the SnpResp does not restart it.
- A snoop, RSP down or DAT down message that waits for a credit of its cluster is timed from the cycle it
  reaches the head of that cluster's queue, and again after each flit of it that goes out.
- R's CompAck timer starts only when the home has sent R the CompData or Comp and the last relayed InvAck.
  A hung sharer or a hung owner of a forward therefore runs out first.
- The WriteData of a WriteBack and the operand of an Atomic are timed from the DBIDResp.
- An unused reservation and a blocked PCrdGrant are timed as in `Retries and protocol credits`_. Using a
  reservation starts the timer again.

The timers count a shared tick that comes every quarter of the limit, rounded up. A CompAck, WriteData or
operand timer runs out between limit + 1 and 1.25 x limit + 7 cycles after its wait starts, and every other
timer after at least the limit and at most 1.25 times the limit plus 16 cycles. The cluster is fenced in
the cycle after the expiry. At most one cluster is fenced per cycle, and the others wait a cycle each, in
no fixed order. A timeout or FENCE_FORCE of a cluster that is already fenced, or that waits for its fence
cycle, is ignored. It adds no event to the FENCE record or the FENCE event count, sets no interrupt and
leaves the cause already taken.

A TIMEOUT write sets the period of the ticks that follow it, and a running wait keeps the ticks it has
counted. A wait that runs across the write therefore runs out within the bounds above, taken with the
smaller of the old and new limits for the earliest expiry and with the larger for the latest. A wait that
starts after the write is timed by the new limit alone.

The FENCE record holds the cluster, the cause and the line of the overdue wait:

=====  ===========================================================  ======================================
Cause  Expired wait                                                 Line
=====  ===========================================================  ======================================
0      A snoop answer                                               The snooping tracker's line
1      CompAck, WriteData or an atomic operand, or a reservation    The tracker's line, 0 for a reservation
2      A snoop or downstream message waiting for a link credit      The tracker's line
3      FENCE_FORCE                                                  0
4      None in this slice, the other slice fenced the cluster       0
=====  ===========================================================  ======================================

When several waits of one cluster run out before it is fenced, the FENCE record may name the cause and
line of any of them. A FENCE_FORCE write that meets a timeout of the same cluster in one cycle leaves the
timeout's cause and line in the record.

In the two-slice build each slice fences a cluster on its own timeouts and FENCE_FORCE writes, and the
other slice follows. A cluster fenced in one slice is fenced in the other in the next cycle, with cause 4
there. Such a peer fence goes ahead of the fences that wait in that slice, so it is never delayed by
them. That slice's record keeps an own cause instead when its own timeout or FENCE_FORCE would have
fenced the cluster there in the cycle of the peer fence or earlier (a FENCE_FORCE whose access phase is
in cycle n fences in cycle n + 2). An own FENCE_FORCE that would fence later is ignored, and the record
holds cause 4. Either way the fence is an event of both slices' FENCE records and sets IRQ_STATUS.FENCE
in both. Each slice then completes its own work for the cluster and runs its own sweep, as below.

When cluster F is fenced:

- Its links are isolated. Upstream flits from F are dropped, nothing is sent to F, no credit is returned
  to F, and F's reservations and owed place are released. Flits of F still buffered in the home are
  discarded. A snoop, RSP down or DAT down flit chosen in the cycle before the fence still leaves in the
  first fenced cycle, and nothing follows it. Credit pulses from F are ignored until it is re-admitted.
- An RSP up flit is applied to its tracker at most 32 cycles after it arrives (16 on the data-handling
  build, and 64 on the two-slice build counted from its arrival at the link split). A DAT up beat is
  applied at most 192 cycles after it arrives (96 and 384), not counting the cycles in which the line
  buffer writes a memory read beat, because memory read data always goes first. Only flits that arrived
  within that many cycles before the first fenced cycle can therefore be discarded. The trackers that
  waited for them are completed by the rules below, as for a forward cut by the fence.
- Downstream messages for F are discarded as they are issued, and those queued for F are discarded within
  a few cycles, so no tracker waits on F's link.
- Every snoop pending at F is answered on its behalf at once, with InvAck relayed to the requester where
  one is due, and SnpResp held 0 at the home. A new snoop that names F is taken without sending to F and
  answered the same way. A tracker gets at most one such answer per cycle, so one that waits on k fenced
  clusters has its last answer at most k cycles after the last of those fences.
- A forward to F, or a snoop to F as the U owner, completes with poisoned data to the requester and a
  poisoned memory write, and the line is logged. For a forward cut by the fence, the beats not received
  are poisoned and the received beats go out as received. The memory write carries the same poison per
  beat as the requester's CompData, so memory and the requester hold the same line. A snoop to F as the
  U owner writes all four beats poisoned. A forward whose line is already all in the slot is served as it
  is. For ReadShared that line is also written to memory, because the SnpResp that would have said
  whether it was dirty never comes.
- Trackers of F's own requests close without their remaining messages. A WriteBack whose data did not come
  writes poison if the lookup found F the U owner, or missed in a set with an ERR way, and writes nothing
  otherwise. A request of F looked up after the fence gets no answer, and only writes poison where the
  WriteBack rule or a lost line asks for it.
- From then on the lookup ignores F's presence bits. A line F held in U is treated as lost. Whether F holds
  the line is decided by the filter entry alone. A line F requested unique is lost once its entry names F
  as the U owner, even when the fence discarded the CompData before F received it and memory still holds
  the current line. The next access of a lost line gets poisoned data, writes poison to memory and is
  logged. An I/O read of a lost line writes the poison first and then reads the line, so AXI R returns
  SLVERR. A whole-line I/O write of a lost line is written
  as it is, because it replaces the line. A partial I/O write of a lost line writes the whole line
  poisoned, its own bytes included. The same holds when the U owner's snoop for a partial I/O write is
  answered on its behalf, and for a partial I/O write in an ERR set whose broadcast finds no holder.
- Every ERR way counts as possibly a dirty line of F. Until software clears the ERR ways, a miss in such a
  set whose broadcast finds no live holder returns poisoned data, writes poison and is logged. This holds
  after F is re-admitted too, and ends when an ERR-way clear that started while no cluster was fenced has
  finished its pass with no fence on the way.
  A whole-line I/O write is again written as it is.
- F's pending snoops are answered at once and its open trackers all close within 2,000 cycles of the
  timeout.

Sweep and re-admission
~~~~~~~~~~~~~~~~~~~~~~

After fencing, the filter is swept for F. A sweep pass reads every set in order, in cycles in which no
lookup uses the set's bank, and stays inside the set interlock. Unlike a scrub read, a sweep read is
never cancelled by a lookup.

- F's presence bits are cleared. An S entry left without presence becomes I.
- Each line F held in U gets a reclaim transaction. Its entry is written I in the cycle the reclaim opens on
  an internal tracker and enters the line CAM, so a later request of the line waits for the reclaim. The
  reclaim writes poison to memory, logs the line and closes.
- ERR ways are left alone.
- Reclaims use at most two of the four internal trackers. A set is read again later when its reclaim finds
  no tracker, when the U way is held by an open tracker, or when the set holds a second such line. Lookups
  are never held for it.
- A cluster fenced while a pass runs gets a whole pass of its own after it. FENCE_STATUS.SWEEP_BUSY reads
  1 while a pass runs or waits, and a cluster's SWEPT bit is set once a whole pass has run for it.
- A sweep and an ERR-way clear share one pass when both are due as the pass starts, and that pass does
  the work of both at each set it reads. A sweep or clear that falls due while a pass runs waits for the
  next pass, which starts as soon as the running one ends.

A pass reads at most one set every three cycles, so it takes at least 12,288 cycles, plus the time its
reclaims wait for trackers. The sweep is not part of the 2,000-cycle bound.

Software re-admits F through READMIT after the sweep. The write is ignored unless F is fenced, its sweep
has completed since the fence, and no request of F's own is still open. A write that is taken arms F, and
F is re-admitted in the cycle after the first cycle in which it is armed in every slice of the build. In
the one-slice builds this is the cycle after the arm is set. In the two-slice build software writes
READMIT to each slice once that slice's sweep is done, and both slices and the link split re-admit F in
the same cycle. Until then F stays fenced in both slices, armed or not, so neither slice snoops it (a
broadcast recovery included), grants it a credit or PCrdGrant, or runs a timer on it. F's caches must be
empty by then, and F must come back as after its own reset, holding no credit. On re-admission:

- The home returns 4 REQ, 4 RSP up and 8 DAT up credits to F, one pulse a cycle on each channel. Taking
  the first cycle in which F is no longer fenced as cycle 0, REQ credits start in cycle 1 and RSP up and
  DAT up credits in cycle 2, as after reset.
- The home holds no SNP, RSP down or DAT down credit for F. F returns its full counts, one pulse a cycle,
  once it has seen its first credit from the home.

Poison
~~~~~~

- A memory read beat is poisoned when RUSER[0] is 1 or RRESP is SLVERR or DECERR. Each such beat is counted
  in the POISON record and sets IRQ_STATUS.UE.
- Poison travels per beat in the slot. It goes out on CompData, AtomicData, AXI R (as SLVERR) and memory
  writes (WUSER), and it survives forwards and WriteBacks through the clusters.
- A beat that the home sends or writes poisoned on its own (a lost line, or the missing beats of a cut
  forward) is not checked in the slot, because the slot may hold stale data there. It raises no LB_UE or
  LB_CE event and goes out with zero data.
- An uncorrectable error found in a line slot poisons that beat and is counted in the LB_UE record.
  A correctable slot error is corrected on the read and counted in the LB_CE record with its tracker.
  Reads of both banks in one cycle report two events, and both are counted. The FIRST register then
  names the one of bank 0, the even tracker.
- A slot error is corrected or poisoned on the way out and never written back, so it is counted at every
  read of the beat until the beat is written again. A forwarded dirty line is read once for the CompData
  and once for the memory write, so each of its slot errors counts twice.
- For tests, INJ_LB_TARGET and INJ_LB_BITS choose a tracker's beat and one or two stored bits (0 to 127
  data, 128 to 143 check bits, low half first), and INJ_CTRL.LB_ARM flips them at the next write of that
  beat. The arm falls when the flipped beat has been written, and each arming flips one write only.
- A slot beat is stored as two 64-bit halves, each with its own 8 check bits (data bits 0 to 63 with check
  bits 128 to 135, and 64 to 127 with 136 to 143). Two flipped bits in one half give an uncorrectable
  error. One flipped bit in each half is corrected in each half and counted as one LB_CE event per read.

Scrubber
~~~~~~~~

A background scrubber reads the filter one row of one bank at a time, with its own decoder. While
SCRUB_CTRL.EN is 1, a row of every bank falls due every SCRUB_PERIOD cycles (reset 36 on the one-slice
builds, values below 8 act as 8), counted from the end of the initialization. A pass over the 1,024 rows
therefore takes 1,024 periods, 36,864 cycles at the reset value. SCRUB_STATUS.PASSES counts the passes
completed.

Each slice of the two-slice build scrubs its own filter, whose banks have 512 rows. SCRUB_PERIOD resets
to 72 there, so a slice's pass of 512 periods also takes 36,864 cycles at the reset value, and the
scrubber of a slice takes half as many lookup slots as at 36. The first PASSES increment of a slice comes
512 periods and 8 cycles after the last cycle of its initialization. Everything else in this section
holds for each slice, with 512 rows and 512 periods in place of 1,024 rows and 1,024 periods.

The 36,864 cycles are the spacing of the grid. Every row falls due exactly 1,024 periods after the same row
of the pass before, and a row that nothing holds up (a lookup, a correction write or a clear or sweep
read) is read at the same offset from its due time in every pass. The last row reads of two passes that
nothing holds up are therefore exactly 36,864 cycles apart, and so are the two PASSES increments they
make. The first pass is timed from the initialization in the same way. At the reset values and with
nothing in its way, a read whose setup phase is in cycle 37,896
(counted as under `Reset`_) is the first to return PASSES 1, which is 1,024 periods and 8 cycles after the
last cycle of the initialization.

- A row is read in a cycle in which no lookup reads or writes its bank. A row that cannot go at its due
  time goes in the next free cycle, and the rows after it keep their due times.
- Rows at their due time go ahead of rows that a bank owes from earlier periods, so a bank that falls
  behind holds no other bank off its grid. Its owed rows and the rows of a clear or sweep pass take turns
  in the walker's free cycles.
- A bank owes at most a whole pass of 1,024 rows. When one more row of such a bank falls due, the oldest
  row it owes, which is that same row, becomes its newest. The bank keeps its place on the grid, owes no
  row twice and reads its rows in order, and PASSES counts the row as read.
- A single-bit error is corrected and the way written back. A double-bit error writes the way as ERR, and a
  PLRU parity error resets the set's PLRU bits. Each is counted in the same record as a lookup's error
  and sets the same interrupt, one event of each kind per row, naming the lowest way.
- A scrub read does not start while a lookup of its set is in F1 to F3. A lookup does not wait behind a
  scrub read of its set, unless that read was forced (see below). A lookup that leaves F0 in
  either of the two cycles after the cycle of a scrub read of its set cancels that read. The cancelled
  read writes nothing and reports no error, and the lookup corrects what it finds on its own.
- A row cancelled in the first cycle after its read is still owed and is read again in its bank's order.
  A row cancelled in the second cycle has already been counted on the grid, so it is read again as its
  bank's redo row, ahead of the rows that bank owes. If the bank read its next row in the cycle after,
  that read is cancelled too and the row stays owed. PASSES can therefore count a pass a few cycles
  before a redo row of that pass is read.
- Once a scrub read has a correction to write, the write takes its bank for one cycle, and a lookup of
  that bank offered in that cycle waits for it. With nothing else in the bank that costs the lookup one
  cycle. A bank that owes rows can read its next row one cycle after the row being written. A lookup of
  the bank offered in the write cycle cancels that next row too, unless it was forced, as a row
  cancelled in the second cycle after its read. Two corrections of one bank in a row therefore cost
  a lookup one cycle, not two.
- A write takes its bank for one cycle, which is the only lookup slot the scrubber takes in normal
  operation. A write that waits for its bank keeps lookups out of that bank until it goes.
- A bank that lookups keep busy falls behind its grid. The row it would read next, its redo row included,
  is forced once 32 more rows of the bank have fallen due after it and are owed. A forced row is
  therefore at least 32 periods late (1,152 cycles at the one-slice reset value, 2,304 at the two-slice
  one), and no row is forced earlier. A clear or sweep row is forced once it has waited 16 cycles.
- A forced row goes ahead of every other row of the walker. It keeps lookups out of its bank only in the
  cycle of its read, and only in a cycle in which the read goes, so a forced row costs exactly one lookup
  slot. It is never cancelled and, like a clear or sweep read, holds lookups of its set until its write.
- A set or bank that lookups use in every cycle therefore cannot starve the scrubber. Such a bank reads
  about one forced row a period and its last row of a pass is read about 32 periods after it falls due.
  A pass must end within 40,000 cycles of its start, which leaves 3,136 cycles over the grid at the
  reset value.
- A SCRUB_PERIOD write does not restart the grid, and rows already due still go. The interval after a row
  that falls due in cycle t is the value in force in cycle t, so the interval running at the write ends as
  it would have and the following ones take the new value.
- SCRUB_CTRL.EN and SCRUB_PERIOD act on scrub rows only. A clear or sweep pass runs at its own rate
  whatever their values.
- A write of SCRUB_CTRL.EN to 0 stops the grid from the cycle after its access phase. Rows due and not yet
  read are no longer owed, redo rows included, and a row already read still gets its write. Each bank
  keeps its place in the pass, so no row is skipped. After a write of EN to 1 with its access phase in
  cycle n, the next rows fall due in cycle n + SCRUB_PERIOD and the pass goes on from where it stopped.
  PASSES counts the interrupted pass once, when its last row has been read.

Filter error injection
~~~~~~~~~~~~~~~~~~~~~~

Software flips one or two bits of a chosen way's stored 32-bit word (INJ_FILT_TARGET, INJ_FILT_BITS) at
the next write of a chosen set, or of any set with ANY_SET, after setting INJ_CTRL.FILT_ARM. Bits 23:0
of the word are the entry, 29:24 the check bits and 31:30 are spare. In the two-slice build the tag is
one bit wider, so bits 24:0 are the entry, 30:25 the check bits and bit 31 is spare.

- The write is a lookup's write of the set's ways, or a scrub, clear or sweep write of the set. A write of
  the PLRU bits alone does not count.
- With ANY_SET, a lookup's write goes first. A scrub, clear or sweep write takes the arm only in a cycle
  in which no lookup is in F2.
- If that write leaves the chosen way unchanged, the way is written with its current entry.
- FILT_ARM reads 1 until the flipped word has been written, then the arm falls.
- One flipped bit in the entry or check bits is a correctable error at the next read of the way, two are
  an uncorrectable one. A flipped spare bit is never reported.

Stashing of I/O writes
----------------------

The RTL of this release does not build stashing yet. Its tops have neither ``io_awuser`` nor
``cl_datd_stash``, the register map has no stash register or event (see `Stash registers`_), and the
home never sends SnpStash. This section, checked by the protocol model (see the model check), is the specification that the RTL
will follow.

An I/O write can ask the home to place the written line in the cache of one cluster, its target T. Once
the write's snoops are answered the whole line is in the tracker's slot, so the home offers the line to T
with SnpStash and, if T accepts, sends it to T as CompData from the slot. Memory is written as for any I/O
write, and T receives the line SC. Memory therefore always holds a stashed line, and a fence of T loses
nothing. A stash is a hint. A write whose stash is dropped or declined is served as in `I/O requests`_.

The request comes on ``io_awuser``. Bit 3 asks for a stash and bits 2:0 name the target cluster. It
applies to every line request of the burst, and a burst answered SLVERR without reaching the home asks for
nothing. In the two-slice build the I/O split passes AWUSER with its AW, so the slice of the burst decides
the stash with its own STASH_ENABLE.

Stash flow
~~~~~~~~~~

I/O write with a stash into T:

1. The write is looked up as any I/O write, and its holders are invalidated (after a broadcast in a set
   with an ERR way). The stash is dropped at this lookup, the second one after a broadcast, if the target
   is not below N, its STASH_ENABLE bit is 0, or T is fenced or armed.
2. When every snoop answer of the write is in, the home issues the memory write as usual and sends
   SnpStash to T.
3. T answers StashAck to accept, or SnpResp with held 0 to decline. After a decline the tracker closes on
   the write response, as without a stash.
4. After StashAck the tracker is looked up again, which is the fill. The fill goes at once when the slot
   holds the whole line, and after the write response otherwise. It takes a way as described below and
   writes S {T}.
5. The home sends CompData to T with state SC, ack_count 0, txn_id 0 and stash 1, from the slot. When the
   slot does not hold the whole line (a partial write that no owner returned data for), the fill reads
   memory and sends that line, with its poison per beat.
6. T sends CompAck with the CompData's htid. The tracker closes once it has the CompAck and the write
   response.

Final state S {T}, or I when the stash was dropped or declined.

SnpStash carries the htid and the line, and its other fields are 0. StashAck carries the htid with held,
dirty, fwd and shared 0. The stash CompData is the one downstream message of a tracker that goes to a
cluster other than its requester, and stash is 0 on every other DAT down message.

The fill always finds its line missing, because the write's lookup wrote the line's entry I or found none,
and the tracker has held the line since. No cluster holds the line, so the fill sends no snoop and never
broadcasts, also in a set with an ERR way, where the write's own broadcast has already invalidated every
holder. It takes a way as a read miss does:

- an I way,
- else the victim choice among the ways that are neither ERR nor busy, with its victim transaction,
- else an ERR way that is not the last one of the set.

With none of these the fill waits as a parked lookup, and it is looked up again when a tracker of its set
closes. A held answer to the write's broadcast has already released an ERR way at the write's second
lookup, so the fill does not count it again to take one.

The stash changes nothing else of the write:

- B is sent as without a stash, once the memory write responses and the answers to the write's snoops are
  in. It never waits for the stash.
- The next write of the same AXI ID waits only for the previous write's lookup and snoop answers.
- The tracker keeps its line until it closes, so a later request of the line waits behind the stash. The
  tracker also stays its port's and counts against the port's 8 trackers until then.
- SnpStash, the stash CompData and T's CompAck use the same channels and credits as any snoop, CompData
  and CompAck.

Target obligations
~~~~~~~~~~~~~~~~~~

- SnpStash is answered like any snoop, with StashAck or SnpResp held 0, and never waits for T's own
  requests.
- T declines while it has a request of the line outstanding, or a WriteBack or Evict of it that the home
  has not completed. T may decline for any other reason, such as having no room.
- T holds no copy of the line when SnpStash arrives, except a clean line that waits in the eviction buffer
  for its Evict's Comp. The home closes an Evict when it sends Comp, so the write can be looked up and
  answered before that Comp arrives (found by the model check). T drops that line, as at any snoop, and
  declines.
- After StashAck, T sends no request for the line until the stash CompData has arrived and its CompAck has
  been sent.
- The stashed line is SC. T may drop it silently or Evict it, and sends CleanUnique before writing it.
- While its reads are stopped for the ERR-way clear sequence of `Broadcast recovery`_, T declines every
  stash. Its flush waits for a stash it accepted earlier, as for a request of its own, and then removes
  that line too. Otherwise the line could arrive after the flush, and the clear would release the ERR way
  that covers it (found by the model check).

Busy ways
~~~~~~~~~

Stashing changes the busy rule of `Victims`_. A way is busy only while it holds the line of an open tracker
that looked it up. A tracker's mark therefore ends when its lookup writes the way I, and the fill marks the
way it takes. Under the rule of `Victims`_, a stash tracker whose write emptied its way would keep that way
busy after reads had filled it with other lines. A set whose ways were all held that way would park every
fill behind the marks of the others, and no stash tracker could close without its fill.

====================================  ======================================================================
Tracker                               Busy way after its lookup
====================================  ======================================================================
ReadShared, ReadUnique, CleanUnique   The way of its line, until it closes
I/O read                              The way of a hit, until it closes. None on a miss
I/O write, Atomic                     None, because the lookup writes the way I or misses
WriteBack, Evict                      The way while other holders keep the line there, until it closes.
                                      None when the lookup writes the way I
Stash fill                            The way it takes, until the tracker closes
Victim                                None. The request that chose the way holds it with its own line
Any, once its way is made ERR         None, because an ERR way holds no line
====================================  ======================================================================

Every busy way still belongs to a decided tracker that never waits for a fill, so a parked lookup is woken
as before, by a close in its set.

Fencing the target
~~~~~~~~~~~~~~~~~~

A target fenced or armed at the write's lookup drops the stash, as in step 1. A later fence of T is
handled as follows.

- If T is fenced before its answer reaches the home, the SnpStash is answered on its behalf as declined,
  whether it was sent or not.
- If T is fenced after its StashAck reached the home and before the fill's lookup, the fill is dropped,
  takes no way and sends nothing, and the tracker closes on the write response.
- If T is fenced after the fill's lookup, T is treated as a fenced ReadShared requester. Its CompData is
  discarded, no CompAck is awaited, and the sweep clears T's presence bit in S {T} like any other. The
  line is never poisoned, because its entry is S and memory holds it.
- The SnpStash answer is timed as a snoop answer (FENCE cause 0) and T's CompAck as any CompAck (cause
  1), both with the write's line in the record.

A stashed line whose entry is later lost to an uncorrectable error is treated as any line of an ERR set,
so after a fence a miss of it whose broadcast finds no live holder is served poisoned.

Where a stash meets other requests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- A request of the line allocated after the write waits until the stash tracker closes, and is then
  served from the entry S {T}. A ReadShared adds its requester, a ReadUnique or CleanUnique invalidates T,
  and an I/O read reads memory.
- A request of T's own that is outstanding when SnpStash arrives makes T decline, and the request is
  served after the write.
- A WriteBack that crossed the write is looked up after the stash, finds its cluster out of the entry,
  because the write's SnpInv took the copy, and writes nothing.
- Another cluster's clean line may still wait for its Evict's Comp when the fill looks up. That cluster
  drops the line at the Comp or at any snoop, so the fill still has no holder to snoop.
- A second write of the line, with or without a stash, waits behind the stash tracker, and its SnpInv then
  takes T's stashed copy.
- A fill that needs a victim runs beside the victim transaction of the other line, as a read miss does.
- The way of a fill is busy until the stash tracker closes, so no victim takes it before T has the line.
  After that the stashed line is an ordinary S line.

Stash registers
~~~~~~~~~~~~~~~

The register map gains these entries with the RTL, and VERSION.MINOR then rises to 0x03.

======  ============  ======  ====================================  =================================
Offset  Register      Access  Reset                                 Description
======  ============  ======  ====================================  =================================
0x0A0   STASH_ENABLE  RW      0xFF (payload), 0x0F (data handling)  Bit c: cluster c may get a stash
======  ============  ======  ====================================  =================================

Bits of clusters that the build does not have read as 0 and ignore writes. A write applies to the lookups
from the cycle after its access phase, so a stash already past its lookup is still offered. In the
two-slice build each slice has its own STASH_ENABLE, and software writes both alike. The EVENT field of
CNTn_SEL widens to bits 5:0 for four new events, each counted for the target cluster except the last:

====  ==============  ===========================================================================
Code  Event           Counted when
====  ==============  ===========================================================================
32    STASH_OFFERED   A stash passes its write's last lookup and will be offered
33    STASH_ACCEPTED  The home takes a StashAck
34    STASH_DECLINED  The home takes a SnpResp to a SnpStash, or declines for a fenced target
35    STASH_DROPPED   A line request with AWUSER[3] set has its stash dropped at its last lookup,
                      counted for the I/O port
====  ==============  ===========================================================================

Reset
-----

The block has one clock and one synchronous, active-low reset. Reset clears all control state, discards
every transaction, and starts the filter initialization, which writes every set to I with valid check bits
in 1,024 cycles.

- While ``rst_n`` is low and during the initialization, no link credit is returned, AWREADY, WREADY and
  ARREADY are low on every I/O port, and the memory port issues nothing. No transfer is accepted.
- Taking the first cycle with ``rst_n`` high as cycle 1, the initialization runs in cycles 1 to 1,024.
  REQ credits and AXI READY can appear from cycle 1,025, RSP up and DAT up credits from cycle 1,026.
- A request or AXI address presented earlier waits and is served from the first cycle it can be accepted.
  A REQ flit cannot be sent before its credit.
- APB answers from the first cycle after reset. A transfer whose setup phase is in cycle 1 completes in its
  access phase in cycle 2. STATUS.INIT_DONE reads 0 for a read whose setup phase is in cycle 1,024 or
  earlier and 1 for one whose setup phase is in cycle 1,025 or later.
- After reset every line misses in the filter, every error record and interrupt is clear, and every
  register has its reset value.
- The scrubber starts when the initialization ends, and its first rows fall due one scrub period later.
  A clear pass or sweep requested by then starts at the same time.
- A reset in mid-traffic discards every transaction without a response. The clusters, the I/O masters and
  the memory must be reset with the home, and the clusters must come out of it with empty caches. A memory
  write that had all its beats accepted may or may not have been done.

The home has no input that tells it of a cluster reset. A cluster reset on its own answers snoops as
holding nothing, so the home would take memory as current for lines the cluster held dirty, and it would
keep the SNP, RSP down and DAT down credits the cluster returned before. A cluster is therefore reset on
its own only while it is fenced, as the cluster obligations require.

Two-slice build
---------------

The two-slice build, ``eh_hn_payload_x2``, has two home slices. Each slice is a whole home as described
in the sections above, with 32 trackers, its own line buffer, filter, scrubber, error manager, registers
and memory interface. Every line belongs to exactly one slice, which alone tracks it, looks it up and
serves it. The flows, the filter pipeline and the ordering rules of a slice are therefore those of the
one-slice builds. Split units at the top join each cluster link, each I/O port, the memory port and the
APB port to the two slices.

Hash and filter
~~~~~~~~~~~~~~~

The slice of a byte address is the XOR of address bits 31:12, the parity of its 4 KiB page number. For
example, 0x0000_1000 is in slice 1 and 0x0000_3000 in slice 0. Power-of-two strides of 4 KiB or more
alternate between the slices. A legal AXI4 burst never crosses a 4 KiB boundary, so it falls in one slice.
Clusters apply the same function to know which slice a request goes to.

Each slice's filter has 2,048 sets of 8 ways, in four banks of 512 rows. The set of a line is
``line[10:0]`` and its tag is ``line[25:11]`` (15 bits). The two slices together track 32,768 lines, as
the one-slice filter does. A slice's filter initialization takes 512 cycles.

Ports
~~~~~

The top has the ports of ``eh_hn_payload``, with these widths changed:

===========================================  ============  ============  ===========================================
Ports                                        One slice     Two slices    Meaning
===========================================  ============  ============  ===========================================
``cl_snp_htid``, ``cl_rspu_htid``,           N x 5         N x 6         Bit 5 is the slice, bits 4:0 the tracker
``cl_rspd_htid``, ``cl_datu_htid``,
``cl_datd_htid``
``mem_awid``, ``mem_bid``, ``mem_arid``,     5             6             Bit 5 is the slice, bits 4:0 the tracker
``mem_rid``
``apb_paddr``                                12            13            Bit 12 selects the slice's register block
===========================================  ============  ============  ===========================================

Cluster links
~~~~~~~~~~~~~

A link split joins each cluster link to the two slices. Toward the cluster it behaves as one home.

- A REQ flit goes to the slice of its address.
- An RSP up or DAT up flit goes to the slice named by bit 5 of its htid. The slice sees bits 4:0.
- Every downstream flit carries its slice in bit 5 of its htid. This includes RetryAck and PCrdGrant,
  whose bits 4:0 are 0. A cluster returns the whole 6-bit htid in every answer, as it returns the 5-bit
  htid in the one-slice builds.
- SNP, RSP down and DAT down flits of the two slices are merged per channel. When both slices have a
  flit for the same channel, they take turns.
- Each slice's own order is kept on each channel, so the `Channel rules`_ hold per slice. The order
  between flits of different slices on one channel is free.
- A DAT down message goes out whole, four beats of CompData or one of AtomicData, and no beat of the
  other slice comes between its beats.
- A request goes to its slice in the cycle it arrives when the split holds a credit of that slice and no
  older request of that slice waits in the split. A lone request therefore reaches its slice in the same
  cycle as at the one-slice top. Otherwise the request waits in the split, and the waiting requests of a
  slice go in arrival order, one in each cycle in which the split holds a credit of that slice.
- An RSP up or DAT up flit reaches its slice one cycle after it arrives at the earliest, and a downstream
  flit leaves one cycle after its slice sends it at the earliest.
- A slice counts a downstream flit as sent when the split takes it, and the flit may then wait in the
  split for a credit of the cluster. A tracker can therefore close, and its htid be used again, while
  the last message of its earlier transaction still waits in the split. That message reaches the cluster
  ahead of every later flit of its slice on the same channel. Flits of the new transaction on other
  channels may reach the cluster first, as they may when the earlier message is still in the cluster's
  own buffers in the one-slice builds.
- A flit that waits in the split for a cluster credit runs no timer. A cluster that withholds its credits
  is fenced by the waits that the slices time: a message of a slice that finds the split's buffer full, a
  snoop answer, a CompAck, WriteData or operand, or an unused reservation. A message that ends its
  transaction, such as AtomicData or the Comp of an Evict, can therefore wait in the split without a
  fence, while no other agent waits on it.

The cluster sees the credit counts of the one-slice builds:

=========  ===============  ============================
Channel    Buffers held by  Count
=========  ===============  ============================
REQ        link split       4 requests
SNP        cluster          chosen by the cluster, 1-15
RSP up     link split       4 messages
RSP down   cluster          chosen by the cluster, 1-15
DAT up     link split       8 beats
DAT down   cluster          chosen by the cluster, 1-15
=========  ===============  ============================

An upstream credit may be used for a flit to either slice, and a downstream credit is taken by a flit from
either slice. Inside the split each slice has a credited link of its own, so a flit for one slice never
waits for a credit of the other. A flit can still wait for the cluster's credits while they are held by
flits of the other slice (see `Protocol credits per slice`_).

After reset the split returns 4 REQ, 4 RSP up and 8 DAT up credits to each cluster, one pulse a cycle on
each channel, once both slices have initialized. Taking the first cycle with ``rst_n`` high as cycle 1,
REQ credits start in cycle 513 and RSP up and DAT up credits in cycle 514. No credit is returned earlier.
The split holds no SNP, RSP down or DAT down credit after reset, and it counts the cluster's pulses from
cycle 1.

The split is the receiver of the cluster's REQ flits, so it applies the rule of `Credits`_ to them. The
cluster holds a REQ credit from the cycle after its pulse until a REQ flit uses it. A REQ flit that arrives
while the cluster holds none is discarded by the split. It reaches no slice, changes no credit count and
gets no answer. This covers every flit before the first REQ credit (cycle 513 after reset, cycle 1 after
a re-admission) and every flit sent once all credits given have been used.

Protocol credits per slice
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each slice keeps its own trackers, owed order and reservations, and runs `Retries and protocol
credits`_ on its own. A protocol credit therefore belongs to a slice.

- A RetryAck from slice s (htid bit 5 equal to s) is answered by exactly one PCrdGrant from slice s, on
  that slice's ordered path, at the earliest in the next cycle.
- A cluster re-sends a retried request with allow_retry = 0 only while it holds a credit of that request's
  slice, and the re-send uses one credit of that slice. A credit of one slice is never used for a request
  to the other. This is the one cluster obligation that the two-slice build adds.
- A request sent with allow_retry = 0 to a slice where the cluster holds no reservation is not retried. It
  waits at the head of the cluster's queue in that slice until no agent is owed a tracker there and a
  tracker is free beyond the reservations, which is how every build treats such a request. The cluster's
  later requests to that slice wait behind it. While they wait, they keep the cluster's REQ credits, so a
  request to the other slice can wait for a credit too.

Memory port
~~~~~~~~~~~

The memory port is one AXI4 master, shared by the two slices, with the signals and fixed values of
`Memory port (AXI4 master)`_.

- ARID and AWID are the slice over the tracker number, 6 bits. Each slice's tracker has at most one read
  and one write outstanding, so an ID is never reused before its response has arrived.
- When both slices have an AR waiting, the two slices take turns, and the same holds for AW.
- W beats follow the AW order on the port.
- R beats and B responses go to the slice named by ID bit 5.
- RREADY and BREADY are high in every cycle after the first cycle out of reset.
- The two slices never access the same line, so the order between their reads and writes is free. A read
  and a write of one line are never outstanding together, as in the one-slice builds.
- A read that misses in the filter, with no earlier read waiting in its slice or at the port, raises
  ARVALID in the fourth cycle after the REQ handshake at the top, as at the one-slice top. The target is
  6 cycles.
- An I/O read is held to the same target from its AR handshake at the top. A lone I/O read that misses in
  the filter passes the I/O split in the cycle of its handshake and raises ARVALID in the sixth cycle after
  it, as at the one-slice top.

The two slices share the one channel's bandwidth, so the second slice adds trackers and lookup slots but
no memory bandwidth.

I/O ports
~~~~~~~~~

Each I/O port is one AXI4 slave as in `I/O ports (AXI4 slave)`_, split between the two slices.

- AR and AW go whole to the slice of their start address. A burst that breaks an AXI4 rule goes there too,
  and that slice answers it SLVERR as in the one-slice builds.
- Per ID and direction, a burst waits while bursts of that ID are open at the other slice. A read burst is
  open from its AR handshake to its last R beat, and a write burst from its AW handshake to its B. Read data
  therefore returns in order per ID and B responses follow the AW order per ID, as in the one-slice builds.
- W beats go to the slice of their burst, in AW order.
- R and B of the two slices are merged, taking turns when both wait. An R burst is kept whole until RLAST.
  Order across IDs is free.
- A slice's R beat leaves the port in the cycle that the slice hands it over, so an I/O read's tracker
  stays busy until its line's last beat has left the port, as in the one-slice builds.
- Each slice holds at most 8 trackers of a port, so a port can hold 16. The one-slice limits of 4 read
  and 4 write bursts of the port hold inside each slice, where a write counts until the slice's B
  handshake with the I/O split.
- The I/O split has a two-entry AR stage and a two-entry AW stage, which take up to two more bursts per
  direction before ARREADY or AWREADY falls, and a two-entry B stage. R beats pass without a stage. At
  most 6 read and 8 write bursts of one slice can therefore be open at the port, and 10 read and 12 write
  bursts of both slices together.
- The I/O split also has a two-entry W stage. With every tracker held, the port takes the data of two
  lines and two more beats (10 beats of a four-line burst) before WREADY falls, against 8 on the one-slice
  builds.
- A slice asks for a write line's tracker only once all the line's data is in, so a write that waits for
  W beats holds no tracker in either slice.
- AWREADY, WREADY and ARREADY are low until both slices have initialized, so none is high before cycle
  513.

Registers and interrupts
~~~~~~~~~~~~~~~~~~~~~~~~

There is one APB4 slave. PADDR[12] selects the slice, so slice 0's register block is at 0x0000 to 0x0FFF
and slice 1's at 0x1000 to 0x1FFF, each with the map of `Registers`_ at PADDR[11:0].

- Each slice has its own error records, event counters, injection registers, scrubber, TIMEOUT and fence
  registers. A record names a set, line or tracker of its own slice. Software writes each setting to both
  slices.
- The ID registers tell the two blocks apart (see `Registers`_).
- Each interrupt output is the OR of the two slices' lines. Software reads IRQ_STATUS in both blocks to
  find the source.
- STATUS.INIT_DONE of a slice reads 0 for a read whose setup phase is in cycle 512 or earlier and 1 for
  one whose setup phase is in cycle 513 or later.

Fencing across slices
~~~~~~~~~~~~~~~~~~~~~

A slice fences a cluster on its own causes, as in `Agent timeout and fencing`_. The other slice then fences
the same cluster in the cycle after the first fenced cycle, and records the cause "peer slice" (see
`Registers`_) unless it keeps an own cause by the rule of `Agent timeout and fencing`_. Each fence is
recorded and sets IRQ_STATUS.FENCE in its own slice.

- From the first fenced cycle in either slice, the link split isolates the cluster. It drops the cluster's
  upstream flits, discards the flits it holds for either slice or for the cluster, sends nothing to the
  cluster, returns no credit to it and ignores its credit pulses.
- Each slice completes its own work for the cluster and runs its own sweep, as in the one-slice builds.
- The open trackers of both slices that wait on the cluster close within 2,000 cycles of the first timeout,
  whichever slice it was in.

Re-admission is one event for the whole top. Software writes READMIT in each slice once that slice's
sweep has completed. A write that the one-slice rules accept only arms the cluster in that slice (see
`Registers`_). In the first cycle in which both slices are armed, both re-admit the cluster and their
FENCE_STATUS bits of the cluster clear. Until then both slices treat the cluster as fenced, also while one
of them is armed. Neither snoops it (an ERR-way broadcast included), grants it a protocol credit, sends it
a message or runs a timer on it.

The split reopens the link in the first cycle in which neither slice holds the cluster fenced. Taking that
cycle as cycle 0, every credit count of the link starts again as after reset:

- The split returns 4 REQ, 4 RSP up and 8 DAT up credits to the cluster, one pulse a cycle on each channel.
  REQ credits start in cycle 1, RSP up and DAT up credits in cycle 2.
- The split holds no SNP, RSP down or DAT down credit of the cluster. The cluster returns its full counts,
  one pulse a cycle, once it has seen its first credit, as in `Sweep and re-admission`_.
- The counts between the split and each slice start again too, so no credit from before the fence is used
  after it.

Two-slice reset
~~~~~~~~~~~~~~~

One reset covers both slices and the split units. Taking the first cycle with ``rst_n`` high as cycle 1,
both slices initialize their filters in cycles 1 to 512. REQ credits and AXI READY can appear from cycle
513, and RSP up and DAT up credits from cycle 514. APB answers from the first cycle after reset, as in the
one-slice builds. A reset in mid-traffic discards every transaction in both slices and in the split units.

Where the slices meet
~~~~~~~~~~~~~~~~~~~~~

=================================  ========================================================================
Place                              Outcome
=================================  ========================================================================
Cluster SNP, RSP down, DAT down    Each slice's order is kept. Turns when both wait, otherwise free. A DAT
                                   down message is never interleaved
Cluster REQ, RSP up, DAT up        Each flit goes to one slice. The cluster's upstream credits are shared
Protocol credits                   Per slice. A RetryAck and its PCrdGrant come from the same slice
Memory AR and AW                   Turns when both wait. The order between slices is free
Memory W                           AW order
Memory R and B                     To the slice of ID bit 5, never stalled
I/O R and B                        In order per ID across both slices. Turns when both wait, an R burst
                                   whole, order across IDs free
APB                                One slice per access, by PADDR[12]
Interrupts                         OR of the two slices
Fence                              The peer slice fences in the next cycle. Re-admission is joint
=================================  ========================================================================

.. include:: registers.rst
