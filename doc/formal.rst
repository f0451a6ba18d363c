Formal verification
===================

The slice is correct only if three invariants hold: the replacement positions of every group form
a permutation and the victim is the bottom of a permitted group, a line lives in at most one way,
MSHR or write-back entry, and every accepted request completes within a bound once memory
answers. Each invariant is proved with SymbiYosys on the units that keep it, at the formal size
(``WAYS`` 8, ``SETS`` 4, ``MSHRS`` 4, ``WBUFS`` 2, ``PARTS`` 2), and is also asserted as
concurrent SVA while the simulator runs the tests at the small and large sizes. The second and
third invariants are proved again on the tag pipe composed with the replacement unit, the MSHRs
and the write-back buffer, together with the rule that every op entering the tag pipe commits or
replays within a bound.

Running the proofs
------------------

You run every proof with ``make formal`` and a single one with ``make formal-NAME``. Two proofs
run at a time (``FORMAL_JOBS``), and each is stopped after ``FORMAL_LIMIT`` seconds (480 by
default). Every proof prints one line with its result, engine, depth or ``unbounded``, and run
time. The target fails if any proof fails, errors, times out or ends undecided. A bounded proof
shows that no assertion fails within the stated number of cycles after reset, and an unbounded
one holds in every reachable state. Work directories, traces and logs are placed in
``build/formal/NAME``.

The Yosys SystemVerilog front end gives the static local variable of a function that two
processes call two drivers, which stops the model from being built, so the functions of
``akg_wbuf`` that two processes call are declared ``automatic`` in the RTL itself.

Results
-------

The run times are those of one ``make formal`` run on an otherwise idle 8-core machine, two proofs
at a time, except for ``wbuf_live`` and ``data_land``, whose times are from runs of those proofs
alone at a load average between 25 and 30.

.. list-table::
   :header-rows: 1

   * - property
     - unit
     - kind
     - depth
     - result
     - run time
     - target
   * - Positions form permutations, the victim is a permitted bottom, rows written by the unit
       raise no error
     - akg_repl
     - k-induction
     - unbounded
     - pass
     - 2 s
     - ``make formal-repl_perm``
   * - No two MSHRs or write-back entries hold one line, no line is in both units, no two MSHRs
       reserve one way
     - akg_mshr with akg_wbuf
     - BMC
     - 32
     - pass
     - 141 s
     - ``make formal-miss_unique``
   * - An answered MSHR requests its fill within 12 cycles, commits it within 20 and frees only
       at that commit
     - akg_mshr
     - k-induction
     - unbounded
     - pass
     - 1 s
     - ``make formal-mshr_live``
   * - A write-back row that waits with room in the hold is read within 7 cycles, and an entry
       sends its address within 22 cycles and its last data beat within 25 of its data arriving
     - akg_wbuf
     - BMC
     - 40
     - pass
     - 160 s
     - ``make formal-wbuf_live``
   * - A ready write lands within 6 cycles of waiting, the writes to a row land in commit order,
       a deferred head is reissued within 6 cycles of waiting, and a cycle without a forward
       follows within 6 cycles of ``wb_dt_rd_wait``
     - akg_data
     - k-induction
     - unbounded
     - pass
     - 153 s
     - ``make formal-data_land``
   * - Every front op is reported at T4 four cycles after its grant with its queue ID, unless an
       older op's replay cancels it, and every report is exactly one of commit, replay and kill
     - akg_tagpipe with akg_repl, akg_mshr and akg_wbuf
     - k-induction
     - unbounded
     - pass
     - 12 s
     - ``make formal-pipe_commit``
   * - An answered MSHR commits its fill within 24 cycles, not counting cycles in which a bubble
       is owed to akg_data
     - akg_tagpipe with akg_repl, akg_mshr and akg_wbuf
     - k-induction
     - unbounded
     - pass
     - 10 s
     - ``make formal-pipe_live``
   * - A line lives in at most one way, MSHR or write-back entry, and no two MSHRs reserve one way
     - akg_tagpipe with akg_repl, akg_mshr and akg_wbuf
     - BMC
     - 15
     - pass
     - 41 s
     - ``make formal-pipe_unique``
   * - A write merge finds its entry dirty, and one into the offered fill entry finds the
       registered flag set
     - akg_mshr
     - k-induction
     - unbounded
     - pass
     - 2 s
     - ``make formal-mshr_merge``

   * - A raise never finds the retire queue full: queued retires, owed raises and fills on their
       way to a capture stay within 16
     - akg_data_retire
     - k-induction
     - unbounded
     - pass
     - 3 s
     - ``make formal-retire_credit``


