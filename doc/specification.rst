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
akg_regs         the APB4 registers, the error log, the partition counters, the interrupt and the
                 maintenance engine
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
T0      arbitration (a fill first, then a system operation or a front operation); tag and state
        RAM addresses; the fill's tag write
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
write hit      tag match in a way that is not reserved, and no       data write (read-modify-write unless the half
               write-back entry holds the line                       is fully strobed), dirty set in the tag if the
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
victim's old tag can never come back. The dirty bit is set when the entry holds a write target.
A front write to the line that is between T1 and T4 when the fill is granted either replays or has
merged into the entry, which is then already dirty. The way stays reserved until the fill commits
at T4, where the MSHR entry is freed, so nothing can match the new tag earlier. From the next
cycle on the way is free for every operation that reaches T4, even one whose MSHR lookup at T1
still found the entry: such an operation read its tags after the fill's own tag write, so it can
hit the new line or take the way as its victim. No tag write other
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
corrected error, a queued return, the reissue of an operation deferred behind a pending write, or
a write-back row that waits behind forwards) needs a cycle that the operations in flight will not
leave free, so a stream of read hits or forwards cannot starve it.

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
   replays until the entry frees on its B response. The write-back buffer registers memory's B,
   so a lookup at T1 still finds the entry in the cycle of the B handshake and the cycle after. No MSHR is
   allocated for such a line, so a refetch can never pass its own write-back. The manager also
   holds back an AR whose line matches an outstanding AW. A line that a maintenance clean wrote
   back stays valid and clean in its way while its write-back entry is busy. A read of it hits
   the array (and counts as a hit), and a write replays until the entry frees, so a way never
   holds a dirty line while a write-back entry holds the same line.
#. akg_data executes operations in commit order and lands the writes to a row in commit order. A
   read of a row that has a write pending takes the merged data. A later write to such a row merges
   into the pending write or waits for it.
#. The front issues a line operation only with its RDB slot or its write data in hand. Read data
   drains in per-ID order and slots are taken in issue order, so the oldest slot can always drain.

Progress
--------

Once memory has answered every fetch and write that the slice has sent, the oldest open request
completes within 415,711 cycles in the large build and 577,655 cycles in the small one, while no
maintenance command runs, no retire or rewrite of a corrected word waits and no access finds an
error in a RAM. A read is open from its AR handshake and a write from its WLAST, and the oldest is
the one that became open first. You count from the cycle in which a request becomes the oldest,
and you leave out every cycle in which memory owes an answer or holds off AR, AW or W, or in which
the agent holds off R or B.

The figure is the larger of a read's bound and a write's bound. Each bound is the sum of the parts
below, with N front operations (147 for a read, 659 for a write), S = 64 beats per read data
buffer slot, or 256 when ``PARTS`` is below 4, W\ :sub:`D` = 315 + min(``WBUFS``, 24) and
W\ :sub:`E` = max(W\ :sub:`D` + 5 × ``WBUFS`` + 28, 20 × ``WBUFS`` + 145), which is 465 large and
391 small. The last commit is the later of the commit of the request's last line operation and
the commit of the last fill that serves it.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - part
     - read
     - write
   * - T0 part, ⌈5/3 × (29 × N + 34 × (2 × ``MSHRS`` + N) + 238 + ``WBUFS``)⌉
     - 19,485 large, 17,659 small
     - 73,245 large, 71,419 small
   * - fills refused T0 for the retire credit after the request's last line operation,
       28 × ``MSHRS``
     - 896 large, 448 small
     - 896 large, 448 small
   * - waits for a write-back entry, N × W\ :sub:`E`
     - 68,355 large, 57,477 small
     - 306,435 large, 257,669 small
   * - last commit to the first R beat, or to B
     - 558 + ``WBUFS``
     - 495 + 20 × ``WBUFS`` + min(``WBUFS``, 24)
   * - R beats, the request's own and those of other reads
     - 257 + 1958 × S
     -
   * - hold behind a wrapping read of the line
     -
     - 512 × (S + 3)
   * - bound
     - 214,879 large, 577,655 small
     - 415,711 large, 462,807 small

