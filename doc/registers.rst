Registers
---------

The register block is an APB4 slave with a 12-bit byte address and 32-bit data. We decode the word address
(``paddr[11:2]``) and ignore ``paddr[1:0]`` and ``pprot``. Every transfer completes without wait states.
PREADY is low while reset is asserted and in the first cycle after it, so a transfer whose setup phase falls
in the first cycle after reset completes in its access phase as usual. Writes take effect per byte where
PSTRB is set.

An access to an address that is not in the register summary completes with PSLVERR. Such a read returns 0
and such a write changes nothing. A write to a read-only register is ignored and completes without an
error. Bits that no field table lists read as 0 and ignore writes. In the two-slice build a slice's filter
has 2,048 sets, so bit 11 of every SET field reads 0 there, and INJ_FILT_TARGET ignores a write to it.

The two-slice build places slice s's register block at byte address s x 0x1000 of its 13-bit APB
address, so slice 1's registers are at 0x1000 plus the offsets below (``EH_SLICE_STRIDE`` in the C
header).

======  ===========================================================================
Access  Behavior
======  ===========================================================================
RO      Read only.
RW      Read and write.
W1C     Reads the status. Writing 1 clears a bit and writing 0 leaves it unchanged.
W1S     Reads the status. Writing 1 sets a bit and writing 0 leaves it unchanged.
WO      Reads 0. Writing 1 to a bit starts its action.
======  ===========================================================================

Register summary
~~~~~~~~~~~~~~~~

======  =================  ======  ================================================  ===================================
Offset  Register           Access  Reset                                             Description
======  =================  ======  ================================================  ===================================
0x000   ID                 RO      0x45484E00                                        Block identifier
0x004   VERSION            RO      0x00000102                                        Register map version
0x008   BUILD              RO      0x00200208 (payload), 0x00200604 (data handling)  Build parameters
0x00C   SLICE_ID           RO      0x00000100                                        Home slice
0x010   CTRL               RW      0x00000000                                        Control
0x014   STATUS             RO      0x00000000                                        Status
0x020   IRQ_STATUS         W1C     0x00000000                                        Interrupt status
0x024   IRQ_ENABLE         RW      0x00000000                                        Interrupt enable
0x040   TIMEOUT            RW      0x00000400                                        Agent timer limit
0x044   SCRUB_CTRL         RW      0x00000001                                        Scrubber control
0x048   SCRUB_PERIOD       RW      0x00000024                                        Scrub interval
0x04C   SCRUB_STATUS       RO      0x00000000                                        Scrub progress
0x060   ERR_WAY_CLEAR      WO      0x00000000                                        ERR way clear
0x064   ERR_WAY_STATUS     RO      0x00000000                                        ERR way status
0x080   FENCE_STATUS       RO      0x00000000                                        Fence status
0x084   FENCE_FORCE        WO      0x00000000                                        Fence by software
0x088   READMIT            WO      0x00000000                                        Re-admission
0x100   ERR_CLEAR          WO      0x00000000                                        Error record clear
0x110   ERR_FILT_CE_COUNT  RO      0x00000000                                        Correctable filter errors
0x114   ERR_FILT_CE_FIRST  RO      0x00000000                                        First correctable filter error
0x118   ERR_FILT_UE_COUNT  RO      0x00000000                                        Uncorrectable filter errors
0x11C   ERR_FILT_UE_FIRST  RO      0x00000000                                        First uncorrectable filter error
0x120   ERR_PLRU_COUNT     RO      0x00000000                                        PLRU parity errors
0x124   ERR_PLRU_FIRST     RO      0x00000000                                        First PLRU parity error
0x128   ERR_LB_UE_COUNT    RO      0x00000000                                        Line buffer errors
0x12C   ERR_LB_UE_FIRST    RO      0x00000000                                        First line buffer error
0x130   ERR_POISON_COUNT   RO      0x00000000                                        Poisoned memory reads
0x134   ERR_POISON_FIRST   RO      0x00000000                                        First poisoned memory read
0x140   ERR_LB_CE_COUNT    RO      0x00000000                                        Correctable line buffer errors
0x144   ERR_LB_CE_FIRST    RO      0x00000000                                        First correctable line buffer error
0x148   ERR_FENCE_COUNT    RO      0x00000000                                        Fenced clusters
0x14C   ERR_FENCE_FIRST    RO      0x00000000                                        First fence
0x150   ERR_FENCE_LINE     RO      0x00000000                                        Line of the first fence
0x154   ERR_LOST_COUNT     RO      0x00000000                                        Lines lost to a fence
0x158   ERR_LOST_FIRST     RO      0x00000000                                        First lost line
0x180   INJ_FILT_TARGET    RW      0x00000000                                        Filter injection target
0x184   INJ_FILT_BITS      RW      0x00000000                                        Filter injection bits
0x188   INJ_LB_TARGET      RW      0x00000000                                        Line buffer injection target
0x18C   INJ_LB_BITS        RW      0x00000000                                        Line buffer injection bits
0x190   INJ_CTRL           W1S     0x00000000                                        Injection arm
0x200   CNT_CTRL           RW      0x00000000                                        Counter control
0x204   CNT_CLEAR          WO      0x00000000                                        Counter clear
0x208   CNT_OVERFLOW       W1C     0x00000000                                        Counter overflow
0x220   CNT0_SEL           RW      0x03FF0000                                        Event of counter 0
0x224   CNT1_SEL           RW      0x03FF0000                                        Event of counter 1
0x228   CNT2_SEL           RW      0x03FF0000                                        Event of counter 2
0x22C   CNT3_SEL           RW      0x03FF0000                                        Event of counter 3
0x230   CNT4_SEL           RW      0x03FF0000                                        Event of counter 4
0x234   CNT5_SEL           RW      0x03FF0000                                        Event of counter 5
0x238   CNT6_SEL           RW      0x03FF0000                                        Event of counter 6
0x23C   CNT7_SEL           RW      0x03FF0000                                        Event of counter 7
0x240   CNT0_LO            RO      0x00000000                                        Counter 0, bits 31:0
0x244   CNT0_HI            RO      0x00000000                                        Counter 0, bits 47:32
0x248   CNT1_LO            RO      0x00000000                                        Counter 1, bits 31:0
0x24C   CNT1_HI            RO      0x00000000                                        Counter 1, bits 47:32
0x250   CNT2_LO            RO      0x00000000                                        Counter 2, bits 31:0
0x254   CNT2_HI            RO      0x00000000                                        Counter 2, bits 47:32
0x258   CNT3_LO            RO      0x00000000                                        Counter 3, bits 31:0
0x25C   CNT3_HI            RO      0x00000000                                        Counter 3, bits 47:32
0x260   CNT4_LO            RO      0x00000000                                        Counter 4, bits 31:0
0x264   CNT4_HI            RO      0x00000000                                        Counter 4, bits 47:32
0x268   CNT5_LO            RO      0x00000000                                        Counter 5, bits 31:0
0x26C   CNT5_HI            RO      0x00000000                                        Counter 5, bits 47:32
0x270   CNT6_LO            RO      0x00000000                                        Counter 6, bits 31:0
0x274   CNT6_HI            RO      0x00000000                                        Counter 6, bits 47:32
0x278   CNT7_LO            RO      0x00000000                                        Counter 7, bits 31:0
0x27C   CNT7_HI            RO      0x00000000                                        Counter 7, bits 47:32
======  =================  ======  ================================================  ===================================

