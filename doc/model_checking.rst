Model checking
==============

The line order and the tag pipeline are checked in two Murphi models that follow the
specification's sections "Tag pipeline" and "Ordering and hazards". The message model
(``model/slc_msg.m``) treats each unit as a state machine that exchanges messages with the
others. It contains the requesters, the front, a tag pipe that commits one operation at a time,
the MSHRs, the write-back buffer and a memory that answers in any order and with errors. The
pipeline model (``model/slc_pipe.m``) runs T0 to T4 cycle by cycle over the tag, replacement, MSHR
and write-back tables. It adds the fill operation, replay, the T0 holds and the ECC repair of tags.

The two models share one description of the tables and of everything that acts on them outside
the tag pipe, which is kept in two files:

=========================  ================================================================
file                       contents
=========================  ================================================================
``model/slc_tables.m``     types, state, table look-ups, the outcome of an operation,
                           the table updates, the answers to a fill's targets and the
                           final line check
``model/slc_rules.m``      the commit of a front operation, the reset of the tables, the
                           requesters, memory and the invariants of both models
=========================  ================================================================

A model's own file holds its sizes and switches, its MSHR states, its start state and the
rules that move operations through the tag pipe. Murphi needs every name declared before its
use, so the own file includes the shared files part way through. The shared commit calls back
into the model at a write hit (``write_hit``), because the pipeline model writes the tag and
holds T0 there.

Each model starts from every mix of two ways (invalid, clean or dirty, holding any lines) and lets
every requester issue reads, partial writes and full-line writes to any line in any cycle. Memory
answers reads and writes in any order, with OKAY or SLVERR, and may answer in the same cycle as
the request.

Properties
----------

Both models check these properties in every reachable state:

- A line lives in at most one way, MSHR or write-back entry. The old tag of a reserved way does
  not count, because no lookup can match it.
- A read answered OKAY returns the last successful write to its line that is ordered before it.
  The order is the order in which the tag pipe commits front operations, which is issue order. A
  write answered with an error has no effect.
- No operation takes effect ahead of an older write to its line that has not taken effect yet.
- Every requester receives its responses in issue order.
- The replacement positions form a permutation.
- Once every operation is answered and nothing is in flight, every line that is not in the
  failed-line table holds its last write, in the array or in memory.
- Every accepted operation completes once memory answers.
- A message that its receiver does not expect is an error. Examples are an R for an MSHR that is
  not waiting, a B for a write-back entry that sent no AW, and a fill for an entry without its
  line.

The pipeline model checks completion as a liveness property, so from every state a state with
every operation answered must be reachable. The state graph of the message model has no cycle, so
there a state with no enabled rule is the same failure, and rumur reports it as a deadlock.

Running the models
------------------

You run both models with ``make model``, or one of them with ``make model-slc_msg`` or
``make model-slc_pipe``. The target needs the Debian package rumur and a C compiler, and stops
with a message when rumur is missing. Each model is first composed by the C preprocessor into
``build/model/slc_msg.m`` or ``build/model/slc_pipe.m``, which is the file rumur reads and the one
its messages refer to. It is then translated into C, compiled with ``-O2 -mcx16`` and run in
``build/model/``, where its log is kept. The target fails when a model reports an error or does
not finish within ten minutes.

Three constants switch a rule back to the reading that failed. ``make model`` runs the models as
shipped. To reproduce a finding, you set its constant in the model's own file and run that
model's target. The target then fails and prints the end of the log, which holds the
counterexample.

==========================  ============  ====================================================
constant                    model         effect when changed
==========================  ============  ====================================================
``FWD_WRITE_THROUGH`` true  both          a read may be forwarded from a full-line write-through
``PARK_FIX`` false          pipeline      an operation parks on a full MSHR file even with a
                                          fill in flight
``REPAIR_GUARD`` false      pipeline      an ECC repair may rewrite a reserved way
==========================  ============  ====================================================

Results
-------

The runs were made with rumur 2025.02.02 on a shared 8-core machine. Times are wall clock and vary
by a factor of about 1.5 from run to run. Runs limited to two threads took under two minutes each.

==========  ============================================  ==========  ======  =========
model       size                                          states      time    result
==========  ============================================  ==========  ======  =========
slc_msg     2 requesters, 3 lines of one set, 2 ways,     7,527,121   74 s    no error
            2 MSHRs, 1 write-back entry, 4 line
            operations, 2 memory errors
slc_pipe    2 requesters, 2 lines of one set, 2 ways,     4,101,435   102 s   no error
            1 MSHR, 1 write-back entry, 3 line
            operations, 1 memory error, 1 tag bit flip
==========  ============================================  ==========  ======  =========

=============================  ========  ==========  ======  ===================================
variant                        model     states      time    result
=============================  ========  ==========  ======  ===================================
``FWD_WRITE_THROUGH`` true     msg       956,490     8 s     read passes an earlier write
``FWD_WRITE_THROUGH`` true     pipe      1,781,421   11 s    read passes an earlier write
``PARK_FIX`` false             pipe      4,109,132   81 s    liveness fails (hang)
``REPAIR_GUARD`` false         pipe      2,219,001   13 s    line in a way and a write-back
                                                             entry at once
=============================  ========  ==========  ======  ===================================

A run that finds an error stops there, so its state count depends on how the threads share the
work and changes from run to run. The liveness check runs after the whole state space is
explored, so the ``PARK_FIX`` run always reports the same count.

A pipeline model with three lines passed 29 million states without finishing in five minutes.
The pipeline model therefore has one MSHR, and the message model covers two MSHRs with three
lines. With as many lines as MSHRs a miss always finds its own line's entry, so the full MSHR file
is never reached.

Findings
--------