Reads and writes take turns for the issue queue, so younger operations of the other kind commit
ahead of and between the oldest request's own, which gives up to 147 front operations for a
64-line read. A write's line operation also waits while a younger wrapping read that revisits its
line is split, which gives up to 659 for a 64-line write. Each front operation is given 29 T0
cycles: its own pass, one replay that it causes in a younger operation through a line or victim
hazard, two replays for the retire credit, the two bubbles of a write hit on a clean line, the hold
requests that its data operation causes in akg_data, the reissue and landing of a deferred
operation, a T0 cycle refused to a fill while its reissued read holds a retire credit, the return
cycle of its write-through's completion, and two cycles while the write-back buffer presents a
write that memory then owes. Fills take T0 first. At most 2 × ``MSHRS`` + N of them are granted
before the last commit, and each is given 34 cycles. While three or more fills are pending,
akg_data holds T0 empty until the fill queue has merged the head's write targets and returned its
targets, and a fill can also cause one replay for its line and one for the retire credit, and
takes one cycle for its land and 5 for a throttle episode that the work queue starts. The 238 +
``WBUFS`` cycles cover the fills, bubbles, queued work and replays that are already under way when
the request becomes the oldest. The sum is scaled by 5/3, which leaves room for system operations,
although none is granted while no maintenance command runs and no retire waits.

A read, write or eviction deferred in akg_data behind a pending write to its row waits at most
W\ :sub:`D` cycles for its reissue, including the fill queue ahead of a fill that has not yet
landed. An operation whose line a write-back entry holds replays until that entry frees, or for a
read until the entry's data can be forwarded. An operation that needs an entry while every entry
is busy replays until one frees. Either wait lasts at most W\ :sub:`E` cycles. An eviction's entry
frees once its deferred data has arrived and memory has answered its write, and a write-through's
entry frees once akg_data has returned its completion. Each front operation is given one such
wait. After the last commit, the 558 + ``WBUFS`` cycles cover a line that the fill queue returns
behind seven other fills, the return cycles that reissued operations take from it, and a deferred
read. The read data buffer drains its slots round robin by index, so other reads can send up to
1958 slots of S beats ahead of the oldest read's own 256 beats. A read that is malformed by its
partition alone is answered from one slot, which carries up to 256 beats. For a write, the tail
covers a write-through behind the completions of the other write-back entries, and its line
operations can wait behind a wrapping read for 8 slots of other reads each.

While a maintenance command runs, the figure does not hold. Each step of the command in the set of
one of the request's line operations can replay that operation once, for 5 cycles, and a step that
takes a freed write-back entry lengthens the wait of an operation that needs one, by a count that
can grow with the dirty lines in the cache. Some allowances of the figure are argued rather than
derived cycle by cycle. The 28 cycles of a fill refused for the retire credit hold while no
younger operation takes a credit, and it is not shown that younger operations cannot keep a fill
refused longer. The README's known issues list these steps.

While read hits arrive at every cycle and no other write is in flight, a write still completes
within a fixed time. With another write in flight its B can come later.

- The B of a write hit is valid at most 9 cycles after the write commits at T4 (cycle c). akg_data
  presents the completion on the return port in cycle c+3, when the write is at D3, and the front
  presents B three cycles later, in cycle c+6.
