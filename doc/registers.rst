Registers
=========

The slice has one APB4 register port (``s_apb``) with a 12-bit byte address and 32-bit data. Every
transfer completes without wait states: PREADY is high outside reset and a read returns the value the
register held in the setup phase. The two low address bits are ignored, so you access every
register as a whole word. PSTRB is honoured per byte lane, and a lane whose strobe is low keeps its
old value. The few exceptions (a write that clears a counter, MAINT_CMD) are given with their
registers. PPROT is not checked.

A transfer to an address that holds no register in the build is answered with PSLVERR. Such a
write changes nothing and such a read returns zero. Writes to a read-only register are ignored
without an error. The port serves transfers from the first cycle after reset, including while the
tag, state and data arrays are still being initialized.

Register map
------------

==================  ==============  ========  ==============================================
offset              name            access    description
==================  ==============  ========  ==============================================
0x000               ID              RO        Fixed identification word
0x004               VERSION         RO        Register map version
0x008               BUILD0          RO        Ways, set index bits and partitions
0x00C               BUILD1          RO        MSHRs and write-back entries
0x010               STATUS          RO        Initialization status
0x014               IRQ_STATUS      RO, W1C   Interrupt causes
0x018               IRQ_ENABLE      RW        Interrupt enables
0x020               MAINT_CMD       RW        Maintenance command, a write starts it
0x024               MAINT_STATUS    RO, W1C   Maintenance busy and done
0x028               MAINT_BASE_LO   RW        Range base address, bits 31:6
0x02C               MAINT_BASE_HI   RW        Range base address, bits 39:32
0x030               MAINT_LINES     RW        Range length in lines
0x034               MAINT_SETWAY    RW        Set and way of a set-and-way command
0x038               SCRUB_CTRL      RW        Patrol scrubber enable and interval
0x040               ERR_STATUS      RO, W1C   Class and flags of the first logged error
0x044               ERR_ADDR_LO     RO        Address field of the first error, bits 31:0
0x048               ERR_ADDR_HI     RO        Address field of the first error, bits 39:32
0x060 + 4 × k       ERR_COUNTk      RW        Error counts of classes 2k and 2k+1 (k = 0 to 7)
0x080 + 4 × p       GMASKp          RW        Group mask of partition p
0x0C0               FLT_STATUS      RO        Failed-line table entries and overflow
0x0C4               FLT_CLEAR       WO        Clears entries and the overflow
0x0C8               FLT_DROP_LO     RO        First line dropped while full, bits 31:0
0x0CC               FLT_DROP_HI     RO        First line dropped while full, bits 39:32
0x0D0 + 8 × i       FLT_LINEi_LO    RO        Line of entry i, bits 31:0 (i = 0 to 3)
0x0D4 + 8 × i       FLT_LINEi_HI    RO        Line of entry i, bits 39:32
0x100 + 0x10 × p    HITp            RW        Hits of partition p
0x104 + 0x10 × p    MISSp           RW        Misses of partition p
0x108 + 0x10 × p    EVICTp          RW        Evictions of partition p
0x10C + 0x10 × p    WBACKp          RW        Write-backs of partition p
==================  ==============  ========  ==============================================

Partition p runs from 0 to 3 in the large build and from 0 to 1 in the small one, and the
GMASK and counter registers of the partitions that a build lacks are unmapped. Every other
address is unmapped too, in particular 0x01C, 0x03C, 0x04C to 0x05F, 0x090 to 0x0BF,
0x0F0 to 0x0FF and 0x200 to 0xFFF.

ID
--

Offset 0x000, read-only.

======  =====  ============  ========================================
bits    field  reset         description
======  =====  ============  ========================================
31:0    ID     0x414B4753    Identifies the slice ("AKGS" in ASCII)
======  =====  ============  ========================================

VERSION
-------

Offset 0x004, read-only. The minor number grows when registers are added in a compatible way,
and the major number when existing fields change.

