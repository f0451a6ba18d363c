# Akagera-SLC

Akagera-SLC is one slice of a memory-side system-level cache for an SoC whose CPU clusters, GPU,
NPU and camera pipeline share LPDDR5X. It holds 2 MiB in 16 ways of 64-byte lines, tracks 32
outstanding misses, and has 256-bit AXI4 on both sides, an APB4 register port, way partitioning
by agent, I/O stashing, SECDED on every tag and data array, and a scan-resistant grouped
replacement policy. The RTL is Verilog-2005; the testbench is class-based SystemVerilog.

```
        s_axi                                         s_apb
          |                                             |
    +-----v------+    line ops    +-------------+  +----v-----+
    | akg_front  |--------------->| akg_tagpipe |<-| akg_regs |
    | split,     |<---------------| T0..T4      |  +----------+
    | check,     | commit/replay  |  +--------+ |
    | RDB, WDB   |                |  |akg_repl| |
    +-----^------+                +--+--+--+--+-+
          | read data,     data ops  |  |  | evict, write-through, forward
          | completions              v  |  v
    +-----+------+            +--------+ +-----------+
    |  akg_data  |<-- fills --|akg_mshr|-| akg_wbuf  |--> m_axi
    |  2 banks   |----------------------->| manager   |
    +------------+  write-back data       +-----------+
```

## Features

- AXI4 subordinate with 40-bit addresses and 8-bit IDs: INCR, WRAP and FIXED bursts of 1 to 32
  bytes per beat, narrow and unaligned, up to 64 reads and 32 writes outstanding, per-ID response
  order and per-line order across IDs.
- Protocol checks answered with SLVERR and no state change: 4 KB crossing, WRAP length and
  alignment, reserved burst type, oversize beats, FIXED over 16 beats, WLAST against AWLEN,
  partition out of range.
- One tag lookup per cycle in a five-stage pipeline, two SECDED copies of every tag entry, the
  way compare in its own stage after ECC.
- Grouped replacement (four ways per group, 2-bit positions, a round-robin counter over groups)
  in a state RAM with read-modify-write and same-set bypass; partitions own whole groups.
- 32 MSHRs with up to four merged targets each, full-line writes allocating without a fetch,
  stash writes allocating into the named partition.
- 16-entry write-back buffer that forwards whole lines to later reads and holds the AXI4 manager.
- Two data banks of 256-bit half-lines with (72,64) SECDED and read-modify-write under byte
  strobes, a patrol scrubber in idle bank cycles that software can slow down or stop, and retire
  operations that evict lines with uncorrectable data, lines that a refused write left dirty and
  lines filled with an uncorrectable buffer word. A retired line goes back to memory only with the
  words that applied writes changed, so memory keeps its good copy of the rest, and a retire
  credit keeps a retire from ever being lost.
- (72,64) SECDED in the read data, write data, write-back and MSHR line buffers, so a flipped bit
  anywhere in the slice is corrected, answered SLVERR or written to memory with poison.
- A four-entry failed-line table for write-backs that fail twice, with an overflow flag that
  refuses every miss until software clears it.
- Maintenance commands (clean, invalidate, clean and invalidate) by address range, by set and way
  and by partition; an error log with a first-error capture and a count per class; per-partition
  hit, miss, eviction and write-back counters; an interrupt. The register header for software is
  `include/akg_slc_regs.h`.
- Two builds from one RTL: large (2 MiB, 16 ways, 32 MSHRs, 16 write-back entries, four
  partitions) and small (512 KiB, 8 ways, 16 MSHRs, 8 write-back entries, two partitions).

The documents are in `doc/`: the specification, the interface (ports, registers and the outcome
wherever requests meet), the microarchitecture (unit boundaries and timing), the registers, the
model checking results and the design review table. Tool versions and the commands behind each
make target are in `tools/README.rst`.

## Building and testing

```
make lint test elab coverage formal mutants
```