- The B of a write-through is valid at most 15 cycles after memory's B handshake (cycle m). The
  write-back buffer offers the completion in cycle m+3, akg_data asks for an empty T0 cycle in
  cycle m+4, and T0 is empty in cycle m+5. akg_data takes the completion in cycle m+11 and
  presents it on the return port in cycle m+12, and the front presents B three cycles later, in
  cycle m+15.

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
group, and the working-set order drawn afresh on every pass. The tests run 48 passes and count
the last 24, so the first half of the run is the warm-up. With many requests outstanding in one
set the policy settles more slowly, because a working-set line that misses while every permitted
bottom way awaits a fill is served without allocation and stays out until a later miss finds a
bottom way free. A fixed visit order does not settle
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
   * - fill answered SLVERR or DECERR on either beat
     - the higher of its two codes (DECERR over SLVERR) to every merged requester, as the
       Interface chapter gives it under Responses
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
     - line retired; logged
   * - data double-bit error on a read-modify-write
     - write not applied, SLVERR on B, also for a write merged into it
     - line retired; logged
   * - data double-bit error on an eviction
     - written back with ``m_axi_awuser[0]`` set, or, if a retire of the line knows that memory
       held the line good, only the words that applied writes changed or nothing (see Retired
       lines)
     - logged
   * - data single-bit error found by the scrubber
     - none
     - row rewritten unless an operation wrote it after the scrub read; logged
   * - data double-bit error found by the scrubber
     - none
     - line retired; logged
   * - tag error in one copy
     - the good copy is used
     - both copies rewritten; logged
   * - tag error in both copies of a way
     - SLVERR if the operation misses in every healthy way
     - way invalidated without a write-back; logged
   * - single-bit error in a buffer RAM
     - corrected data
     - logged
   * - uncorrectable word in the read data buffer
     - SLVERR on each R beat whose half-line holds the word
     - logged
   * - uncorrectable word in the write data buffer (data or strobes)
     - write not applied, SLVERR on B; a write merged into a fill gets SLVERR and the fill goes on
     - nothing written to the array or to memory; logged. A write hit on a clean line, or a fill
       whose every write is refused, retires the line, and a full-line write that allocated
       without a fetch still installs its line, with uncorrectable words, and the line is retired
       (see Retired lines)
   * - uncorrectable word in the write-back buffer, eviction
     - none
     - written back with ``m_axi_awuser[0]`` set and logged if the eviction writes that word.
       A word outside a strobed eviction's words neither poisons it nor is logged
   * - uncorrectable word in the write-back buffer, write-through
     - SLVERR on B
     - nothing written to memory; logged
   * - uncorrectable word in the write-back buffer, forward
     - SLVERR on the beats of the affected half-line
     - logged
   * - uncorrectable word in the MSHR line buffer
     - SLVERR on the affected half-line to every read target of the fill, and SLVERR on B to a
       write merged into the fill that writes only part of the word, which is then not applied
     - line filled, with each bad word stored as an uncorrectable codeword, and retired unless a
       merged write covered every bad word; logged

Every buffer RAM (the read data buffer, the write data buffer, the write-back data and strobe
RAMs and the MSHR line buffer) stores each 64-bit word with the same (72,64) code as the data
array. The 64 strobes of a write data buffer row or a write-back strobe row form one more word,
and a bad strobe word spoils both halves of its row. An eviction's strobes come from the word
mask held in its write-back entry and never from the strobe RAM, so a strobe row error on an
eviction has no effect and is not logged. One read
of a buffer row is one logged event, and a read that finds both kinds of error logs only the
uncorrectable one.

The write-back buffer reads and checks an entry's row as soon as the line has arrived, and sends the
write address only after that check, so the address carries the poison bit of what the W beats will
hold. Up to four checked lines wait ahead of the W channel, and an entry's row stays in the RAM
until one of them has room. A forward takes the RAM port ahead of that read, but a row with room
waits behind forwards for at most seven cycles, because the buffer then has akg_data ask for an
empty T0 cycle, which reaches the port with no forward. An eviction with an uncorrectable word among
the words it writes goes to memory once, with ``m_axi_awuser[0]`` set. A write-through with an
uncorrectable data or strobe word sends no write at all and completes with SLVERR. An entry logs
WBUF_UE once, on the first read that finds the bad word (a forward or the check before the address),
so the second attempt after a failed write-back, or a later forward, logs nothing more.

A lookup logs at most one tag error. If any way has both copies bad, the event is TAG_UE with the
lowest such way; otherwise it is TAG_CE with the lowest way that has one bad copy. Only that way is
rewritten, and later lookups of the set log and repair the others one at a time. A reserved way's
errors are neither logged nor repaired.

Failed lines
~~~~~~~~~~~~

A line whose write-back fails twice enters a four-entry failed-line table, and every operation on
a line in the table is answered SLVERR until software clears the entry. The line takes the lowest
free entry. An operation answered this way changes nothing: it touches no tag, replacement state,
MSHR or write-back entry, and it repairs no tag. When the table is full, the line is dropped, the
overflow flag is set and an FLT_OVF event carries the dropped line's address. The first line
dropped while the flag was clear is kept until the flag is cleared. While that flag is set, every
operation that does not hit is answered SLVERR and allocates nothing, in every partition, until
software clears the flag, because a dropped line's stale copy in memory would otherwise be
returned with OKAY. A merge, a forward and a write-through do not hit, so they are answered SLVERR
too.

