The registers are 32 bits wide and sit at word-aligned offsets of the 12-bit
APB address. Every access completes in its first access cycle (``pready`` is
high whenever the block is out of reset). An access to an offset that is not
listed here, or to an offset that is not a multiple of four, reads as zero and
is answered with ``pslverr``. Bits that a table does not list read as zero and
ignore writes. A write to a read-only register is ignored and answered
without an error, and a write-only register reads as zero. The C header
``sw/mdn_regs.h`` holds the offsets and field masks under the same names with
the prefix ``MDN_``.

The configuration registers (``CAPACITY`` up to ``GC_START``, and ``WL_RATIO``) can be
written only while ``CTRL.ENABLE`` is 0. A write to one of them while
``CTRL.ENABLE`` is 1 is ignored and answered with ``pslverr``. ``CTRL``,
``COMMAND``, ``INT_STATUS``, ``INT_ENABLE``, ``ERR_LOG_POP``, the ``DIE_*``
registers and ``REBUILD_CHECKPOINT`` can be written at any time, except for the
table commands that ``COMMAND`` refuses while the block is enabled (see
below). The units see ``enable`` as
``CTRL.ENABLE`` and ``STATUS.TABLE_READY`` together, so the command port stays
closed until the superblock table has been initialized or loaded.

Access types: RO read-only, RW read and write, WO write-only, RW1C read, and
write 1 to clear.

Identification and geometry
~~~~~~~~~~~~~~~~~~~~~~~~~~~

====== =========== ====== ============== ========= ========================================
Offset Register    Access Reset          Bits      Meaning
====== =========== ====== ============== ========= ========================================
0x000  ID          RO     0x4D44_4E46    31:0      Block identifier ("MDNF")
0x004  GEOMETRY    RO     build          7:0       Channels
                                         15:8      Dies (ways) per channel
                                         23:16     Parity group width
                                         31:24     log2 of the map-cache lines
0x008  GEOMETRY2   RO     build          15:0      Blocks per die (superblocks)
                                         31:16     Pages per block
====== =========== ====== ============== ========= ========================================

The geometry registers read the constants of the build. The default build
reads 0x0910_0810 and 0x0400_1000.

Control and status
~~~~~~~~~~~~~~~~~~

====== =========== ====== ===== ===== ============= ==============================================
Offset Register    Access Reset Bits  Field         Meaning
====== =========== ====== ===== ===== ============= ==============================================
0x010  CTRL        RW     0     0     ENABLE        Opens the command port once the table is ready
                                1     QUIESCE       Stops host intake and drains the block
0x014  STATUS      RO     0     0     ENABLED       ``CTRL.ENABLE`` and ``TABLE_READY``
                                1     TABLE_READY   The table has been initialized or loaded
                                2     TABLE_BUSY    A table command is running
                                3     CLEAN_BUSY    A map-cache clean is running
                                4     IDLE          No work is in flight in the block
                                5     PAD_READY     The pad handle has been zeroed
                                6     CREDIT_WAIT   Host writes wait for credits
                                7     SB_WAIT       The host stream waits for a free superblock
                                8     CREDIT_HELD   ``CREDIT_WAIT`` held since the last read
                                9     SB_HELD       ``SB_WAIT`` held since the last read
                                10    GC_NO_SPACE   GC wants a victim and none gains space
0x018  COMMAND     WO     \-    0     TABLE_INIT    Writing 1 initializes the superblock table
                                1     TABLE_LOAD    Writing 1 loads the table image from DRAM
                                2     TABLE_SAVE    Writing 1 saves the table image to DRAM
                                3     MAP_CLEAN     Writing 1 writes back every dirty map line
====== =========== ====== ===== ===== ============= ==============================================

