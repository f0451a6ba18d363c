Specification
=============

Akagera-SLC is one slice of a memory-side system-level cache. Agents reach it through a 256-bit
AXI4 subordinate port, and it reaches the memory controller through a 256-bit AXI4 manager port.
The slice breaks every burst into 64-byte line operations, looks each one up in a set-associative
tag array at one lookup per cycle, and then serves it from the data array, merges it into a miss
in flight, or forwards it from the write-back buffer. Ports, registers and the outcome of requests
that meet are given in the Interface chapter. The unit boundaries and their cycle timing are given
in the Microarchitecture chapter.

.. code-block:: text

              s_axi (AR, AW, W)                                 s_apb
                    |                                             |
             +------v-------+                            +--------v-------+
             |  akg_front   |                            |    akg_regs    |
             | split, check |<--- commit / replay ---+   | masks, status  |
             | trackers,    |                        |   +--------+-------+
             | RDB, WDB     |                        |            | group masks
             +--+-------^---+                        |            |
       line ops |       | read data, completions     |            |
                v       |                            |            v
         +------+-------+----------------------------+---------------------+
         |              akg_tagpipe  T0..T4                                 |
         |  tag RAMs (one per way, two SECDED copies), compare, hazards     |
         |        +-----------+                                             |
         |        | akg_repl  | state RAM, read-modify-write, bypass        |
         +--+--------+--------+-------------+-------------------------------+
   data ops |        | allocate / merge     | evict / write-through / forward
            v        v                      v
      +-----+----+  +----------+  fetches  +--------------+
      | akg_data |<-| akg_mshr |<--------->|   akg_wbuf   |
      | 2 banks  |  | entries, |  R beats  | entries,     |
      | SECDED   |  | line buf |           | m_axi manager|
      +----------+  +----------+           +------+-------+
            |     write-back data                  |
            +----------------------------------->  m_axi (AR, R, AW, W, B)

Geometry
--------

A line is 64 bytes. A 40-bit byte address holds the byte offset in bits 5:0 (bit 5 picks the
half-line), the set index above it and the tag above that. The tag is 23 bits wide in the large
build and 24 bits in the small one, and the slice keeps all of it, because the interconnect's hash
across eight slices may use any address bit. Ways come in groups of four, and a partition owns
whole groups through its group mask.

Units
-----

===============  ======================================================================================
unit             role
===============  ======================================================================================
akg_front        AXI channel registers, protocol checks, 64 read and 32 write trackers, the read data
                 buffer (RDB), the write data buffer (WDB), the issue queue with replay, R and B order
akg_tagpipe      tag lookup in stages T0 to T4, tag ECC, hazard checks, commit of one outcome per op
akg_repl         the grouped replacement policy, its state RAM with read-modify-write and bypass
akg_mshr         miss entries with up to four targets, the line buffer, fetch and fill requests
akg_wbuf         write-back entries with their data, forwarding, the ``m_axi`` manager
akg_data         two banks of half-lines with (72,64) SECDED, read-modify-write, the return port
akg_regs         the APB4 registers: identification, configuration, status, group masks
===============  ======================================================================================

Normal operation
----------------

Splitting bursts
~~~~~~~~~~~~~~~~

The front registers AR and AW and splits each burst into line operations in address order, or
in wrap order for a WRAP burst. A FIXED burst is one line operation. A read burst starts issuing
its line operations in the cycle after its AR handshake, one per cycle, and each takes a slot of
the read data buffer when it is queued. A write burst gathers its beats in a line assembly
register, so the write data buffer is always written in whole rows of 512 data bits and 64
strobes. Its line operations are queued only once WLAST has arrived on the beat that AWLEN gives.
The protocol checks are computed beside the first issue rather than in front of it, and a
malformed burst's operations are cancelled before they commit.

Tag pipeline
~~~~~~~~~~~~

The tag pipe takes one operation per cycle and commits operations in the order they entered it.

======  ========================================================================================
stage   work
======  ========================================================================================
T0      arbitration (a fill first, then a front operation); tag and state RAM addresses; the
        fill's tag write
T1      RAM access; the line address goes to the MSHR and write-back CAMs
T2      tag SECDED correction and copy selection; CAM results; state parity and permutation check
T3      way compare; pending-way mask; hazards against older commits; victim choice
T4      commit of one outcome; data operation; MSHR, write-back, state and tag updates
======  ========================================================================================