The tag pipe compares an operation's line with the table at T1, in the same cycle as the
write-back buffer's CAM, and counts a line that enters the table in that cycle. The write-back
entry that held the line frees in that same cycle, so an operation always finds the line in one
of the two. The overflow flag is read at T3. A clear and an insertion in the same cycle are
applied in that order, so the new line can take an entry that is being cleared.

Clearing an entry tells the slice that you have handled the loss. The line's contents are then
undefined until it is written again. This includes a line whose failed write-back came from a
maintenance clean: the array can still hold a clean copy of it, which reads return until a later
eviction drops it without a write-back.

Retired lines
~~~~~~~~~~~~~

A line with uncorrectable data is evicted by a retire operation from akg_data through the tag
pipe. A read, a read-modify-write or a scrub read that finds an uncorrectable word raises one. An
eviction that finds one does not, because the line leaves anyway. A clean line is invalidated,
and a dirty line is read again and written back, with poison if that read is uncorrectable. The
retire operation carries the tag it was raised for and does nothing if the way now holds another
line. A retire raised by the scrubber acts on whatever line the way holds.

Two more cases raise a retire although the array holds no bad word that an access found. A write
hit that is refused for its write data buffer row raises one when the line was clean at the
write's commit, because the tag pipe has already marked the line dirty. A landing fill raises one
once it has merged its writes, when its line keeps an uncorrectable word or when every write
target it held was refused, because its tag is then dirty although nothing changed the line. A
write refused on a line that was already dirty raises nothing, because the line holds applied data
or a retire already covers it, but a failed read-modify-write raises one in every case.

A retire raised by a read, a failed read-modify-write or a refused write also says whether the
line was clean at that access. An operation deferred behind a pending write to its row keeps the
clean flag that it had when the tag pipe committed it, so it raises as it would have raised
undeferred. If it was, memory holds a good copy of every word, and the retire keeps a mask of the
64-bit words that applied writes changed since then, including writes that landed while the
operation was deferred and a write that lands in the cycle of the raise. A write is applied when it
lands in the array, and it counts only for the line that it was committed to. A write to a way's
previous line that waited behind another write to its row and lands after a fill has put a new
line in the way therefore changes no mask of the new line. A write that fails (another
read-modify-write of a poisoned half, or a write whose buffered data is uncorrectable) is not
applied and changes nothing, and a failed write of a line whose retire is pending joins that
retire. A write merged into the failed read-modify-write
is answered SLVERR too. A retire raised by the scrubber says nothing about the line's words, so an
eviction of the line, the scrubber's own retire included, takes the mask of a retire of the same
line that an access raised, when there is one. The retire then acts on a dirty line as follows:

- With no word changed, the line is invalidated without a write-back.
- With some words changed, the line is invalidated and written back with the strobes of those
  words only. ``m_axi_awuser[0]`` is set only if one of those words reads uncorrectable.
- A retire raised by a scrub read, or by a read or a failed read-modify-write of a line that was
  already dirty, writes the whole line back, with poison if a word is uncorrectable.

The write-back is decided when the retire's own eviction reaches the data array, after every
write committed before the retire has been decided, so a write counts exactly when it is applied,
whatever the order in which the writes are decided. An eviction of the line that commits before
the retire, in any cycle, takes the same decision. A retire that the tag pipe cannot carry out
for want of a write-back entry is offered again. Note that a retire whose eviction is dropped
still reads the line, and logs DATA_UE for its uncorrectable words as any read does, so a dirty
line retired after its fill kept a bad word logs DATA_UE as well as MLB_UE.

A read of the line before its retire commits hits and gets the data the array holds, with SLVERR
on each R beat whose half-line holds an uncorrectable word, and counts a HIT. A read after the
commit misses, fetches memory's copy, gets OKAY and counts a MISS. The retire of a clean line
commits a few cycles after its raise, and a dirty line's retire waits for a free write-back entry,
so which of the two outcomes a read gets around that time is free.

