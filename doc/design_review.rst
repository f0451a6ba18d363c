Design review
=============

The plan was reviewed before design work by reviewers who had only the requirements and the plan,
and who reported only faults they could show with a failing case. A second review of the plan
added cases 15 to 20, a review of the changes made for them added rows 21 to 27, and the Murphi
models added rows 28 and 29. A review of the check bits in the buffer RAMs, the error log, the
counters, maintenance, retires and the failed-line table added rows 30 to 39, and a review of the
fix for row 30 added rows 40 to 45. Row 46 was found while the retire queue was reworked for
timing, by reading its RTL, and row 47 by a top-level test of requests that meet. Rows 48 to 51
come from the change of the write-back buffer that reads a row before its address. Rows 52 and 53
are the changes made for the retire's undecided writes and the retire queue's overflow, a review
of those changes added rows 54 to 57, and a top-level test of those windows added row 58. A
review of the retire, credit, write-back hold, timing and scrub changes added rows 59 to 67. A
top-level test of forwards at one per cycle added row 68, a read of every port that a stream of
operations can hold off added row 69, and a review of the fix for row 68 added row 70. Rows 71
and 72 are the refused writes and the fills with bad words that left lines to memory, rows 73 to
75 were found while fixing them, and a review of those fixes added rows 76 to 79. The data unit
testbench found row 80 while row 75 was fixed, and row 81 came from a top-level test of resets of
one edge. Rows 82 to 84 came from deriving the progress figure for ordinary traffic, row 82 from
a probe of the read channel. The table keeps each finding, its fix and the test or run that covers
it. A row whose test does not exist yet says so.