This is the test command that continuous integration runs (`.ci/run`). `make lint` runs Verilator
`-Wall` and slang on both builds. `make test` runs the unit testbenches and the top-level tests of
both builds on the simulator, then a set of them under Verilator. It fails when a test fails,
and a measuring test fails when a figure misses its target, whether the target is a requirement
or a design budget. The runs listed in `dv/tests/known_failures.txt` are reported as known issues
instead (see below). `make elab` has the synthesis front end refuse latches, combinational loops,
and undriven or multiply driven nets. `make coverage` measures line, branch and cover-point
coverage under Verilator from the passing runs and fails when lines or branches fall below 90 %
or a cover point that the Test plan (Features) requires is missed. `make formal` runs the
SymbiYosys proofs, and `make mutants` runs the 30 planted test bugs of `dv/mutants/mutants.tsv`
against their tests. `make model` (the Murphi models, which need the Debian package `rumur`) and `make synth` run
outside CI. `make soak`, also outside CI, runs `hostile_mix` on `SOAK_SEEDS` seeds of each build (100
by default) and ends with the count of passing and failing runs and the failing seeds.

The layout and its checks also run outside CI, from a clean clone, with `FLOW_HOME` pointing at
OpenROAD-flow-scripts and the platform's files under it:

```
make pnr pnr-equiv gls
```

`make pnr` synthesizes each unit at the small build's parameters, places and routes it at the slow
(WC) and fast (BC) corners and fails unless every unit is fully routed, free of rule violations and
without negative setup or hold slack at both corners. The ports between units carry budgets that
add up to one period, from `syn/akg_ports.sdc`, which `make pnr-budgets` makes again after an RTL
change. `make pnr-check` reads the reports of the
last run again. `make pnr-equiv` proves each routed netlist equal to its RTL, and `make gls` runs
`smoke` on the synthesized slice (small build) with the testbench, then a run from an unknown
state that fails if any control output of `akg_slc` is unknown after reset. `syn/README.rst`
explains why the layout goes unit by unit, and `tools/README.rst` names the tools behind each
target.

The test runners start as many tests or Verilator builds at once as `nproc` reports, and you can
set `TEST_JOBS` to use fewer on a shared machine. Each test prints its line when it finishes, so
the lines come in finishing order, and the totals cover the whole list. The Verilator runs of
`make test` use the coverage build of the testbench, which `make coverage` shares, and `make
coverage` takes a run from `make test` instead of repeating it when the run was made on the same
build with the same seed.

## Measured results

| target | requirement | large | small | measured by |
| --- | --- | --- | --- | --- |
| read-hit latency, AR handshake to first R beat | at most 10 cycles | 9 cycles | 9 cycles | `make test` (`read_hit_latency`) |
| read-hit bandwidth, random IDs | at least 28 bytes per cycle | 31.86 | 31.86 | `make test` (`read_hit_bandwidth`) |
| read-hit bandwidth, one ID, 32-byte reads | at least 28 bytes per cycle | 32.00 | 32.00 | `make test` (`read_hit_one_id`) |
| streaming read misses, 60-cycle memory | at least 85 % (large), 45 % (small) of 32 bytes per cycle | 91.3 % (29.20 bytes per cycle) | 46.2 % (14.77 bytes per cycle) | `make test` (`stream_miss`) |
| scan resistance, working-set accesses hitting after warm-up, one request outstanding | at least 95 % | 100.00 % | 100.00 % | `make test` (`scan_resist`) |
| scan resistance, many requests outstanding | at least 95 % | 97.69 % | 98.26 % | `make test` (`scan_resist_pipelined`) |
| MSHR turnaround with a 60-cycle memory | design budget 68 cycles | 69.16 cycles | 69.04 cycles | `make test` (`stream_turnaround`) |
| line and branch coverage of the RTL, both builds and unit testbenches together | at least 90 % | lines 98.8 %, branches 99.9 %; 55 of 55 required cover points, 1 more reported only | | `make coverage` |
| mutants | 30, each killed or at most two waived | 28 killed, 2 waived | | `make mutants` |
| `hostile_mix`, every traffic and error source at once | at least 100 seeds per build | seeds 1 to 100 on RTL 9d8219c: 99 of 100, seed 83 fails (known issues) | seeds 1 to 100 on RTL 9d8219c: 100 of 100 | `make soak` |
| layout of each unit: nets without wire | none | | 0 in each of the 7 units (RTL 9d8219c) | `make pnr` |
| layout of each unit: rule violations in the final layout | none | | 0 in each of the 7 units (RTL 9d8219c) | `make pnr` |
| layout of each unit: setup and hold slack at WC and BC, 600 MHz | 0 ps or more | | worst setup +17.64 ps (`akg_front`, WC), worst hold +11.24 ps (`akg_repl`, WC), RTL 9d8219c | `make pnr` |
| routed netlist of each unit equal to its RTL | proved | | 7 of 7 units (RTL 9d8219c) | `make pnr-equiv` |
| synthesized slice: one top-level test, and control outputs known after reset from X | pass | | `smoke` passes, no control output unknown in 12,288 cycles (RTL 9d8219c) | `make gls` |