A full-line write to a line that is not in the cache allocates its MSHR without a fetch, so the
MSHR line buffer holds nothing of that line. When the write data buffer row of such a write is
uncorrectable, the write is not applied and gets SLVERR on B. The fill still installs the line,
but it stores every 64-bit word that no applied write of the fill covers as an uncorrectable
codeword. A fetched fill stores a word that its line buffer holds uncorrectable in the same way. A
read target of the fill, and any later read, therefore gets SLVERR on each R beat whose half-line
holds such a word. A write merged into the fill is applied when its own row is good, unless it
writes only part of such a word. That write gets SLVERR and changes nothing, not even the bytes it
writes in other words, because the rest of the word cannot be read back. The line keeps its
uncorrectable words, and the write does not count as applied below. Once the fill has merged its
writes, akg_data raises a retire for the line as for a failed read-modify-write on a clean line,
with the words that its applied writes changed. The line is invalidated without a write-back
unless a write merged into the fill or another write to the line was applied before the retire
commits, and in that case only the words those writes changed are written back, without poison.
A write to the line that fails changes nothing. Memory therefore keeps its old copy of every other
word, and a later read of the line fetches memory's merged copy and is answered OKAY. An
uncorrectable write data buffer row is logged once, as WDB_UE from the front write data buffer
source, and an uncorrectable line buffer word as MLB_UE. A read of the line before the retire
commits finds the uncorrectable words in the array and logs DATA_UE as any read does. An eviction
of the line before the retire commits takes the retire's decision, even when it commits before
the fill has merged its writes.

Retires wait in a queue of 16 entries in akg_data, and retires for the same row share an entry.
A retire never gets lost. When four or more are waiting, akg_data asks the tag pipe for a bubble
in every other cycle until the queue drains below four. akg_data also counts the retires that
operations already accepted may still raise (reads, writes that read a half or find their line
clean, scrub reads and fills that write the array), and keeps the queue entries and these credits
together within the queue with a margin of 8. While the margin is used up, a read or write that
hits is replayed and no fill enters the tag pipe. The scrubber starts a read only while the margin
and one more entry are free, so a scrub read never uses up the margin. A replayed operation is
answered later with the same response, and the counters count it once. With no retire waiting,
this happens only while more than 8 such operations are accepted and not yet decided, which needs
reads or writes deferred behind pending writes to their rows, or several fills waiting in akg_data
for their write targets' data. Read hits are then replayed, and their latency and bandwidth
figures do not hold under such traffic.

Patrol scrubber
~~~~~~~~~~~~~~~

The scrubber walks every row of the data array in the order ``set * WAYS + way``, reading both
banks of a row together. It reads only in a cycle that no data operation, deferred operation or
ready pending write uses, and only while the retire queue and credits leave one entry more than
the margin of 8 free (see Retired lines), so it never delays an operation. Its reads start at least
SCRUB_CTRL.INTERVAL cycles apart, and never closer than four cycles, so that each read is decided
before the next starts. With the reset value of 4 an idle slice reads every row once in
``4 * SETS * WAYS`` cycles (131072 in the large build, 32768 in the small one), a larger interval
stretches the pass in proportion, and traffic stretches it further. You can stop the scrubber
with SCRUB_CTRL.ENABLE, for example on a slice whose power budget has no room for it, and it then
reads nothing. Errors are then found only by the operations that read a row, so a single-bit
error can grow into a second flip in the same word before it is corrected.

Every scrub read that finds an error logs DATA_CE or DATA_UE with its set and way, like an
operation's read. A row with a single-bit error is rewritten with the corrected data through the
same queue as any other pending write. The rewrite is dropped if an operation wrote the row after
the scrub read or has a write to it pending, so stale data never overwrites newer data, and the
next pass finds any error that is left. A row with an uncorrectable word raises a retire for
whatever line the way holds when the retire is carried out. The retire is not raised if a write
or a fill landed on the row between the scrub read and its decision at D3, and a fill that lands
on the row later cancels the retire while it still waits behind another. A retire that goes
ahead after a later write evicts the line as that write left it, and writes it back if it is
dirty. Note that a bit flipped in the array may
be corrected by the scrubber before any operation reads it, so the corrected-error event can
precede the read.

Error log
---------

