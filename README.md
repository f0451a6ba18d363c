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
  strobes, a patrol scrubber in idle bank cycles, and retire operations that evict lines with
  uncorrectable data.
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
both builds on the simulator, then a set of them under Verilator. `make elab` has the synthesis
front end refuse latches, combinational loops, and undriven or multiply driven nets. `make
coverage` measures line, branch and cover-point coverage under Verilator, `make formal` runs the
SymbiYosys proofs, and `make mutants` runs the 30 planted test bugs of `dv/mutants/mutants.tsv`
against their tests. `make model` (the Murphi models, which need the Debian package `rumur`) and `make synth` run
outside CI. `make soak`, also outside CI, runs `hostile_mix` on `SOAK_SEEDS` seeds of each build (100
by default) and ends with the count of passing and failing runs and the failing seeds.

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
| scan resistance, many requests outstanding | at least 95 % | 98.03 % | 98.61 % | `make test` (`scan_resist_pipelined`) |
| MSHR turnaround with a 60-cycle memory | design budget 68 cycles | 69.16 cycles | 69.04 cycles | `make test` (`stream_turnaround`) |
| line and branch coverage of the RTL, both builds and unit testbenches together | at least 90 % | lines 99.1 %, branches 99.9 %, 35 of 35 cover points | | `make coverage` |
| mutants | 30, each killed or at most two waived | 28 killed, 2 waived | | `make mutants` |
| `hostile_mix`, every traffic and error source at once | at least 100 seeds per build | seeds 41 to 80 pass, 40 runs (known issues) | seeds 41 to 80 pass, 40 runs | `make soak` |

