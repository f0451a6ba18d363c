Microarchitecture
=================

The slice is built from seven units joined by valid/ready handshakes, credits and fixed-latency
pipelines. The tag pipeline (T0 to T4) never stalls: an op that enters T0 leaves T4 four cycles
later, and a unit that receives an op from T4 must take it in that cycle. Every queue that a
pipeline stage writes into has room reserved before the op enters T0, so no stall propagates back
into a RAM pipeline. Signal names start with the sending unit (``fe_`` front, ``tp_`` tag pipe,
``rp_`` replacement, ``ms_`` MSHR, ``wb_`` write-back buffer, ``dt_`` data, ``rg_`` registers).

Geometry and parameters
-----------------------

The top level ``akg_slc`` takes five parameters. The Makefile selects the build.

======================  ========  ========  ========
parameter               large     small     formal
======================  ========  ========  ========
``WAYS``                16        8         8
``SETS``                2048      1024      4
``MSHRS``               32        16        4
``WBUFS``               16        8         2
``PARTS``               4         2         2
======================  ========  ========  ========

A line address is bits 39:6 of the byte address. Its low ``SET_W = log2(SETS)`` bits are the set
and the rest is the tag (``TAG_W = 34 - SET_W``). Ways are grouped in fours (``GROUPS = WAYS / 4``),
and group g holds ways 4g to 4g+3.

RAMs
----

Every RAM is an instance of ``akg_ram_sp`` (single port) or ``akg_ram_1r1w`` (one read and one
write port). An address presented with its enable in cycle c gives read data in cycle c+2. A write
in cycle c is seen by a read presented in cycle c+1. In the two-port RAM a read and a write of the
same row in one cycle return an undefined row, because the platform's macros leave that case open.
The behavioral model returns X in the simulator and a random row under Verilator, and every unit
either avoids the case or forwards the new row. A unit can also take the array output one cycle
after the address (``READ_REG`` 0) and put its own logic and register in the second cycle. The behavioral models provide ``flip_bit``, ``poke`` and
``peek`` for the testbench and are left out of synthesis, where arrays over 4,096 bits map onto
the platform's SRAM macros.

=============================  ========  ==========  =====================  ====================
RAM                            unit      type        large                  small
=============================  ========  ==========  =====================  ====================
tag, one per way               tagpipe   single      2048 x 62              1024 x 64
replacement state              repl      1R1W        2048 x 35              1024 x 18
data bank 0 and bank 1         data      single      32768 x 288 each       8192 x 288 each
MSHR line buffer, two halves   mshr      1R1W        32 x 288 each          16 x 288 each
write-back data                wbuf      1R1W        16 x 576               8 x 576
write-back strobes             wbuf      1R1W        16 x 72                8 x 72
read data buffer               front     1R1W        64 x 576               64 x 576
write data buffer              front     1R1W        64 x 648               64 x 648
=============================  ========  ==========  =====================  ====================

The testbench reaches the behavioral models through these instance paths below ``akg_slc``:

=============================  ====================================================
RAM                            instance
=============================  ====================================================
tag RAM of way w               ``u_tagpipe.u_array.g_way[w].u_ram``
replacement state              ``u_repl.u_state_ram``
data bank 0 and bank 1         ``u_data.u_bank0``, ``u_data.u_bank1``
MSHR line buffer halves        ``u_mshr.u_buffer_low``, ``u_mshr.u_buffer_high``
write-back data and strobes    ``u_wbuf.u_data_ram``, ``u_wbuf.u_strb_ram``
read data buffer               ``u_front.u_rdata.u_rdb``
write data buffer              ``u_front.u_write.u_wdb``
=============================  ====================================================

A data bank row is addressed as ``set * WAYS + way``. The read data buffer and the write data
buffer are addressed by slot, the write-back RAMs by entry and the line buffer halves by MSHR.
Every buffer row is made of 72-bit codewords coded as a data row is, word i in bits
``[72*i +: 72]`` with its data in the low 64 bits. A write data buffer row holds the eight data
words and then the strobe word (bits 647:576), and a write-back strobe row is one strobe word.
Each buffer checks its words in the RAM's second cycle, in place of the RAM's output register, so
the corrected data and the error flags arrive in the same cycle as the raw row did before.

Error codes
-----------

A tag entry holds ``{dirty, valid, tag}`` and is protected by an extended Hamming code
(``akg_secded_enc`` and ``akg_secded_dec``) with 6 check bits, giving 31 bits in the large build
and 32 in the small one. Each tag RAM row holds two such copies, copy 0 in the low bits. A data
row holds four 64-bit words, each followed by its 8 check bits, word 0 in the low bits. The code
places data bit i at the i-th codeword position that is not a power of two, starting at 3, and
the last check bit is the parity of the whole word. The decoder takes that parity over the
received data and check bits directly, beside the syndrome, so the correction waits for the
syndrome alone.

Tag pipeline timing
-------------------

======  ======  ============================================================================
stage   cycle   work
======  ======  ============================================================================
T0      c       arbitration; tag and state RAM addresses; a fill's tag write
T1      c+1     RAM access; ``tp_t1_line`` to the MSHR and write-back CAMs
T2      c+2     tag SECDED correction and copy select; CAM results ``ms_t2_*``, ``wb_t2_*``;
                state parity and permutation check
T3      c+3     way compare, pending-way mask, hazards against older commits; victim choice
T4/D0   c+4     commit; data op; MSHR, write-back, state and tag-write updates
D1      c+5     data RAM access
D2      c+6     data SECDED correction; ``ms_dt_fill_*`` for a fill committed at D0
D3      c+7     ``dt_ret_*`` for a read hit committed at D0
======  ======  ============================================================================

T0 grants, in priority order, a fill op, then a system op (a retire before a maintenance step) or
a front op. A system op goes first when no front op is offered, or when front ops have won the
last three arbitrations in which it waited, so it is granted at least once in every four such
cycles. A system op is not granted while another is in T1 to T3, because one set of operands is
held for it. T0 is left empty (a bubble) in a cycle
in which an op at T4 writes a tag or a system op is at T4, in the cycle after a write hit
commits, for k-1 cycles after a
fill with k targets commits, and once for each pulse of ``dt_hold_req``. A bubble reaches akg_data
four cycles later as a cycle with no data op, in which both banks, the WDB read port and the return
port are free for queued work. A bubble grants
nothing, not even a fill, because akg_data counts on the free bank cycle it brings. A fill is
never granted in a cycle in which T4 writes a tag, because the fill writes its own tag at T0. The
k of a fill is its target count when it commits, so a merge committed by an older op after the
grant is counted.

Front ops and replay
--------------------

A WRAP read that starts in the middle of a line and spans more than one line visits its start
line twice. The front holds back a write to that line until the read's last op has issued, so
both visits see the same state of the line, which is more than the interface promises.

The front offers one op at a time on ``fe_op_*`` and holds it until ``tp_op_ready``. Ops are
offered in issue queue order. Exactly one ``tp_cmt_valid`` report is made for every front op that
reaches T4, in issue order. A report with ``tp_cmt_replay`` cancels the op and every younger front
op still in T0 to T3, including one taken in that same cycle; no report is made for those. The
front then offers the replayed entry again. With ``tp_cmt_park`` it waits until it has seen
``tp_unpark`` since the report (an unpark in the same cycle counts). The tag pipe parks an op only
when no MSHR is free, and pulses ``tp_unpark`` when it grants a fill, which frees an entry at its
T4, so the parked op commits right behind that fill. An op whose ``fe_kill`` bit is set when it is
at T3 has failed a protocol check: it changes nothing and is reported as committed.