A read hit goes through the stages in these cycles, counted from the AR handshake: T0 in cycle 1,
T4 in cycle 5, the data RAM access in cycles 6 and 7, the return into the front in cycle 8 and the
first R beat in cycle 9. The data read is issued at commit from the registered hit way, and is
dropped if the operation replays.

Every operation takes exactly one outcome at T4:

=============  ====================================================  ==============================================
outcome        condition                                             action
=============  ====================================================  ==============================================
read hit       tag match in a way that is not reserved               data read, promotion
write hit      tag match in a way that is not reserved               data write (read-modify-write unless the half
                                                                     is fully strobed), dirty set in the tag if the
                                                                     line was clean, promotion
merge          an MSHR holds the line and takes merges               target added to the entry
forward        read of a line held whole in the write-back buffer    data from the buffer, no allocation
allocate       miss, a group is available, an MSHR is free, and a    victim read into the write-back buffer if
               write-back entry is free if the victim is dirty       dirty, MSHR allocated with set and way; a
                                                                     full-line write needs no fetch
no allocation  miss and no group is available                        a read is fetched through an MSHR that holds
                                                                     no way; a write goes through a write-back
                                                                     entry to memory
replay         a resource or a hazard blocks the operation           the operation and every younger front
                                                                     operation are cancelled and issued again
=============  ====================================================  ==============================================

A reserved way never matches, for any operation. When no MSHR is free and no fill is in flight
in T1 to T3 or has just committed, the replayed operation is parked and issued again right behind
the fill that frees an entry, rather than in a loop of blind replays. With a fill already in
flight the operation replays at once, because the unpark that fill gave has already passed and a
parked operation could otherwise wait for ever (a case the pipeline model found). A write hit that finds its line clean writes the tag at T4. Every tag write at T4 takes
the tag RAM port ahead of new lookups, so T0 stays empty in that cycle.

Misses and fills
~~~~~~~~~~~~~~~~

On an allocating miss the victim's way is reserved in the MSHR, and a dirty victim is read into
the write-back buffer at once. The old tag stays in the RAM until the fill overwrites it, but the
pending-way mask hides it from every lookup. The fetch is a line-aligned INCR of two beats whose
ARID is the MSHR entry, and its beats land in the entry's line buffer. When both beats are in, the
entry asks for a fill operation, which T0 grants ahead of front operations. From the grant on the
entry takes no more merges, and operations behind the fill that match its line replay.

The fill writes its tag in its own T0 cycle, where the tag port would otherwise be idle because a
fill looks up nothing. It writes the new tag, or an invalid entry after an error response, so the
victim's old tag can never come back. The dirty bit is set when the entry holds a write target or
when an older front write to the same line is still between T1 and T4. A line marked dirty in this
way without a write only costs an extra write-back. The way stays reserved until the fill commits
at T4, where the MSHR entry is freed, so nothing can match the new tag earlier. No tag write other
than the fill's own touches a reserved way: an ECC repair or an invalidation aimed at it is
dropped, and an ECC error in a reserved way fails no operation.

At T4 the fill sends the line through akg_data into both banks in one write, applies the queued
writes in target order, returns the line to every read target, and completes every write target.
An entry holds at most four targets. A fill with k targets takes k cycles of T0 in all (its own
and k-1 empty cycles), which gives akg_data one RDB write and one WDB read per target. A fill
whose entry merged at least one read promotes the new line once, as a hit would.

A streaming miss therefore costs two T0 cycles, the lookup and the fill, and a hit costs one.

Data array
~~~~~~~~~~

The data array has two single-port banks. Bank 0 holds bytes 0 to 31 of every line and bank 1
holds bytes 32 to 63. A row is four 64-bit words, each with 8 check bits. A partial write hit
reads its row and writes it three cycles later, and a fully strobed write waits two cycles for its
data from the write data buffer. T0 stays empty in the cycle after every write hit, and akg_data
spends the cycle this frees on its oldest pending write. akg_data can also ask the tag pipe for an
empty T0 cycle whenever queued work (a write, a fill's array write, a row rewrite after a
corrected error, a queued return) needs a cycle that the operations in flight will not leave free,
so a stream of read hits cannot starve it.

akg_data owns the single return port into the front, for read data and write completions. Fills,
forwards and the completions of write-throughs all reach the front through it.

Ordering and hazards
--------------------

These rules keep every line in at most one way, MSHR or write-back entry, and make a line's
operations take effect in the order the front issued them.

#. The line operations of a burst issue in burst order, and bursts issue in the order reads are
   accepted and writes complete their data. The order of a read and a write that are outstanding
   together is free. A read issued after a write's B response observes that write.