======  =====  =====  =================================
bits    field  reset  description
======  =====  =====  =================================
7:0     MINOR  0x03   Minor version
15:8    MAJOR  0x00   Major version
31:16   \-     0      Reserved, reads as zero
======  =====  =====  =================================

BUILD0
------

Offset 0x008, read-only. The value is fixed by the build.

======  ========  ======  ======  ========================================
bits    field     large   small   description
======  ========  ======  ======  ========================================
7:0     WAYS      16      8       Ways per set
15:8    SET_BITS  11      10      Number of set index bits (log2 of sets)
23:16   PARTS     4       2       Partitions
31:24   \-        0       0       Reserved, reads as zero
======  ========  ======  ======  ========================================

The register reads 0x00040B10 in the large build and 0x00020A08 in the small one.

BUILD1
------

Offset 0x00C, read-only. The value is fixed by the build.

======  =======  ======  ======  ========================================
bits    field    large   small   description
======  =======  ======  ======  ========================================
7:0     MSHRS    32      16      Miss status holding registers
15:8    WBUFS    16      8       Write-back buffer entries
31:16   \-       0       0       Reserved, reads as zero
======  =======  ======  ======  ========================================

The register reads 0x00001020 in the large build and 0x00000810 in the small one.

STATUS
------

Offset 0x010, read-only.

======  =========  =====  ===================================================================
bits    field      reset  description
======  =========  =====  ===================================================================
0       INIT_DONE  0      The tag, replacement state and data initialization walks have ended
31:1    \-         0      Reserved, reads as zero
======  =========  =====  ===================================================================


IRQ_STATUS
----------

Offset 0x014, read-only with write-one-to-clear bits. A cause bit is set by its event and stays
set until you write 1 to it. An event in the access phase of the clearing write sets the bit
again, so no event is lost.

======  ===========  =====  ===================================================================
bits    field        reset  description
======  ===========  =====  ===================================================================
0       ERROR        0      An error event was counted in the error log
1       MAINT_DONE   0      A maintenance command completed
2       FLT          0      A line entered the failed-line table, or was dropped because the
                            table was full
31:3    \-           0      Reserved, reads as zero
======  ===========  =====  ===================================================================

IRQ_ENABLE
----------

Offset 0x018, read-write.

======  ===========  =====  ===================================================================
bits    field        reset  description
======  ===========  =====  ===================================================================
2:0     ENABLE       0      Enables the IRQ_STATUS bit of the same position
31:3    \-           0      Reserved, reads as zero
======  ===========  =====  ===================================================================

The ``irq`` output is registered. It is high in the cycle after IRQ_STATUS and IRQ_ENABLE have a
set bit in common, and it stays high until you clear the cause or its enable. The slice raises
the cause bits whatever the enables, so you can also poll IRQ_STATUS.

MAINT_CMD
---------

Offset 0x020, read-write. A write starts a maintenance command on the lines that MAINT_BASE_LO,
MAINT_BASE_HI, MAINT_LINES and MAINT_SETWAY describe at that moment, and a partition command
also takes its partition's GMASK at that moment. You can write those registers while the command
runs, for example to prepare the next command, and the running command is not affected. A read
returns the fields of the last command that was accepted. How a command walks the cache is given
in the Maintenance section of the Specification.

======  =====  =====  =========================================================================
bits    field  reset  description
======  =====  =====  =========================================================================
1:0     OP     0      0 none (the command completes without touching the cache), 1 clean,
                      2 invalidate, 3 clean and invalidate
3:2     SCOPE  0      0 address range, 1 set and way, 2 partition, 3 reserved
5:4     PART   0      Partition of a partition command. For every scope, the partition whose
                      WBACK counter counts the command's write-backs
31:6    \-     0      Reserved, reads as zero
======  =====  =====  =========================================================================

Clean writes a dirty line back to memory and keeps it valid and clean. Invalidate drops the line
without writing it back, so dirty data is discarded on purpose. Clean and invalidate writes a
dirty line back and then drops it.