The read splitter's descriptor for an RDB slot (ID, offset, size, step mask, beat count, last
flag) is registered once and written into the slot tables in the cycle after the issue queue takes
the op. A read op reaches T4 four cycles after that grant at the earliest, so its line or its
killed commit always finds the descriptor written. The tables also hold the offset and the beat
count after the first beat, which lets a line that bypasses the RDB leave its first beat and enter
the line queue already stepped, with no adder behind the lookup by ``dt_ret_slot``. The extra cycle
is hidden behind the tag pipeline and does not change the read-hit latency.

The RDB picks a slot to drain from a register that holds the eligible slots (valid, at the head of
their ID and with their line back). It is loaded with the next state of those three flags, so the
round robin starts from flops, and a checker asserts that it equals them. The eligible set and its
part under the round-robin mask are each searched by a tree that gives the index of the lowest set
bit, and the masked set's index is taken when it has one. That index is the RAM address, and the
one-hot pick and the next mask are decoded from it. Synthesis maps a prefix over the 64 slots as a
ripple chain, so none is used.

The slots of one ID form a list in request order. Each slot keeps the index of its successor and of
its predecessor, both written when the slot is linked behind the ID's tail. When the RDB reads a
slot, every waiting slot compares its predecessor index with the RAM address, and the one that
matches enters the eligible set as the new head of its ID, so it can be picked in the next cycle.
One ID can therefore drain a line every cycle, as many IDs can. The compare sits beside the
decoder of the pick and adds no cycle to the hit path. The registered pick still looks up its
successor one cycle later, which is needed in two cases: after a bypass, and when the successor is
linked in the same cycle as its predecessor is picked. In those cases the successor drains two
cycles after its predecessor. The front checker asserts that the compare promotes exactly the
successor that the table holds for the picked slot (``a_rdb_follow``), and that the successor of a
buffer read is already a head when the registered pick looks it up (``a_rdb_head_kept``).

A returning line bypasses the RDB only in a cycle without a buffer read. The read takes
precedence, so the pick does not depend on ``dt_ret_slot``, and each slot's own flags are updated
from its own decode of the return slot with no OR over all slots behind it. A head line that
arrives beside a buffer read is written into the RDB and read later. A returning line is always
bound for a valid slot, so the bypass decision needs only the head flag of that slot, and it is
selected by a tree of two-way choices on ``dt_ret_slot``. Each slot also
keeps a flag for a descriptor of one beat, and the buffer read carries that flag beside the
descriptor. The line queue decides the push of a buffer read and that of a bypass apart from these
flags, forms both outcomes of its count, and lets the push choose last. The line queue keeps its
empty flag in a register beside its count, and the queue head and the arriving line are stepped by
separate adders, so every queue write is chosen by that flag alone. The read splitter forms the
beat count of a first op from the AR fields and that of a later op from the held burst, and picks
between them last. A returning line bypasses the RDB only with no buffer read in flight, so its
credit check reads the queue count alone. None of these changes adds a cycle, and the read-hit
latency stays at 9 cycles.

On the write side the tracker at the release pointer, in binary and one-hot form, the tracker at the
W pointer and the oldest staged line op are kept in registers and loaded ahead of the decisions that
use them. The zero flag of each tracker's pending count is derived from the previous flag and the
count's increment and decrement, not from the new count. These registers hold the same values as the
lookups they replace, and no write takes an extra cycle. Of the oldest staged op only the tracker
is held in a register, because the release decision compares it, and the other fields are read
from the staged table on their way into the op skid buffer. The staged ops also keep an empty flag
and a one-entry flag in registers, updated from the flush and the pop. While the staged head would
be empty its tracker register loads the assembly tracker in every cycle, so neither the flush nor a
pointer compare reaches its select, and the release pop drives 5 register inputs. The skid buffers on AR, AW, W and the released write ops keep their
oldest entry in a register of its own, so the line of a write op reaches the issue queue and the
tag pipeline without a read mux. A skid buffer forms the head it would have after a pop and the
head it would keep without one, and the pop chooses last, because it comes late from the consumer.

The issue queue offers the set index of a waiting op (the low 11 line bits, enough for the large
build) from a register that equals the entry at its issue pointer. The set index addresses the tag
RAMs in the cycle that it is offered, while the other fields go into the T0 register, so they are
read from the entry at the issue pointer. The index register is loaded from the entry at the head
on a replay, from the next entry when the tag pipe takes the op, and from the enqueue port when
that entry is written in the same cycle. The take and the hold are both formed without
``tp_op_ready``, which then selects between them, so the late ready drives 11 register inputs
instead of every field of the op. The enqueue grant is left out of these choices as well, because
the index is not read while nothing waits. An op that arrives while nothing waits is still offered
straight from the enqueue port. The tail entry is written in every cycle in which the queue has
room, whether or not an op is enqueued, so the enqueue grant does not reach the enables of the
entries.

The RDB's second read cycle has one valid flag for control and two registered copies of it, one
that selects between the buffered and the returning descriptor and one that selects between the
buffered and the returning line. Each wide select then has a driver of its own. The front checker
asserts that the index register, the staged head's tracker, the staged flags and the flag copies
each equal the lookup, compare or flag that they stand for (``a_iq_index``, ``a_w_stg_head``,
``a_w_stg_empty``, ``a_w_stg_one``, ``a_rdb_ram2_desc_valid`` and ``a_rdb_ram2_data_valid``).

Data ops
--------

The tag pipe sends at most one data op per cycle at T4, and akg_data must accept it. A system op
decides its EVICT late in T4, so akg_data treats the D0 cycle of every system op
(``tp_dop_sys``) as used: both banks are read, and no pending write lands, no deferred op is
reissued, no scrub read starts and no bubble credit is spent in it. The decisions that an EVICT
never reaches (write data and write-back buffer reads, fill counts) take ``tp_dop_cmt_valid``. The
cycle is not lost, because T0 is left empty while the system op is at T4 and the matching D0 cycle
four cycles later is free.

===========  =========================================================================================
kind         action in akg_data
===========  =========================================================================================
READ         Read both half-lines of (set, way); return the line on ``dt_ret_*`` to the RDB slot,
             SLVERR on a half with an uncorrectable word, and raise a retire for ``tp_dop_tag``
             (with an empty word mask when ``tp_dop_dirty`` is clear).
WRITE        Read the WDB slot; write its strobed bytes into the touched half-lines, by
             read-modify-write for a half that is not fully strobed; return a write completion.
             SLVERR and no write if the read of an RMW is uncorrectable (a retire is raised, with
             an empty word mask when ``tp_dop_dirty`` is clear) or if ``fe_wdb_rd_ue`` is set (a
             retire with an empty word mask is raised when ``tp_dop_dirty`` is clear).
EVICT        Read the line and pass it to write-back entry ``tp_dop_wbuf`` on ``dt_wb_*`` with the
             word mask of its retire on ``dt_wb_words`` (all ones without a retire) and the
             strobes of those words. ``dt_wb_poison`` is set if a masked word is uncorrectable,
             and ``dt_wb_drop`` if the mask is empty.
WTHRU        Read the WDB slot and pass data and strobes to the write-back entry, with
             ``dt_wb_drop`` if ``fe_wdb_rd_ue`` is set.
FWD          Read write-back entry ``tp_dop_wbuf`` through ``dt_wb_rd_*`` and return the line,
             SLVERR on a half flagged by ``wb_dt_rd_ue``.