``CREDIT_WAIT`` is set while a host write unit is held at the allocator
because the free count is at or below ``GC_THRESHOLD`` and no credit is left.
``SB_WAIT`` is set while the host stream has units to place and needs a new
superblock, but cannot start to open one because the free count is 2 or less,
so the free superblocks are kept for GC. Both can be set at once. Each shows the state of the cycle before the
read. ``GC_NO_SPACE`` also shows the cycle before the read, and the interface
guide (Garbage collection) gives when GC sets and clears it. ``CREDIT_HELD`` and ``SB_HELD`` read 1 only if their wait was set in
every cycle since the previous read of ``STATUS``, up to and including the
read itself, so a series of reads tells whether a wait was ever broken
between them. The first read after a reset returns 0 in both.

``STATUS`` reads 0 after reset, and ``IDLE`` rises at the 19th rising edge
of ``clk_i`` after ``rst_ni`` rises, in every build. The relocation engine
holds it low while it fills its free list of 16 contexts at one a cycle.
The fill starts three cycles after ``rst_ni`` rises, two for the reset
synchronizer and one for the list to leave reset.

A table command is ignored while ``STATUS.TABLE_BUSY`` is set, and
``MAP_CLEAN`` is ignored while ``STATUS.CLEAN_BUSY`` is set. A write with
``TABLE_INIT`` or ``TABLE_LOAD`` set while ``STATUS.ENABLED`` is set is
answered with ``pslverr`` and starts no table command, because the block is
running on its table. A ``MAP_CLEAN`` in the same write still runs. When a write sets
more than one table bit, only the lowest one runs. ``TABLE_INIT`` and
``TABLE_LOAD`` clear ``TABLE_READY`` when they start, and set it again when
they finish without an error. A load fails on an image or L2P table read
error or on a record mark that fails four times (see the interface guide,
Reset). The end of each table command sets
``INT_STATUS.TABLE_DONE``, and the end of a clean sets
``INT_STATUS.CLEAN_DONE``.

``MAP_CLEAN`` runs the map cache's write-back pass, which GC also runs
before each erase. When a pass for GC is already running or waits to start,
the clean starts with the next one. ``CLEAN_BUSY`` is set from the write
until the clean's own pass has ended. A pass that runs only for GC leaves it
clear. The pass starts once every map update granted before the write has
reached its line, and writes every line that was dirty when it started,
with its entries of then or newer ones, also while map traffic goes on. It
writes no line while one of its entries names a page whose program has not
completed, so under write traffic ``CLEAN_BUSY`` can stay set for a program
time longer.

Configuration
~~~~~~~~~~~~~

====== ==================== ====== ===== ====== =============================================
Offset Register             Access Reset Bits   Meaning
====== ==================== ====== ===== ====== =============================================
0x020  CAPACITY             RW     0     31:0   LBAs the host may address
0x028  L2P_BASE_LO          RW     0     31:0   DRAM byte address of the L2P table, bits 31:0
0x02C  L2P_BASE_HI          RW     0     7:0    The same, bits 39:32
0x030  RECORD_BASE_LO       RW     0     31:0   DRAM address of the superblock records
0x034  RECORD_BASE_HI       RW     0     7:0    The same, bits 39:32
0x038  STAGING_BASE_LO      RW     0     31:0   DRAM address of the summary staging areas
0x03C  STAGING_BASE_HI      RW     0     7:0    The same, bits 39:32
0x040  TABLE_BASE_LO        RW     0     31:0   DRAM address of the superblock table image
0x044  TABLE_BASE_HI        RW     0     7:0    The same, bits 39:32
0x048  BUFFER_BASE_LO       RW     0     31:0   Buffer byte address of handle 0
0x04C  BUFFER_BASE_HI       RW     0     7:0    The same, bits 39:32
0x050  PARITY_HANDLE        RW     0     19:0   First of the 20 parity handles
0x054  PAD_HANDLE           RW     0     19:0   Handle of the zero page used for padding
0x058  SUMMARY_HANDLE       RW     0     19:0   First of the 16 summary handles
0x05C  GC_HANDLE            RW     0     19:0   First GC handle
0x060  GC_HANDLE_COUNT      RW     0     19:0   Number of GC handles (16 to 128, at least
                                                8 * (W - 1) + 8 for full GC stripes)
