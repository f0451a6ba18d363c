Formal verification
===================

The slice is correct only if three invariants hold: the replacement positions of every group form
a permutation and the victim is the bottom of a permitted group, a line lives in at most one way,
MSHR or write-back entry, and every accepted request completes within a bound once memory
answers. Each invariant is proved with SymbiYosys on the units that keep it, at the formal size
(``WAYS`` 8, ``SETS`` 4, ``MSHRS`` 4, ``WBUFS`` 2, ``PARTS`` 2), and is also asserted as
concurrent SVA while the simulator runs the tests at the small and large sizes.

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
     - 1 s
     - ``make formal-repl_perm``
   * - No two MSHRs or write-back entries hold one line, no line is in both units, no two MSHRs
       reserve one way
     - akg_mshr with akg_wbuf
     - BMC
     - 32
     - pass
     - 146 s
     - ``make formal-miss_unique``
   * - An answered MSHR requests its fill within 12 cycles, commits it within 20 and frees only
       at that commit
     - akg_mshr
     - k-induction
     - unbounded
     - pass
     - 2 s
     - ``make formal-mshr_live``
   * - A write-back entry sends its address within 7 cycles and its last data beat within 18 of
       its data arriving
     - akg_wbuf
     - BMC
     - 40
     - pass
     - 28 s
     - ``make formal-wbuf_live``
   * - A ready write lands within 6 cycles of waiting, the writes to a row land in commit order
     - akg_data
     - k-induction
     - unbounded
     - pass
     - 36 s
     - ``make formal-data_land``

The run times were measured on the final RTL of this release with two proofs running at a time,
and the whole target took about three minutes. The harnesses include the buffer RAMs' check-bit
encoders and decoders. The three inductive proofs close at induction depths of 6, 4 and 10
cycles.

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
held low for at most two cycles while the valid is high, and forward reads, which take the data
RAM port ahead of the W channel, come at most two cycles in a row. An entry whose data has
arrived, or whose write has been answered with an error for its one retry, sends its AW within 7
cycles and its last W beat within 18. A bound of 17 for the last beat fails at cycle 28, which is
why the depth is 40.

The three-cycle grant wait is an assumption that the tag pipeline does not keep, because bubbles
requested by ``akg_data`` can hold a fill longer. The simulator therefore checks the part that
belongs to the MSHR: an answered entry is presented behind at most ``MSHRS`` - 1 grants and the
fill request is never low while it waits (``akg_inv_chk.a_fill_order`` and ``a_fill_busy``).
Likewise a write-back entry sends its AW behind at most ``WBUFS`` - 1 others and AWVALID is never
low while it waits (``a_aw_order`` and ``a_aw_busy``).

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
bound is exact, and the checker's ``LAND_BOUND`` is set to it.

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
     - ``a_fill_order``, ``a_fill_busy``, ``a_free_at_commit``, ``a_aw_order``, ``a_aw_busy``
     - ``akg_mshr_chk.a_fill_hold``, ``akg_wbuf_chk.a_aw_hold``

With the checker bound, the tests random, evictions, mem_errors, merges, reset_mid, random_init
and partitions pass in the large build, and random and forwarding in the small build, with no
assertion failure.

Limits
------

The write landing proof covers the order and the bound of the work queue in ``akg_data`` only,
and leaves the array data, the returns and the retire queue to the simulator. It drives
``tp_dop_sys`` low and ``tp_dop_cmt_valid`` equal to ``tp_dop_valid``, so every op it sends counts
as a fill's or a front commit's, and the D0 cycles that a system op holds for its late EVICT are
left to the simulator's bound check. The tag pipeline itself is not proved, so the rules above are
checked for it only in simulation. The uniqueness
proof is bounded at 32 cycles, which covers an MSHR's allocation, fetch, fill and reuse and a
write-back entry's allocation, write and reuse.