FILL         Take ``ms_dt_fill_*`` two cycles later. With an OKAY response, apply the write targets
             in order over the line, write both half-lines of (set, way) unless ``tp_dop_noalloc``,
             then return the line to every read target and a completion to every write target.
             With an error response, write nothing and return the response to every target.
             A word flagged in ``ms_dt_fill_ue`` is stored with two data bits inverted, so it reads
             as a double error, and a read target gets SLVERR on its half. A write target whose
             WDB read has ``fe_wdb_rd_ue`` is not applied, and neither is one that writes part of
             a flagged word. Both are answered SLVERR and leave the line, its flagged words and
             the word mask unchanged. A target that covers a flagged word whole makes it good.
             With ``ms_dt_fill_nofetch`` every word is flagged, because the line buffer holds
             nothing of the line. A landing fill that keeps a flagged word after its merges, or
             whose write targets were all refused, raises a retire.
RESP         Return ``tp_dop_resp`` to the slot without touching the array (read or write by
             ``tp_dop_write``).
RETIRE       Not sent. A retire that writes its line back reaches akg_data as an EVICT.
===========  =========================================================================================

akg_data lands writes to a row in commit order. A read of a row that has a write pending returns the
merged data. Writes, fills and queued returns use the bank and port cycles that data ops leave free.
akg_data pulses ``dt_hold_req`` whenever queued work needs a cycle that the ops already in flight
will not leave free, so no queued item can be starved by a stream of read hits or forwards. A pulse
is sent only while no requested bubble is still owed, except under the throttles. Queued work
includes a deferred head, which reissues only in a D0 cycle with no data op, and a write-back row
while ``wb_dt_rd_wait`` is set and a FWD takes the write-back RAM port again. The return port
carries one item per cycle. A read hit returns in D3 unless an older item is still queued, so the
read-hit latency of 9 cycles from the AR handshake holds on an idle slice.

The write data of a fill target is registered once before it is merged, because the WDB error
flag arrives late and gates the enable of every line register. A fill with write targets
therefore returns its first target one cycle later than before. The return port is never given
to queued returns in a fill's own D2 cycle, even when the fill's first target does not take it,
because that decision comes late from the fill descriptor. A landed fill requests the port from a
register, so its first target leaves in the cycle after the fill finishes merging. A request
formed in the finish cycle reached the write-back buffer's completion port through the grant. Whether a target writes part of a
flagged word also gates those enables, so it is decided a cycle early from the WDB strobes as
they arrive and registered beside them. A merge applied in that cycle passes its updated flags
on to the check.

Retires and the scrubber
------------------------

An uncorrectable READ, WRITE or scrub read raises a retire at D3, and so does a WRITE with
``fe_wdb_rd_ue`` set whose line was clean. A landing FILL that keeps a flagged word or refused
every write target raises one a cycle after it finishes merging. It
takes the raise port in a cycle whose D2 holds no READ, WRITE or scrub read, and the fill leaves
its queue only after the raise. The retire queue holds 16 entries, one per row, and a raise for a
row that already waits merges into its entry (never into the head, which is offered or in
flight). A raise in the cycle that the head of a full queue leaves takes the head's slot as the
new tail. The head is offered on ``dt_rt_*`` from a registered copy of its entry and held until
``tp_rt_ready``. With four entries or more, ``dt_hold_req`` is raised in every other cycle, which
leaves T0 cycles for the tag pipe to grant the retires.

Word masks
~~~~~~~~~~

Every entry holds an 8-bit mask, one bit per 64-bit word of the line, of the words that an applied
write changed since memory's copy was last good. The mask is set as follows.

=======================================================  ======================================
event on the entry's row (and tag where one is named)     mask afterwards
=======================================================  ======================================
failed READ or WRITE of a clean line                      the words of the writes that landed
                                                          while it was deferred, and the same
                                                          for every entry of that row and tag,
                                                          the head included
FILL raise                                                the words its applied targets and the
                                                          writes to its line landing before the
                                                          raise touched, for every entry of
                                                          that row and tag
other raise creating an entry                             the head's mask when the head holds
                                                          the same row and tag, else all ones
other raise merging into an entry of the same tag         unchanged (a scrub raise never widens)
other raise merging into an entry of another tag          as for a new entry
WRITE of the entry's tag landing (not cancelled)          OR of the words with a strobe set
WRITE that fails                                          unchanged
FILL of the row at D0                                     the entry is voided and set to all
                                                          ones, the head is set to all ones
=======================================================  ======================================