#. Operations commit in issue order. Fill operations are not front operations: they never cause a
   front replay and are never replayed by one.
#. An operation at T3 sees every older commit. Tags, replacement state, reservations, MSHR
   allocations and merges and write-back allocations made by operations at T4 that the RAMs and
   CAMs do not show yet are either forwarded by a same-set bypass or make the operation replay.
#. A read merges into an MSHR for its line that still takes merges. A write merges only if the
   entry holds no read target; otherwise it replays until the fill, so a read merged earlier never
   sees a later write. All write targets of an entry therefore come before its read targets. A full
   target list or a closed entry makes the operation replay.
#. A read of a line held in the write-back buffer by an eviction is forwarded once the data has
   arrived and is not poisoned. A write-through entry is never forwarded from, even when it holds
   a whole line, because memory may still refuse the write. Every other operation on that line
   replays until the entry frees on its B response. No MSHR is
   allocated for such a line, so a refetch can never pass its own write-back. The manager also
   holds back an AR whose line matches an outstanding AW.
#. akg_data executes operations in commit order and lands the writes to a row in commit order. A
   read of a row that has a write pending takes the merged data. A later write to such a row merges
   into the pending write or waits for it.
#. The front issues a line operation only with its RDB slot or its write data in hand. Read data
   drains in per-ID order and slots are taken in issue order, so the oldest slot can always drain.

Progress
--------

Once memory has answered every fetch and write that the slice has sent, the oldest open request
completes within 2528 cycles in the large build and 2421 cycles in the small one. A read is open
from its AR handshake and a write from its WLAST, and the oldest is the one that became open first.
Cycles in which memory owes an answer, holds off AR, AW or W, or in which the agent holds off R or
B are not counted.

The figure is 5/3 × (14 × 64 + 4 × (``MSHRS`` + 64)) + 394, rounded up. The oldest request has at
most 64 line operations. Each of them needs at most 14 cycles of T0: five for its own pass, five
for one replay against the three commits ahead of it, one empty cycle for a tag write or a write
hit ahead of it, one for a hold request of akg_data, and two while the write-back buffer presents a
write that memory then owes. Fills take T0 first and hold it for at most four cycles each, its own
and one empty cycle for each further target. At most ``MSHRS`` fills wait when memory falls quiet,
and each line operation allocates at most one more. System operations (maintenance steps and
retires) are offered one at a time and the next is offered only after the last has reached T4,
where T0 is left empty, so they take at most two T0 cycles in five, which scales the sum by 5/3.
The figure holds while fewer than four retires wait, because a longer retire queue asks for an
empty T0 cycle in every other cycle until it drains. Last, the request's 256 R beats can wait
behind the 128 beats of other reads that the 64 slots of the read data buffer hold, and 10 cycles
take the last commit to the B or to the first R beat.

While read hits arrive at every cycle, a write still completes within a fixed time:

- The B of a write hit is valid at most 9 cycles after the write commits at T4 (cycle c). T0 is
  empty in cycle c+1, that empty cycle reaches D3 in cycle c+8 and carries the completion, and the
  front presents B in the next cycle.
- The B of a write-through is valid at most 11 cycles after memory's B handshake (cycle m). The
  write-back buffer offers the completion in cycle m+1, akg_data asks for an empty T0 cycle in
  cycle m+2, that cycle enters T0 in cycle m+3 and reaches D3 seven cycles later, and the front
  presents B in the next cycle.

Replacement
-----------

The replacement policy is the grouped policy of "Cache Replacement Policy for Improving
Last-Level Cache Performance in Processors" (section 2 and Figure 1). Each set keeps a 2-bit
position for every way and a round-robin counter over its groups, with one parity bit over all of
it, in a two-port state RAM read at T0 and written at T4. In each group the positions 0 to 3 form
a permutation, and position 0 is the bottom.

============================================  ==============================================================
event                                         update
============================================  ==============================================================
hit at position p below 3                     swap with the way at position p+1 of the same group
hit at position 3                             none
allocating miss                               the selected group is the first, in round-robin order from
                                              the counter, that the allocating partition's mask permits and
                                              whose bottom way is not reserved; the victim is its bottom way;
                                              the new line stays at position 0; the counter moves to the
                                              selected group plus one
fill of an entry that merged a read           one promotion of the new line
miss with no group available                  none; the miss is served without allocation
parity error, or a group that is not a        the set is reset to way order (way 4g+i at position i,
permutation                                   counter 0) before the access's own update, and logged
============================================  ==============================================================

