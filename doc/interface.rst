Interface
=========

The slice is an AXI4 subordinate on ``s_axi`` for the agents above it and an AXI4 manager on
``m_axi`` toward one memory controller. Software configures it through the APB4 port ``s_apb``.
Everything runs on one clock ``clk`` with one synchronous active-low reset ``rst_n``. The slice
holds plain physical addresses and keeps the full tag, so it makes no assumption about address
bits that the interconnect uses to pick a slice.

Builds
------

Both builds have the same ports. They differ in the parameters of ``akg_slc``.

===============================  ===============  ===============
parameter                        large            small
===============================  ===============  ===============
capacity                         2 MiB            512 KiB
ways (``WAYS``)                  16               8
sets (``SETS``)                  2048             1024
MSHRs (``MSHRS``)                32               16
write-back entries (``WBUFS``)   16               8
partitions (``PARTS``)           4                2
initialization walk              32768 cycles     8192 cycles
===============================  ===============  ===============

Ports
-----

Clock, reset and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~

==========  =====  =========  ================================================================
port        width  direction  description
==========  =====  =========  ================================================================
``clk``     1      in         Clock, 600 MHz target
``rst_n``   1      in         Synchronous reset, active low
``irq``     1      out        Level interrupt from the enabled causes in IRQ_STATUS
==========  =====  =========  ================================================================

Subordinate port s_axi
~~~~~~~~~~~~~~~~~~~~~~

Every AXI4 signal below is present with its usual meaning. Signals AxREGION, BUSER, RUSER and
WUSER are absent.

========================  =====  ====================================================================
signal                    width  notes
========================  =====  ====================================================================
``s_axi_awid``            8
``s_axi_awaddr``          40
``s_axi_awlen``           8
``s_axi_awsize``          3      1 to 32 bytes
``s_axi_awburst``         2      FIXED, INCR or WRAP
``s_axi_awlock``          1      accepted as a normal access, answered OKAY
``s_axi_awcache``         4      ignored
``s_axi_awprot``          3      ignored
``s_axi_awqos``           4      ignored
``s_axi_awuser``          5      [1:0] requester partition, [2] stash, [4:3] stash partition
``s_axi_wdata``           256
``s_axi_wstrb``           32
``s_axi_wlast``           1
``s_axi_bid``             8
``s_axi_bresp``           2
``s_axi_arid``            8
``s_axi_araddr``          40
``s_axi_arlen``           8
``s_axi_arsize``          3      1 to 32 bytes
``s_axi_arburst``         2      FIXED, INCR or WRAP
``s_axi_arlock``          1      accepted as a normal access, answered OKAY
``s_axi_arcache``         4      ignored
``s_axi_arprot``          3      ignored
``s_axi_arqos``           4      ignored
``s_axi_aruser``          2      requester partition
``s_axi_rid``             8
``s_axi_rdata``           256
``s_axi_rresp``           2
``s_axi_rlast``           1
========================  =====  ====================================================================

Manager port m_axi
~~~~~~~~~~~~~~~~~~

========================  =====  ====================================================================
signal                    width  notes
========================  =====  ====================================================================
``m_axi_arid``            6      MSHR entry number
``m_axi_araddr``          40     line aligned
``m_axi_arlen``           8      always 1 (two beats)
``m_axi_arsize``          3      always 5 (32 bytes)
``m_axi_arburst``         2      always INCR
``m_axi_arlock``          1      always 0
``m_axi_arcache``         4      always 4'b0011
``m_axi_arprot``          3      always 0
``m_axi_arqos``           4      always 0
``m_axi_rid``             6
``m_axi_rdata``           256
``m_axi_rresp``           2
``m_axi_rlast``           1
``m_axi_rready``          1      high outside reset (see Reset and initialization)
``m_axi_awid``            6      write-back entry number
``m_axi_awaddr``          40     line aligned
``m_axi_awlen``           8      always 1 (two beats)
``m_axi_awsize``          3      always 5
``m_axi_awburst``         2      always INCR
``m_axi_awlock``          1      always 0
``m_axi_awcache``         4      always 4'b0011
``m_axi_awprot``          3      always 0
``m_axi_awqos``           4      always 0
``m_axi_awuser``          1      poison: a word written held uncorrectable data
``m_axi_wdata``           256
``m_axi_wstrb``           32     an eviction's words (all ones unless it is strobed), the writer's strobes for a write-through
``m_axi_wlast``           1
``m_axi_bid``             6
``m_axi_bresp``           2
``m_axi_bready``          1      high outside reset (see Reset and initialization)
========================  =====  ====================================================================