Every error event is logged by akg_regs. The units raise events on twelve sources that the log
takes in parallel, and each source raises at most one event per cycle. The scrubber reads only in
bank cycles that no operation uses, so it shares the data array's source. An event is one RAM read
(an operation's read or a scrub read) or one memory response. A read whose words show both a
corrected and an uncorrectable error is logged with the uncorrectable class only. A tag lookup
raises at most one event, with the worst class found over its ways and, in the address field,
the set and the lowest way with that class.

=====  =========  ==================================================================  ==========================================
class  name       raised when                                                         address field
=====  =========  ==================================================================  ==========================================
1      MALFORMED  a request fails a protocol check                                    AxADDR of the burst
2      FILL       a fetch is answered SLVERR or DECERR (one event per fetch)          line address
3      WBACK      an eviction's write-back fails twice (the line enters the           line address
                  failed-line table, or is dropped when it is full)
4      WTHRU      a write-through is answered with an error                           line address
5      DATA_CE    the data array corrects a single-bit error (read, read-modify-      set in bits [6 +: SET_W], way in bits
                  write, eviction or scrub)                                           [6 + SET_W +: WAY_W]
6      DATA_UE    the data array finds an uncorrectable error (same reads)            set and way as for DATA_CE
7      TAG_CE     one copy of a tag entry is bad and is repaired                      set and way
8      TAG_UE     both copies of a tag entry are bad                                  set and way
9      STATE      the replacement state of a set fails its parity or permutation      set in bits [6 +: SET_W]
                  check
10     FLT_OVF    a line that failed twice is dropped because the failed-line         line address
                  table is full
11     RDB_UE     the read data buffer finds an uncorrectable error                   row in bits 7:0, RAM id 1 in bits 11:8
12     WDB_UE     the write data buffer finds an uncorrectable error in the data or   row in bits 7:0, RAM id 2 in bits 11:8
                  the strobes
13     WBUF_UE    the write-back data or strobe RAM finds an uncorrectable error      entry in bits 7:0, RAM id 3 in bits 11:8
14     MLB_UE     the MSHR line buffer finds an uncorrectable error                   entry in bits 7:0, RAM id 4 in bits 11:8
15     BUF_CE     one of the four buffer RAMs corrects a single-bit error             row in bits 7:0, RAM id 1 to 4 in bits
                                                                                      11:8
=====  =========  ==================================================================  ==========================================

A line address is the 40-bit byte address of the line with bits 5:0 zero. Address bits that the
table does not name are zero.

Every event adds one to the 16-bit count of its class in ERR_COUNT, and several events of one
class in a cycle add as many. A count stops at 0xFFFF. Every event also sets IRQ_STATUS.ERROR.
While ERR_STATUS.VALID is clear, the first event is captured in ERR_STATUS and ERR_ADDR. When
several events arrive in the same cycle, the event of the lowest-numbered source below is
captured and the others set OVERFLOW. An event that arrives while VALID is set only sets
OVERFLOW. Clearing VALID clears the whole capture, and the next event is captured in full.

======  ============================================  =============================
source  unit                                          classes
======  ============================================  =============================
0       front protocol checks                         MALFORMED
1       front read data buffer                        RDB_UE, BUF_CE
2       front write data buffer                       WDB_UE, BUF_CE
3       tag pipe, tag entries                         TAG_CE, TAG_UE
4       tag pipe, replacement state                   STATE
5       tag pipe, failed-line table                   FLT_OVF
6       data array, reads of operations and scrubber  DATA_CE, DATA_UE
7       write-back buffer, fetch responses            FILL
8       write-back buffer, write responses            WBACK, WTHRU
9       write-back buffer, data and strobe RAMs       WBUF_UE, BUF_CE
10      MSHR line buffer                              MLB_UE, BUF_CE
11      unused, raises no event                       none
======  ============================================  =============================

The log shows an event in the capture, the counts and IRQ_STATUS within three cycles of the unit
raising it.

Maintenance
-----------

A maintenance command cleans, invalidates, or cleans and invalidates the lines of an address
range, of one set and way, or of the ways that a partition may allocate into. You describe the
command in the MAINT registers and start it with a write to MAINT_CMD. One command runs at a
time.