The layout rows come from the layout results in `syn/README.rst`: all seven units were laid out
on RTL commit 9d8219c with port budgets made on the same commit.

The 60-cycle memory of these tests counts its latency from the AR handshake of a fetch to the
first R beat. A handshake in cycle a gives the first beat in cycle a+60, or later while the R
channel still carries the beats of an earlier fetch.

Figures reported without a target: in the 100-seed `make soak` run on RTL 9d8219c the working set
of `hostile_mix` hit in 79.4 % to 95.3 % of its line operations (large, 90.6 % on average over the
99 passing runs) and 80.0 % to 94.7 % (small, 89.1 %), after the misses of the reset, of invalidating commands, of retires and of its own mask
changes. The scan pattern runs 48 passes and the first 24 are the
warm-up. The first pass with 95 % working-set hits is pass 9 (large) and 8 (small) with one request
outstanding, and pass 24 and 28 with many, because a working-set line that misses while every
bottom way of its set awaits a fill is not allocated. The fixed visit orders settle at 50.00 %
(pairs) and 0.00 % (sweeps) in both builds (`scan_fixed_orders`). 32-byte single-beat reads to
consecutive addresses reach 9.14 bytes per cycle with 1,024 replays for 2,048 reads
(`narrow_stream`, both builds). The progress figure of the specification (415,711 cycles large,
577,655 small) is checked in every test of `make test`, and so is the testbench's own limit of
2,048 cycles, which every test of the list meets. The bounds on a write's B among continuous read
hits while no other write is in flight (9 cycles after a write hit commits, 15 after memory's B for a
write-through) are checked by `write_among_hits`.

Synthesis at the slow corner, one run of each build on RTL commit 9d8219c: `make synth BUILD=large`
meets the 1,667 ps clock in every stage, the worst with +13.6 ps (270,076 cells), and `make synth
BUILD=small` meets it too, the worst with +12.6 ps (235,704 cells). Stages below the 167 ps (10 %
of the clock) that the timing target asks for, named by unit path and register prefix, with the
slack of the same stage in the other build:

| stage | large | small |
| --- | --- | --- |
| tag RAM macro pins (`u_tagpipe` `u_array.u_ram macro`) | +124.5 ps | +12.6 ps |
| `u_mshr` `fill` | +13.6 ps | +387.3 ps |
| `u_tagpipe` `u_sysop t4` | +21.8 ps | +37.8 ps |
| `u_tagpipe` `t1` | +45.1 ps | +104.1 ps |
| `u_data` `u_retire defer` | +186.2 ps | +57.4 ps |
| `u_data` `u_fill head` | +546.9 ps | +98.3 ps |
| `u_data` `u_fill ret` | +442.1 ps | +112.4 ps |
| `u_data` `u_retire match` | +368.7 ps | +123.1 ps |
| `u_data` `u_retire scrub` | +280.1 ps | +126.6 ps |
| `u_regs` `u_maint line` | +134.5 ps | +299.8 ps |
| `u_data` `u_retire late` | +290.7 ps | +137.2 ps |
| `u_data` `u_retire room` | +322.3 ps | +142.8 ps |
| `u_data` `u_wq data` | +159.0 ps | +158.7 ps |
| `u_regs` `u_maint set` | +159.5 ps | +401.9 ps |
| `u_data` `u_stage wb` | +162.9 ps | +163.0 ps |
| `u_front` `u_rdata lq` | +165.8 ps | +355.3 ps |