Identification and control
~~~~~~~~~~~~~~~~~~~~~~~~~~

ID (0x000)
^^^^^^^^^^

====  =====  ======  ==========  ===============================
Bits  Field  Access  Reset       Description
====  =====  ======  ==========  ===============================
31:0  ID     RO      0x45484E00  The characters "EHN" and a zero
====  =====  ======  ==========  ===============================

VERSION (0x004)
^^^^^^^^^^^^^^^

====  =====  ======  =====  ===================================================
Bits  Field  Access  Reset  Description
====  =====  ======  =====  ===================================================
7:0   MINOR  RO      0x02   Raised when registers or fields are added
15:8  MAJOR  RO      0x01   Raised when a register or field changes its meaning
====  =====  ======  =====  ===================================================

BUILD (0x008)
^^^^^^^^^^^^^

=====  ========  ======  ================================  ====================
Bits   Field     Access  Reset                             Description
=====  ========  ======  ================================  ====================
7:0    CLUSTERS  RO      8 (payload), 4 (data handling)    Coherent clusters
15:8   IO_PORTS  RO      2 (payload), 6 (data handling)    AXI4 I/O ports
23:16  TRACKERS  RO      32 (payload), 32 (data handling)  Transaction trackers
=====  ========  ======  ================================  ====================

SLICE_ID (0x00C)
^^^^^^^^^^^^^^^^

Every home slice has a register block of its own. In the two-slice build slice 1 reads INDEX 1, and both
slices read COUNT 2, so the reset value is 0x00000200 in slice 0 and 0x00000201 in slice 1.

=====  =====  ======  =====  ====================================
Bits   Field  Access  Reset  Description
=====  =====  ======  =====  ====================================
7:0    INDEX  RO      0x00   Slice that this register block serves
15:8   COUNT  RO      0x01   Home slices in the build
=====  =====  ======  =====  ====================================

CTRL (0x010)
^^^^^^^^^^^^

