Registers
---------

The register block is an APB4 slave with a 12-bit byte address and 32-bit data. We decode the word address
(``paddr[11:2]``) and ignore ``paddr[1:0]`` and ``pprot``. Every transfer completes without wait states.
PREADY is low while reset is asserted and in the first cycle after it, so a transfer whose setup phase falls
in the first cycle after reset completes in its access phase as usual. Writes take effect per byte where
PSTRB is set.

An access to an address that is not in the register summary, including the reserved ranges, completes with
PSLVERR. Such a read returns 0 and such a write changes nothing. A write to a read-only register is ignored
and completes without an error. Bits that no field table lists read as 0 and ignore writes.

======  ===========================================================================
Access  Behavior
======  ===========================================================================
RO      Read only.
RW      Read and write.
W1C     Reads the status. Writing 1 clears a bit and writing 0 leaves it unchanged.
WO      Reads 0. Writing 1 to a bit starts its action.
======  ===========================================================================

Register summary
~~~~~~~~~~~~~~~~

=======  ==================  ======  ================================================  ==============================
Offset   Register            Access  Reset                                             Description
=======  ==================  ======  ================================================  ==============================
0x000    ID                  RO      0x45484E00                                        Block identifier
0x004    VERSION             RO      0x00000100                                        Register map version
0x008    BUILD               RO      0x00200208 (payload), 0x00200604 (data handling)  Build parameters
0x010    CTRL                RW      0x00000000                                        Control
0x014    STATUS              RO      0x00000000                                        Status
0x020    IRQ_STATUS          W1C     0x00000000                                        Interrupt status
0x024    IRQ_ENABLE          RW      0x00000000                                        Interrupt enable
0x100    ERR_CLEAR           WO      0x00000000                                        Error record clear
0x110    ERR_FILT_CE_COUNT   RO      0x00000000                                        Correctable filter errors
0x114    ERR_FILT_CE_FIRST   RO      0x00000000                                        First correctable filter error
0x118    ERR_FILT_UE_COUNT   RO      0x00000000                                        Uncorrectable filter errors
0x11C    ERR_FILT_UE_FIRST   RO      0x00000000                                        First uncorrectable filter error
0x120    ERR_PLRU_COUNT      RO      0x00000000                                        PLRU parity errors
0x124    ERR_PLRU_FIRST      RO      0x00000000                                        First PLRU parity error
0x128    ERR_LB_UE_COUNT     RO      0x00000000                                        Line buffer errors
0x12C    ERR_LB_UE_FIRST     RO      0x00000000                                        First line buffer error
0x130    ERR_POISON_COUNT    RO      0x00000000                                        Poisoned memory reads
0x134    ERR_POISON_FIRST    RO      0x00000000                                        First poisoned memory read
=======  ==================  ======  ================================================  ==============================

The following ranges are kept free for blocks that are not built yet. Until then they behave as unmapped
addresses.

=============  =============================================================
Range          Reserved for
=============  =============================================================
0x040-0x05F    Agent timeout and scrub interval
0x060-0x07F    Clearing of filter ERR ways
0x080-0x0FF    Fencing and re-admission of clusters
0x140-0x17F    Further error records
0x180-0x1FF    Error injection
0x200-0x3FF    Event counters
=============  =============================================================

ID (0x000)
~~~~~~~~~~

=====  ========  ======  ==========  ================================
Bits   Field     Access  Reset       Description
=====  ========  ======  ==========  ================================
31:0   ID        RO      0x45484E00  The characters "EHN" and a zero
=====  ========  ======  ==========  ================================

VERSION (0x004)
~~~~~~~~~~~~~~~

=====  ========  ======  ==========  ===================================================
Bits   Field     Access  Reset       Description
=====  ========  ======  ==========  ===================================================
7:0    MINOR     RO      0x00        Raised when registers or fields are added
15:8   MAJOR     RO      0x01        Raised when a register or field changes its meaning
=====  ========  ======  ==========  ===================================================

BUILD (0x008)
~~~~~~~~~~~~~