The memory controller may answer reads and writes in any order across IDs. It is expected to
keep the poison bit of every line written with ``m_axi_awuser[0]`` set and to answer a later read
of such a line with SLVERR, which the slice returns to the reader. A write of the whole line (all
64 strobes set) replaces the poison bit with its own ``m_axi_awuser[0]``. A partial write keeps the
poison bit of a poisoned line, because the bytes it leaves untouched are still bad, so later reads
of the line are still answered SLVERR. A partial write is a write-through or a strobed eviction.
A strobed eviction writes back a retired line that memory held good when a failed access found it
or a fill installed it, and carries the strobes of the 64-bit words that applied writes changed
since. It
is poisoned only when one of those words reads uncorrectable, and memory then treats the whole
line as poisoned, as for a partial write-through. Words outside the strobes are not written and
carry no poison, because memory holds their good copy. The W beats of a write
follow the AW order and may be presented before memory takes their address, because the slice
never waits for AWREADY before asserting WVALID. The slice never has
two reads, or two writes, outstanding with the same ID. A read of a line is not issued while a
write of that line is outstanding.

APB port s_apb
~~~~~~~~~~~~~~

APB4 with a 12-bit address and 32-bit data (``s_apb_paddr``, ``s_apb_psel``, ``s_apb_penable``,
``s_apb_pwrite``, ``s_apb_pwdata``, ``s_apb_pstrb``, ``s_apb_pprot``, ``s_apb_pready``,
``s_apb_prdata``, ``s_apb_pslverr``). ``s_apb_pready`` is high in the access phase, so every
transfer takes two cycles. An unmapped address returns PSLVERR, reads zero and writes nothing. A
refused MAINT_CMD write also returns PSLVERR and writes nothing. ``s_apb_pprot`` is ignored. The
register map is given in the Registers chapter.

``irq`` is registered. It rises in the cycle after an enabled cause is set in IRQ_STATUS and
stays high until you clear the cause or its enable. Its causes are an error event, the end of a
maintenance command, and a line that enters the failed-line table or is dropped because the
table is full.

An error event reaches the registers with a fixed delay. Take cycle e as the cycle in which a unit
presents the event to the error log. The table gives the first cycle in which each register holds
it, and an APB read returns the value that the register holds in the setup phase of the transfer.

==========================================  ===========
register                                    first cycle
==========================================  ===========
ERR_STATUS and ERR_ADDR (capture)           e+2
IRQ_STATUS.ERROR                            e+2
ERR_COUNT                                   e+3
``irq`` (cause enabled)                     e+3
==========================================  ===========

Seen from the ports, a write-back or write-through whose B handshake on ``m_axi`` in cycle m
logs WBACK or WTHRU is presented in cycle e = m+2. The second failure of a write-back sets
IRQ_STATUS.FLT from cycle m+3, one cycle ahead of IRQ_STATUS.ERROR for the same failure.

Requests on s_axi
-----------------

Accepted bursts
~~~~~~~~~~~~~~~

The slice takes INCR, WRAP and FIXED bursts of every size from 1 to 32 bytes, narrow and
unaligned. It accepts up to 64 read bursts and 32 write bursts at a time and lowers ARREADY or
AWREADY while its trackers are full. ARREADY can also be low while the line operations of
accepted reads wait to issue. WREADY is never high before the cycle in which the AW of
the burst that the beat belongs to is accepted, so W beats never run ahead of their address. A write burst can hold
up to 64 lines, which is the largest legal burst.

Each read beat returns the whole aligned 32-byte half-line that holds its address, so a narrow
beat carries its bytes on the lanes that AXI assigns to them and the other lanes carry the
neighbouring bytes of the same half-line. A FIXED read returns the same half-line on every beat.
The beats of a FIXED write are applied in order, so a later beat's strobed bytes win.

Malformed requests
~~~~~~~~~~~~~~~~~~

A burst that breaks one of these rules is malformed:

- it crosses a 4 KB boundary (INCR);
- a WRAP burst has a length other than 2, 4, 8 or 16 beats, or a start address not aligned to
  its size;
- AxBURST is the reserved value 2'b11;
- AxSIZE is over 32 bytes;
- a FIXED burst has more than 16 beats;
- WLAST is asserted before the last beat that AWLEN gives, or is not asserted on it;
- the requester partition (``aruser[1:0]`` or ``awuser[1:0]``) is not below ``PARTS``, or a stash
  write names a stash partition (``awuser[4:3]``) that is not.

A malformed read returns SLVERR on every one of its ARLEN+1 beats. A malformed write returns
SLVERR on B after its beats have been taken up to WLAST. When WLAST comes early, the beats after
it are taken as the next burst's beats, as AXI defines. A malformed request changes no cache or
memory state, and each one is logged as a malformed-request error.

Responses
~~~~~~~~~

R beats of one ID return in request order, and so do B responses of one ID. Beats of different
IDs may interleave at any beat. The data of a beat whose RRESP is not OKAY is undefined.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - event
     - response
   * - read of a line the slice holds or fetches without error
     - OKAY
   * - fetch with SLVERR or DECERR on either beat
     - the higher of its codes (DECERR over SLVERR) on every beat of every read that waited for
       the line, and on B of every write that did
   * - uncorrectable data in the array
     - SLVERR on each beat of the affected half-line
   * - write whose line is written through and answered with an error
     - memory's code on B
   * - write of several lines
     - the highest code among its lines, by value (DECERR over SLVERR over OKAY)