====  =====  ======  ==========  =======================================
Bits  Field  Access  Reset       Description
====  =====  ======  ==========  =======================================
31:0  SPARE  RW      0x00000000  Stored, with no effect on the home node
====  =====  ======  ==========  =======================================

STATUS (0x014)
^^^^^^^^^^^^^^

====  =========  ======  =====  ===============================================
Bits  Field      Access  Reset  Description
====  =========  ======  =====  ===============================================
0     INIT_DONE  RO      0      Filter initialization is over, the ports accept
====  =========  ======  =====  ===============================================

IRQ_STATUS (0x020)
^^^^^^^^^^^^^^^^^^

====  =====  ======  =====  ================================================================================================
Bits  Field  Access  Reset  Description
====  =====  ======  =====  ================================================================================================
0     CE     W1C     0      A correctable error was recorded
1     UE     W1C     0      An uncorrectable error, poison or a lost line was recorded, or ERR_WAY_STATUS.PARKED rose
2     FENCE  W1C     0      A cluster was fenced
====  =====  ======  =====  ================================================================================================

IRQ_ENABLE (0x024)
^^^^^^^^^^^^^^^^^^

====  =====  ======  =====  =====================
Bits  Field  Access  Reset  Description
====  =====  ======  =====  =====================
0     CE     RW      0      Enables ``irq_ce``
1     UE     RW      0      Enables ``irq_ue``
2     FENCE  RW      0      Enables ``irq_fence``
====  =====  ======  =====  =====================

Timeout and filter walks
~~~~~~~~~~~~~~~~~~~~~~~~

TIMEOUT sets the limit of every agent timer, reservations and PCrdGrants included, and SCRUB_CTRL and
SCRUB_PERIOD drive the scrubber. A new value applies from the cycle after the write. The register reads
back the value written, including a value below the minimum.

ERR_WAY_CLEAR starts a pass of the filter that turns every ERR way into I. Software must first run the
sequence given under `Broadcast recovery`_, because the pass releases the ways without snooping. The
timing of BUSY and PARKED is given there too.

TIMEOUT (0x040)
^^^^^^^^^^^^^^^

====  ======  ======  ======  ===========================================================================================
Bits  Field   Access  Reset   Description
====  ======  ======  ======  ===========================================================================================
15:0  CYCLES  RW      0x0400  Cycles a tracker waits on a cluster before the cluster is fenced. Values below 16 act as 16
====  ======  ======  ======  ===========================================================================================

SCRUB_CTRL (0x044)
^^^^^^^^^^^^^^^^^^

====  =====  ======  =====  =================
Bits  Field  Access  Reset  Description
====  =====  ======  =====  =================
0     EN     RW      1      The scrubber runs
====  =====  ======  =====  =================

SCRUB_PERIOD (0x048)
^^^^^^^^^^^^^^^^^^^^

====  ======  ======  =====  ============================================================
Bits  Field   Access  Reset  Description
====  ======  ======  =====  ============================================================
9:0   CYCLES  RW      0x024  Cycles between two rows of one bank. Values below 8 act as 8
====  ======  ======  =====  ============================================================

In the two-slice build SCRUB_PERIOD of each slice resets to 0x048 (72), so that a slice's pass over its
512 rows takes as long as the one-slice pass. The C header gives that value when ``EH_TWO_SLICE_BUILD``
is defined.

SCRUB_STATUS (0x04C)
^^^^^^^^^^^^^^^^^^^^

====  ======  ======  ======  ========================================================
Bits  Field   Access  Reset   Description
====  ======  ======  ======  ========================================================
15:0  PASSES  RO      0x0000  Completed passes over the filter since reset, saturating
====  ======  ======  ======  ========================================================

ERR_WAY_CLEAR (0x060)
^^^^^^^^^^^^^^^^^^^^^

====  =====  ======  =====  ===============================================
Bits  Field  Access  Reset  Description
====  =====  ======  =====  ===============================================
0     START  WO      0      Starts one pass that turns every ERR way into I
====  =====  ======  =====  ===============================================

ERR_WAY_STATUS (0x064)
^^^^^^^^^^^^^^^^^^^^^^

====  ======  ======  =====  =======================================================
Bits  Field   Access  Reset  Description
====  ======  ======  =====  =======================================================
0     BUSY    RO      0      A clear pass is running
1     PARKED  RO      0      A lookup waits on a set whose ways not busy are all ERR
====  ======  ======  =====  =======================================================

Fencing and re-admission
~~~~~~~~~~~~~~~~~~~~~~~~

Bit c of each of these registers belongs to cluster c. Bits of clusters the build does not have read as 0
and ignore writes. SWEPT is set when the sweep reports a full pass for a fenced cluster, and is cleared
when the cluster is re-admitted. A READMIT bit of a cluster whose SWEPT bit is 0 is ignored, so software
polls SWEPT before it writes READMIT.