A write to MAINT_CMD is answered with PSLVERR and starts nothing in any of these cases:

* MAINT_STATUS.BUSY is set.
* SCOPE is 3.
* PART is not below the number of partitions of the build (whatever the scope).
* SCOPE is 1 and MAINT_SETWAY holds a set that is not below the number of sets or a way that is
  not below the number of ways.

A write is judged against BUSY as a read of MAINT_STATUS in the same setup phase would return it,
so a write whose setup phase comes while BUSY still reads 1 at the end of a command is refused.
A refused write changes nothing, so MAINT_CMD still reads the last accepted command. A write with
PSTRB bit 0 low is ignored without an error and starts nothing. A write that is accepted sets
BUSY from the next cycle. A command written while the arrays are still being initialized waits
for STATUS.INIT_DONE and then starts, and BUSY reads 1 from the write.

MAINT_STATUS
------------

Offset 0x024, read-only with a write-one-to-clear bit.

======  =====  =====  =========================================================================
bits    field  reset  description
======  =====  =====  =========================================================================
0       BUSY   0      A command is in progress
1       DONE   0      A command has completed since you last wrote 1 here (W1C)
31:2    \-     0      Reserved, reads as zero
======  =====  =====  =========================================================================

When a command completes, BUSY falls and DONE and IRQ_STATUS.MAINT_DONE rise in the same cycle.
A command that completes in the access phase of a write of 1 to DONE leaves DONE set, so no
completion is lost.
Every accepted command completes. Starting a command leaves DONE as it is, so clear DONE before a
command whose end you poll for. A command with OP 0, or a range command with MAINT_LINES 0,
sends no steps and touches nothing. It does not wait for write-back entries that are busy, as a
command with steps does, and it completes within eight cycles of the write, or of the end of
initialization if you wrote it before STATUS.INIT_DONE was set. The maint_commands test
(``make test``) checks the eight cycles on a slice without outstanding write-backs.

MAINT_BASE_LO and MAINT_BASE_HI
-------------------------------

Offsets 0x028 and 0x02C, read-write. The byte address of the first line of a range command.

=============  ======  =====  =====  ==================================================
register       bits    field  reset  description
=============  ======  =====  =====  ==================================================
MAINT_BASE_LO  5:0     \-     0      Reads as zero, the base is line aligned
MAINT_BASE_LO  31:6    ADDR   0      Address bits 31:6
MAINT_BASE_HI  7:0     ADDR   0      Address bits 39:32
MAINT_BASE_HI  31:8    \-     0      Reserved, reads as zero
=============  ======  =====  =====  ==================================================

MAINT_LINES
-----------

Offset 0x030, read-write.

======  =====  =====  =========================================================================
bits    field  reset  description
======  =====  =====  =========================================================================
31:0    LINES  0      Number of 64-byte lines in the range, from the base upward. 0 does
                      nothing, and lines past address 2^40 − 1 are ignored
======  =====  =====  =========================================================================

MAINT_SETWAY
------------

Offset 0x034, read-write. The register holds all 16 set bits and 8 way bits as written, and
MAINT_CMD checks them against the build.

======  =====  =====  =========================================================================
bits    field  reset  description
======  =====  =====  =========================================================================
15:0    SET    0      Set of a set-and-way command
23:16   WAY    0      Way of a set-and-way command
31:24   \-     0      Reserved, reads as zero
======  =====  =====  =========================================================================

SCRUB_CTRL
----------

Offset 0x038, read-write. The patrol scrubber reads one row of the data array at a time in bank
cycles that no operation uses (Patrol scrubber section of the Specification). This register turns
it off or spaces its reads further apart, which saves the power of the reads on an idle slice.