A read may be forwarded from a full-line write-through
    A fully strobed write-through holds its line whole in the write-back buffer, which the forward
    rule allowed. A read forwarded from it returns data that memory has not accepted yet. When
    memory answers that write with SLVERR, the writer gets SLVERR, the read has already returned
    the new data, and every later read returns the old data. The models forward only from eviction
    entries, so a read of a line in a write-through entry replays until the B response. Rule 5 of
    the specification's "Ordering and hazards" and the microarchitecture's "Write-back entries"
    state the same.

A parked operation can wait for a fill that has already been granted
    An operation that finds no free MSHR is parked until the next fill is granted at T0. When the
    fill of every busy MSHR is already between T1 and T3, no further grant comes and the front
    stops for good. Every MSHR must be in such a fill at once, which only happens with three MSHRs
    or fewer. The shipped builds and the formal configuration (four MSHRs) cannot reach it. The
    models park an operation only when no fill is between T0 and T4, and otherwise replay it at
    once, which issues it behind those fills. The specification's parking rule and the
    microarchitecture's "Hazards and events" use the same condition.

The fill's tag write at its own T0 needs the reserved-way guard
    Because the fill writes its tag at T0, an older operation that read the victim's tag with one
    bad copy still rewrites the tag it read at its own T4, after the fill's write. The rule that no
    tag write other than the fill's touches a reserved way drops that repair, and the models pass
    with it. Without the guard the model finds the failure listed in the design review (a fill's
    tag undone by an older operation).

The AR hold never acts
    The manager holds a fetch whose line matches an outstanding AW. A fetch belongs to an MSHR and
    an AW to a write-back entry, so a match would put one line in both, which the ownership
    property rules out. The hold is kept as a safeguard.

Modelling choices
-----------------

The specification leaves these points open, and the models take the reading given here.

- One replacement group of two ways stands for a set, so the victim is always the bottom way and
  every miss evicts. The round-robin counter, partition masks and stash writes are left out.
- Each line's data is one version number. Partial and full-line writes differ only in that a
  full-line write allocates without a fetch. Byte strobes, read-modify-write, data ECC and poison
  are left out, and so is the data array's own ordering (rule 6 of "Ordering and hazards"). Data
  takes effect at commit, in commit order.
- A fetch returns memory's contents at the time memory answers, as one message for both beats.
- An MSHR takes merges until its fill is granted. A full-line write allocation has no fetch, so it
  asks for its fill at once.
- The promotion at fill applies when a read target other than the allocating operation merged.
- A failed eviction is retried once and its line then enters the failed-line table, which never
  overflows in the models. Software never clears it.
- In the pipeline model T3 sees the tables as every older commit left them, including the
  operation at T4 in the same cycle. Memory responses, victim data and B responses land between
  cycles. T4 replays an operation whose T3 outcome a response changed in between, for example a
  merge into an entry whose fill was just granted.
- T0 grants a fill before a front operation. T0 stays empty in a cycle in which T4 writes a tag
  (fills included, because the fill writes its tag at T0), in the cycle after a write hit, and
  for k-1 cycles after a fill with k targets commits. Any empty T0 cycle counts toward the pending
  holds. The model asserts that no operation is at T0 when T4 writes a tag.
- The fill writes its tag (or an invalid entry) at T0, and it merges, returns data, promotes and
  frees its MSHR at T4. Its way stays reserved until then.
- A tag read with one bad copy is rewritten at the reading operation's T4 with the value it read,
  updated by later T4 tag writes. A replayed operation repairs nothing.

The models leave out maintenance, retire and scrub operations, resets, malformed requests, tag
errors in both copies, state parity errors, partitions, the read and write data buffers and the
order of R beats across IDs.

Cases for the testbench
-----------------------

Each finding above is replayed by a directed top-level test in ``dv/tests/model``, which runs in
both builds. Set S is one set, and lines A, B and C map to S. The tests limit partition 0 to
group 0, so that one reserved bottom way leaves the requester no group.

Read behind a failed full-line write-through (``read_behind_write_through``)
    S has every way of the requester's groups valid, and the bottom way of each permitted group is
    reserved by a miss to C whose fetch memory holds back. A is not cached. ID 1 writes all 64
    bytes of A, which is written through because no group is available. Once its data has reached
    the write-back buffer, ID 2 reads A. Memory then answers the write's AW with SLVERR and after
    that the fetch of C with OKAY. The read of A must return the old data, and so must a later
    read. With the bug, the read returns the written data while the write gets SLVERR.

Parked operation behind granted fills (``park_behind_fills``)
    A is dirty in the bottom way of its group in S, and every MSHR but one is busy with a fetch
    that memory holds back. ID 1 writes part of B, which allocates A's way and sends A to the
    write-back buffer. ID 1 then reads A and B. Memory answers A's write-back with OKAY while the
    read of A is in flight, and then answers every held fetch and B's fetch together, so that the
    fills are granted back to back while the read of A reaches T4 and finds no MSHR. Both reads
    must complete within the testbench's progress limit. The hang needs three MSHRs or fewer, so in
    the shipped builds the test checks the limit only.

ECC repair against the fill's tag write (``repair_against_fill``)
    A is clean in the bottom way of its group in S, and one copy of A's tag has a single flipped
    bit. ID 1 writes all 64 bytes of B, which allocates A's way without a fetch, and about two
    cycles later ID 1 writes part of A. The fill of B is granted while the write of A is at T3, so
    the write of A commits as a write-through in the cycle after the fill's tag write. The way
    must hold B, a read of B must return the written data, and a read of A must return the data
    written through to memory. With the bug, the way holds A's tag over B's data. The test cannot
    see the pipeline, so it moves the write of A one cycle at a time across the fill and expects
    at least one round in which A is written through and one in which A is allocated.
