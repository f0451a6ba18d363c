Registers
=========

The slice has one APB4 register port (``s_apb``) with a 12-bit byte address and 32-bit data. Every
transfer completes without wait states: PREADY is high outside reset and a read returns the value the
register held in the setup phase. The two low address bits are ignored, so you access every
register as a whole word. PSTRB is honoured per byte lane, and a lane whose strobe is low keeps its
old value. PPROT is not checked.

A transfer to an address that holds no register in the build is answered with PSLVERR. Such a
write changes nothing and such a read returns zero. Writes to a read-only register are ignored
without an error. The port serves transfers from the first cycle after reset, including while the
tag, state and data arrays are still being initialized.

The interrupt output (``irq``) is held low in this release.

Register map
------------

==========  ===========  ======  ==============================================
offset      name         access  description
==========  ===========  ======  ==============================================
0x000       ID           RO      Fixed identification word
0x004       VERSION      RO      Register map version
0x008       BUILD0       RO      Ways, set index bits and partitions
0x00C       BUILD1       RO      MSHRs and write-back entries
0x010       STATUS       RO      Initialization status
0x080       GMASK0       RW      Group mask of partition 0
0x084       GMASK1       RW      Group mask of partition 1
0x088       GMASK2       RW      Group mask of partition 2 (large build only)
0x08C       GMASK3       RW      Group mask of partition 3 (large build only)
==========  ===========  ======  ==============================================

The following ranges are reserved for registers of later releases. In this release every address
in them answers with PSLVERR, as does every other address not listed above.

===============  ============================================
range            reserved for
===============  ============================================
0x014 to 0x01F   Interrupt status and enable
0x020 to 0x03F   Maintenance commands
0x040 to 0x07F   Error log
0x0C0 to 0x0FF   Failed-line table
0x100 to 0x1FF   Per-partition hit, miss, eviction and write-back counters
===============  ============================================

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
7:0     MINOR  0x01   Minor version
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

GMASK0 to GMASK3
----------------

Offset 0x080 + 4 × p for partition p, read-write. There is one register per partition of the
build, and the registers of partitions that the build lacks are unmapped.

Bit g allows the partition to allocate into group g, which holds ways 4g to 4g+3. Hits are found
in every way whatever the mask. A partition whose mask is zero allocates nothing, so its misses
are served without allocation. A new mask applies to ops that commit after the write completes.
Lines already reserved for fills in flight are filled as planned.

======  ======  =============  ==================================================
bits    field   reset          description
======  ======  =============  ==================================================
3:0     GROUPS  0xF            Groups the partition may allocate into (large build)
1:0     GROUPS  0x3            Groups the partition may allocate into (small build)
31:4    \-      0              Reserved, reads as zero (bits 31:2 in the small build)
======  ======  =============  ==================================================

Only byte lane 0 holds mask bits, so a write with PSTRB bit 0 low leaves the mask unchanged.