The run times come from one run of ``make formal`` on the final RTL with two proofs running at a
time, which took 414 s while other jobs kept the load average of the 8-core machine between 40 and
48. An earlier run of the first five proofs on a quieter machine took about three minutes, and
``miss_unique`` took 146 s there. A run at a load average near 70 took 985 s and failed, because
``miss_unique`` and ``pipe_unique`` reached the 480-second limit. The harnesses include the buffer
RAMs' check-bit encoders and decoders. The inductive proofs close at induction depths of 6
(replacement), 4 (MSHR progress), 10 (write landing), 6 (tag pipe reports and fill bound) and 8
(write merges) cycles. The retire credit proof was added after that run and timed alone.

Replacement unit
----------------

The harness drives every input of ``akg_repl`` freely except one: no lookup is made before
``rp_init_done``. The state RAM is the behavioral model of ``akg_ram_1r1w``, so its contents are
exactly what the unit writes. The proof asserts, as inductive invariants, that every walked or
updated row holds a permutation in each group with even parity, that the row at T1 and T2 and
every copy of a row in the pipeline do too, and that the unit never reports a state error. The
victim is checked against a view rebuilt from the full T4 update rather than the unit's own fast
bottom-way path: it must be at position 0, in a group that the mask permits and whose bottom is
not reserved, and it must be the first such group from the round-robin counter. When no victim
is reported, no group may be open.

The no-error assertion depends on the RAM holding only rows the unit wrote, so it is not asserted
in the simulator, where the testbench flips bits in the state RAM.

Miss-path uniqueness
--------------------

The harness connects ``akg_mshr`` and ``akg_wbuf`` as the top level does and models the tag
pipeline as five stages. An op entered at T0 is looked up at T1, its CAM results are taken at T2,
and its outcome is chosen freely at T4 within the rules below. A granted fill commits four cycles
later. Lines are free 34-bit values, and the memory and the data array answer at any time that
the rules allow.

.. list-table::
   :header-rows: 1

   * - assumption on the neighbours
     - asserted in the simulator by
   * - An MSHR or write-back entry is allocated only at the advertised free index while one is
       free.
     - ``akg_mshr_chk.a_alloc_free``, ``akg_wbuf_chk.a_alloc_free``,
       ``akg_tagpipe_chk.a_alloc_needs_free_mshr`` and ``a_alloc_needs_free_wbuf``
   * - At most one of allocation, merge and fill commit happens in a cycle.
     - ``akg_mshr_chk.a_t4_single``, ``akg_tagpipe_chk.a_one_op_at_t4``
   * - A fill commits the entry granted four cycles earlier.
     - ``akg_tagpipe_chk.a_fill_commit``, ``a_fill_commit_granted``
   * - Every allocation, merge or write-through commits a line that was looked up at T1 three
       cycles earlier.
     - ``akg_inv_chk.a_tp_lookup``
   * - An allocation or write-through follows a miss in both CAMs at T2.
     - ``akg_inv_chk.a_tp_miss``
   * - A merge follows an MSHR hit at T2 on an entry that is open, not full and able to take the
       op, with no write-back hit.
     - ``akg_inv_chk.a_tp_merge``, ``akg_mshr_chk.a_merge_open``
   * - No op commits a line that one of the three previous commits allocated, merged or wrote
       through, or whose fill was granted while the op was at T1 to T3.
     - ``akg_inv_chk.a_tp_line_hazard``
   * - No allocation or write-through is made for a line that one of the three previous commits
       evicted.
     - ``akg_inv_chk.a_tp_victim_hazard``
   * - The reserved way of an allocation is held by no active MSHR of its set and was not
       reserved by the three previous commits in the same set. A way whose fill committed while
       the op was in T1 to T4 is free again.
     - ``akg_inv_chk.a_tp_way_free``
   * - An eviction takes a line of the allocation's set, other than the allocated line, that no
       MSHR or write-back entry holds. The assertion also accepts an eviction by a maintenance
       step or a retire, which comes with no allocation; the harness makes no such eviction, so
       the proof does not cover it.
     - ``akg_inv_chk.a_tp_evict_free``
   * - Memory returns two beats, the second with RLAST, only for an accepted fetch.
     - ``akg_mshr_chk.a_beat_entry``
   * - Memory answers B only for an accepted AW whose W burst has ended.
     - ``akg_wbuf_chk.a_b_entry`` (entry active and unanswered)
   * - Line data reaches a write-back entry once, after its allocation.
     - ``akg_wbuf_chk.a_data_entry``