The allocating partition is the requester's, or for a stash write the partition it names. Group
masks reset to every group. A mask written while misses are in flight takes effect for operations
that commit after the APB write completes, and ways already reserved are filled as planned. Hits
are found in every way, whatever its group.

Scan resistance is measured on this pattern: every working-set line is touched twice, each touch
followed by one access of a never-reused scan in the same partition, three working-set lines per
group, and the working-set order drawn afresh on every pass. A fixed visit order does not settle
near the target, because a hit at the bottom pushes the older line of its pair down: pairs settle
near 50 % and sweeps near 0 %. That is a property of the policy, so the tests report fixed orders
beside the measured pattern.

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - event
     - response
     - state
   * - malformed request (see the Interface chapter)
     - SLVERR on every R beat or on B, in per-ID order
     - no line operation commits; W beats are discarded up to WLAST; logged
   * - fill answered SLVERR or DECERR
     - that code to every merged requester
     - nothing allocated; the reserved way is written invalid; logged
   * - eviction write-back answered with an error
     - none, the writer has its answer
     - retried once; logged if it fails again
   * - write-through answered with an error
     - that code on the writer's B
     - entry freed; logged
   * - data single-bit error
     - corrected data
     - row rewritten; logged
   * - data double-bit error on a read
     - SLVERR on the affected beats
     - logged
   * - data double-bit error on a read-modify-write
     - write not applied, SLVERR on B
     - logged
   * - data double-bit error on an eviction
     - written back with ``m_axi_awuser[0]`` set
     - logged
   * - tag error in one copy
     - the good copy is used
     - both copies rewritten; logged
   * - tag error in both copies of a way
     - SLVERR if the operation misses in every healthy way
     - way invalidated without a write-back; logged

Retiring lines with uncorrectable data, the failed-line table for write-backs that fail twice,
the patrol scrubber and the error log registers are not built in this release. The Known issues
list in the README says so. Their rules are settled here, so that the parts built later follow
them.

Failed lines
~~~~~~~~~~~~

A line whose write-back fails twice enters a four-entry failed-line table, and every operation on
a line in the table is answered SLVERR until software clears the entry. When the table is full,
the error log keeps the first dropped line's address and counts the others, and an overflow flag
is set. While that flag is set, every operation that misses is answered SLVERR and allocates
nothing, in every partition, until software clears the flag, because a dropped line's stale copy
in memory would otherwise be returned with OKAY.

Retired lines
~~~~~~~~~~~~~

A line with uncorrectable data is evicted by a retire operation from akg_data through the tag
pipe. A clean line is invalidated, and a dirty line is read again and written back, with poison
if that read is uncorrectable. The retire operation carries the tag it was raised for and does
nothing if the way now holds another line. A retire raised by a failed read-modify-write also
says whether the line was clean before that write. The line is then invalidated without a
write-back, unless another write to the line was queued behind the failed one or committed
before the retire, because only then does the cache hold data that memory lacks. A write merged
into the failed read-modify-write is answered SLVERR too. Until the retire commits, akg_data
keeps the failed line and its flag, and an eviction of that line in that window writes nothing
back.

Maintenance
-----------

Maintenance commands (clean, invalidate, and clean-and-invalidate by address range, by set and
way, or by partition) are not built in this release. They will follow these rules. The engine
walks line addresses for a range that covers fewer lines than there are sets, and sets for a
larger range or a partition. A step acts on at most one way per commit, so it needs at most one
write-back entry, and a step that waited for one gets the next that frees. Reserved ways are
skipped, because their old line has already left as a victim. A step that meets an MSHR for its
line waits for it to retire. A step by set, by partition or by set and way also waits for every
MSHR that has reserved a way in its set if the command covers that MSHR's incoming line or its
way; it records those MSHRs at its first wait and waits only for them, so misses that keep
arriving in the set cannot starve it. A command completes when every step has committed and
every write-back entry occupied at the last step's commit has had its B response. Steps get at
least one T0 slot in four while front operations also wait.

Reset and initialization
------------------------

``rst_n`` resets the whole slice, and the memory controller and the agents are reset with it, so
no transaction survives. While it is low every VALID and READY output is low. After reset the tag
pipe writes every tag entry invalid and akg_repl writes every set's state to way order, each in
one pass over the sets. akg_data writes every row of both banks with zeros and valid check bits,
one row per bank per cycle (sets times ways cycles: 32768 in the large build, 8192 in the small
one). ARREADY, AWREADY and WREADY stay low until every walk is done. APB accesses are served from
the first cycle after reset.