A READMIT write that is taken only arms the cluster, and ARMED stays set until the cluster is re-admitted.
The cluster is re-admitted once it is armed in every slice of the build, so in the two-slice build
software writes READMIT to each slice after that slice's sweep. Until then the cluster stays fenced in
both slices. Both slices re-admit it in the same cycle, and an arm cannot be withdrawn except by reset.

FENCED is read from the fence state itself and does not follow the cycle rule of the error records. A
read whose setup phase is in the first fenced cycle returns it set. The fence is reported on the error
interface in the cycle after that, so IRQ_STATUS.FENCE and the FENCE record are seen by reads three cycles
later than FENCED. After a FENCE_FORCE write whose access phase is in cycle n, the first fenced cycle is
n+2, or later by a cycle for each other cluster fenced first. A READMIT write that is taken, with its
access phase in cycle n, sets ARMED for reads whose setup phase is in cycle n+2 or later. Take m as the
first cycle in which the cluster is armed in every slice. Reads whose setup phase is in cycle m+1 or later
find FENCED and ARMED clear, and those in cycle m+2 or later find SWEPT clear. In the one-slice builds m
is n+2, so FENCED clears for reads from cycle n+3 on and SWEPT from cycle n+4 on.

FENCE_STATUS (0x080)
^^^^^^^^^^^^^^^^^^^^

=====  ==========  ======  =====  ==========================================================
Bits   Field       Access  Reset  Description
=====  ==========  ======  =====  ==========================================================
7:0    FENCED      RO      0x00   Cluster c is fenced
8      SWEEP_BUSY  RO      0      The sweep is running
23:16  SWEPT       RO      0x00   The sweep has finished for cluster c since it was fenced
31:24  ARMED       RO      0x00   READMIT was taken for cluster c, which is still fenced
=====  ==========  ======  =====  ==========================================================

FENCE_FORCE (0x084)
^^^^^^^^^^^^^^^^^^^

====  =======  ======  =====  ==================================
Bits  Field    Access  Reset  Description
====  =======  ======  =====  ==================================
7:0   CLUSTER  WO      0x00   Fences cluster c now, with cause 3
====  =======  ======  =====  ==================================

READMIT (0x088)
^^^^^^^^^^^^^^^

====  =======  ======  =====  ======================================================
Bits  Field    Access  Reset  Description
====  =======  ======  =====  ======================================================
7:0   CLUSTER  WO      0x00   Arms cluster c for re-admission if SWEPT is set for it
====  =======  ======  =====  ======================================================

Error records
~~~~~~~~~~~~~

The error manager keeps one record for each kind of error. A record is a COUNT register and a FIRST
register, and a bit of ERR_CLEAR clears both.

==========  ====================================================  ==============  ==========
Record      Event                                                 FIRST holds     IRQ_STATUS
==========  ====================================================  ==============  ==========
FILT_CE     Correctable filter error, from a lookup or the        SET, WAY        CE
            scrubber, corrected in place
FILT_UE     Uncorrectable filter error, from a lookup or the      SET, WAY        UE
            scrubber, way written as ERR
PLRU        PLRU parity error, from a lookup or the scrubber,     SET             CE
            the set's PLRU bits reset
LB_UE       Uncorrectable line buffer error, beat poisoned        TRK             UE
POISON      Poisoned beat or error response from memory           TRK             UE
LB_CE       Correctable line buffer error, corrected on the read  TRK             CE
FENCE       A cluster was fenced                                  CLUSTER, CAUSE  FENCE
LOST        A line was written to memory poisoned because its     LINE            UE
            holder was fenced
==========  ====================================================  ==============  ==========

The rules for a record are:

- COUNT counts the events since the record was last cleared and stays at 0xFFFF once it gets there.
- FIRST takes the details of the first event after a clear and keeps them until the next clear.
  ERR_FENCE_LINE belongs to the FIRST of the FENCE record.
- OVERFLOW is set when a further event of the kind arrives while VALID is set.
- A lookup and a scrub read that report the same kind in one cycle count as two events. The lookup's
  is the first, and OVERFLOW is set.
- Each line buffer bank reads one beat a cycle, so up to two line buffer errors of a kind can come in one
  cycle. Both are counted, the one of the even tracker (bank 0) is the first, and OVERFLOW is set.
- Several trackers can write lost lines in one cycle. Each is counted, and the order in which they
  reach the LOST record, and so the line that FIRST names, is free.
- Take an event reported in cycle n, which a read first sees when its setup phase is in cycle n+2. An
  ERR_CLEAR of its record whose access phase is in cycle n+1 keeps it, and the event starts the new
  record. A clear whose access phase is in cycle n+2 or later removes it.