======  ========  ======  ======================================================================
bits    field     reset   description
======  ========  ======  ======================================================================
0       ENABLE    1       The scrubber reads rows. While it is clear no scrub read starts
7:1     \-        0       Reserved, reads as zero
31:8    INTERVAL  4       Cycles from the start of one scrub read to the start of the next.
                          Values below 4 act as 4
======  ========  ======  ======================================================================

The reset value reads 0x00000401. On an idle slice an enabled scrubber starts a read exactly every
INTERVAL cycles (every 4 cycles for INTERVAL below 4), and a pass over the array takes
INTERVAL × SETS × WAYS cycles, so the largest interval of 16,777,215 cycles makes a pass of the
large build last about 15 minutes at 600 MHz. Traffic delays a read to the next cycle that no
operation uses, and the count restarts from there.

A write takes effect for reads that start from the second cycle after its access phase. A scrub
read that has started is completed and its result is handled as usual, and the wait that follows
a read keeps the interval that was in force when the read started. While ENABLE is clear the
scrubber keeps its place in the array and resumes from the next row when ENABLE is set again.
No scrub read starts during the initialization walk, whatever the register holds.

ERR_STATUS
----------

Offset 0x040, read-only with a write-one-to-clear bit. The error log captures the first error
event while VALID is clear, and counts every event in the ERR_COUNT registers. The classes and
the address field of each are listed in the Error log section of the Specification.

======  ========  =====  ======================================================================
bits    field     reset  description
======  ========  =====  ======================================================================
3:0     CLASS     0      Class of the captured error
7:4     \-        0      Reserved, reads as zero
8       VALID     0      An error has been captured. Writing 1 clears VALID, OVERFLOW, CLASS
                         and the address field, so the next error is captured in full
9       OVERFLOW  0      Another error arrived while VALID was set, or in the same cycle as
                         the captured one. Cleared only together with VALID
31:10   \-        0      Reserved, reads as zero
======  ========  =====  ======================================================================

VALID sits in byte lane 1, so the clearing write needs PSTRB bit 1. An error that arrives in the
access phase of the clearing write is captured after the clear.

ERR_ADDR_LO and ERR_ADDR_HI
---------------------------

Offsets 0x044 and 0x048, read-only. The 40-bit address field of the captured error, zero while
ERR_STATUS.VALID is clear.

=============  ======  =====  =====  ==================================================
register       bits    field  reset  description
=============  ======  =====  =====  ==================================================
ERR_ADDR_LO    31:0    ADDR   0      Address field bits 31:0
ERR_ADDR_HI    7:0     ADDR   0      Address field bits 39:32
ERR_ADDR_HI    31:8    \-     0      Reserved, reads as zero
=============  ======  =====  =====  ==================================================

ERR_COUNT0 to ERR_COUNT7
------------------------

Offset 0x060 + 4 × k, read-write. Each register holds the counts of two error classes.

======  ======  =====  ========================================================================
bits    field   reset  description
======  ======  =====  ========================================================================
15:0    LOW     0      Events of class 2k, saturating at 0xFFFF
31:16   HIGH    0      Events of class 2k+1, saturating at 0xFFFF
======  ======  =====  ========================================================================

Class 0 is not an error, so ERR_COUNT0.LOW always reads zero. Any write to the register clears
both counts, whatever PWDATA and PSTRB hold. Events counted in the access phase of the write are
counted after the clear, so the counts restart from them.

GMASK0 to GMASK3
----------------

Offset 0x080 + 4 × p for partition p, read-write. There is one register per partition of the
build, and the registers of partitions that the build lacks are unmapped.

Bit g allows the partition to allocate into group g, which holds ways 4g to 4g+3. Hits are found
in every way whatever the mask. A partition whose mask is zero allocates nothing, so its misses
are served without allocation. A new mask applies to ops that commit after the write completes.
Lines already reserved for fills in flight are filled as planned. A partition maintenance command
keeps the mask it found when MAINT_CMD was written.