The proof asserts that no two active MSHRs hold one line, that no two active MSHRs that allocate
reserve the same set and way, that no two active write-back entries hold one line, that no line
is held by an active MSHR and an active write-back entry at once, and that no MSHR is allocated
for a line that a write-back entry holds. The three-cycle hazard window is exact: with a window
of two cycles the proof fails within eight cycles.

Progress bounds
---------------

The MSHR proof drives ``akg_mshr`` alone. An entry is answered when its last fetch beat arrives
or, for a full-line write, when it is allocated. The tag pipeline is assumed to grant a waiting
fill request within three cycles. Under that assumption an answered entry requests its fill
within 12 cycles, commits it within 20 and frees in the cycle after the commit, never earlier.
The bound follows from the fill queue order: at most three entries are ahead, and each takes at
most four cycles. The proof is made inductive by asserting the fill queue's pointers, that every
queued entry is active, fetched and open, that every closed entry is in the fill pipeline, and a
count of the cycles left to the watched entry. A wait of 11 cycles without a request is reached,
so the request bound is exact.

The write-back proof drives ``akg_wbuf`` alone under a fair memory: AWREADY and WREADY are each
held low for at most two cycles while the valid is high. Forward reads, which take the data RAM
port ahead of the W channel, come in any pattern, except that a cycle without one follows within
six cycles of ``wb_dt_rd_wait``. The write landing proof shows that akg_data keeps that rule under
the tag pipe's bubble rule, and every top-level test checks the whole path through
``akg_wbuf_chk.a_row_read_bound``. Under these rules a row that waits with room in the hold is
read within 7 cycles, and an entry whose data has arrived, or whose write has been answered with
an error for its one retry, sends its AW within 22 cycles and its last W beat within 25. Bounds
of 6, 21 and 24 fail at steps 10, 25 and 28, so all three are exact, and the depth of 40 leaves
room beyond the last of them.

The three-cycle grant wait is an assumption that the tag pipeline does not keep, because bubbles
requested by ``akg_data`` can hold a fill longer. The simulator therefore checks the part that
belongs to the MSHR: an answered entry is presented behind at most ``MSHRS`` - 1 grants and the
fill request is never low while it waits (``akg_inv_chk.a_fill_order`` and ``a_fill_busy``).
A write-back entry sends its AW behind the rows read for the W channel whose AW had not gone out
when its data arrived, and behind at most ``WBUFS`` - 1 other entries that round robin reads before
it (``a_aw_order``).

Write landing
-------------

The write landing proof drives ``akg_data`` alone at the formal size, which gives 32 rows. The
two bank RAMs are cut at their read data by the ``cutpoint`` command, so a read returns any row
with any check-bit errors and the proof holds whatever the array holds. Every input is free
except for one rule of the tag pipe, on which the bound and the queue margins rest. Ops of any
kind, row, halves and response reach D0, and the fill descriptors, the retire handshake, the
write-back completions and all data and error flags take any value at any time.

.. list-table::
   :header-rows: 1

   * - assumption on the neighbours
     - asserted in the simulator by
   * - No data op reaches D0 five cycles after a ``dt_hold_req`` pulse, because the tag pipe
       holds T0 in the cycle after the pulse.
     - ``akg_tagpipe_chk.a_hold_bubble``

The proof asserts the two properties that ``akg_data_chk`` checks in the simulator. A head of the
work queue that is ready to land waits at most 6 cycles, so the wait count of ``a_land_bound``
stays below 7. A blocked head raises ``dt_hold_req`` in the next cycle unless a bubble is already
owed, and a bubble arrives five cycles after its request. A wait of 6 cycles is reached, so the
bound is exact, and the checker's ``LAND_BOUND`` is set to it. The same reasoning bounds a
deferred head, which waits at most 6 cycles for its reissue (``a_reissue_bound``), and a run of
forwards that starts in a cycle with ``wb_dt_rd_wait`` set, which lasts at most 6 cycles whatever
that input does. These two bounds are shown to hold, but no proof shows that they are reached.