=====  ========  ======  ==============================  ======================
Bits   Field     Access  Reset                           Description
=====  ========  ======  ==============================  ======================
7:0    CLUSTERS  RO      8 (payload), 4 (data handling)  Coherent clusters
15:8   IO_PORTS  RO      2 (payload), 6 (data handling)  AXI4 I/O ports
23:16  TRACKERS  RO      32                              Transaction trackers
=====  ========  ======  ==============================  ======================

CTRL (0x010)
~~~~~~~~~~~~

=====  ========  ======  ==========  ===============================================
Bits   Field     Access  Reset       Description
=====  ========  ======  ==========  ===============================================
31:0   SPARE     RW      0x00000000  Stored, with no effect on the home node yet
=====  ========  ======  ==========  ===============================================

STATUS (0x014)
~~~~~~~~~~~~~~

=====  =========  ======  ==========  =================================================
Bits   Field      Access  Reset       Description
=====  =========  ======  ==========  =================================================
0      INIT_DONE  RO      0           Filter initialization is over, the ports accept
=====  =========  ======  ==========  =================================================

IRQ_STATUS (0x020)
~~~~~~~~~~~~~~~~~~

=====  ========  ======  ==========  ==========================================================
Bits   Field     Access  Reset       Description
=====  ========  ======  ==========  ==========================================================
0      CE        W1C     0           A correctable filter error or a PLRU parity error
1      UE        W1C     0           An uncorrectable filter or line buffer error, or poison
2      FENCE     W1C     0           A cluster was fenced. Never set in this release
=====  ========  ======  ==========  ==========================================================

IRQ_ENABLE (0x024)
~~~~~~~~~~~~~~~~~~

=====  ========  ======  ==========  ====================
Bits   Field     Access  Reset       Description
=====  ========  ======  ==========  ====================
0      CE        RW      0           Enables ``irq_ce``
1      UE        RW      0           Enables ``irq_ue``
2      FENCE     RW      0           Enables ``irq_fence``
=====  ========  ======  ==========  ====================

ERR_CLEAR (0x100)
~~~~~~~~~~~~~~~~~

=====  ========  ======  ==========  ================================
Bits   Field     Access  Reset       Description
=====  ========  ======  ==========  ================================
0      FILT_CE   WO      0           Clears the FILT_CE record
1      FILT_UE   WO      0           Clears the FILT_UE record
2      PLRU      WO      0           Clears the PLRU record
3      LB_UE     WO      0           Clears the LB_UE record
4      POISON    WO      0           Clears the POISON record
=====  ========  ======  ==========  ================================

Error records
~~~~~~~~~~~~~

The error manager keeps one record for each kind of error. A record is a COUNT register and a FIRST
register, and a bit of ERR_CLEAR clears both.

==========  =================================================  ===========  ==========
Record      Event                                              FIRST holds  IRQ_STATUS
==========  =================================================  ===========  ==========
FILT_CE     Correctable filter error, corrected in place       SET, WAY     CE
FILT_UE     Uncorrectable filter error, way written as ERR     SET, WAY     UE
PLRU        PLRU parity error, the set's PLRU bits reset       SET          CE
LB_UE       Uncorrectable line buffer error, beat poisoned     TRK          UE
POISON      Poisoned beat or error response from memory        TRK          UE
==========  =================================================  ===========  ==========

The rules for a record are:

- COUNT counts the events since the record was last cleared and stays at 0xFFFF once it gets there.
- FIRST takes the set, way or tracker of the first event after a clear and keeps it until the next clear.
- OVERFLOW is set when a further event of the kind arrives while VALID is set.
- An event that arrives in the cycle its record is cleared starts the new record, with COUNT 1.
- An event sets its IRQ_STATUS bit. If a write clears that bit in the same cycle, the bit stays set.

An event reported on the error interface in cycle n reaches its record and IRQ_STATUS in cycle n+2, so a
read whose setup phase is in cycle n+2 or later sees it. The interrupt outputs follow in cycle n+3.