- An event sets its IRQ_STATUS bit. A W1C of that bit whose access phase is in cycle n+1 leaves it set,
  and one in cycle n+2 or later clears it.

IRQ_STATUS.UE is also set when ERR_WAY_STATUS.PARKED rises, with no record. Take the first cycle n in
which PARKED is 1, so a read whose setup phase is in cycle n returns it. UE then follows the rule of an
event reported in cycle n: a read whose setup phase is in cycle n+2 or later sees it, a W1C whose access
phase is in cycle n+1 leaves it set, and one in cycle n+2 or later clears it. UE is not set again while
PARKED stays 1.

An event reported on the error interface in cycle n reaches its record and IRQ_STATUS in cycle n+2, so a
read whose setup phase is in cycle n+2 or later sees it. The interrupt outputs follow in cycle n+3.

ERR_CLEAR (0x100)
^^^^^^^^^^^^^^^^^

====  =======  ======  =====  ==========================================
Bits  Field    Access  Reset  Description
====  =======  ======  =====  ==========================================
0     FILT_CE  WO      0      Clears the FILT_CE record
1     FILT_UE  WO      0      Clears the FILT_UE record
2     PLRU     WO      0      Clears the PLRU record
3     LB_UE    WO      0      Clears the LB_UE record
4     POISON   WO      0      Clears the POISON record
5     LB_CE    WO      0      Clears the LB_CE record
6     FENCE    WO      0      Clears the FENCE record and ERR_FENCE_LINE
7     LOST     WO      0      Clears the LOST record
====  =======  ======  =====  ==========================================

ERR_FILT_CE_COUNT (0x110)
^^^^^^^^^^^^^^^^^^^^^^^^^

====  =====  ======  ======  ==================
Bits  Field  Access  Reset   Description
====  =====  ======  ======  ==================
15:0  COUNT  RO      0x0000  Events, saturating
====  =====  ======  ======  ==================

ERR_FILT_CE_FIRST (0x114)
^^^^^^^^^^^^^^^^^^^^^^^^^

=====  ========  ======  =====  =========================
Bits   Field     Access  Reset  Description
=====  ========  ======  =====  =========================
11:0   SET       RO      0x000  Filter set
14:12  WAY       RO      0x0    Filter way
30     OVERFLOW  RO      0      More events followed
31     VALID     RO      0      The record holds an event
=====  ========  ======  =====  =========================

ERR_FILT_UE_COUNT (0x118)
^^^^^^^^^^^^^^^^^^^^^^^^^

====  =====  ======  ======  ==================
Bits  Field  Access  Reset   Description
====  =====  ======  ======  ==================
15:0  COUNT  RO      0x0000  Events, saturating
====  =====  ======  ======  ==================

ERR_FILT_UE_FIRST (0x11C)
^^^^^^^^^^^^^^^^^^^^^^^^^

=====  ========  ======  =====  =========================
Bits   Field     Access  Reset  Description
=====  ========  ======  =====  =========================
11:0   SET       RO      0x000  Filter set
14:12  WAY       RO      0x0    Filter way
30     OVERFLOW  RO      0      More events followed
31     VALID     RO      0      The record holds an event
=====  ========  ======  =====  =========================

ERR_PLRU_COUNT (0x120)
^^^^^^^^^^^^^^^^^^^^^^

====  =====  ======  ======  ==================
Bits  Field  Access  Reset   Description
====  =====  ======  ======  ==================
15:0  COUNT  RO      0x0000  Events, saturating
====  =====  ======  ======  ==================

ERR_PLRU_FIRST (0x124)
^^^^^^^^^^^^^^^^^^^^^^

====  ========  ======  =====  =========================
Bits  Field     Access  Reset  Description
====  ========  ======  =====  =========================
11:0  SET       RO      0x000  Filter set
30    OVERFLOW  RO      0      More events followed
31    VALID     RO      0      The record holds an event
====  ========  ======  =====  =========================

ERR_LB_UE_COUNT (0x128)
^^^^^^^^^^^^^^^^^^^^^^^

====  =====  ======  ======  ==================
Bits  Field  Access  Reset   Description
====  =====  ======  ======  ==================
15:0  COUNT  RO      0x0000  Events, saturating
====  =====  ======  ======  ==================

ERR_LB_UE_FIRST (0x12C)
^^^^^^^^^^^^^^^^^^^^^^^

====  ========  ======  =====  =========================
Bits  Field     Access  Reset  Description
====  ========  ======  =====  =========================
4:0   TRK       RO      0x00   Tracker and slot
30    OVERFLOW  RO      0      More events followed
31    VALID     RO      0      The record holds an event
====  ========  ======  =====  =========================

ERR_POISON_COUNT (0x130)
^^^^^^^^^^^^^^^^^^^^^^^^