For the order, each entry pushed into the work queue carries its commit cycle, which is the push
cycle for an op at D0 and the cycle of the read three cycles earlier for a rewrite. Writes that
land on one row must carry increasing commit cycles, as in ``a_land_order``, and no entry lands
twice. The harness follows two pushes to one row, chosen freely, from their push to their land or
to the reuse of their entry.

The proof is made inductive by asserting the work queue's pointers and head registers, the fill
queue's count and head state, that every WRITE or landing FILL in D1 to D3 and every fill not yet
finished owns its own waiting queue entry, that no credit of the bubble requester is older than
five cycles, and that the fill and work queue counts stay within the margin that their throttles
leave. The last of these implies ``a_fill_no_overflow`` and ``a_wq_no_overflow``.

Retire credit
-------------

The retire credit proof drives ``akg_data_retire`` alone, with 2-bit rows and tags and the full
16 entries. Every row, tag, mask, fill, eviction and landing write input is free. The harness
keeps its own count of the ops that hold a credit and models the rules below. Under them the
proof asserts ``a_rt_no_overflow`` together with the invariant that the queued entries, the
credits and the fills granted but not yet captured never exceed 16, and the queue's pointers and
valid bits as strengthening invariants, with k-induction of depth 12. The same proof
with a margin of 7 fails the invariant in the base case at cycle 11.

.. list-table::
   :header-rows: 1

   * - assumption on the neighbours
     - asserted in the simulator by
   * - A hit, a scrub read and a fill grant start only with ``dt_rt_room``, and a hit and a scrub
       read never start in one cycle.
     - ``akg_tagpipe_chk.a_hit_needs_room`` and ``a_fill_needs_room``, ``akg_data_chk.a_scrub_free_cycle``
   * - A fill takes its credit at its capture, six cycles after its grant, if it may raise.
     - the data unit's fill capture timing (``a_fill_desc_timing``)
   * - Each credit is given back once, by a raise or without one, at most one raise or one D2
       decision in a cycle.
     - ``akg_data_chk.a_rt_owed_bound``
   * - The tag pipe reports a retire's T4 four cycles after its grant, one retire at a time.
     - ``akg_tagpipe_chk.a_retire_done_granted``, ``akg_data_chk.a_rt_one_in_flight``

Tag pipe composition
--------------------

The harness ``dv/formal/akg_pipe_formal.sv`` connects ``akg_tagpipe``, ``akg_repl``, ``akg_mshr``
and ``akg_wbuf`` as the top level does, at the formal size, so the tag pipe has two groups of
four ways and four MSHRs. The tag RAMs and the replacement state RAM are the behavioral models,
so they hold exactly what the units write from the initialization walks on. Their contents before
the walk are free, and no set is checked before it has been walked. No bit error is injected into
the tag RAMs, so the uniqueness proof covers the fault-free array only. The front, akg_data, the
register unit and memory are replaced by free inputs under the rules below.

.. list-table::
   :header-rows: 1

   * - neighbour
     - rule
     - asserted in the simulator by
   * - Front
     - Any op, line, partition, slot and kill in any cycle. The front's own order rules are not
       assumed.
     - none needed
   * - Register unit
     - Group masks and failed-line table clears take any value in any cycle. No maintenance step
       is requested.
     - none needed
   * - akg_data
     - ``dt_hold_req``, forward reads and completion ready take any value in any cycle. No retire
       is requested, the retire room is always there, and no write-back is dropped. Line data reaches a write-back entry once, after
       its allocation.
     - ``akg_wbuf_chk.a_data_entry``
   * - Memory
     - Two beats, the second with RLAST, only for an accepted fetch. B only for an accepted AW
       whose W burst has ended.
     - ``akg_mshr_chk.a_beat_entry``, ``akg_wbuf_chk.a_b_entry``

Maintenance steps and retires are left out, so a line that a clean leaves in its way beside its
own write-back entry is not reached by these proofs.