A write counts only for the line that it was committed to. The merge stage carries the write's
tag, and every mask, lookup and fill entry compares it as well as the row, because a write to the
way's previous line that waited behind another write to its row can land after a fill has put a
new line in the way. A write landing in the cycle of a raise is added after the raise. A line is
clean when
``tp_dop_dirty`` (the hit way's dirty bit at T4) is clear. A deferred READ or WRITE keeps that flag
in its work queue entry and raises at its reissue as it would have raised undeferred. The retire
unit collects, for every deferred op, the words of the writes to its line that land from the cycle
the op would have reached D2 until the reissue's D1, and a clean raise at the reissue starts from
them, because those writes are younger and changed the line after the op found it clean. The
work queue matches the line of the op at D2 against its entries and registers the result for the
write's D3, so a reissued READ, which leaves the queue at its D0, still collects a write decided
at its D1. An entry that the scrubber
raised and that still holds all ones says nothing about a line, and every lookup skips it. The
lookup for an
EVICT at D2 takes, in this order, a raise with a known mask in the same cycle, a
FILL raising in the same cycle, the head that left at ``tp_rt_done_valid`` in the cycle before,
the head, the other entry of the row and tag, and a raise creating an entry in the same cycle.
Without a match the mask is all ones. A write to the line landing in the same cycle adds its
words. An EVICT deferred behind a pending write takes its mask in the cycle it would have reached
D2, and the words of writes to its line that land before it reissues are added. An EVICT deferred
while a landing FILL of its row and tag has not decided whether to raise waits for that fill's
mask, which arrives by the EVICT's reissue.

Retire write-back
~~~~~~~~~~~~~~~~~

The tag pipe ignores the mask. A retire that finds its line dirty at T4 claims a write-back entry,
issues an EVICT as the data op of that cycle and reports ``tp_rt_done_wb``. The EVICT reaches D2
two cycles later, and akg_data takes its write-back decision there. Ops reach D2 in commit order,
so every write committed before the retire is decided by then or is still pending on the row, and
the EVICT then defers as any other EVICT does. A write that fails changes no mask, so a line that
no applied write changed is dropped whatever the order of the decisions. A retire without a
write-back leaves the queue at ``tp_rt_done_valid`` and one with a write-back two cycles later, in
the EVICT's D2 cycle. A FILL into the invalidated way is younger than the EVICT and lands after it,
and it does not touch the mask of a head that waits for its EVICT.

Retire credit
~~~~~~~~~~~~~

akg_data counts the raises still owed. A READ, or a WRITE that reads a half or finds its line
clean, takes a credit at D0 (deferred or not), a scrub read at its start, and a FILL that lands in
the array at its capture two cycles after D0. The credit is given back in the cycle its raise reaches the queue,
merged or not, or in the cycle after the op is decided without a raise (the decision at D2 and the
fill queue's pop come too late for the room flag). ``dt_rt_room`` is registered from the next-state
count of entries and credits, and is set while their sum plus 8 is at most 16. The margin of 8
covers the six fills granted before the cycle that reads the flag and not yet captured, a fill
grant and a hit or a scrub read in that cycle (a scrub read never starts beside a data op). The
proof ``make formal-retire_credit`` shows that the sum of queued entries, credits and fills on
their way to a capture never exceeds 16 under these rules, so a raise never finds the queue full.

The scrubber has its own flag, registered from the same sum and set while the sum plus 9 is at
most 16. A scrub read adds at most one credit, so it cannot clear ``dt_rt_room`` for a hit at T4
in the next cycle. The proof also shows that this flag implies ``dt_rt_room``.

While ``dt_rt_room`` is clear, the tag pipe replays at T4 every front op that hits, without
setting its dirty bit and the arbiter grants no fill. Misses,
merges, forwards, write-throughs and system ops go on, so the queue keeps draining. The credit
is bounded by 29: four ops in D0 to D3, 16 deferred ops in the work queue, 8 fills in the fill
queue and one fill that left it in the cycle before. With no retire queued, hits replay only
while more than 8 credits are owed, which needs deferred reads or writes, or fills waiting for
their write targets' data, in that number.

The scrubber selects its row from registers only. It reads both banks in a cycle with no data op,
no deferred head and no ready head. The next read starts SCRUB_CTRL.INTERVAL cycles after the
previous start at the earliest, and never less than four cycles after it, so one scrub read is
decided at D3 before the next starts.
The enable and the wait that follows a read are taken from registered copies of the control
fields, and a down counter with a registered zero flag times the wait. A write that lands on the row in between drops both the rewrite and the
retire of that read, and a write to the row still queued at D3 drops the rewrite.

MSHR entries
------------

An entry is allocated at T4 with its reserved way and first target. A fetching entry sends one
fetch on ``ms_fetch_*`` (a line-aligned INCR of two beats with ARID equal to the entry) and
collects both beats in its line buffer. The fetch line is sent as two registered candidates, one
for a fetch taken in the last cycle and one for none, with ``ms_fetch_taken`` to choose. The
write-back buffer compares both candidates with its entries and uses ``ms_fetch_taken`` only to
pick between the two results, because ``wb_fetch_ready`` depends on that compare in the same cycle.
An entry allocated for a full-line write needs no fetch. When its line is complete (or at once
without a fetch) the entry raises ``ms_fill_valid``. It takes merges until its fill is granted
(``ms_t2_closed`` from then on) and holds at most four targets. The fill commits at T4, which frees
the entry; the descriptor and the line reach akg_data on ``ms_dt_fill_*`` exactly two cycles later.
The line buffer row is not rewritten before it has been read for that fill.

The unit follows each granted fill through its own four-stage copy of the grant index, so a
committing fill's entry, target count and promote flag come from registers rather than from the
tag pipe's T4 index. The target count and promote flag are read at the fill's T3 with a merge
that commits in that cycle added. A checker asserts that the copy equals ``tp_fill_cmt_idx``.

The unit's flops take their reset from a registered copy of ``rst_n``, so the unit enters and
leaves reset a cycle after the other units. ``ms_fill_valid``, ``ms_fetch_valid``,
``ms_dt_fill_valid``, ``ms_free_valid`` and ``ms_err_valid`` are held low while the copy is low,
which keeps the neighbours from acting on entries that are not yet reset in the first cycle of a
reset. No op reaches the unit in the extra cycle at the end, because the initialization walk
holds every port closed for thousands of cycles.

akg_regs takes the same kind of copy for its register files, error log, counters and maintenance
engine, and holds ``irq`` low while the copy is low. PREADY, PSLVERR and the setup-phase decodes
of a MAINT_CMD write and of the FLT_CLEAR and ERR_STATUS clears keep the port's reset, so a
transfer whose setup phase falls in the first cycle after reset is served. After a reset of one
edge that cycle comes before the copy has reset the registers, so while the copy is low the read
data of the registers behind it is their reset value and a MAINT_CMD write is judged against an
idle engine and a zero MAINT_SETWAY. The read data is selected in the setup phase from the
address port. Each register region has its own indexed
select, and the regions are ORed under their decodes, because a priority chain of address
compares did not fit in the cycle left after the port's input delay. The command start and
the log clear act in the cycle after the setup phase from those registered decodes alone.

Write-back entries
------------------

An eviction entry is allocated at T4 and receives its line from akg_data on ``dt_wb_*``. The entry
is then read round robin with the others that wait, once the hold ahead of the W channel (four
lines) has room for one more line, counting reads still in the RAM. A forward read takes the RAM
port ahead of it. When a forward holds off a row in cycle b, the unit sets ``wb_dt_rd_wait`` in b+1
and akg_data raises ``dt_hold_req`` in b+2. The tag pipe leaves T0 empty in b+3, and that bubble
reaches D0 in b+7 with no FWD, so the row is read by b+7 at the latest. A bubble that is already
owed arrives sooner. The row and its room in the hold both stay until the read. The row is decoded
two cycles after its read and placed in the hold with its line and its poison bit, which is the
entry's poison OR an uncorrectable word inside ``dt_wb_words``. Addresses go out in hold order, so
the W beats of the hold's head follow the AW order (AWLEN 1, AWID equal to the entry,
``m_axi_awuser[0]`` the poison bit). Data arriving in cycle a gives AWVALID in a+5 at the earliest
and the first W beat in the same cycle. A strobed eviction (``dt_wb_words`` not all ones) writes
byte strobes only on its words. An eviction frees on an OKAY B response. A write-through entry
receives data and strobes the same way; on its B response it offers a completion with memory's code
on ``wb_dt_cmp_*`` and frees when akg_data takes it. A fetch whose line matches an outstanding AW
waits for that write's B response. An entry logs WBUF_UE at most once, and its logged flag is
cleared when the entry is allocated, so every line that the entry holds can log its own bad row.
``wb_t2_hit`` matches every active entry; ``wb_t2_fwd`` only an eviction whose data has arrived,
that writes every word and is not poisoned, because the forward path carries no error code. A read
of a poisoned line therefore replays until the write-back is answered and then misses. A freed
entry's data stays readable until the entry is allocated again, and the tag pipe replays a forward
whose entry was reallocated by one of the three commits ahead of it.

Hazards and events
------------------

The CAM results at T2 show every commit up to the cycle before the op's T1. The tag pipe keeps
the last three commits and replays an op whose line one of them allocated, merged or wrote
through, rather than bypassing those updates. An op parks only when no granted fill is in T1 to
T3 or has committed in the last two cycles, so the front never waits for an unpark that has
already passed. An MSHR accepts a merge at T4 in the same cycle as its fill grant, and the fill
counts it.

The reserved-way mask ``ms_t2_rsv`` also shows commits only up to the cycle before the op's T1,
so it still holds the way of a fill that commits in the next three cycles. While the op is at
T2 those fills are at T3, at T4 or one cycle past T4, and the tag pipe clears their ways from the
mask as it registers it into T3. With the victims of the older allocations added, ``tp_rp_t3_rsv``
then holds exactly the ways still reserved when the op commits, and the victim choice sees a
registered mask and one OR.

A write whose line matches a way while ``wb_t2_hit`` is set replays, because the line is the
clean copy of a maintenance clean whose write-back is still in flight. A read of it hits.

The failed-line table is compared with the line at T1, beside the write-back CAM, and a line
inserted in that cycle is counted. The overflow flag is read at T3.

Counter events go to the requester's partition. One bundle (``tp_evt_*``) is sent one cycle after
a front op commits, with the hit, eviction and write-back flags of that op. A merge, a forward, a
write-through and an SLVERR answer count as misses. Tag errors, state errors and failed-line
overflows leave one cycle after T4 on three sources of their own, at most one event each per
cycle, so none is held or dropped. A lookup raises one tag event at most, for the way it
repairs. Error events for tags and state carry the set in ``err_addr[6 +: SET_W]`` and the way
above it, in ``err_addr[6 + SET_W +: WAY_W]``.

System ops
----------

A maintenance step or a retire enters T0 with its set and reads every way. Its operands are
loaded while it waits and no op of its kind is in T1 to T4, so the late grant does not gate
them. At T3 the ways are qualified from the corrected entries with the same-set bypass of older
commits applied. A range step compares the tag of both corrected copies of each way with its
bounds there and picks the copy last, and the set part of each bound is settled when the
operands are loaded. The reserved ways a system op sees count only victims of older ops that
commit, because a front replay at T4 does not cancel the system op. For each group of four
ways, T3 registers whether a way qualifies and the index and write-back need of the group's
lowest qualifying way, so at T4 the step's way and write-back need are a select over the groups
rather than a full pick. At T4 the picked way's tag is written, and a dirty line that leaves
takes the free write-back entry with an EVICT data op. T0 is left empty whenever a system op is at T4, whether it writes or not.

A system op never replays. A front op at T3 replays when a system op in its set is at T4 or
wrote a tag one or two cycles earlier, so system writes never enter the bypass of front
lookups. A step whose set saw a fill commit while the step was in T1 to T3 reports
``tp_mt_done_wait_wb`` and does nothing, and the engine issues it again. A step that acts reports
its way on ``tp_mt_done_way``.

A retire that reports ``tp_rt_done_retry`` claims the next free write-back entry inside the tag
pipe, as ``rg_mt_wb_claim`` does for a step, until the retire reaches T4 again. While either claim
is up, a front op that needs an entry replays. akg_data must offer the retire again, because
front evictions and write-throughs wait for it.

The tag pipe keeps a copy of the active MSHR entries (line, reserved way, non-allocating flag)
from its own allocations and fill commits. Every entry is compared with the held step in a
registered stage, and the result is updated with each cycle's allocation and fill, so
``tp_mt_done_ms`` includes an allocation made one cycle before the step's T4 and leaves out an
entry whose fill has just committed.

The T4 pick of a step carries the lowest qualifying way's tag through the same tree of pairs as
its index and dirty flag, so the tag write and the EVICT's tag wait for one mux per level. The
retire's way and one-hot select are registered at T3 and held at zero for a step, and the step's
pick is zero for a retire, so the outputs of the two kinds are ORed. After its last step a
command waits for the write-back entries that were busy at that moment. The engine applies
``wb_free_pulse`` a cycle after the buffer raises it, so the command completes a cycle after the
last of those entries frees. The snapshot takes ``wb_busy`` alone, without the delayed pulse,
because that pulse can belong to an entry just taken again by the last step's eviction. An entry
that frees and is taken again by other traffic in the cycle before the snapshot is therefore
waited for until its new line is answered. A command with no steps (OP 0, or a range with
MAINT_LINES 0) goes from its plan straight to completion and waits for no entry.

Modules
-------

Each unit is a top module with the submodules below. The tag pipe's lookup module holds T2 and
T3 and the system ops, and instantiates the commit module, which holds the T4 registers, the
commit history and the event outputs. The data unit's stage module holds D1 to D3, the return
port, the write-back hand-off and the retire queue.

==========  =================  ==============================================================
unit        top                submodules
==========  =================  ==============================================================
front       ``akg_front``      ``akg_front_geom``, ``akg_front_skid``, ``akg_front_freelist``,
                               ``akg_front_iq``, ``akg_front_rsplit``, ``akg_front_rdata``,
                               ``akg_front_write``
tagpipe     ``akg_tagpipe``    ``akg_tagpipe_arb``, ``akg_tagpipe_array``, ``akg_tagpipe_flt``,
                               ``akg_tagpipe_lookup``, ``akg_tagpipe_decide``,
                               ``akg_tagpipe_sysop``, ``akg_tagpipe_mswait``,
                               ``akg_tagpipe_commit``, ``akg_tagpipe_events``
repl        ``akg_repl``
mshr        ``akg_mshr``       ``akg_mshr_queue``
wbuf        ``akg_wbuf``       ``akg_wbuf_aw``, ``akg_wbuf_fetch``, ``akg_wbuf_wbeat``
data        ``akg_data``       ``akg_data_scrub``, ``akg_data_stage``, ``akg_data_row_dec``,
                               ``akg_data_ret``, ``akg_data_merge``, ``akg_data_retire``,
                               ``akg_data_wq``, ``akg_data_fill``, ``akg_data_hold``
regs        ``akg_regs``       ``akg_regs_errlog``, ``akg_regs_counters``, ``akg_maint``
==========  =================  ==============================================================

The tag pipe, data and write-back units were split into these modules with their behaviour meant
to be unchanged. ``make equiv EQUIV_REF=REV`` compares each unit of the working tree with the same
unit at revision ``REV``, with the RAM wrappers compared at their pins. ``EQUIV_BUILD``,
``EQUIV_RESET`` (``rst_n=0`` by default) and ``EQUIV_MODE`` set the build, the reset held before
the comparison and the claim. Against the revision before the split, the write-back unit was
proved equivalent at the large build. The tag pipe and data units stayed inconclusive at the large
build (the tag pipe after 7,200 s with the reset held, the data unit after 1,520 s without it) and
again at the small build with ``EQUIV_MODE=reset`` and a budget of 1,020 s, so the split of these
two units is not proved.

Unit interface
--------------

+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| signal               | width        | from    | to          | meaning                                                                                  |
+======================+==============+=========+=============+==========================================================================================+
| fe_op_valid          | 1            | front   | tagpipe     | A line op is offered at T0                                                               |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| fe_op_qid            | QID_W        | front   | tagpipe     | Issue queue entry of the op                                                              |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| fe_op_write          | 1            | front   | tagpipe     | Write op (else read)                                                                     |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| fe_op_line           | LINE_W       | front   | tagpipe     | Line address, bits 39:6                                                                  |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| fe_op_part           | PART_W       | front   | tagpipe     | Requester partition                                                                      |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| fe_op_alloc_part     | PART_W       | front   | tagpipe     | Partition that allocates (stash partition for a stash write)                             |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| fe_op_stash          | 1            | front   | tagpipe     | Stash write                                                                              |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| fe_op_slot           | SLOT_W       | front   | tagpipe     | RDB slot (read) or WDB slot (write)                                                      |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| fe_op_half           | 2            | front   | tagpipe     | Half-lines the op touches                                                                |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| fe_op_half_full      | 2            | front   | tagpipe     | Half-lines whose 32 strobes are all set (writes)                                         |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| fe_kill              | QDEPTH       | front   | tagpipe     | Per issue queue entry, op cancelled by a failed protocol check; sampled for the op at T3 |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_op_ready          | 1            | tagpipe | front       | The offered op enters T0 this cycle                                                      |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_cmt_valid         | 1            | tagpipe | front       | A front op leaves T4 (commit or replay)                                                  |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_cmt_qid           | QID_W        | tagpipe | front       | Its issue queue entry                                                                    |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_cmt_replay        | 1            | tagpipe | front       | The op and every younger front op are cancelled; re-issue from this entry                |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_cmt_park          | 1            | tagpipe | front       | With replay, re-issue only after tp_unpark                                               |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_unpark            | 1            | tagpipe | front       | A parked op may issue (pulse, may precede or follow the park)                            |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| init_done            | 1            | top     | front, regs | Tag, state and data initialization walks have finished                                   |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| dt_ret_valid         | 1            | data    | front       | Read data or a write completion returns (no backpressure)                                |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| dt_ret_write         | 1            | data    | front       | Write completion (else read data)                                                        |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| dt_ret_slot          | SLOT_W       | data    | front       | RDB slot (read) or WDB slot (write)                                                      |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| dt_ret_resp          | 4            | data    | front       | Response per half-line, [1:0] low half, [3:2] high half; writes use [1:0]                |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| dt_ret_data          | LINE_BITS    | data    | front       | Whole line for a read                                                                    |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| dt_wdb_rd_valid      | 1            | data    | front       | WDB read request                                                                         |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| dt_wdb_rd_slot       | SLOT_W       | data    | front       | WDB slot to read                                                                         |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| fe_wdb_rd_data       | LINE_BITS    | front   | data        | WDB data, two cycles after the request                                                   |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| fe_wdb_rd_strb       | 64           | front   | data        | WDB byte strobes, two cycles after the request                                           |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| fe_wdb_rd_ue         | 2            | front   | data        | Per half-line, an uncorrectable WDB word (a bad strobe word marks both halves)           |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| fe_err_valid         | 1            | front   | regs        | Error event                                                                              |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| fe_err_code          | ERR_W        | front   | regs        | Error class                                                                              |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| fe_err_addr          | ADDR_W       | front   | regs        | Address of the request                                                                   |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| fe_rdb_err_valid     | 1            | front   | regs        | RDB error event, one per buffer read                                                     |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| fe_rdb_err_code      | ERR_W        | front   | regs        | RDB_UE or BUF_CE                                                                         |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| fe_rdb_err_addr      | ADDR_W       | front   | regs        | Slot in bits 7:0, RAM 1 in bits 11:8                                                     |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| fe_wdb_err_valid     | 1            | front   | regs        | WDB error event, one per buffer read                                                     |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| fe_wdb_err_code      | ERR_W        | front   | regs        | WDB_UE or BUF_CE                                                                         |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| fe_wdb_err_addr      | ADDR_W       | front   | regs        | Slot in bits 7:0, RAM 2 in bits 11:8                                                     |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_rp_rd_valid       | 1            | tagpipe | repl        | An op (front, fill) enters T0 and reads the set state                                    |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_rp_rd_set         | SET_W        | tagpipe | repl        | Its set                                                                                  |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_rp_t3_group_mask  | GROUPS       | tagpipe | repl        | Groups the allocating partition may use, for the op at T3                                |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_rp_t3_rsv         | WAYS         | tagpipe | repl        | Reserved ways of the set at T3, older commits included                                   |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_rp_t3_dirty       | WAYS         | tagpipe | repl        | Ways valid and dirty at T3, older commits included                                       |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| rp_t3_victim_valid   | 1            | repl    | tagpipe     | A group is available (else no allocation), at T3                                         |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| rp_t3_victim_way     | WAY_W        | repl    | tagpipe     | Bottom way of the selected group, at T3                                                  |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| rp_t3_victim_dirty   | 1            | repl    | tagpipe     | The victim way is valid and dirty, at T3                                                 |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| rp_t3_err            | 1            | repl    | tagpipe     | Parity or permutation error found at T2; the set was reset to way order                  |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_rp_upd_valid      | 1            | tagpipe | repl        | The op at T4 commits (state written back)                                                |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_rp_upd_promote    | 1            | tagpipe | repl        | Promote tp_rp_upd_way (hit, or fill that merged a read)                                  |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_rp_upd_way        | WAY_W        | tagpipe | repl        | Way promoted                                                                             |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_rp_upd_alloc      | 1            | tagpipe | repl        | Allocating miss: counter moves past the group selected at T3                             |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| rp_init_done         | 1            | repl    | tagpipe     | State initialization walk finished                                                       |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_t1_valid          | 1            | tagpipe | mshr, wbuf  | Lookup address valid at T1                                                               |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_t1_line           | LINE_W       | tagpipe | mshr, wbuf  | Line address at T1                                                                       |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| ms_t2_hit            | 1            | mshr    | tagpipe     | An active entry holds the line (registered, T2)                                          |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| ms_t2_idx            | MSHR_W       | mshr    | tagpipe     | That entry                                                                               |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| ms_t2_closed         | 1            | mshr    | tagpipe     | Its fill op has been granted                                                             |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| ms_t2_full           | 1            | mshr    | tagpipe     | It holds four targets                                                                    |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| ms_t2_has_read       | 1            | mshr    | tagpipe     | It holds a read target                                                                   |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| ms_t2_noalloc        | 1            | mshr    | tagpipe     | It is a non-allocating read entry                                                        |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| ms_t2_rsv            | WAYS         | mshr    | tagpipe     | Ways of the T1 set reserved by active entries                                            |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| ms_free_valid        | 1            | mshr    | tagpipe     | A free entry exists (allocations up to the previous cycle counted)                       |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| ms_free_idx          | MSHR_W       | mshr    | tagpipe     | A free entry                                                                             |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_ms_alloc_valid    | 1            | tagpipe | mshr        | Allocate entry at T4                                                                     |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_ms_alloc_idx      | MSHR_W       | tagpipe | mshr        | Entry (ms_free_idx)                                                                      |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_ms_alloc_line     | LINE_W       | tagpipe | mshr        | Line                                                                                     |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_ms_alloc_way      | WAY_W        | tagpipe | mshr        | Reserved way                                                                             |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_ms_alloc_noalloc  | 1            | tagpipe | mshr        | Non-allocating read entry (no way)                                                       |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_ms_alloc_fetch    | 1            | tagpipe | mshr        | Fetch the line (0 for a full-line write)                                                 |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_ms_alloc_write    | 1            | tagpipe | mshr        | First target is a write                                                                  |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_ms_alloc_slot     | SLOT_W       | tagpipe | mshr        | First target's slot                                                                      |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_ms_merge_valid    | 1            | tagpipe | mshr        | Add a target at T4                                                                       |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_ms_merge_idx      | MSHR_W       | tagpipe | mshr        | Entry                                                                                    |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_ms_merge_write    | 1            | tagpipe | mshr        | Target is a write                                                                        |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_ms_merge_slot     | SLOT_W       | tagpipe | mshr        | Target's slot                                                                            |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| ms_fill_valid        | 1            | mshr    | tagpipe     | An entry requests its fill op                                                            |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| ms_fill_idx          | MSHR_W       | mshr    | tagpipe     | Entry                                                                                    |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| ms_fill_line         | LINE_W       | mshr    | tagpipe     | Line                                                                                     |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| ms_fill_way          | WAY_W        | mshr    | tagpipe     | Reserved way                                                                             |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| ms_fill_dirty        | 1            | mshr    | tagpipe     | Entry holds a write target                                                               |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| ms_fill_resp         | 2            | mshr    | tagpipe     | Fetch response (OKAY, or the error to return)                                            |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| ms_fill_noalloc      | 1            | mshr    | tagpipe     | Non-allocating entry                                                                     |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_fill_grant        | 1            | tagpipe | mshr        | The requested fill enters T0 this cycle                                                  |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_fill_cmt_valid    | 1            | tagpipe | mshr        | A fill op commits at T4 (entry freed)                                                    |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_fill_cmt_idx      | MSHR_W       | tagpipe | mshr        | Its entry                                                                                |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| ms_cmt_promote       | 1            | mshr    | tagpipe     | Entry tp_fill_cmt_idx merged a read (combinational)                                      |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| ms_cmt_ntgt          | 3            | mshr    | tagpipe     | Entry tp_fill_cmt_idx target count (combinational)                                       |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| ms_dt_fill_valid     | 1            | mshr    | data        | Fill descriptor, two cycles after tp_fill_cmt_valid                                      |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| ms_dt_fill_ntgt      | 3            | mshr    | data        | Target count                                                                             |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| ms_dt_fill_tgt_write | 4            | mshr    | data        | Target is a write, target 0 in bit 0                                                     |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| ms_dt_fill_tgt_slot  | 4*SLOT_W     | mshr    | data        | Target slots, target 0 in the low bits                                                   |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| ms_dt_fill_resp      | 2            | mshr    | data        | Fetch response                                                                           |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| ms_dt_fill_data      | LINE_BITS    | mshr    | data        | Line from the line buffer                                                                |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| ms_dt_fill_ue        | 8            | mshr    | data        | Per 64-bit word, uncorrectable in the line buffer (fetched fills with OKAY only)         |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| ms_dt_fill_nofetch   | 1            | mshr    | data        | The entry was allocated without a fetch                                                  |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| ms_err_valid         | 1            | mshr    | regs        | Line buffer error event, one per fill read                                               |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| ms_err_code          | ERR_W        | mshr    | regs        | MLB_UE or BUF_CE                                                                         |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| ms_err_addr          | ADDR_W       | mshr    | regs        | Entry in bits 7:0, RAM 4 in bits 11:8                                                    |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| ms_fetch_valid       | 1            | mshr    | wbuf        | Fetch request                                                                            |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| ms_fetch_idx         | MSHR_W       | mshr    | wbuf        | Entry, used as ARID                                                                      |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| ms_fetch_taken       | 1            | mshr    | wbuf        | A fetch was taken in the last cycle (registered wb_fetch_ready)                          |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| ms_fetch_taken_line  | LINE_W       | mshr    | wbuf        | Line of the fetch when ms_fetch_taken is set                                             |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| ms_fetch_kept_line   | LINE_W       | mshr    | wbuf        | Line of the fetch when ms_fetch_taken is clear                                           |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| wb_fetch_ready       | 1            | wbuf    | mshr        | Fetch accepted                                                                           |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| wb_ms_r_valid        | 1            | wbuf    | mshr        | R beat from memory (no backpressure)                                                     |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| wb_ms_r_idx          | MSHR_W       | wbuf    | mshr        | Entry (RID)                                                                              |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| wb_ms_r_last         | 1            | wbuf    | mshr        | RLAST (second beat, bytes 32 to 63)                                                      |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| wb_ms_r_data         | BEAT_W       | wbuf    | mshr        | RDATA                                                                                    |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| wb_ms_r_resp         | 2            | wbuf    | mshr        | RRESP                                                                                    |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| wb_t2_hit            | 1            | wbuf    | tagpipe     | An entry holds the line (registered, T2)                                                 |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| wb_t2_idx            | WBUF_W       | wbuf    | tagpipe     | That entry                                                                               |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| wb_t2_fwd            | 1            | wbuf    | tagpipe     | It holds the whole line and its data has arrived                                         |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| wb_free_valid        | 1            | wbuf    | tagpipe     | A free entry exists (allocations up to the previous cycle counted)                       |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| wb_free_idx          | WBUF_W       | wbuf    | tagpipe     | A free entry                                                                             |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_wb_alloc_valid    | 1            | tagpipe | wbuf        | Allocate entry at T4                                                                     |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_wb_alloc_idx      | WBUF_W       | tagpipe | wbuf        | Entry (wb_free_idx)                                                                      |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_wb_alloc_line     | LINE_W       | tagpipe | wbuf        | Line                                                                                     |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_wb_alloc_wthru    | 1            | tagpipe | wbuf        | Write-through (else eviction)                                                            |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_wb_alloc_slot     | SLOT_W       | tagpipe | wbuf        | WDB slot of a write-through                                                              |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_dop_valid         | 1            | tagpipe | data        | Data op at T4 (D0), no backpressure                                                      |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_dop_cmt_valid     | 1            | tagpipe | data        | The data op is a fill's or a front commit's (tp_dop_valid without a system op's EVICT)   |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_dop_sys           | 1            | tagpipe | data        | A system op is at T4; its EVICT, if any, comes on tp_dop_valid                           |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_dop_kind          | DOP_W        | tagpipe | data        | Kind                                                                                     |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_dop_set           | SET_W        | tagpipe | data        | Set                                                                                      |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_dop_way           | WAY_W        | tagpipe | data        | Way                                                                                      |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_dop_slot          | SLOT_W       | tagpipe | data        | RDB or WDB slot                                                                          |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_dop_write         | 1            | tagpipe | data        | Front op is a write (for RESP)                                                           |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_dop_half          | 2            | tagpipe | data        | Half-lines touched                                                                       |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_dop_half_full     | 2            | tagpipe | data        | Half-lines fully strobed                                                                 |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_dop_resp          | 2            | tagpipe | data        | Response for RESP, or a fill's fetch response                                            |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_dop_mshr          | MSHR_W       | tagpipe | data        | MSHR entry of a fill                                                                     |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_dop_wbuf          | WBUF_W       | tagpipe | data        | Write-back entry of an eviction, write-through or forward                                |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_dop_noalloc       | 1            | tagpipe | data        | Fill of a non-allocating entry                                                           |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_dop_tag           | TAG_W        | tagpipe | data        | Tag of the line a READ, WRITE or EVICT hit                                               |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_dop_dirty         | 1            | tagpipe | data        | The hit line was dirty before this op (READ, WRITE)                                      |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| dt_hold_req          | 1            | data    | tagpipe     | Request one T0 bubble (pulse per bubble)                                                 |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| dt_init_done         | 1            | data    | top         | Data initialization walk finished                                                        |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| dt_wb_valid          | 1            | data    | wbuf        | Line data for an entry                                                                   |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| dt_wb_idx            | WBUF_W       | data    | wbuf        | Entry                                                                                    |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| dt_wb_data           | LINE_BITS    | data    | wbuf        | Data                                                                                     |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| dt_wb_strb           | 64           | data    | wbuf        | Byte strobes (those of the masked words for an eviction)                                 |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| dt_wb_poison         | 1            | data    | wbuf        | A masked word is uncorrectable: written back with AWUSER poison                          |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| dt_wb_drop           | 1            | data    | wbuf        | Write nothing: an eviction frees without AW, a write-through completes with SLVERR       |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| dt_wb_words          | 8            | data    | wbuf        | Words to write (bit i: bytes 8i to 8i+7), all set except for a strobed eviction          |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| dt_wb_rd_valid       | 1            | data    | wbuf        | Forward read request (takes the RAM port ahead of the check read before the address)     |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| wb_dt_rd_wait        | 1            | wbuf    | data        | A row waited with room in the hold while a forward took the RAM port (registered)        |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| dt_wb_rd_idx         | WBUF_W       | data    | wbuf        | Entry                                                                                    |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| wb_dt_rd_data        | LINE_BITS    | wbuf    | data        | Entry data, two cycles after the request                                                 |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| wb_dt_rd_ue          | 2            | wbuf    | data        | Per half-line, an uncorrectable word in the forward read, with the data                  |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| wb_dt_cmp_valid      | 1            | wbuf    | data        | Write-through completion                                                                 |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| wb_dt_cmp_slot       | SLOT_W       | wbuf    | data        | Its WDB slot                                                                             |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| wb_dt_cmp_resp       | 2            | wbuf    | data        | Memory's B response                                                                      |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| dt_wb_cmp_ready      | 1            | data    | wbuf        | Completion taken                                                                         |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_init_done         | 1            | tagpipe | top         | Tag initialization walk finished                                                         |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| rg_gmask             | PARTS*GROUPS | regs    | tagpipe     | Group mask of each partition, partition p in bits [p*GROUPS +: GROUPS]                   |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_evt_valid         | 1            | tagpipe | regs        | A front op committed, one cycle after its T4                                             |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_evt_part          | PART_W       | tagpipe | regs        | Requester partition                                                                      |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_evt_hit           | 1            | tagpipe | regs        | HIT (else MISS)                                                                          |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_evt_evict         | 1            | tagpipe | regs        | The allocation evicted a valid line                                                      |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_evt_wback         | 1            | tagpipe | regs        | That line was dirty                                                                      |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_tag_err_valid     | 1            | tagpipe | regs        | Error event (TAG_CE or TAG_UE), one cycle after T4 or the drop                           |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_tag_err_code      | ERR_W        | tagpipe | regs        | Error class                                                                              |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_tag_err_addr      | ADDR_W       | tagpipe | regs        | Set and way                                                                              |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_state_err_valid   | 1            | tagpipe | regs        | Error event (STATE), one cycle after T4 or the drop                                      |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_state_err_code    | ERR_W        | tagpipe | regs        | Error class                                                                              |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_state_err_addr    | ADDR_W       | tagpipe | regs        | Set                                                                                      |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_flt_err_valid     | 1            | tagpipe | regs        | Error event (FLT_OVF), one cycle after T4 or the drop                                    |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_flt_err_code      | ERR_W        | tagpipe | regs        | Error class                                                                              |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_flt_err_addr      | ADDR_W       | tagpipe | regs        | Dropped line's byte address                                                              |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| dt_err_valid         | 1            | data    | regs        | Error event                                                                              |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| dt_err_code          | ERR_W        | data    | regs        | Error class                                                                              |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| dt_err_addr          | ADDR_W       | data    | regs        | Set and way                                                                              |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| dt_rt_valid          | 1            | data    | tagpipe     | Retire offered, held until tp_rt_ready                                                   |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| dt_rt_set            | SET_W        | data    | tagpipe     | Set                                                                                      |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| dt_rt_way            | WAY_W        | data    | tagpipe     | Way                                                                                      |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| dt_rt_tag            | TAG_W        | data    | tagpipe     | Tag the retire was raised for (zero for the scrubber)                                    |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| dt_rt_any            | 1            | data    | tagpipe     | Raised by the scrubber: act on whatever line the way holds                               |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| dt_rt_room           | 1            | data    | tagpipe     | The retire queue has room for every raise a hit or a fill granted now may add            |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_rt_ready          | 1            | tagpipe | data        | Retire granted at T0                                                                     |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_rt_done_valid     | 1            | tagpipe | data        | The retire is at T4                                                                      |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_rt_done_retry     | 1            | tagpipe | data        | No write-back entry was free: nothing done, offer it again                               |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_rt_done_wb        | 1            | tagpipe | data        | The retire issued an EVICT of its dirty line in this cycle                               |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| wb_busy              | WBUFS        | wbuf    | regs        | Entry occupied                                                                           |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| wb_free_pulse        | WBUFS        | wbuf    | regs        | Entry freed in this cycle                                                                |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| wb_fail_valid        | 1            | wbuf    | tagpipe     | An eviction's second write-back failed, high in the cycle its entry frees                |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| wb_fail_line         | LINE_W       | wbuf    | tagpipe     | Line of that eviction                                                                    |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| wb_fill_err_valid    | 1            | wbuf    | regs        | Fetch answered with an error, one event per fetch                                        |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| wb_fill_err_code     | ERR_W        | wbuf    | regs        | FILL                                                                                     |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| wb_fill_err_addr     | ADDR_W       | wbuf    | regs        | Line address                                                                             |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| wb_wr_err_valid      | 1            | wbuf    | regs        | Write-back failed twice, or write-through answered with an error                         |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| wb_wr_err_code       | ERR_W        | wbuf    | regs        | WBACK or WTHRU                                                                           |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| wb_wr_err_addr       | ADDR_W       | wbuf    | regs        | Line address                                                                             |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| wb_ram_err_valid     | 1            | wbuf    | regs        | Write-back data or strobe RAM error event, one per row read                              |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| wb_ram_err_code      | ERR_W        | wbuf    | regs        | WBUF_UE or BUF_CE                                                                        |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| wb_ram_err_addr      | ADDR_W       | wbuf    | regs        | Entry in bits 7:0, RAM 3 in bits 11:8                                                    |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| rg_mt_valid          | 1            | regs    | tagpipe     | A maintenance step is offered, held until tp_mt_ready                                    |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| rg_mt_op             | 2            | regs    | tagpipe     | 1 clean, 2 invalidate, 3 clean and invalidate                                            |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| rg_mt_set            | SET_W        | regs    | tagpipe     | Set to look up                                                                           |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| rg_mt_ways           | WAYS         | regs    | tagpipe     | Ways the step may act on                                                                 |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| rg_mt_range          | 1            | regs    | tagpipe     | Act only on lines in [rg_mt_lo, rg_mt_hi]                                                |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| rg_mt_lo             | LINE_W       | regs    | tagpipe     | Lowest line address of the range                                                         |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| rg_mt_hi             | LINE_W       | regs    | tagpipe     | Highest line address of the range                                                        |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| rg_mt_wb_claim       | 1            | regs    | tagpipe     | A step waits for a write-back entry; front ops needing one replay                        |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_mt_ready          | 1            | tagpipe | regs        | The step enters T0 this cycle                                                            |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_mt_done_valid     | 1            | tagpipe | regs        | The step is at T4, four cycles after tp_mt_ready                                         |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_mt_done_acted     | 1            | tagpipe | regs        | It wrote the tag of one way                                                              |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_mt_done_wback     | 1            | tagpipe | regs        | That way's dirty line was written back (EVICT issued)                                    |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_mt_done_more      | 1            | tagpipe | regs        | Another way of the set still qualifies                                                   |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_mt_done_wait_wb   | 1            | tagpipe | regs        | Nothing done; issue the step again                                                       |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_mt_done_way       | WAY_W        | tagpipe | regs        | The way the step acted on, with tp_mt_done_acted                                         |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_mt_done_ms        | MSHRS        | tagpipe | regs        | MSHR entries the step covers that are active after every older commit, at T4             |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_rt_done_acted     | 1            | tagpipe | testbench   | The retire invalidated its way                                                           |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_tag_lost_valid    | 1            | tagpipe | testbench   | A way of the T4 set is invalidated because both tag copies are uncorrectable             |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_tag_lost_way      | WAY_W        | tagpipe | testbench   | That way                                                                                 |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| rg_flt_clear         | 4            | regs    | tagpipe     | Clear failed-line entry i (pulse per bit)                                                |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| rg_flt_ovf_clear     | 1            | regs    | tagpipe     | Clear the overflow flag and the dropped line (pulse)                                     |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_flt_valid         | 4            | tagpipe | regs        | Failed-line entry i is valid                                                             |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_flt_line          | 4*LINE_W     | tagpipe | regs        | Line of entry i in bits [i*LINE_W +: LINE_W]                                             |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_flt_ovf           | 1            | tagpipe | regs        | A line was dropped while the table was full                                              |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
| tp_flt_drop_line     | LINE_W       | tagpipe | regs        | First line dropped since the flag was clear                                              |
+----------------------+--------------+---------+-------------+------------------------------------------------------------------------------------------+