ERR_FILT_CE_COUNT (0x110)
~~~~~~~~~~~~~~~~~~~~~~~~~

=====  ========  ======  ==========  =========================
Bits   Field     Access  Reset       Description
=====  ========  ======  ==========  =========================
15:0   COUNT     RO      0x0000      Events, saturating
=====  ========  ======  ==========  =========================

ERR_FILT_CE_FIRST (0x114)
~~~~~~~~~~~~~~~~~~~~~~~~~

=====  ========  ======  ==========  =========================
Bits   Field     Access  Reset       Description
=====  ========  ======  ==========  =========================
11:0   SET       RO      0x000       Filter set
14:12  WAY       RO      0           Filter way
30     OVERFLOW  RO      0           More events followed
31     VALID     RO      0           The record holds an event
=====  ========  ======  ==========  =========================

ERR_FILT_UE_COUNT (0x118)
~~~~~~~~~~~~~~~~~~~~~~~~~

=====  ========  ======  ==========  =========================
Bits   Field     Access  Reset       Description
=====  ========  ======  ==========  =========================
15:0   COUNT     RO      0x0000      Events, saturating
=====  ========  ======  ==========  =========================

ERR_FILT_UE_FIRST (0x11C)
~~~~~~~~~~~~~~~~~~~~~~~~~

=====  ========  ======  ==========  =========================
Bits   Field     Access  Reset       Description
=====  ========  ======  ==========  =========================
11:0   SET       RO      0x000       Filter set
14:12  WAY       RO      0           Filter way
30     OVERFLOW  RO      0           More events followed
31     VALID     RO      0           The record holds an event
=====  ========  ======  ==========  =========================

ERR_PLRU_COUNT (0x120)
~~~~~~~~~~~~~~~~~~~~~~

=====  ========  ======  ==========  =========================
Bits   Field     Access  Reset       Description
=====  ========  ======  ==========  =========================
15:0   COUNT     RO      0x0000      Events, saturating
=====  ========  ======  ==========  =========================

ERR_PLRU_FIRST (0x124)
~~~~~~~~~~~~~~~~~~~~~~

=====  ========  ======  ==========  =========================
Bits   Field     Access  Reset       Description
=====  ========  ======  ==========  =========================
11:0   SET       RO      0x000       Filter set
30     OVERFLOW  RO      0           More events followed
31     VALID     RO      0           The record holds an event
=====  ========  ======  ==========  =========================

ERR_LB_UE_COUNT (0x128)
~~~~~~~~~~~~~~~~~~~~~~~

=====  ========  ======  ==========  =========================
Bits   Field     Access  Reset       Description
=====  ========  ======  ==========  =========================
15:0   COUNT     RO      0x0000      Events, saturating
=====  ========  ======  ==========  =========================

ERR_LB_UE_FIRST (0x12C)
~~~~~~~~~~~~~~~~~~~~~~~

=====  ========  ======  ==========  =========================
Bits   Field     Access  Reset       Description
=====  ========  ======  ==========  =========================
4:0    TRK       RO      0x00        Tracker and slot
30     OVERFLOW  RO      0           More events followed
31     VALID     RO      0           The record holds an event
=====  ========  ======  ==========  =========================

ERR_POISON_COUNT (0x130)
~~~~~~~~~~~~~~~~~~~~~~~~

=====  ========  ======  ==========  =========================
Bits   Field     Access  Reset       Description
=====  ========  ======  ==========  =========================
15:0   COUNT     RO      0x0000      Events, saturating
=====  ========  ======  ==========  =========================

ERR_POISON_FIRST (0x134)
~~~~~~~~~~~~~~~~~~~~~~~~

=====  ========  ======  ==========  =========================
Bits   Field     Access  Reset       Description
=====  ========  ======  ==========  =========================
4:0    TRK       RO      0x00        Tracker of the read
30     OVERFLOW  RO      0           More events followed
31     VALID     RO      0           The record holds an event
=====  ========  ======  ==========  =========================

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