The uniqueness proof follows one line and one way, both chosen freely and held from reset. A way
holds its line when its tag entry is valid and no active MSHR without the no-allocate flag reserves
it. Reserved ways are left out because a reserved way keeps its victim's tag until the fill writes
its own tag at the grant, and the fill's MSHR stays active until the commit four cycles later. The
proof asserts that the followed line has at most one holder among the ways of its set, the active
MSHRs and the active write-back entries, and that at most one active MSHR reserves the followed way.
The proof runs at two sets instead of four, which shortens the initialization walks, and is bounded
at 15 cycles after reset. Front ops and the followed line draw their tags from 32 values
(``TAG_FREE`` 5, the upper tag bits held at zero). The units only store, encode, decode and compare
tags for equality, and a run of 15 cycles grants at most 12 front ops, so it names at most
13 distinct tags with the followed line and maps onto a run with pooled tags that keeps every
equality. The first fill commits in cycle 12, so the bound covers the first allocations,
write-throughs and fills and the first cycles in which a filled way holds its line, but not the
eviction of a filled line or the reuse of a way or an entry.

The report proof follows every grant of a front op through a shadow pipe of four stages that
marks the ops cancelled by a replay at T4, including one granted in the same cycle. It asserts
that ``tp_cmt_valid`` is raised exactly for the uncancelled op leaving the shadow pipe, with its
queue ID, that a report is exactly one of commit, replay and kill, and that an allocation, a merge
or a write-through is made only by a commit. The proof is made inductive by equating the front
stage flags and queue IDs of T1 to T4 with the shadow pipe.

The fill bound proof cuts the outputs of the tag array with the ``cutpoint`` command, so every
lookup may return any entries with any errors and the bound holds whatever the tags are. It
counts the cycles after the answer (the last fetch beat, or the allocation of a full-line write)
up to the fill commit, and leaves out every cycle in which the arbiter owes akg_data a bubble,
because akg_data asks for one in every cycle while its queues are throttled and nothing is granted
then. Two rules are assumed as lemmas so that the induction sees only entries that can take a
beat or a merge. The first belongs to memory and the write-back buffer, the second to the tag pipe
itself, and the simulator asserts both.

.. list-table::
   :header-rows: 1

   * - lemma
     - asserted in the simulator by
   * - A fetch beat arrives only for an active entry that is fetching.
     - ``akg_mshr_chk.a_beat_entry``
   * - A merge goes only to an active, open entry with fewer than four targets.
     - ``akg_mshr_chk.a_merge_open``, ``akg_pipe_chk.a_merge_room``

The proof is made inductive by a count of the cycles left to the commit. A front op in T1 to T4 can
hold T0 for two cycles (a tag write at T4 and the cycle after a write hit), every fill ahead of the
watched entry takes its grant cycle and owes at most three bubbles after its commit, and the fill
hold counter plus three for every fill in T1 to T4 never exceeds 12. The fill queue invariants of
the MSHR progress proof, a target count of at most four in every active entry, and the absence of
system ops complete it. The bound of 24 is the smallest that this count proves, because the
induction fails with 23. It is not shown to be reached: a cover reaches a commit 8 cycles after the
answer, and a cover of a 14-cycle wait was stopped unfinished after searching 32 cycles.

Write merges
------------

The MSHR registers the dirty flag of the entry offered to the tag pipe beside its line. A write
can merge into that entry while it waits for its grant, for example when a full-line write miss
is offered at once and akg_data holds T0 (a cover of the composition reaches it in cycle 13). The
registered flag is not updated then, because only an entry allocated by a write takes a write
merge, and such an entry is dirty from its allocation. The proof ``mshr_merge`` drives
``akg_mshr`` alone with allocations, merges, beats and grants under the tag pipe's rules (one T4
op per cycle, merges only into active, open entries with fewer than four targets, write merges
only into entries without a read target or the no-allocate flag, as ``akg_inv_chk.a_tp_merge``
checks) and asserts that every write merge finds its entry dirty and that one into the offered
entry finds the registered flag set. It is inductive with the fill queue invariants of the MSHR
progress proof, the rule that an active entry without a read target or the no-allocate flag is
dirty, and the equality of the registered flag with that of the offered entry. The first
assertion also shows that the merge terms for the fill queue's head and for an entry whose last
beat arrives never change a flag. Those terms are still in the RTL.

You run the cover of the composition with ``make formal-pipe_merge``. It is not part of ``make
formal`` because it documents a reachable case rather than checking a property.