The slack of a stage moves between runs when other logic or the constraints change, because the
synthesis tool's buffering and sizing follow the whole design, while two runs of the same RTL and
constraints give the same result.

## Known issues

Each line is a feature not yet built, a test that fails, a missed target or a weakness found by
review, with its reason.

- **Timing margin target missed.** The target asks every stage for 167 ps (10 % of the clock) at
  the slow corner. In the synthesis runs on RTL commit 9d8219c, 9 stages of the large build and 12
  of the small build have less (listed with the synthesis results), the least +12.6 ps. The target
  was met in no run, so the best figures are those of the list. Because a stage moves by up to
  about 300 ps between runs when other logic or the constraints change, a later run can also miss
  the clock.
- **MSHR turnaround over its design budget.** `stream_turnaround` measures 69.16 cycles (large)
  and 69.04 cycles (small) per MSHR against the design budget of 68, so the test fails in both
  builds and is listed in `dv/tests/known_failures.txt`. A listed run counts as a known issue
  whatever fails in it, so the streaming bandwidth that this test also measures is gated by
  `stream_miss` alone, and `make coverage` leaves the test's runs out. The streaming targets are
  met in both builds.
- **Hazards against older commits are replays.** An op whose line one of the three commits ahead
  of it allocated, merged or wrote through replays instead of taking a bypass. `narrow_stream`
  (32-byte single-beat reads to consecutive addresses, 60-cycle memory) measures 9.14 bytes per
  cycle with 1,024 replays for 2,048 reads, in both builds, with one ID or random IDs.
- **Poisoned evictions are not forwarded.** A read of such a line waits for its write-back and then
  misses, because the forward path carries no error code.
- **Flops between a buffer RAM and its consumer hold data without check bits** (the write data
  hold rows, the line queue, the assembly and beat registers).
- **A bad buffer row is logged on every read of it** in the read data, write data and MSHR line
  buffers, so a line read twice logs it twice, and `error_log` checks those counts as ranges. The
  write-back buffer logs an entry's uncorrectable row once.
- **A clean line whose maintenance write-back failed twice can later read stale data** once
  software clears its failed-line entry (review row 33). The specification defines the line's
  contents as undefined after the clear.
- **Hits replay when the retire credit runs out.** akg_data holds a credit for every accepted
  read, write that reads a half or finds its line clean, scrub read and fill that writes the array
  until its retire decision, and the tag pipe replays hits while queued retires and credits leave
  fewer than 8 entries. With no retire queued this needs more than 8 such operations undecided
  (reads or writes deferred behind pending writes, or fills waiting for their write targets'
  data). The progress figure counts these replays. A retire that retried for a write-back entry
  keeps its claim until akg_data offers it again.
- **A read can wait behind about 2,000 lines of other reads.** The read data buffer drains its
  slots round robin by index, with no regard to age, and younger reads of other IDs refill the
  slots that the oldest read frees. Each line of the oldest read can wait behind up to 62 other
  lines (63 for the first, 1,958 in all with those already in flight), and a line of 1-byte beats
  carries 64 beats, or 256 for a read malformed by its partition in the small build. This term
  sets most of the small build's progress figure. A probe outside the test list (a 64-line read of
  16-byte beats while 63 other IDs keep 1-byte reads of one line outstanding) measured 48,455
  counted cycles in the large build and 41,927 in the small one from reset, and 113,351 in both
  builds with the buffer's free list set to descending order by the probe. With 2-beat reads as
  the other traffic it reached 2,265 counted cycles in the small build. No test of the list sends
  such traffic, and `a_progress` and the scoreboard hold every test to 2,048 counted cycles, so
  legal traffic outside the list can exceed the testbench's limit while it meets the figure.
- **Younger operations pass the oldest request.** Reads and writes take turns for the issue queue,
  and a write to the line that a younger wrapping read revisits waits until that read is split,
  which can need read data buffer slots that only R frees. Up to 147 front operations commit up to
  a 64-line read's last one and up to 659 up to a 64-line write's.