====  =====  ======  ======  ==================
Bits  Field  Access  Reset   Description
====  =====  ======  ======  ==================
15:0  COUNT  RO      0x0000  Events, saturating
====  =====  ======  ======  ==================

ERR_POISON_FIRST (0x134)
^^^^^^^^^^^^^^^^^^^^^^^^

====  ========  ======  =====  =========================
Bits  Field     Access  Reset  Description
====  ========  ======  =====  =========================
4:0   TRK       RO      0x00   Tracker of the read
30    OVERFLOW  RO      0      More events followed
31    VALID     RO      0      The record holds an event
====  ========  ======  =====  =========================

ERR_LB_CE_COUNT (0x140)
^^^^^^^^^^^^^^^^^^^^^^^

====  =====  ======  ======  ==================
Bits  Field  Access  Reset   Description
====  =====  ======  ======  ==================
15:0  COUNT  RO      0x0000  Events, saturating
====  =====  ======  ======  ==================

ERR_LB_CE_FIRST (0x144)
^^^^^^^^^^^^^^^^^^^^^^^

====  ========  ======  =====  =========================
Bits  Field     Access  Reset  Description
====  ========  ======  =====  =========================
4:0   TRK       RO      0x00   Tracker and slot
30    OVERFLOW  RO      0      More events followed
31    VALID     RO      0      The record holds an event
====  ========  ======  =====  =========================

ERR_FENCE_COUNT (0x148)
^^^^^^^^^^^^^^^^^^^^^^^

====  =====  ======  ======  ==================
Bits  Field  Access  Reset   Description
====  =====  ======  ======  ==================
15:0  COUNT  RO      0x0000  Events, saturating
====  =====  ======  ======  ==================

ERR_FENCE_FIRST (0x14C)
^^^^^^^^^^^^^^^^^^^^^^^

====  ========  ======  =====  ======================================================================
Bits  Field     Access  Reset  Description
====  ========  ======  =====  ======================================================================
2:0   CLUSTER   RO      0x0    Fenced cluster
6:4   CAUSE     RO      0x0    0 snoop answer, 1 tracker wait, 2 link credit, 3 register, 4 peer slice
30    OVERFLOW  RO      0      More events followed
31    VALID     RO      0      The record holds an event
====  ========  ======  =====  ======================================================================

ERR_FENCE_LINE (0x150)
^^^^^^^^^^^^^^^^^^^^^^

====  =====  ======  =========  ================================================
Bits  Field  Access  Reset      Description
====  =====  ======  =========  ================================================
25:0  LINE   RO      0x0000000  Line of the overdue wait, 0 for a register fence
====  =====  ======  =========  ================================================

ERR_LOST_COUNT (0x154)
^^^^^^^^^^^^^^^^^^^^^^

====  =====  ======  ======  ==================
Bits  Field  Access  Reset   Description
====  =====  ======  ======  ==================
15:0  COUNT  RO      0x0000  Events, saturating
====  =====  ======  ======  ==================

ERR_LOST_FIRST (0x158)
^^^^^^^^^^^^^^^^^^^^^^

====  ========  ======  =========  =========================
Bits  Field     Access  Reset      Description
====  ========  ======  =========  =========================
25:0  LINE      RO      0x0000000  Line written poisoned
30    OVERFLOW  RO      0          More events followed
31    VALID     RO      0          The record holds an event
====  ========  ======  =========  =========================

Error injection
~~~~~~~~~~~~~~~

Injection flips one or two bits of a stored word at its next write, so the error is found by the next read
of that word as if an upset had hit it. Software writes the target and bit registers, then sets the arm
bit in INJ_CTRL. The filter flips the chosen way's 32-bit word (entry and check bits) at the next write of
the chosen set, or of any set when ANY_SET is 1, by the rules under `Filter error injection`_. The line
buffer flips the chosen beat of the chosen slot at its next write.

The arm bit reads 1 until the flip has been written and then falls by itself. Setting it again in the cycle
it falls arms a new injection. The target and bit registers must not change while their arm bit is set.
In the filter, one bit gives a correctable error and two different bits give an uncorrectable one. In the
line buffer the outcome depends on the halves of the beat that the bits fall in, as given under `Poison`_.
INJ_LB_BITS values from 144 to 255 are reserved.

INJ_FILT_TARGET (0x180)
^^^^^^^^^^^^^^^^^^^^^^^

=====  =======  ======  =====  ======================================
Bits   Field    Access  Reset  Description
=====  =======  ======  =====  ======================================
11:0   SET      RW      0x000  Set whose next write is flipped
14:12  WAY      RW      0x0    Way whose stored word is flipped
16     ANY_SET  RW      0      The next write of any set, SET ignored
=====  =======  ======  =====  ======================================

INJ_FILT_BITS (0x184)
^^^^^^^^^^^^^^^^^^^^^