.. list-table::
   :header-rows: 1
   :widths: 4 30 10 30 26

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - A fill writes its tag at T0 into a reserved way whose old tag has a flipped bit; an older
       operation that read the old tag commits an ECC repair at T4 and writes the old tag back over
       the new line.
     - data corruption
     - No tag write other than the fill's own touches a reserved way, and an ECC error in a
       reserved way fails no operation. The fill's tag write itself stays at its own T0 (row 20).
     - ``repair_against_fill``; the tag pipe checker asserts that no T4 tag write touches a reserved way; the pipeline model
   * - 2
     - A clean victim stays in its reserved way while its line is written elsewhere; the fill gets
       DECERR, the reservation drops and the victim's old tag and data come back.
     - data corruption
     - An error fill writes an invalid entry into the reserved way.
     - ``error_fill_clean_victim``; ``mem_errors`` answers fills with SLVERR and DECERR
   * - 3
     - A write hits the tag of a reserved way, whose data the fill then overwrites.
     - data corruption
     - A reserved way never matches, for any operation.
     - ``victim_rewrite``
   * - 4
     - A partial write to a row reads at cycle c and writes at c+3; a younger fully strobed write to
       the same row writes at c+1 and is lost.
     - data corruption
     - Writes to a row land in commit order; a later write merges into the pending one or waits.
       An assertion in the data array's checker watches the order.
     - ``half_write_order``; the data unit testbench; the data checker asserts the landing order
   * - 5
     - Back-to-back read hits take every bank cycle, so a partial write never finds a slot and its B
       never comes.
     - hang
     - T0 stays empty in the cycle after every write hit, and the data array can ask for more empty
       cycles for any queued work.
     - ``write_among_hits``; the data unit testbench
   * - 6
     - A fill with several targets needs one read buffer write and one write buffer read per target
       in one pass.
     - capacity
     - At most four targets per entry; a fill with k targets takes k T0 cycles in all.
     - ``merge_four``
   * - 7
     - A failed eviction write-back frees its entry and a later read returns memory's stale copy
       with OKAY; a write-through was answered before memory failed it.
     - data corruption
     - A write-through returns memory's B code. A failed eviction is retried once and then enters a
       four-entry failed-line table whose lines answer SLVERR.
     - ``write_through_error``; ``failed_lines``; retries in the miss-path unit testbench
   * - 8
     - A double-bit error in the tag of a dirty line loses its address, and a later read returns
       stale memory data.
     - data corruption
     - Two SECDED copies per tag entry; only an operation that misses in every healthy way gets
       SLVERR when both copies are bad.
     - ``flip_tag_one_copy`` (one copy); ``error_log`` and ``error_storm`` (both copies); the tag pipe unit testbench
   * - 9
     - A per-set clean step with sixteen dirty ways needs every write-back entry at once, and a step
       waiting on a reserved way is starved by misses to its set.
     - hang
     - One way per step, first claim on the next free write-back entry, reserved ways skipped, a
       step that meets an MSHR waits for it.
     - ``maint_bound``
   * - 10
     - Flipping one position bit and the counter bit keeps parity and leaves a group with two
       bottoms.
     - state inconsistent
     - T2 also checks that every group's positions form a permutation and resets the set.
     - ``state_double_flip``; the replacement unit testbench (double flips that keep parity)
   * - 11
     - Under pipelined traffic a working-set line's second touch merges into its MSHR, so the line
       stays at the bottom and is evicted every pass.
     - target missed
     - A fill whose entry merged a read promotes the new line once.
     - ``scan_resist_pipelined``, which misses the target (see the README known issues); the tag pipe unit testbench (promotion at fill)
   * - 12
     - A fixed visit order of the working set settles near 50 % (pairs) or 0 % (sweeps) hits.
     - target definition
     - None in the policy. The measured pattern draws the working-set order afresh every pass, and
       the tests report the fixed orders beside it.
     - ``scan_fixed_orders`` (pairs 50 %, sweeps 0 %), reported beside ``scan_resist``
   * - 13
     - Blind replays while the MSHR file is full cost about 1.2 cycles per miss in the small build,
       which leaves it below 45 %.
     - target missed
     - An operation parked on a full MSHR file issues right behind the fill that frees an entry;
       the turnaround budget is 68 cycles.
     - ``stream_miss`` and ``stream_turnaround`` (turnaround measured at 69 cycles against the 68-cycle budget, target met)
   * - 14
     - 1.6 adder-widths per stage is over the 600 MHz clock, and T0 carried the protocol checks.
     - timing
     - About 1.3 adder-widths per stage; T0 holds arbitration and RAM addressing only; protocol
       checks run beside the first issue.
     - ``make synth`` per unit; paths that still miss are in the README known issues
   * - 15
     - Four dirty victims fill the failed-line table; a fifth fails twice, only the overflow flag
       is set, and a later read of its line returns memory's stale data with OKAY.
     - data corruption
     - While the overflow flag is set, every operation that misses is answered SLVERR and allocates
       nothing, until software clears the flag. Written into the specification for the error log.
     - ``failed_lines``
   * - 16
     - The write-back data, MSHR line buffer, read data buffer and write data buffer RAMs hold data
       without check bits, so one flipped bit under backpressure returns or writes back wrong data.
     - data corruption
     - (72,64) check bits in all four RAMs, the strobes included. A single-bit error is corrected;
       an uncorrectable word gives SLVERR to a reader, poison to memory or a refused write.
     - ``flip_buffers``; ``error_log``; the front and miss-path unit testbenches
   * - 17
     - A partial write to a clean line meets a double-bit error; the tag was already marked dirty,
       so the retire writes back the bad line with poison over the good copy in memory.
     - data corruption
     - A retire request from a failed read-modify-write says that the line was clean before, and
       the retire invalidates it without a write-back unless a later write was applied. Then only
       the words that applied writes changed are written back, without poison (row 44).
     - ``retire_lines`` (a failed read-modify-write on a clean line, with and without a later
       write, which checks the strobes of the write-back)
   * - 18
     - A write-through completion waits for the return port while read hits use it every cycle.
     - hang
     - The data array asks the tag pipe for an empty T0 cycle whenever queued work needs one.
     - ``write_through_error``
   * - 19
     - An invalidate walked by sets skips a reserved way, completes, and the fill then installs
       memory's old data for a line inside the range.
     - data corruption
     - A set, partition or set-and-way step also waits for an MSHR that has reserved a way in its
       set if the command covers that MSHR's line or way. Written into the specification.
     - ``maint_reserved``
   * - 20
     - A streaming miss took three T0 cycles (lookup, fill, and the fill's tag write at T4), which
       caps the large build at 67 % of 32 bytes per cycle.
     - target missed
     - The fill writes its tag in its own T0 cycle, where the tag port is idle; the way stays
       reserved until the fill commits.
     - ``stream_miss`` (92.75 % of 32 bytes per cycle, large build)
   * - 21
     - An operation issued just before a fill's grant merges into the entry after the grant, so a
       target count taken at the grant gives the fill too few cycles, and a write merged late is
       missing from the filled line.
     - data corruption
     - The fill's cycle count and its target list are taken when the fill commits, after every
       older merge. Operations behind the fill that match its line replay.
     - ``merge_four``; ``merge_sweep`` (reads and writes sent at every cycle from 12 cycles before
       the fetch's last beat to 15 after it)
   * - 22
     - A fill with write targets reads them from the write data buffer after its commit, so the
       merged line is not ready in the fill's own bank cycle.
     - data corruption
     - The fill's array write waits in the data array's pending writes until its last write
       target's data is in; reads of the row take the merged data, and the data array asks for an
       empty T0 cycle to land it.
     - ``merge_four``; fills with four targets in the data unit testbench
   * - 23
     - A fill granted in the empty T0 cycle that a partial write hit left takes the bank cycle the
       write was waiting for, so under back-to-back read hits the write never lands.
     - hang
     - An empty T0 cycle grants nothing, not even a fill.
     - the tag pipe unit testbench checks that a bubble grants nothing; ``write_among_hits``
   * - 24
     - A set or partition maintenance step that waits for MSHRs reserving ways in its set is
       starved when misses keep arriving in that set.
     - hang
     - At its first wait the step records the covered MSHRs of its set and waits only for those;
       ways reserved later are skipped. Written into the specification for maintenance.
     - ``maint_reserved``
   * - 25
     - A write to the other half of a clean line commits between a failed read-modify-write and
       its retire, and the retire invalidates the line without writing that data back.
     - data corruption
     - Any write to the line behind the failed one, or committed before the retire, clears the
       clean-before flag; a write merged into the failed read-modify-write also gets SLVERR.
     - ``retire_lines``; the data unit testbench
   * - 26
     - The line of a failed read-modify-write is evicted as a dirty victim before its retire
       commits, and is written back with poison over memory's good copy.
     - data corruption
     - The data array keeps the failed line and its flag until the retire commits, and one cycle
       after it, and an eviction of that line in the window drops the write-back.
     - the data unit testbench (evictions one to three cycles before the retire's T4, alone and
       behind a second failed write); ``failed_rmw_evict``; ``a_evict_before_retire`` in the data
       checker
   * - 27
     - A line dropped while the failed-line table is full has no recorded address, so after
       software clears the overflow flag its stale copy is read with OKAY.
     - data corruption
     - The error log keeps the first dropped line's address and counts the rest; the specification
       of the error log must say what those lines return after the clear.
     - ``failed_lines`` (FLT_DROP, the overflow flag, misses refused until the clear)
   * - 28
     - A read of a line written whole through a write-through entry is forwarded the new data,
       memory then refuses the write, and later reads return the old data.
     - data corruption
     - Only eviction entries forward; a write-through entry makes every op on its line replay
       until memory answers. Found by the message model.
     - ``read_behind_write_through``
   * - 29
     - With every MSHR's fill already in T1 to T3, an op that finds no free MSHR parks after the
       last unpark has passed and waits for ever.
     - hang
     - An op parks only when no fill is in flight or has just committed; otherwise it replays at
       once. Found by the pipeline model.
     - ``park_behind_fills`` (the hang needs three MSHRs or fewer, so the shipped builds check
       only the bound)
   * - 30
     - A full-line write allocates without a fetch and its write data buffer row is uncorrectable;
       the write is dropped but the fill still installs the stale line buffer contents as the line.
     - data corruption
     - The MSHR flags a fill that was allocated without a fetch, and akg_data stores every word
       that no applied write of that fill covers as an uncorrectable codeword, so readers get
       SLVERR on those halves. The fill then raises a retire that is clean unless an applied write
       merged into the fill or another write to the line committed before it. An eviction that
       commits before the fill has decided waits for that decision.
     - ``full_write_flip`` at the top level; the data unit testbench (full-line writes without a
       fetch, with a good and a bad row, with writes merged or committed behind them, and evictions
       right behind the fill or before the retire); the miss unit testbench checks the flag; the
       MSHR checker asserts that such a fill starts with a write
   * - 31
     - A retire from a failed read-modify-write waits while its way is invalidated and refilled with
       the same line by a full-line write; the retire then finds a dirty line with the clean flag
       still set and drops the new data.
     - data corruption
     - Every data op other than a read to the retire's set and way clears the clean flag. With
       word masks, a fill of the row voids a waiting entry and gives the head a full mask until
       the fill's own retire gives it the fill's mask (row 54).
     - the data unit testbench (a fill voids a waiting retire of its row)
   * - 32
     - A maintenance clean leaves the line valid and clean while its write-back entry is in flight;
       a write hits it, the line is evicted dirty into a second entry, and memory may complete the
       two write-backs in either order.
     - data corruption
     - While a write-back entry holds a line every operation on it replays except a read, which
       hits the array. The invariant allows a clean way beside its own clean's entry.
     - the tag pipe unit testbench (a cleaned line read beside its write-back entry); ``a_write_not_held`` in the invariant checker
   * - 33
     - A clean's write-back fails twice and the line enters the failed-line table while the array
       keeps a clean copy; after software clears the entry the copy is later dropped and memory's
       stale data is read.
     - data corruption
     - None in the design. The specification says that a line's contents are undefined after
       software clears its failed-line entry until the line is written again.
     - specification only
   * - 34
     - A set step of a partition clean finds all ways dirty; writes re-dirty each cleaned way
       before the step reaches the last one, so the step never ends.
     - hang
     - The tag pipe reports the way a step acted on, and the engine drops it from the step's ways
       before issuing the step again.
     - the register unit testbench (a responder that always reports more); ``a_way_once`` in the register checker; ``maint_bound``
   * - 35
     - A set step records an MSHR whose fill committed while the step was in T1 to T4, and waits
       for a free pulse that has already passed.
     - hang
     - The MSHR mask lists only entries still active after every older commit, and the engine
       drops an entry whose fill commits in the report cycle.
     - the register and tag pipe unit testbenches; ``maint_reserved``
   * - 36
     - A command's completion waits on busy levels of write-back entries; an entry freed and
       reallocated in one cycle under a write-back stream never shows idle.
     - hang
     - The write-back buffer reports each entry's free as a pulse, and completion waits for those
       pulses.
     - the register unit testbench (an entry freed and reallocated in one cycle)
   * - 37
     - A retire of a dirty line that finds no free write-back entry retries behind front misses
       that take every freed entry.
     - hang
     - A retire that retried claims the next free write-back entry, as a waiting step does.
     - the tag pipe unit testbench (``a_retry_claims``)
   * - 38
     - Two ways of one set with single-bit tag errors, or data and scrub errors together, raise
       more events in a cycle than one source can carry, and one is lost.
     - lost event
     - One tag event per lookup with its worst class. The scrubber reads only in bank cycles that
       no operation uses, so the data array's source never carries two events in a cycle.
     - the tag pipe unit testbench (one event for a lookup with three bad ways); ``error_storm``
   * - 39
     - A front miss's write-back count and a maintenance step's write-back arrive in one cycle and
       the counter adds one.
     - lost event
     - The write-back counter adds up to two per cycle.
     - the register unit testbench (two write-backs in one cycle); ``counters``
   * - 40
     - A fill without a fetch whose first write failed lands, and an eviction of the line that was
       deferred behind the fill decides before the fill has merged, finds no retire and writes the
       line back with poison over memory's good copy.
     - data corruption
     - An eviction deferred behind such a fill of its row and tag waits for the fill's decision.
     - the data unit testbench (evictions right behind the fill); the data checker asserts that
       the drop decision waits
   * - 41
     - The line of a failed write waits for its retire with the clean flag set, and a later write
       to the line that also fails clears the flag, so the retire writes the line back with poison
       although no write was applied.
     - data corruption
     - Only a write that lands adds its words to the retire's word mask, and a failed
       read-modify-write on a line whose retire waits joins that retire. The write-back is decided
       at the D2 of the retire's own eviction, after every older write is decided (row 52).
     - the data unit testbench (a second failed write, a write with a bad buffer row, a failed
       write after a fill without a fetch, writes undecided at the retire's T4);
       ``a_rt_words_applied`` and ``a_rt_drop_unless_applied`` in the data checker;
       ``retire_bad_writes`` at the top level (see row 58)
   * - 42
     - A full-line write merged behind the failed one covers every word, yet the line is retired
       and written back with poison, so later reads of data answered OKAY get SLVERR.
     - wrong response
     - The fill raises a retire only if a flagged word is left after its merges.
     - the data unit testbench (a full-line merge leaves no retire)
   * - 43
     - A write merged into such a fill writes part of a word that no applied write covers, and the
       rest of the word would come from the line buffer's stale contents.
     - data corruption
     - A target that writes part of a flagged word gets SLVERR and changes nothing, as for a word
       that the line buffer holds uncorrectable. It is applied neither to the line nor to its
       flagged words, and it leaves the clean flag set, so the line is dropped without a
       write-back.
     - the data unit testbench (refused merges into a failed full-line write, of part of a word
       and of a whole word with part of another, and into a fetched fill with a flagged word);
       ``full_write_partial_merge``
   * - 44
     - A partial write merged into such a fill is applied and answered OKAY, and the retire then
       writes the line back with poison, so that write's data and memory's good copy of the other
       words both read SLVERR afterwards.
     - wrong response
     - The retire keeps a mask of the words that applied writes changed, and the line is written
       back with the strobes of those words only, poisoned only if one of them is uncorrectable. A
       fetch at that point was rejected, because the tag is already valid and every op that hits
       the way would wait a memory round trip.
     - the data unit testbench (strobed evictions against the model's mask); ``full_write_flip``
       and ``full_write_word_merge``; ``a_wb_words_applied`` and ``a_wb_words_nonzero`` in the
       data checker
   * - 45
     - Reads of such a line before its retire, a scrub read of it and the retire's own eviction
       each log DATA_UE, although the event was logged once as WDB_UE.
     - log wrong
     - The specification states these extra DATA_UE events.
     - the data unit testbench; ``full_write_flip`` checks WDB_UE exactly once and does not bound
       DATA_UE
   * - 46
     - With 16 retires queued, a raise in the cycle that the head leaves is written into the
       head's slot and then cleared with it. The raise is lost, the count stays at 16 with 15
       entries valid, and the queue never pops again once its head reaches the empty slot.
     - hang
     - The pop clears the head's valid bit before the push sets the tail's, so the raise takes the
       freed slot as the new tail, and the row match keeps the new tail.
     - the data unit testbench (a raise meeting a pop with 16 and with 15 retires queued);
       ``a_rt_count_valid`` in the data checker; ``retire_overflow`` at the top level
   * - 47
     - A write-back that fails twice while the failed-line table is full sets IRQ_STATUS.FLT, and
       the drop's error event sets it again a cycle later, so software that clears the cause in
       that cycle finds it set again.
     - wrong status
     - The cause is set only by the second failure of a write-back, which either enters the table
       or drops its line.
     - ``irq_flt_meets_insert``; the register unit testbench (an overflow error event alone
       leaves the cause clear)
   * - 48
     - An eviction whose write-back data row turns out uncorrectable after its address went out
       without poison is sent with every strobe clear, then sent again with poison, so memory
       sees two writes of one line and the first carries no poison.
     - wrong write
     - The row is read and decoded before the address, which carries the poison of what the
       beats hold. A write-through with an uncorrectable row sends nothing and completes with
       SLVERR. The address leaves three cycles later than before.
     - ``flip_buffers`` and ``error_log`` (flipped rows held behind four lines that wait for W);
       ``a_aw_after_decode`` and ``a_aw_poison_known`` in the write-back buffer checker; the
       memory model counts the writes of each eviction
   * - 49
     - A strobed eviction writes only some words, and a double-bit flip in a word outside them
       while the entry waits poisons the address, so memory marks a good write poisoned.
     - wrong response
     - The check before the address counts only the words the eviction writes, for poison and
       for the log.
     - ``full_write_partial_merge``
   * - 50
     - The AW latency check expected an address one cycle after an eviction's data arrived, which
       no longer holds when the hold ahead of the W channel is full or a forward read takes the
       RAM port.
     - false check
     - The check now asserts that a decoded row offers its address in the next cycle
       (``a_aw_offer``), and the invariant checker keeps the bound on how many other addresses
       may pass.
     - every top-level test with W backpressure (``backpressure``, ``flip_buffers``)
   * - 51
     - A write-back that memory fails is read and decoded again for its second attempt, and the
       same uncorrectable word is logged a second time.
     - log wrong
     - An entry logs WBUF_UE once, on the first read that finds the word, forward reads included.
     - ``error_log``; ``failed_lines``
   * - 52
     - A write to a line whose retire waits commits before the retire but is still undecided when
       the retire commits, and then fails. It counted as applied, so the clean line is written
       back with poison over memory's good copy.
     - data corruption
     - The tag pipe writes back every dirty retired line, and akg_data decides the write-back at
       the eviction's D2, where every older write is decided or still pending on the row, in which
       case the eviction defers. The head retire waits for that decision, and a fill into the
       invalidated way leaves its mask alone. The 15-cycle wait and the pending-write tracker are
       gone.
     - the data unit testbench (failed and good writes committed one to three cycles before the
       retire's T4); ``a_rt_wait_evict``, ``a_rt_wait_no_fill`` and ``a_rt_drop_unless_applied``
       in the data checker; ``retire_bad_writes`` (see row 58)
   * - 53
     - Reads of more than 16 distinct failing rows fill the retire queue, and a raise into the
       full queue is lost unless the head leaves in the same cycle.
     - hang
     - akg_data counts a credit for every op that may raise and holds ``dt_rt_room`` low while the
       queue and the credits leave less than 8 entries. Without room the tag pipe replays hits,
       grants no fill and the scrubber starts no read.
     - ``make formal-retire_credit`` (unbounded); ``a_rt_no_overflow``, ``a_rt_owed_bound`` and
       ``a_rt_room_owed`` in the data checker, ``a_hit_needs_room`` and ``a_fill_needs_room`` in
       the tag pipe checker; the tag pipe unit testbench takes the room away at random;
       ``retire_overflow``
   * - 54
     - A failed read-modify-write raises a retire on a clean line. The line is invalidated and
       refilled with the same tag by a full-line write whose buffered row is uncorrectable, while
       the retire waits at T0 behind fills. A fill of the row set the head's mask to all ones, so
       the retire writes the new line back whole with poison.
     - data corruption
     - A fill of the row sets the head's mask to all ones, and the fill's own retire then gives
       every entry of its row and tag the fill's mask (the words its applied targets covered).
     - the data unit testbench (refill of the line while its retire waits at the head)
   * - 55
     - A read of a failing clean line creates a second retire entry beside the head, whose mask
       is empty. The new entry started with all ones, and an eviction that took its mask wrote
       the line back whole with poison.
     - data corruption
     - An entry created for the row and tag of the head starts with the head's mask, a landing
       write adds its words to every entry of the row, and an eviction takes the oldest entry's
       mask. A scrub entry never widens the mask of a tagged entry.
     - the data unit testbench (a read raise beside the head, then an eviction and a write)
   * - 56
     - The room flag for retires was registered from registered counts, so it missed the events
       of two cycles, and a raise could be released from the credit a cycle before it reached the
       queue.
     - hang
     - The flag is formed from the next count and credit, and a raise gives its credit back in the
       cycle it reaches the queue. A fill takes its credit at its capture, so the margin is 8,
       which the proof shows enough.
     - ``make formal-retire_credit``
   * - 57
     - Reads and read-modify-writes deferred behind pending writes hold credits that the planned
       bound of 12 left out, so hits replay under deferred-write traffic with no retire waiting.
     - performance
     - A credit is counted per deferred read or read-modify-write (a full-row write takes none),
       the bound is 29, and the specification states the effect on read hits and on the progress
       bound.
     - ``a_rt_owed_bound`` in the data checker; read-hit latency and bandwidth are unchanged in
       ``read_hit_latency`` and ``read_hit_bandwidth``
   * - 58
     - A read finds a double-bit error in a clean line and raises a retire, and writes whose
       buffered rows are uncorrectable then commit to the line. They fail, but their T4 marks the
       tag dirty, and the read's retire had a full mask, so the line is written back whole with
       poison.
     - data corruption
     - The tag pipe passes the hit way's dirty bit with every data op, and a read of a clean line
       raises its retire with an empty mask, as a failed read-modify-write of a clean line does.
     - the data unit testbench model; ``retire_bad_writes``, which still fails because a refused
       write leaves a clean line dirty (README known issues)
   * - 59
     - A fill installs a clean line with an uncorrectable word from the MSHR line buffer, and a
       partial write to another word of the half hits while the fill's row write is pending. The
       write is deferred, fails at its reissue and raised a full mask because a deferred op kept
       no dirty flag, so the retire wrote the line back whole with poison although no write was
       applied.
     - data corruption
     - Each work queue entry keeps the op's ``tp_dop_dirty``, and a reissued op raises with the
       mask it would have raised undeferred.
     - the data unit testbench (a fill with a bad word, then a deferred partial write), which
       fails with the fix taken out
   * - 60
     - The write-back buffer held WVALID low until its AW handshake, and a memory controller that
       waits for WVALID before AWREADY then never completes either, so every write-back stops.
     - hang
     - The W beats of the hold's head are offered once their address is presented, without
       waiting for AWREADY, and stay in AW order.
     - no test yet, because the memory model has no mode that holds AWREADY until WVALID; the
       write-back buffer proof orders data beats by address presentation
   * - 61
     - The specification said an eviction's strobes are all ones whatever its strobe row holds. A
       design built from it writes an uncorrectable word of a strobed eviction over memory's good
       copy without poison.
     - document gap
     - The specification states that an eviction's strobes come from the word mask held in its
       entry, and that only a word the eviction writes poisons it and is logged. The forward read
       is described as taking the RAM port ahead of the check read before the address.
     - ``full_write_partial_merge`` (row 49)
   * - 62
     - The retire table of the specification still invalidated a dirty line flagged clean without
       a write-back. With every write-back entry busy the design asks for the retire again and
       later frees an entry without a write address, which a model built from the table does not
       expect.
     - document gap
     - The table gives one row for a dirty line with a free entry, whose EVICT akg_data writes
       whole, masked or not at all. The counters section says that a maintenance write-back counts
       WBACK at T4 even when akg_data drops it.
     - ``retire_lines``, ``retire_overflow`` and the data unit testbench
   * - 63
     - The microarchitecture gave the scrub spacing as three cycles after a read, while the
       specification and SCRUB_CTRL give four, so an idle pass took 98,304 or 131,072 cycles
       depending on the chapter.
     - document gap
     - The microarchitecture says that a read starts INTERVAL cycles after the previous start, and
       at least four, which is what the scrubber counts.
     - ``scrub`` and ``scrub_control``
   * - 64
     - A command with OP 0 or MAINT_LINES 0 completes within eight cycles by the Registers chapter,
       but after every busy write-back entry frees by the specification.
     - document gap
     - The RTL completes a command without steps from its plan and waits for no entry, so the
       specification now exempts it. The microarchitecture states that the snapshot after the
       last step takes the busy flags alone, so an entry freed and taken again in the cycle
       before it is waited for until its new line is answered.
     - ``maint_commands`` checks the eight cycles with no write-back outstanding. No test writes
       such a command while write-backs are outstanding.
   * - 65
     - No progress bound is derived while the retire credit has no room or four or more retires
       are queued, although completion within a bound is an acceptance invariant.
     - document gap
     - The progress figure of the Specification counts two replays for the credit per front
       operation and one per fill, and 28 cycles for each fill refused for the credit after the
       commit of the request's last line operation, and it is stated while no retire waits, which
       needs a RAM error. The 28 cycles hold while no younger operation takes a credit. It is not
       shown that younger operations cannot keep a fill refused longer (README, known issues).
     - none needed (documents only). The port checker checks the figure in every test.
   * - 66
     - A scrub read could take the last credit of the margin, clearing the room flag so that a read
       hit at T4 in the next cycle replayed, although the specification says the scrubber never
       delays an operation.
     - performance
     - The scrubber starts a read only while the queue and credits plus 9 are at most 16, from a
       flag of its own registered beside ``dt_rt_room``.
     - ``make formal-retire_credit`` (``a_scrub_room``, ``a_scrub_inside``); ``a_scrub_room``,
       ``a_scrub_room_inside`` and ``a_scrub_keeps_room`` in the data checker. No test measures
       a hit replayed by a scrub read. Note that the scrub read holds its credit until its
       decision, so a hit in the next few cycles can still replay when other ops bring the credits
       to the margin in that window. This case is left open.
   * - 67
     - The unit interface table listed the retire signals twice with two meanings of
       ``dt_rt_room``, the WBUF_UE rule did not say when an entry may log again, and the hold was
       said to need room for four lines.
     - document gap
     - The duplicate rows (and the duplicate ``wb_fail_*`` rows) are removed, the logged flag is
       said to clear at allocation, and the hold reads an entry when it has room for one more
       line, counting reads still in the RAM.
     - none needed (documents only)
   * - 68
     - Forwards commit in every cycle while checked write-back rows wait for the data RAM port, which
       each forward takes ahead of them. No row is read, so the evicted lines never reach memory
       and a maintenance clean started beside them never completes.
     - hang
     - A row that waits with room in the hold while a forward takes the port sets
       ``wb_dt_rd_wait``, and akg_data counts it as queued work that asks for an empty T0 cycle.
       That cycle reaches D0 with no forward, so the row is read at most seven cycles after the
       first forward that holds it off.
     - ``wbuf_forward_starve`` in both builds; ``a_row_read_bound`` in the write-back buffer
       checker; ``make formal-wbuf_live`` and ``make formal-data_land``
   * - 69
     - An operation deferred behind a pending write is reissued only in a D0 cycle with no data op.
       With a data op committing in every cycle after its write has landed, a deferred READ never
       returns and a deferred EVICT never gives its line to its write-back entry.
     - hang
     - A deferred head that a data op holds off counts as queued work that asks for an empty T0
       cycle, so it is reissued at most six cycles after the first cycle it is held off.
     - ``a_reissue_bound`` in the data checker; ``make formal-data_land``. No test holds a
       deferred head off with a data op in every cycle.
   * - 70
     - The documents still listed the queued work that asks for an empty T0 cycle without the
       write-back row read or a deferred operation, gave no bound on the wait that forwards add,
       and had no row for ``wb_dt_rd_wait``.
     - document gap
     - The Specification names both kinds of work and states the seven-cycle bound once. The
       Microarchitecture adds the new signal and describes the request.
     - none needed (documents only)
   * - 71
     - A write hit on a clean line whose write data buffer row is uncorrectable is answered SLVERR,
       but the tag pipe has already marked the line dirty, so a later eviction writes memory's own
       data back although no write was applied. A one-beat write that misses after a retire,
       merges into a fetched fill and is refused there leaves the filled line dirty in the same way.
     - wrong write
     - A refused write of a line that was clean at its commit raises a retire with an empty word
       mask, and a fill whose every write target is refused raises one too, so the line is
       invalidated and its eviction dropped unless an applied write changed it. Such writes and
       every landing fill hold a retire credit.
     - ``retire_bad_writes`` (both builds, simulator and Verilator); ``refused_write_merge`` and
       ``refused_hit_then_write``; ``a_rt_refused_clean`` and ``a_fill_retire_raised`` in the data
       checker; the data unit testbench
   * - 72
     - A fetched fill with an uncorrectable MSHR line buffer word stores the word bad and raises no
       retire. A later write dirties the line, and a later read retires it with a full mask, so
       the line goes back whole with poison over memory's good copy of that word.
     - data corruption
     - A landing fill raises a retire whenever its line keeps an uncorrectable word, fetched or
       not, with the words that its applied writes changed.
     - ``fill_bad_word_write``; ``a_fill_retire_raised``; the data unit testbench (a fetched fill
       with refused and applied merges)
   * - 73
     - A fill also marked its line dirty when a front write to the line was in T1 to T4 at its
       grant. That write replays, and if it is then refused for its write data buffer row it finds
       the line dirty, raises no retire, and the line goes back to memory unchanged.
     - wrong write
     - The fill's dirty bit is the MSHR entry's own. Writes in T1 to T3 replay on the fill hazard,
       and a write at T4 can only have merged into an entry that a write allocated.
     - the tag pipe unit testbench, whose model gives the filled tag the entry's dirty bit. No
       top-level test reaches the window.
   * - 74
     - A read or read-modify-write of a clean line deferred behind a pending write raised its retire
       at its reissue with an empty mask. A younger write to the line that had landed in the
       meantime was not in the mask, so the retire could drop a write answered OKAY.
     - data corruption
     - The retire unit collects, for every deferred op, the words of the writes that land on its
       row from the cycle it would have reached D2, as it did for deferred evictions, and adds
       them to a clean raise at the reissue.
     - the data unit testbench (random traffic, seed 1, found by the data checker's mask checks)
   * - 75
     - A write to the way's previous line that waited behind another write to its row and lands
       after a fill of a new line has delivered its data is counted as a change of the new line.
       Its words go to memory with the new line's retire, with poison if one of them holds an
       uncorrectable word of the new line.
     - wrong write
     - A write counts only for the line that it was committed to. The merge stage carries each
       write's tag, and the retire queue's entries and lookups, the fill entries and the work
       queue's match for deferred ops compare it as well as the row. The tag was chosen over
       marking older writes by their work queue slots, because a slot mark cannot tell a fill that
       still collects words for the previous line from the fill of the new one.
     - the data unit testbench: a partial write to the previous line reissues after the new line's
       fill has captured its data, and the fill's retire must drop the line (fails on the earlier
       RTL with a write-back that is not dropped). The data checker's shadows count a write only
       for its own line. No top-level test
   * - 76
     - A scrubber's retire waits at the head, and a refused write of the clean line then raises a
       second retire with an empty mask. The review expected the head's eviction to take the
       head's all-ones mask and write the line back whole with poison.
     - data corruption
     - Not a fault of the RTL. An entry that the scrubber raised and that still holds all ones is
       skipped by every mask lookup, so the eviction takes the second entry's empty mask and is
       dropped. The microarchitecture and the specification now state the rule.
     - the data unit testbench (a refused write of a line whose scrubber retire waits at the head)
   * - 77
     - The change plan said that no response changes, but a read of a line after its new retire
       commits misses and gets memory's copy with OKAY, where it got SLVERR and counted a HIT
       before.
     - document gap
     - The Specification (Retired lines) and the Interface (Where requests meet) give both
       outcomes and leave the choice around the retire's commit free.
     - ``retire_bad_writes`` and ``fill_bad_word_write`` read the line after the retire. No test
       reads it inside the window.
   * - 78
     - The plan's rule that a refused write of a dirty line raises nothing also covered a failed
       read-modify-write, which must still retire the line.
     - wrong response
     - The rule covers only writes refused for their write data buffer row. A failed
       read-modify-write raises a retire with a full mask on a dirty line, as before.
     - ``retire_lines``; the data unit testbench (a failed read-modify-write of a dirty line)
   * - 79
     - The documents did not give the new raises, credits, the fill's dirty bit, the DATA_UE of a
       dropped eviction after a fill's bad word, or the mask when a write lands in the cycle of a
       clean raise.
     - document gap
     - The Specification, the Microarchitecture and the README give them. A write landing in the
       cycle of a raise is added after it.
     - none needed (documents only). No directed test lands a write in the cycle of a clean raise.
   * - 80
     - A read of a clean line deferred behind a pending write leaves the work queue at its reissue.
       A younger write to the line decided in the reissue's D1 cycle was left out of the read's
       retire mask, so the retire could drop a write answered OKAY.
     - data corruption
     - The work queue matches the line of the op at D2 and registers the match for its D3, so an
       entry that a reissue pops in that cycle still collects the write decided at its D1.
     - the data unit testbench in random traffic (simulator seed 8, found by
       ``a_wb_words_applied``)
   * - 81
     - After a reset with ``rst_n`` low at one edge, an APB read whose setup phase is sampled at the
       release edge returns the registers' contents from before the reset (GMASK0 0x1 instead of
       0x3), and a MAINT_CMD write there is refused because the engine still reads busy. akg_regs
       takes its reset from a registered copy, which resets the registers one edge after the read
       data is taken.
     - wrong response
     - While the copy is low, the read data of the registers behind it is their reset value, and a
       command is judged against an idle engine and a zero MAINT_SETWAY. No wait state is added.
     - ``reset_apb_first`` in both builds; the port checker's ``a_plain_value``
   * - 82
     - A 64-line read of ID 0 stays open for 48,455 counted cycles in the large build while 63
       other IDs keep 1-byte reads of one line outstanding, far above the progress figure then
       stated (2528).
       The figure allowed 128 beats of other reads, but the read data buffer drains round robin by
       slot index, younger reads refill the slots, and one line can carry 64 beats.
     - document gap
     - The figure counts up to 1958 slots of other reads ahead of the oldest read, 64 beats each,
       or 256 for a read malformed by its partition alone. The drain order is unchanged and is a
       known issue in the README.
     - a probe outside the test list (48,455 counted cycles, and 113,351 with the free list set in
       descending order). No test of the list sends such traffic.
   * - 83
     - The figure gave each fill 4 T0 cycles and each of 64 line operations 14, with one replay
       against the commits ahead of it. While three or more fills are pending, akg_data holds T0
       until the fill queue has merged the head's write targets and returned its targets. A write
       hit on a clean line empties T0 twice, younger operations pass the oldest request in the
       issue queue, an eviction deferred in akg_data holds its write-back entry while other
       operations replay for it, an operation on a line that a write-through holds replays until
       its completion is returned, and a maintenance step replays an operation of its set once, so
       a command that walks the set replays it at least ``WAYS`` times, and again for each step
       reissued while it waits for a write-back entry.
     - document gap
     - The figure gives 34 cycles per fill and 29 per front operation, counts up to 147 front
       operations for a read and 659 for a write, gives each a wait for a write-back entry, and is
       stated while no maintenance command runs. No bound is derived for the write-back entries
       that maintenance steps take (README, known issues).
     - none needed (documents only). A probe outside the test list measured 12 and 14 replays of
       one read by the steps of a clean in its set, in the large build.
   * - 84
     - The figure was not derived for a read that a fill returns from its queue, a read or write
       deferred behind a pending write to its row, or a hit replayed while deferred operations and
       waiting fills use up the retire credit, all of which ordinary traffic reaches.
     - document gap
     - The figure gives 558 + ``WBUFS`` cycles from the last commit to the first beat of a line
       returned from the fill queue, a deferred operation's wait of 315 + min(``WBUFS``, 24)
       cycles, and two replays for the credit per front operation. A deferred operation leaves a
       free return cycle at its own commit, so reissues cannot keep a queued return waiting
       without bound. A fill refused for the credit after the commit of the request's last line
       operation is not shown to be granted in bounded time.
     - none needed (documents only)