======  ======  =============  ==================================================
bits    field   reset          description
======  ======  =============  ==================================================
3:0     GROUPS  0xF            Groups the partition may allocate into (large build)
1:0     GROUPS  0x3            Groups the partition may allocate into (small build)
31:4    \-      0              Reserved, reads as zero (bits 31:2 in the small build)
======  ======  =============  ==================================================

Only byte lane 0 holds mask bits, so a write with PSTRB bit 0 low leaves the mask unchanged.

FLT_STATUS
----------

Offset 0x0C0, read-only. The failed-line table holds up to four lines whose write-back failed
twice. Its rules are in the Failed lines section of the Specification.

======  ========  =====  ======================================================================
bits    field     reset  description
======  ========  =====  ======================================================================
3:0     VALID     0      Entry i holds a line (bit i)
7:4     \-        0      Reserved, reads as zero
8       OVERFLOW  0      A line was dropped because every entry was valid
31:9    \-        0      Reserved, reads as zero
======  ========  =====  ======================================================================

FLT_CLEAR
---------

Offset 0x0C4, write-only, reads as zero. Writing 1 to a bit clears the matching state and writing
0 leaves it. The clear takes effect at the end of the access phase, so the next read of
FLT_STATUS shows it. A line dropped in the cycle of the overflow clear sets OVERFLOW again and is
kept as the new dropped line. Accesses to a line already in flight when its entry is cleared may
still be answered SLVERR for that entry, and the order between them and the clear is free. In the
same way, operations in flight when a line is dropped may be served or refused, and once a read
of FLT_STATUS returns OVERFLOW set, every later operation that does not hit is refused until the
overflow is cleared.

======  ==========  ===================================================================
bits    field       description
======  ==========  ===================================================================
3:0     ENTRY       Writing 1 to bit i clears entry i
8       OVERFLOW    Writing 1 clears FLT_STATUS.OVERFLOW and the dropped line
======  ==========  ===================================================================

FLT_DROP_LO and FLT_DROP_HI
---------------------------

Offsets 0x0C8 and 0x0CC, read-only. The byte address of the first line dropped while the table
was full. Both read zero while FLT_STATUS.OVERFLOW is clear.

=============  ======  =====  =====  ==================================================
register       bits    field  reset  description
=============  ======  =====  =====  ==================================================
FLT_DROP_LO    5:0     \-     0      Reads as zero
FLT_DROP_LO    31:6    ADDR   0      Address bits 31:6
FLT_DROP_HI    7:0     ADDR   0      Address bits 39:32
FLT_DROP_HI    31:8    \-     0      Reserved, reads as zero
=============  ======  =====  =====  ==================================================

FLT_LINE0 to FLT_LINE3
----------------------

Offsets 0x0D0 + 8 × i (LO) and 0x0D4 + 8 × i (HI), read-only. The byte address of the line in
entry i. Both registers of an entry read zero while its VALID bit is clear.

=============  ======  =====  =====  ==================================================
register       bits    field  reset  description
=============  ======  =====  =====  ==================================================
FLT_LINEi_LO   5:0     \-     0      Reads as zero
FLT_LINEi_LO   31:6    ADDR   0      Address bits 31:6
FLT_LINEi_HI   7:0     ADDR   0      Address bits 39:32
FLT_LINEi_HI   31:8    \-     0      Reserved, reads as zero
=============  ======  =====  =====  ==================================================

Counters
--------

Offsets 0x100 + 0x10 × p (HIT), +0x4 (MISS), +0x8 (EVICT) and +0xC (WBACK), read-write. Each
partition of the build has four 32-bit counters that wrap to zero after 0xFFFFFFFF. Which
operation counts where is given in the Counters section of the Specification.

======  =====  =====  =========================================================================
bits    field  reset  description
======  =====  =====  =========================================================================
31:0    COUNT  0      Events counted since reset or the last write
======  =====  =====  =========================================================================

Any write clears the counter, whatever PWDATA and PSTRB hold. An event counted in the access phase
of the write is counted after the clear, so the counter restarts from it.