- **Queued work in akg_data can hold T0 or wait long.** While three or more fills are pending, T0
  stays empty until the fill queue has merged the head's write targets and returned its targets,
  about 12 cycles for a fill with four write targets. A reissued operation always takes the return
  port ahead of a queued return, which is bounded only because each deferred operation leaves a
  free port cycle at its own commit. An eviction deferred behind a pending write holds its
  write-back entry, and an operation that needs that entry replays until the entry frees, after
  the eviction's data has arrived and memory has answered its write. An operation on a line that a
  write-through entry holds replays until akg_data has returned that write-through's completion.
- **The progress figure rests on argued and open steps.** The Specification chapter (Progress)
  gives one figure per build while no maintenance command runs, no retire or rewrite waits and no
  access finds an error in a RAM. The figure is not stated while maintenance runs. Each step in
  the set of one of the request's operations replays it once, 5 cycles, for each of up to `WAYS`
  acting steps per command pass and again for every reissue of a step that waits for a write-back
  entry, which is not bounded. A probe outside the test list measured 12 and 14 replays of one
  read in the large build. A step that takes a freed write-back entry ahead of a waiting operation
  lengthens its wait. That wait is finite, because a command can write back only the lines that are
  dirty or that fills make dirty meanwhile, but every entry a clean takes can add a counted cycle,
  so it can grow with the dirty lines in the cache (a probe saw one operation lose 742 freed entries
  to a clean in one wait). A fill refused for the retire credit after the request's last line
  operation has committed is refused for at most 28 cycles while no younger operation takes a
  credit, and it is not shown that younger operations cannot keep it refused longer (no probe
  reached a fill refused for the credit alone). Argued rather than derived cycle by cycle: the
  write-through part of the write-back entry wait (`20 × WBUFS + 145`, which sets that wait in the
  large build), the count of fills granted before the last commit, the number of younger operations
  ahead of the oldest one, a write's wait behind a wrapping read, which assumes the other reads'
  lines are back, and the deferred eviction and reissues in a write's tail. The waits for a
  write-back entry make up most of the large build's figure. The 8 cycles from a return grant to
  the first beat are taken from the read-hit timing, the write-through part of the write's tail
  from the write-through timing, and the two write-back cycles per operation are an allowance.
  None of the three is derived cycle by cycle. The 5 cycles per fill for a throttle episode that
  the work queue starts are kept as margin. No part is shown to be reached.
- **The scrubber can still delay a hit in a short window.** A scrub read starts only while the
  retire queue and credits leave room for one more than the hits need, but it holds its credit
  for about three cycles until its decision, and hits or fills that reach the margin in that
  window replay (review row 66).
- **No test has memory hold AWREADY until WVALID.** The write-back buffer presents W beats without
  waiting for AWREADY, as AXI requires of a manager, but the memory model always takes AW on its
  own, so a controller that waits for WVALID first is not modelled.
- **The split of the tag pipe and data units is not proved equivalent.** The three largest files
  were split into stage and channel modules with their behaviour meant to be unchanged. `make
  equiv` proved the write-back buffer equal to its earlier revision, but the equivalence checker
  ended inconclusive for akg_tagpipe and akg_data in both attempts (large build, and small build
  with the reset held), and a second open-tool check left 159 of 3,815 points of the tag pipe
  unproven without a counterexample. The unit and top-level tests passed with the same check
  counts before and after the split.
- **Maintenance runs one step at a time,** at least six cycles a set, so a partition command in
  the large build takes about 12,000 cycles on an idle slice, and a partition with an empty mask
  still walks every set.
- **Line uniqueness with the ways is proved only to a bounded depth.** On the tag pipe composed
  with akg_repl, akg_mshr and akg_wbuf, `make formal-pipe_unique` shows that a line lives in at
  most one way, MSHR or write-back entry for 15 cycles after reset, which reaches the first fills
  but not the reuse of a way. An unbounded proof did not finish within the 480-second limit of
  `make formal` after two attempts at reducing it (two sets instead of four with tags drawn from
  32 values, and a property-directed reachability engine), so the simulator checks the ways at
  every lookup instead. The report and fill-bound proofs of the same composition are unbounded.
  The composition proofs leave out maintenance steps, retires and tag bit errors, and the
  maintenance engine and the data unit's returns are not proved. The retire credit is proved on
  akg_data_retire alone (`make formal-retire_credit`).