The engine in akg_regs takes MAINT_BASE, MAINT_LINES, MAINT_SETWAY and, for a partition command,
the partition's group mask when the MAINT_CMD write is accepted. You can write these registers
again while the command runs, to prepare the next one, and the running command does not see it.
A refused MAINT_CMD write changes nothing, not even the value that MAINT_CMD reads.

The engine breaks a command into steps and sends them to the tag pipe one at a time.
A step names one set, the ways it may act on and, for a range, the line addresses it may act on.
The tag pipe grants steps at T0 like any other operation, and a step gets at least one T0 slot in
every four cycles in which front operations also wait. The engine offers the next step in the
cycle after the last one reaches T4, unless the last one has to wait for MSHRs as described below.
At T4 a step acts on at most one way, so it needs at most one write-back entry.

=================  ============================================================================
scope              steps
=================  ============================================================================
address range      When MAINT_LINES is below the number of sets, one step per line, in
                   address order, on that line's set in every way. Otherwise one step per set,
                   from set 0 upward, in every way, acting on lines within the range
set and way        One step on the given set and way
partition          One step per set, from set 0 upward, on the ways of the groups in the
                   partition's group mask when MAINT_CMD is written
=================  ============================================================================

A partition command acts on every line in those ways, whichever partition brought it in. A mask
written while the command runs has no effect on it.

A way qualifies for a step when it holds a valid line, is not reserved for a fill, is one of the
step's ways, holds a line within the range for a range step, and, for a clean, is dirty. Clean
writes a dirty line back and clears its dirty bit. Invalidate writes the tag invalid, and clean
and invalidate also writes a dirty line back first. A line written back takes a write-back entry
and leaves through it as an eviction does. The engine sends a step again in these cases:

* The step acted on a way and another way of the set still qualifies.
* A qualifying way needed a write-back entry and none was free, so nothing was done. Until that
  step next commits, front operations do not take an entry that frees, so the step gets it.

A step acts on each of its ways at most once. The tag pipe reports the way it acted on, and the
engine removes that way from the step's ways before it sends the step again. Writes that dirty a
cleaned way again therefore cannot keep a step going, and a command under write traffic always
ends.

Ways reserved for fills are skipped, because their old line has already left as a victim, but the
command waits for those fills. When a step finds MSHRs it must wait for, the engine records them
at the step's first wait, waits until each recorded MSHR has committed its fill, and then sends
the step once more, so that it acts on a filled line that the command covers. An MSHR whose fill
commits in the cycle of the step's result is not recorded. It records nothing
at later waits of the same step, so misses that keep arriving in the set cannot starve it. A
range step by line waits for an MSHR that holds its line. Any other step waits for every
allocating MSHR that has reserved one of the step's ways in its set (and, for a range, whose line
is within the range).

A command completes when its last step has committed and every write-back entry that was occupied
in the cycle after that commit has had its B response, so memory then holds every line the
command cleaned. The engine waits for each such entry to free, and an entry that frees and takes
another line in the same cycle counts as freed, so later traffic cannot hold the command back.
Completion clears MAINT_STATUS.BUSY and sets MAINT_STATUS.DONE and IRQ_STATUS.MAINT_DONE. Every
accepted command that sends steps completes this way. A command with OP 0 and a range command
with MAINT_LINES 0 send no steps, and they complete without waiting for any write-back entry
(see MAINT_STATUS in Registers). A command written during initialization starts when
initialization ends, and MAINT_STATUS.BUSY reads 1 from the write. A command that steps through the sets sends one
step per set (2048 in the large build, 1024 in the small one) besides the steps it sends again,
and a step takes at least five cycles.

Counters
--------

Each partition has a HIT, a MISS, an EVICT and a WBACK counter. The counters count the outcome
of each operation as it commits at T4, and an operation that replays counts nothing until it
commits.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - event
     - counted as
   * - front line operation that hits (read or write)
     - HIT of the requester's partition
   * - front line operation that allocates, merges, is forwarded, is served without allocation,
       is written through, or is answered SLVERR at commit (a failed line, the failed-line
       overflow flag, or both copies of a tag bad)
     - MISS of the requester's partition
   * - allocating miss whose victim way held a valid line
     - EVICT of the requester's partition, and WBACK too if the line was dirty
   * - maintenance step that writes a dirty line back
     - WBACK of the partition in MAINT_CMD.PART
   * - fill, retire, scrub, retry of a failed write-back
     - nothing
   * - line operation of a malformed burst
     - nothing