====  =====  ======  =====  ===================================
Bits  Field  Access  Reset  Description
====  =====  ======  =====  ===================================
4:0   BIT0   RW      0x00   Bit of the 32-bit stored word
12:8  BIT1   RW      0x00   Second bit, flipped when TWO is set
16    TWO    RW      0      Flip BIT1 as well
====  =====  ======  =====  ===================================

INJ_LB_TARGET (0x188)
^^^^^^^^^^^^^^^^^^^^^

====  =====  ======  =====  ================
Bits  Field  Access  Reset  Description
====  =====  ======  =====  ================
4:0   TRK    RW      0x00   Slot
9:8   BEAT   RW      0x0    Beat of the slot
====  =====  ======  =====  ================

INJ_LB_BITS (0x18C)
^^^^^^^^^^^^^^^^^^^

====  =====  ======  =====  ======================================================
Bits  Field  Access  Reset  Description
====  =====  ======  =====  ======================================================
7:0   BIT0   RW      0x00   Bit of the stored beat, 0-127 data, 128-143 check bits
15:8  BIT1   RW      0x00   Second bit, flipped when TWO is set
16    TWO    RW      0      Flip BIT1 as well
====  =====  ======  =====  ======================================================

INJ_CTRL (0x190)
^^^^^^^^^^^^^^^^

====  ========  ======  =====  ===================================================
Bits  Field     Access  Reset  Description
====  ========  ======  =====  ===================================================
0     FILT_ARM  W1S     0      Armed for the filter until the flip is written
1     LB_ARM    W1S     0      Armed for the line buffer until the flip is written
====  ========  ======  =====  ===================================================

Event counters
~~~~~~~~~~~~~~

We provide eight counters of 48 bits. Each counter counts one event, chosen by the EVENT field of its
CNTn_SEL register, and for an agent event only the agents whose AGENTS bit is set. Cluster c is agent c and
I/O port p is agent N + p. At the highest rate of any event (ten a cycle) a counter wraps after about five
days at 64 MHz.

Counting follows these rules:

- An event of cycle n is added when, in cycle n, the counter's EVENT selects it, its ENABLE bit is 1 and
  FREEZE is 0.
- A write to CNT_CTRL, CNTn_SEL or CNT_CLEAR applies to the events of its own access cycle and later. After
  a clear the counter holds exactly the events from the clear's access cycle on, and its CNT_OVERFLOW bit
  is set only by a wrap of those events.
- A read whose setup phase is in cycle n+4 or later includes the events of cycle n. FREEZE therefore gives
  stable values to reads whose setup phase is at least three cycles after the access phase of its write.
- A counter that passes 2^48 - 1 wraps to the remainder and sets its CNT_OVERFLOW bit. When the wrap comes
  from the events of cycle n, a write that clears the bit with its access phase in cycle n+3 or earlier
  leaves it set, and a read whose setup phase is in cycle n+4 or later sees it.

The two halves are read in order, CNTn_LO first. The setup phase of a CNTn_LO read copies bits 47:32 of
that counter into a holding register, and CNTn_HI returns the copy. The two words therefore belong to the
same cycle, whatever the counter does in between. CNTn_HI read without a CNTn_LO read before it returns the
copy of the last one (0 after reset).

Agent events count one for each agent in the event, and the other events count one for each occurrence,
at most two a cycle. An event is taken from the interface where the home decides it, so the table also says
where it is seen at the ports.

====  ====================  =====  ===========================================================================
Code  Event                 Agent  Counted when
====  ====================  =====  ===========================================================================
0     CYCLES                no     Every cycle
1     REQ_READ_SHARED       yes    A ReadShared is allocated a tracker. A retried request counts when its
                                   re-send is allocated
2     REQ_READ_UNIQUE       yes    A ReadUnique is allocated a tracker
3     REQ_CLEAN_UNIQUE      yes    A CleanUnique is allocated a tracker
4     REQ_WRITE_BACK        yes    A WriteBack is allocated a tracker
5     REQ_EVICT             yes    An Evict is allocated a tracker
6     REQ_ATOMIC            yes    An Atomic is allocated a tracker
7     REQ_IO_READ           yes    A line of an I/O read burst is allocated a tracker. Bursts answered
                                   SLVERR without reaching the home do not count