0x064  RECON_HANDLE         RW     0     19:0   First of the 128 reconstruction handles
0x068  PAD_IDLE             RW     1024  15:0   Cycles a partly filled host page waits before
                                                it is padded
0x06C  READ_BURST           RW     8     7:0    Reads and parity programs a die serves
                                                before a waiting program or erase
0x070  FAIL_THRESHOLD       RW     4     7:0    Consecutive failures that declare a die failed
0x074  GC_THRESHOLD         RW     4     12:0   Free superblocks at which host writes start
                                                to spend credits, 0 to ``GC_START``
0x078  WL_THRESHOLD         RW     1000  13:0   Erase-count spread that starts wear leveling
0x07C  GC_START             RW     8     12:0   Free superblocks at which GC picks victims,
                                                2 to the superblock count less 4
0x08C  WL_RATIO             RW     4     7:0    Normal victims between two wear-leveling
                                                victims
====== ==================== ====== ===== ====== =============================================

Read-only status
~~~~~~~~~~~~~~~~

====== =========== ====== ===== ===== ==========================================
Offset Register    Access Reset Bits  Meaning
====== =========== ====== ===== ===== ==========================================
0x080  FREE_COUNT  RO     0     12:0  Superblocks in the free state
====== =========== ====== ===== ===== ==========================================

Interrupts
~~~~~~~~~~

====== =========== ====== ===== ===== ============== ==========================================
Offset Register    Access Reset Bits  Field          Set by
====== =========== ====== ===== ===== ============== ==========================================
0x084  INT_STATUS  RW1C   0     0     ERROR_LOGGED   An entry entering the error log
                                1     DIE_FAILED     The failure threshold declaring a die
                                                     failed (``DIE_COMMAND`` does not set it)
                                2     TABLE_DONE     The end of a table command
                                3     CLEAN_DONE     The end of a map-cache clean
                                4     LOG_OVERFLOW   An entry dropped because the log was full
                                5     REBUILD_DONE   The end of a die's rebuild
                                6     SECOND_FAILURE A failed die entering the rebuild queue
                                                     while another die is rebuilt or queued
                                7     GC_NO_SPACE    A rise of ``STATUS.GC_NO_SPACE``
0x088  INT_ENABLE  RW     0     7:0   (as above)     Enables the matching status bit
====== =========== ====== ===== ===== ============== ==========================================

The interrupt output is a level, high while any bit is set in both
``INT_STATUS`` and ``INT_ENABLE``. A cause that arrives in the same cycle as a
write that clears its bit leaves the bit set.

Error log registers
~~~~~~~~~~~~~~~~~~~

====== ============== ====== ===== ====== ===========================================
Offset Register       Access Reset Bits   Meaning
====== ============== ====== ===== ====== ===========================================
0x090  ERR_LOG_HEAD   RO     0     31     VALID, the log holds at least one entry
                                   11:8   Source of the oldest entry
                                   4:0    Code of the oldest entry
0x094  ERR_LOG_INFO   RO     0     31:0   Information word of the oldest entry
0x098  ERR_LOG_POP    WO     \-    31:0   Any write drops the oldest entry
0x09C  ERR_LOG_COUNT  RO     0     7:0    Entries in the log (0 to 16)
                                   31:16  Entries dropped because the log was full
====== ============== ====== ===== ====== ===========================================

The log holds 16 entries. The units offer entries on their own error ports,
and the block takes one entry a cycle, choosing round-robin among the ports
with an entry, starting from the port after the last one taken. An entry that
arrives while the log holds 16 entries is dropped, counted in
``ERR_LOG_COUNT[31:16]`` (which stops at 0xFFFF) and sets
``INT_STATUS.LOG_OVERFLOW``. ``ERR_LOG_HEAD`` and ``ERR_LOG_INFO`` read zero
while the log is empty, and ``ERR_LOG_POP`` does nothing then. Sources and
codes are listed in `Error log`_.