- **`make formal` can time out on a loaded machine.** With a load average near 70 on the 8 cores,
  `miss_unique` and `pipe_unique` both reached the 480-second limit (19 of 32 and 12 of 15 steps),
  which counts as a failure. The run times in Formal verification (Results) were measured with
  less load.
- **Review finding 21 is checked from the ports only.** `merge_sweep` sweeps merges around a
  fill's grant, but the test sees the fetch beats, not the grant.
- **Three fixes are reached below the top level only.** No top-level test holds a deferred data
  operation off with a data op in every cycle (review row 69, checked by `a_reissue_bound` and
  `make formal-data_land`), lands a write to a way's previous line after the new line's fill has
  delivered its data (row 75), or decides a younger write in a deferred read's reissue cycle
  (row 80). The data unit testbench reaches the last two.
- **`hostile_mix` large seed 83 fails in simulation on an unknown buffer row.** In `make soak
  SOAK_SEEDS=100` on RTL 9d8219c (199 of 200 runs passed; the same seed fails on the RTL before the
  fan-out repairs), a fill that was never fetched, because its one write target covers the whole
  line, takes its line from an MSHR buffer row that no fill has written since reset. Its write
  target's data is refused as uncorrectable, so the line lands in the data array with every word
  poisoned, and the poison inverts two bits of each word. In simulation the row is unknown (X), the
  inverted bits stay X, and the X read by a later eviction spreads from akg_data's error flags into
  the queues of every unit, so the run fails its checkers and never ends. With the MSHR buffers
  filled with random bits, or the slice started from a two-state random state, the same seed
  passes: the eviction finds an uncorrectable row, logs it and drops its write-back, and memory
  keeps the line as it was, since the write was refused. The runner stopped the failing run at its
  wall-clock limit. Landing such a line with known data would remove the X.
- **Read data answered SLVERR for an uncorrectable line carry its stale bytes.** A read of a line
  whose words are uncorrectable returns the array's bits with SLVERR, and only malformed requests
  return zero data. In the case above those bits are the line that the MSHR buffer row held
  before, which another requester may have read.
- **The scoreboard can tie another write's write-through to a write.** It takes a partial memory
  write as a write's own write-through when every byte it carries matches that write, so a refused
  one-byte write-through of another write whose byte happens to hold the same value makes it expect
  that error on the B of a write that hit. This failed the one run of the 100-seed soak above
  (large build, seed 61), which passes on the current RTL because the timing moved.
- **The slice is laid out and timed one unit at a time, not flat.** Each unit is its own top at
  the small build's parameters. Every net between two units has one arrival time that the
  receiving inputs take as their maximum delay and the sending outputs as the period less that
  time, and every sending output must hold its value as long as the receiving input's minimum delay
  assumes, so a path between two units that both meet their budgets meets the period
  (`syn/README.rst`). The budgets leave out the wires between the units and the top's AND gate
  that joins the two initialization flags, which are not laid out. They hold only if a clock tree
  for the whole slice brings the clock to the reference register of every unit, against which that
  unit's ports are timed, at the same time, and that tree is not built. The large build is not
  laid out.
- **Equivalence lets the reference's unknown values pass.** Where the RTL reference holds x (reads
  past the end of a vector, the read data of the RAM models), the check takes any value as equal
  (`golden_x: dont_care`), and registers are matched freely after power-up (`mode: replace`). A
  changed gate in a copy of the `akg_mshr` netlist was reported not equivalent.
- **Macro pins need clear M5 tracks.** The router leaves spacing faults and shorts at macro pins
  that an M5 track crosses, because the pins lie 24 nm from the ends of the macros' M4 supply
  straps. `akg_repl` had 54 to 904 such violations in five runs. After macro placement, every
  macro is now moved by less than one M5 pitch so that no track crosses its pins
  (`syn/pnr_macro_shift.tcl`), and no unit has a violation since.
- **Gate-level runs reach the ports only.** The checkers and probes that bind into the RTL cannot
  bind to the netlist, so only tests that need nothing below the slice's ports can run on it, and
  the macro models return the old row when a row is read while it is written.