8     REQ_IO_WRITE          yes    A line of an I/O write burst is allocated a tracker, same rule
9     RETRY                 yes    The router takes a RetryAck for the cluster. It leaves on RSP down
10    CREDIT_GRANT          yes    The router takes a PCrdGrant for the cluster. It leaves on RSP down
11    SNP_INV               yes    A SnpInv is issued, one for each target cluster
12    SNP_UNIQUE            yes    A SnpUnique is issued, one for each target cluster
13    SNP_SHARED            yes    A SnpShared is issued, one for each target cluster
14    SNP_FWD_SHARED        yes    A SnpFwdShared is issued to the owner
15    SNP_FWD_UNIQUE        yes    A SnpFwdUnique is issued to the owner
16    BACK_INVALIDATE       no     A victim transaction opens for a filter eviction
17    FORWARD               no     Beat 3 of a FwdData is written into its tracker's slot
18    MEM_READ              no     A memory read is issued. Each is one AR burst on the memory port
19    MEM_WRITE             no     A memory write is accepted by the memory interface. Each is one AW burst
20    FILT_CE               no     A correctable filter error is found by a lookup or the scrubber
21    FILT_UE               no     An uncorrectable filter error is found by a lookup or the scrubber
22    PLRU_ERR              no     A PLRU parity error is found by a lookup or the scrubber
23    SCRUB_ROW             no     The scrubber has read one row in every bank, 1,024 to a pass
24    BROADCAST             no     A broadcast recovery starts
25    POISON_BEAT           yes    A DAT down beat with poison 1 leaves on a cluster link, or an R beat with
                                   RRESP SLVERR is taken on an I/O port, including the answers to bursts the
                                   bridge does not serve
26    MEM_POISON            no     A memory read beat comes with RUSER[0] 1 or with RRESP SLVERR or DECERR.
                                   Write responses are not counted
27    LB_CE                 no     A correctable line buffer error is found
28    LB_UE                 no     An uncorrectable line buffer error is found
29    FENCE                 yes    The cluster is fenced
30    LOST                  no     A line is written poisoned because its holder was fenced
31    RECLAIM               no     The sweep opens a reclaim of a line a fenced cluster held in U
====  ====================  =====  ===========================================================================

Snoops, RetryAck and PCrdGrant issued while their cluster is fenced are not counted, because they never
leave on its link. One issued before the fence is counted even when the fence then discards it from the
cluster's queue, so for a fenced cluster these counts can exceed the flits its link carried. Counted snoops
that leave go out on the target link in issue order.

CNT_CTRL (0x200)
^^^^^^^^^^^^^^^^

====  ======  ======  =====  =================
Bits  Field   Access  Reset  Description
====  ======  ======  =====  =================
7:0   ENABLE  RW      0x00   Counter n counts
8     FREEZE  RW      0      No counter counts
====  ======  ======  =====  =================

CNT_CLEAR (0x204)
^^^^^^^^^^^^^^^^^

====  =======  ======  =====  =====================================
Bits  Field    Access  Reset  Description
====  =======  ======  =====  =====================================
7:0   COUNTER  WO      0x00   Clears counter n and its overflow bit
====  =======  ======  =====  =====================================

CNT_OVERFLOW (0x208)
^^^^^^^^^^^^^^^^^^^^

====  =======  ======  =====  =================
Bits  Field    Access  Reset  Description
====  =======  ======  =====  =================
7:0   COUNTER  W1C     0x00   Counter n wrapped
====  =======  ======  =====  =================

CNTn_SEL (0x220 + 4n)
^^^^^^^^^^^^^^^^^^^^^

=====  ======  ======  =====  =================================
Bits   Field   Access  Reset  Description
=====  ======  ======  =====  =================================
4:0    EVENT   RW      0x00   Event code
25:16  AGENTS  RW      0x3FF  Agents counted, bit a for agent a
=====  ======  ======  =====  =================================

CNTn_LO (0x240 + 8n)
^^^^^^^^^^^^^^^^^^^^

====  =====  ======  ==========  ======================
Bits  Field  Access  Reset       Description
====  =====  ======  ==========  ======================
31:0  COUNT  RO      0x00000000  Bits 31:0 of the count
====  =====  ======  ==========  ======================

CNTn_HI (0x244 + 8n)
^^^^^^^^^^^^^^^^^^^^

====  =====  ======  ======  ===========================================================
Bits  Field  Access  Reset   Description
====  =====  ======  ======  ===========================================================
15:0  COUNT  RO      0x0000  Bits 47:32 of the count as held by the last read of CNTn_LO
====  =====  ======  ======  ===========================================================

Interrupt outputs
~~~~~~~~~~~~~~~~~

Each output is an active-high level, registered from its IRQ_STATUS bit and the matching IRQ_ENABLE bit, so
it follows a change of either bit one cycle later.

=============  =========  ==========================================================
Output         Reset      Asserted while
=============  =========  ==========================================================
``irq_ce``     0          IRQ_STATUS.CE and IRQ_ENABLE.CE are both set
``irq_ue``     0          IRQ_STATUS.UE and IRQ_ENABLE.UE are both set
``irq_fence``  0          IRQ_STATUS.FENCE and IRQ_ENABLE.FENCE are both set
=============  =========  ==========================================================