A write completes, and its B is sent, when its data is in the cache or, for a partition that has
no group to allocate in, when memory has answered the write-through. A write-back of an evicted
line that memory answers with an error is sent once more. If that fails too, the line's data is
lost, the loss is logged, and the line enters the failed-line table, whose lines are answered
SLVERR until software clears them (Registers chapter, FLT_STATUS). Exclusive access is not
supported: AxLOCK is ignored and the answer is OKAY, never EXOKAY.

A line operation of a write commits when it leaves the tag pipeline with an outcome (hit,
allocation, merge, write-through or an error answer), and from then on every later operation on
its line is ordered behind it. Commit comes before B. The slice counts the line operations of each
write burst up to WLAST and sends B only when every one of them has returned its completion:

- A hit completes once its data has been checked and the write is decided. This can be before
  the row lands in the array, because later operations on the row wait behind the pending write.
- A write that allocates, or merges into a miss in flight, completes when the fill has applied it.
- A write-through completes when memory has answered it.
- An operation answered with an error completes with that code.

A write whose buffered data or read-modify-write read is uncorrectable has still committed, but
it is not applied and its B is SLVERR. A line operation that replays or is parked has not
committed and returns nothing, so the B of a replayed write waits until the replay commits and
completes, however many times it replays. B responses of one ID still leave in request order, so
a later write of that ID also waits.

Where requests meet
-------------------

The slice orders requests per line. It splits every burst into line operations: each holds the
beats of the burst that fall in one 64-byte line and follow each other in the burst. A FIXED
burst is one line operation. A WRAP burst that starts in the middle of a line and spans more
than one line visits its start line twice, first with its opening beats and again after the
wrap with its closing beats, so that line gets two line operations. The line operations of reads issue
in the order in which the reads were accepted, those of writes in the order in which the writes
completed their data (WLAST), and a line's operations take effect in the order they issue.
Between a read and a write that are outstanding together the order is free, because a read
reaches the tag lookup one cycle after its AR handshake and a write only a few cycles after its
WLAST. Each line operation takes effect at once, but a burst as a whole is not atomic.

=====================================================  ===================================================
requests                                               outcome
=====================================================  ===================================================
read issued after the B of a write to the same bytes   returns the write's data
two reads, or two writes, with the same ID             take effect in request order
read and write outstanding together, any IDs           order is free; each line operation of the read
                                                       returns the bytes of its line either wholly before
                                                       or wholly after the write's change to that line
two writes with different IDs outstanding together,    take effect per line in the order of their WLAST,
to the same bytes                                      so the line ends with the bytes of the write whose
                                                       WLAST came last
malformed request among others                         has no effect on them
group mask written while misses are in flight          applies to misses that commit after the APB write
                                                       completes; a way already reserved is filled as
                                                       planned; which misses in flight see the new mask
                                                       is free
access to a line that is being evicted                 read data is forwarded from the write-back
                                                       buffer, or the access waits until memory has the
                                                       line; either way it sees the evicted data
fetch of a line and the write-back of that line        the fetch is issued after the write-back's B
access to a line that is valid in its way and also     answered SLVERR on every R beat, or on B, and
held in the failed-line table                          counted as a MISS of the requester's partition,
                                                       not a HIT. The way, its tag, the replacement
                                                       state and the array are left untouched, and no
                                                       tag error is repaired or logged
read of a line whose retire is pending                 a HIT with the array's data and SLVERR on each
                                                       half-line that holds an uncorrectable word while
                                                       the line stays, and a MISS answered OKAY with
                                                       memory's copy once the retire has committed.
                                                       Which of the two a read gets around the commit is
                                                       free (Specification, Retired lines)
SCRUB_CTRL written while the scrubber runs             a scrub read that has started completes; reads
                                                       that start from the second cycle after the access
                                                       phase follow the new value, and the wait after a
                                                       read keeps the interval of that read
=====================================================  ===================================================

A partition allocates only in the groups of its group mask, and a stash write allocates in the
groups of its stash partition. Reads and writes of every partition hit in any way. A miss of a
partition with no group available (an empty mask, or every permitted bottom way awaiting a fill)
is served without allocation: a read is fetched and returned without filling, and a write is
written through to memory.

Reset and initialization
------------------------

Reset is synchronous: the slice's registers take their reset values at the first rising edge of
``clk`` at which ``rst_n`` is low, so outputs are undefined before that edge. From that edge until
``rst_n`` is sampled high, every VALID and READY output of ``s_axi`` and ``m_axi`` is low and
``s_apb_pready`` is low. ``m_axi_rready`` and ``m_axi_bready`` rise in the cycle after the first
edge at which ``rst_n`` is sampled high and stay high until the next reset. No transaction survives a reset, and the memory controller and the
agents are reset with the slice. After reset the slice writes every tag invalid, every
replacement state to way order and every data row to zero with valid check bits.
ARREADY, AWREADY and WREADY stay low until that walk ends (the initialization walk in the builds
table); the STATUS register tells when it has. APB accesses are served from the first cycle after
reset. Cache contents never survive a reset: the first access to any line after reset misses.