Figures reported without a target: in the same `make soak` run the working set of `hostile_mix` hit
in 79.0 % to 94.3 % of its line operations (large, 90.6 % on average) and 82.0 % to 95.4 % (small,
89.1 %), after the misses of the reset, of invalidating commands, of retires and of its own mask
changes. The scan pattern runs 48 passes and the first 24 are the
warm-up. The first pass with 95 % working-set hits is pass 9 (large) and 8 (small) with one request
outstanding, and pass 23 and 17 with many, because a working-set line that misses while every
bottom way of its set awaits a fill is not allocated. The fixed visit orders settle at 50.00 %
(pairs) and 0.00 % (sweeps) in both builds (`scan_fixed_orders`). 32-byte single-beat reads to
consecutive addresses reach 9.14 bytes per cycle with 1,024 replays for 2,048 reads
(`narrow_stream`, both builds). The progress bound of the specification (2,528 cycles large,
2,421 small) is checked in every test, and the bounds on a write's B among continuous read hits
(9 cycles after a write hit commits, 11 after memory's B for a write-through) are checked by
`write_among_hits`.

Synthesis of the large build at the slow corner (`make synth BUILD=large`, one run on the final
RTL): 260,319 cells, 351 SRAM macros, about 1.0 mm2 of cell and macro area. Every one of the 374
stages meets the 1,667 ps clock, and the synthesis tool's layout estimate meets it with 8 ps to
spare. Worst setup slack per unit:

| unit | worst slack | worst stage |
| --- | --- | --- |
| akg_tagpipe | +7.6 ps | arbiter's fill hold (from the T4 op) |
| akg_regs | +66.5 ps | maintenance engine state (from the write-back buffer's B index) |
| akg_data | +74.1 ps | write queue head (from the maintenance step's qualifying ways) |
| akg_mshr | +98.5 ps | dirty flags (from the reset port) |
| akg_front | +111.3 ps | read line queue count (from the RDB read) |
| akg_repl | +115.2 ps | state RAM read address (from the issue queue) |
| akg_wbuf | +149.4 ps | data RAM check-bit decode (from the buffer RAM) |

The stages that missed in the runs of this release were pipelined or cut without adding a cycle:
the MSHR fetch queue (-81.4 ps before, now +431.4 ps or more), which compared a selected fetch line
with every write-back entry and now compares both candidates and selects the result; the fill
queue head from the read ID port; the tag pipe's T4 victim-dirty bit, now carried through the
victim search; the maintenance step's way pick, now a tree; and the retire queue's head, now
offered from a register copy. The same paths moved by 100 to 250 ps between runs on unchanged
logic (the arbiter's fill hold was +185.2 ps in the run before, on RTL that differed only in the
register unit), so one run is an estimate, not sign-off, and stages within about 150 ps of the
clock may miss in another run.

## Known issues

Each line is a feature not yet built, a test that fails, a missed target or a weakness found by
review, with its reason.

- **Timing margin is thin.** `make synth BUILD=large` meets 600 MHz at the slow corner in every
  stage in the last run, by 7.6 ps at worst, and the layout estimate by 8 ps. In this release a
  stage whose logic had not changed moved from +90 ps in one run to -134 ps in another, so a run
  can still miss.
- **MSHR turnaround over its design budget.** `stream_turnaround` measures 69 cycles per MSHR
  against the plan's 68. The streaming targets are met in both builds.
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
- **The retire queue relies on merging and bubbles.** Retires of one row share an entry and four
  waiting retires raise bubbles every other cycle. A stream of reads to more than 16 distinct
  failing rows could still fill the queue, and a raise into the full queue is then lost unless
  the head leaves in the same cycle; an assertion reports the loss. A retire that retried for a
  write-back entry keeps its claim until akg_data offers it again. `retire_overflow` reads 48
  failing rows back to back and fails in both builds: the queue's overflow and count assertions
  fire, and about half of the lines (24 of 48 in most passes) are never retired and still hit.
- **The scrubber cannot be slowed or turned off,** so an idle slice reads a row every four
  cycles.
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
  maintenance engine, the data unit's returns and its retire queue are not proved.
- **`make formal` can time out on a loaded machine.** With a load average near 70 on the 8 cores,
  `miss_unique` and `pipe_unique` both reached the 480-second limit (19 of 32 and 12 of 15 steps),
  which counts as a failure. The run times in Formal verification (Results) were measured with
  less load.
- **A retire's clean flag is cleared by a write it cannot see decided.** A write to a line whose
  retire waits and that is still undecided when the retire commits (in the tag pipe already, or
  after a 15-cycle wait) counts as applied, so the line is written back with poison even if the
  write then fails. Every retire now starts at least one cycle later. `retire_bad_writes` reaches
  this window and fails in both builds: writes with uncorrectable buffered data sent 0 to 2 cycles
  after the read that raised the retire (committing 12 to 14 cycles after it) get the clean line
  written back with poison, and memory's good copy is lost.
- **A refused write leaves a clean line dirty.** A write hit whose write data buffer row is
  uncorrectable is answered SLVERR, but the line is later written back unpoisoned with memory's
  own data. A one-beat write that misses after a retire does the same. `retire_bad_writes` fails
  for this too, because the specification lets such a write send nothing to memory.
- **A write of whole words merged into a full-line write whose buffered data is uncorrectable**
  is answered OKAY, and the line is then written back with poison, so that write's data and
  memory's good copy of the rest of the line read SLVERR afterwards (review row 44). A merged write
  of part of a word is refused with SLVERR and changes nothing (row 43).
  `full_write_word_merge` checks the outcome that keeps the write's data and memory's copy of the
  other words, and fails in both builds.
  `full_write_partial_merge` checks such a whole-word merge against the poisoned write-back that
  the specification states.
- **Review finding 21 is checked from the ports only.** `merge_sweep` sweeps merges around a
  fill's grant, but the test sees the fetch beats, not the grant.
- **The soak of `hostile_mix` on the current RTL covers 40 seeds per build, not 100.** `make soak`
  with seeds 41 to 80 passed all 80 runs. A run of seeds 1 to 100 in each build, made on the RTL
  before the latest write-back buffer and front changes, passed 199 of 200.
- **The scoreboard can tie another write's write-through to a write.** It takes a partial memory
  write as a write's own write-through when every byte it carries matches that write, so a refused
  one-byte write-through of another write whose byte happens to hold the same value makes it expect
  that error on the B of a write that hit. This failed the one run of the 100-seed soak above
  (large build, seed 61), which passes on the current RTL because the timing moved.
- **Not run yet.** `make pnr` and equivalence checking.