Simulator assertions
--------------------

``dv/checkers/akg_inv_chk.sv`` is bound to ``akg_slc`` by ``dv/checkers/akg_inv_bind.sv``. Its
assertions for each invariant are listed below, with those that the unit checkers already make.

.. list-table::
   :header-rows: 1

   * - invariant
     - ``akg_inv_chk``
     - unit checkers
   * - 1
     - ``a_t3_perm``, ``a_t4_perm``, ``a_update_perm``, ``a_victim_bottom``, ``a_victim_none``
     - ``akg_repl_chk.a_wr_perm``, ``a_wr_parity``, ``a_one_bottom``, ``a_victim_bottom``,
       ``a_victim_none``
   * - 2
     - ``a_mshr_line_once``, ``a_mshr_way_once``, ``a_wbuf_line_once``, ``a_line_one_unit``
     - ``akg_mshr_chk.a_line_unique`` (at lookup), ``akg_tagpipe_chk.a_reserved_never_matches``
   * - 3
     - ``a_fill_order``, ``a_fill_busy``, ``a_free_at_commit``, ``a_aw_order``
     - ``akg_mshr_chk.a_fill_hold``, ``akg_wbuf_chk.a_aw_hold``

With the checker bound, the tests random, evictions, mem_errors, merges, reset_mid, random_init
and partitions pass in the large build, and random and forwarding in the small build, with no
assertion failure.

``dv/checkers/akg_pipe_chk.sv``, bound to ``akg_slc`` by ``dv/checkers/akg_pipe_bind.sv``, holds
the counterparts of the composition proofs.

.. list-table::
   :header-rows: 1

   * - proof
     - simulator assertions
   * - ``pipe_unique``
     - ``akg_pipe_chk.a_dirty_way_unheld`` and ``akg_tagpipe_chk.a_one_way_matches`` at every
       lookup, with the MSHR and write-back assertions of ``akg_inv_chk`` above
   * - ``pipe_commit``
     - ``a_op_reported``, ``a_op_qid``, ``a_op_outcome``, ``a_op_no_outcome``,
       ``a_change_committed``
   * - ``pipe_live``
     - ``a_fill_bound``, ``a_merge_room``
   * - ``mshr_merge``
     - ``a_merge_dirty``

The simulator checks the ways only for the line that each front op looks up, at T3: at most one
unreserved valid way matches it, and a write-back entry found at T1 never holds it while a matching
way is dirty. A clean way beside a write-back entry of its line is allowed there, because a
maintenance clean leaves one. ``a_fill_bound`` uses ``FREE_BOUND`` = 4 × ``MSHRS`` + 8 cycles, which
is the proved 24 at the formal size and 72 and 136 in the small and large builds, where it is
checked in simulation only. With both checkers bound, the 80 top-level tests of the large build in
the test list (seed 1) pass with no assertion failure, and so do random, merges, forwarding,
evictions, maint_traffic, error_storm, stream_miss, miss_limits, merge_sweep, park_behind_fills,
retire_lines and full_write_back in the small build.

Limits
------

The write landing proof covers the order and the bound of the work queue in ``akg_data`` only, and
leaves the array data, the returns and the retire queue to the simulator. It drives ``tp_dop_sys``
low and ``tp_dop_cmt_valid`` equal to ``tp_dop_valid``, so every op it sends counts as a fill's or a
front commit's, and the D0 cycles that a system op holds for its late EVICT are left to the
simulator's bound check. The MSHR and write-back
uniqueness proof is bounded at 32 cycles, which covers an MSHR's allocation, fetch, fill and reuse
and a write-back entry's allocation, write and reuse. It assumes the tag pipe's rules, which the
simulator checks.

The uniqueness proof of the composition needs no such rules but is bounded at 15 cycles. It did not
finish unbounded within the 480-second limit after two attempts at reducing it. At two sets instead
of four and with the tag pool above, BMC took about 2, 3 and 6 minutes for 15, 16 and 17 cycles at a
load average near 40, and abc pdr at two sets had not converged after 12 minutes. The 15-cycle
result is kept in CI to leave room for a loaded machine, and the ways are otherwise checked only at
lookups in the simulator. The composition proofs leave out maintenance steps, retires, dropped
write-backs and tag RAM bit errors. The fill bound at the small and large sizes is not proved.