Dies
~~~~

====== ============ ====== ===== ====== ==================== ====================================
Offset Register     Access Reset Bits   Field                Meaning
====== ============ ====== ===== ====== ==================== ====================================
0x0A0  DIE_SELECT   RW     0     7:0                         Die that DIE_STATUS and DIE_COMMAND
                                                             act on
0x0A4  DIE_STATUS   RO     0     0      FAILED               The die has been declared failed
                                 1      EXCLUDED             New superblocks leave the die out
                                 15:8   FAIL_COUNT           Consecutive failures of the die
0x0A8  DIE_COMMAND  WO     \-    0      DECLARE_FAILED       Writing 1 declares the die failed
                                 1      CLEAR_EXCLUSION      Writing 1 lets new superblocks use
                                                             the die again
====== ============ ====== ===== ====== ==================== ====================================

``DIE_STATUS`` reads zero when ``DIE_SELECT`` names a die that the build does
not have.

Rebuild
~~~~~~~

====== ================== ====== ===== ====== ============ ==========================================
Offset Register           Access Reset Bits   Field        Meaning
====== ================== ====== ===== ====== ============ ==========================================
0x0B0  REBUILD_STATUS     RO     0     0      BUSY         A die is being rebuilt
                                       15:8   DIE          Die being rebuilt, or the last one
                                       18:16  QUEUED       Failed dies waiting in the queue (0 to 4)
                                       31:24  DONE_COUNT   Dies rebuilt since reset, wrapping
0x0B4  REBUILD_CHECKPOINT RW     0     12:0                First superblock whose rebuild job has not
                                                           finished (see below)
0x0B8  REBUILD_PROGRESS   RO     0     12:0                Superblock the walk is at
====== ================== ====== ===== ====== ============ ==========================================

``REBUILD_CHECKPOINT`` reads the rebuild unit's checkpoint. While
``REBUILD_STATUS.BUSY`` is 0 a write sets the superblock at which the next
rebuild starts its walk. A write while ``BUSY`` is 1 is ignored, and the
register is answered without an error either way. The checkpoint returns to
zero when a die's rebuild ends, so the next die starts from superblock 0.
To resume a rebuild after a reset, declare the die failed again and write
the saved checkpoint before you set ``CTRL.ENABLE``. Read the checkpoint
before the ``MAP_CLEAN`` and ``TABLE_SAVE`` that go with it. In this order
the checkpoint also holds for a reset without quiesce (see Reset). ``REBUILD_PROGRESS``
reads the number of superblocks once a walk has passed the last one.

Event counters
~~~~~~~~~~~~~~

====== =============== ====== ===== =============================================
Offset Register        Access Reset Counts
====== =============== ====== ===== =============================================
0x0C0  HOST_COMMANDS   RO     0     Commands taken at the host command port,
                                    rejected ones included
0x0C4  MAP_LOOKUPS     RO     0     Map-cache lookups
0x0C8  MAP_MISSES      RO     0     Map-cache misses
0x0CC  NAND_READS      RO     0     NAND reads issued
0x0D0  NAND_PROGRAMS   RO     0     NAND programs issued
0x0D4  NAND_ERASES     RO     0     NAND erases issued
0x0D8  STRIPES_CLOSED  RO     0     Parity programs issued by the allocator, one
                                    per stripe, also those that later fail or
                                    whose die has failed
0x0DC  PAD_PAGES       RO     0     Data pages filled out with pad units (pages
                                    of pad units alone are not counted)
====== =============== ====== ===== =============================================

Each counter is 32 bits wide, counts at most one event a cycle and wraps
from 0xFFFF_FFFF to zero. Reset clears the counters.