The requester's partition is the one in AxUSER[1:0], also for a stash write that allocates into
another partition. Every front line operation that commits therefore counts exactly once as a HIT
or a MISS. A hit counts as a HIT even if its data later proves uncorrectable. A front operation
and a maintenance step can each add to the same WBACK counter in one cycle, and both are counted.
A counter shows an operation at most four cycles after its commit at T4. EVICT and WBACK are
taken from the victim's tag at commit, so an eviction that akg_data later drops without a
write-back (a line that failed a read-modify-write while clean) still counts WBACK, and a victim
way whose tag has both copies bad holds no valid line and counts neither. In the same way a
maintenance step that writes a dirty line back counts WBACK at T4 even when akg_data drops its
write-back.

System operations
~~~~~~~~~~~~~~~~~

Maintenance steps from akg_regs and retires from akg_data are system operations. T0 grants a fill
first, then a system operation or a front operation, and a retire goes before a step. A system
operation goes first when no front operation waits, and also after front operations have won
three arbitrations in which it waited, so it is granted at least once in every four cycles in
which both wait. One system operation is between T1 and T3 at a time.

A system operation looks its set up like a front operation and acts at T4. It uses the corrected
copy of each tag, treats a way whose copies are both bad as invalid, and neither logs nor repairs
tag or state errors. It never replays and
is never cancelled by a front replay. A younger front operation in the same set replays until the
system operation's tag write has reached the tag RAM, and one that forwards from a write-back
entry replays if the system operation took that entry. T0 stays empty while a system operation
is at T4, and its tag write never touches a reserved way. A line that a system operation writes back takes a write-back entry
as an eviction and is read by an EVICT data operation.

A way qualifies for a step when it is valid, not reserved, in the step's way mask, within the
step's line range for a range step, and dirty for a clean. A step acts on the lowest qualifying
way, reports that way, and reports whether another way still qualifies. The engine removes the
reported way from the step's way mask before it issues the step again, so a step acts on each way
of a set at most once.

=====================================  =========================================================
case at T4                             step action
=====================================  =========================================================
no way qualifies                       nothing
clean                                  the line is written back and its tag is written clean
invalidate                             the tag is written invalid, dirty data is discarded
clean and invalidate                   a dirty line is written back, the tag is written invalid
write-back needed, no entry free       nothing, the step asks to be issued again
a fill in the set during T1 to T3      nothing, the step asks to be issued again
=====================================  =========================================================

Each step also reports the MSHR entries it must wait for. For a range step these are the active
entries whose line lies in the range and in the step's set. For a step by set they are the active
allocating entries that have reserved a way of the set that is in the step's way mask. An entry
whose fill committed before the step reached T4 is left out. While akg_regs claims a write-back
entry for a waiting step, a front operation that needs one replays, so the step takes the next
entry that frees. A retire that found no free entry makes the same claim inside the tag pipe
until it reaches T4 again.

=====================================  =========================================================
case at T4                             retire action
=====================================  =========================================================
way reserved, invalid or other tag     nothing (a retire from the scrubber ignores the tag)
clean line                             tag written invalid
dirty line, entry free                 EVICT issued and tag written invalid. akg_data writes
                                       the whole line, only the words in the retire's mask, or
                                       nothing (see Retired lines)
dirty line, no entry free              nothing, akg_data offers the retire again
=====================================  =========================================================

A dirty line that akg_data knows to be clean in memory still takes a write-back entry, which
frees without a write address when akg_data drops the line.

Reset and initialization
------------------------

``rst_n`` resets the whole slice, and the memory controller and the agents are reset with it, so
no transaction survives. While it is low every VALID and READY output is low. After reset the tag
pipe writes every tag entry invalid and akg_repl writes every set's state to way order, each in
one pass over the sets. akg_data writes every row of both banks with zeros and valid check bits,
one row per bank per cycle (sets times ways cycles: 32768 in the large build, 8192 in the small
one). ARREADY, AWREADY and WREADY stay low until every walk is done. APB accesses are served from
the first cycle after reset.
