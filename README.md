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
outside CI.

The layout and its checks also run outside CI, from a clean clone, with `FLOW_HOME` pointing at
OpenROAD-flow-scripts and the platform's files under it:

```
make pnr pnr-equiv gls
```

`make pnr` synthesizes each unit at the small build's parameters, places and routes it at the slow
(WC) and fast (BC) corners and fails unless every unit is fully routed, free of rule violations and
without negative setup or hold slack at both corners. `make pnr-check` reads the reports of the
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
| streaming read misses, 60-cycle memory | at least 85 % (large), 45 % (small) of 32 bytes per cycle | 91.3 % (29.20 bytes per cycle) | 46.2 % (14.77 bytes per cycle) | `make test` (`stream_miss`) |
| scan resistance, working-set accesses hitting after warm-up, one request outstanding | at least 95 % | 100.00 % | 100.00 % | `make test` (`scan_resist`) |
| scan resistance, many requests outstanding | at least 95 % | 98.03 % | 98.61 % | `make test` (`scan_resist_pipelined`) |
| MSHR turnaround with a 60-cycle memory | design budget 68 cycles | 69.16 cycles | 69.04 cycles | `make test` (`stream_turnaround`) |
| line and branch coverage of the RTL, both builds and unit testbenches together | at least 90 % | lines 99.1 %, branches 99.9 %, 35 of 35 cover points | | `make coverage` |
| mutants | 30, each killed or at most two waived | 28 killed, 2 waived | | `make mutants` |
| layout of each unit: nets without wire | none | | 0 in each of the 7 units | `make pnr` |
| layout of each unit: rule violations in the final layout | none | | 0 in each of the 7 units | `make pnr` |
| layout of each unit: setup and hold slack at WC and BC, 600 MHz | 0 ps or more | | worst setup +78.34 ps (`akg_data`, WC), worst hold +12.90 ps (`akg_front`, BC) | `make pnr` |
| routed netlist of each unit equal to its RTL | proved | | 7 of 7 units | `make pnr-equiv` |
| synthesized slice: one top-level test, and control outputs known after reset from X | pass | | `smoke` passes, no control output unknown in 12,288 cycles | `make gls` |

Figures reported without a target: the scan pattern runs 48 passes and the first 24 are the
warm-up. The first pass with 95 % working-set hits is pass 9 (large) and 8 (small) with one request
outstanding, and pass 23 and 17 with many, because a working-set line that misses while every
bottom way of its set awaits a fill is not allocated. The fixed visit orders settle at 50.00 %
(pairs) and 0.00 % (sweeps) in both builds (`scan_fixed_orders`). 32-byte single-beat reads to
consecutive addresses reach 9.14 bytes per cycle with 1,024 replays for 2,048 reads
(`narrow_stream`, both builds), and 32-byte read hits from one ID reach 16.00 bytes per cycle
(`read_hit_one_id`, both builds). The progress bound of the specification (2,528 cycles large,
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

Layout of each unit at the small build's parameters (`make pnr`, one run of each unit on the RTL
of this release, see `syn/README.rst` for why the slice is laid out unit by unit). Cells include
the buffers, clock tree and tie cells that the layout adds, and area includes the macros. Slacks
are in ps.

| unit | cells | macros | area (um2) | setup WC | hold WC | setup BC | hold BC | DRC | unrouted |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| akg_front | 89,688 | 20 | 17,139.8 | +302.96 | +34.57 | +704.15 | +12.90 | 0 | 0 |
| akg_tagpipe | 21,951 | 64 | 25,966.2 | +249.98 | +52.08 | +616.30 | +22.90 | 0 | 0 |
| akg_repl | 2,068 | 8 | 2,441.0 | +441.65 | +57.72 | +709.86 | +31.79 | 0 | 0 |
| akg_mshr | 15,841 | 14 | 3,481.0 | +433.13 | +40.06 | +666.61 | +18.41 | 0 | 0 |
| akg_wbuf | 21,861 | 13 | 4,210.0 | +394.27 | +39.89 | +666.66 | +23.76 | 0 | 0 |
| akg_data | 141,319 | 64 | 234,265.8 | +78.34 | +31.64 | +421.33 | +22.44 | 0 | 0 |
| akg_regs | 7,412 | 0 | 1,006.9 | +544.54 | +14.47 | +883.36 | +32.15 | 0 | 0 |

Each routed netlist is proved equal to its RTL (`make pnr-equiv`, 2 to 75 s per unit). On the
synthesized slice of the small build, `smoke` passes with the testbench, and the reset check from
an unknown state finds every control output known in each of the 12,288 cycles after reset
(`make gls`).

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
- **An uncorrectable word in the write-back data RAM costs an extra write.** The address goes out
  before the row is read, so the line is first written with every strobe clear (memory keeps its
  copy) and then written again with poison. The first AW of such a line carries no poison.
- **Flops between a buffer RAM and its consumer hold data without check bits** (the write data
  hold rows, the line queue, the assembly and beat registers).
- **A bad buffer row is logged on every read of it,** so a poisoned eviction or a forward logs it
  more than once, and `error_log` checks those counts as ranges.
- **A clean line whose maintenance write-back failed twice can later read stale data** once
  software clears its failed-line entry (review row 33). The specification defines the line's
  contents as undefined after the clear.
- **The retire queue relies on merging and bubbles.** Retires of one row share an entry and four
  waiting retires raise bubbles every other cycle. A stream of reads to more than 16 distinct
  failing rows could still fill the queue, and a raise into the full queue is then lost unless
  the head leaves in the same cycle; an assertion reports the loss. A retire that retried for a
  write-back entry keeps its claim until akg_data offers it again.
- **The scrubber cannot be slowed or turned off,** so an idle slice reads a row every four
  cycles.
- **Maintenance runs one step at a time,** at least six cycles a set, so a partition command in
  the large build takes about 12,000 cycles on an idle slice, and a partition with an empty mask
  still walks every set.
- **Formal proofs are unit-level.** The three invariants are proved on akg_repl, akg_mshr and
  akg_wbuf, and the write landing order and bound on akg_data, with the tag pipe's rules as
  assumptions. The maintenance engine, the data unit's returns and its retire queue are not
  proved.
- **A retire's clean flag is cleared by a write it cannot see decided.** A write to a line whose
  retire waits and that is still undecided when the retire commits (in the tag pipe already, or
  after a 15-cycle wait) counts as applied, so the line is written back with poison even if the
  write then fails. No test reaches this window, and every retire now starts at least one cycle
  later.
- **A write of whole words merged into a full-line write whose buffered data is uncorrectable**
  is answered OKAY, and the line is then written back with poison, so that write's data and
  memory's good copy of the rest of the line read SLVERR afterwards (review row 44). A merged write
  of part of a word is refused with SLVERR and changes nothing (row 43).
  `full_write_partial_merge` checks such a whole-word merge against the poisoned write-back that
  the specification states.
- **One ID gets half the read rate.** The slice accepts one AR every other cycle from a single ID,
  so 32-byte read hits from one ID reach 16 bytes per cycle (`read_hit_one_id`), against 31.86
  with random IDs.
- **Invalidating maintenance under traffic is not followed by the replacement model.**
  `counters_events` checks every partition's counters exactly while maintenance commands run. The
  commit monitor shows nothing for a step that invalidates without a write-back, so the
  testbench's replacement model applies such invalidations when the command ends, and follows
  invalidating commands only when no front traffic runs beside them.
- **Review finding 21 is checked from the ports only.** `merge_sweep` sweeps merges around a
  fill's grant, but the test sees the fetch beats, not the grant.
- **The slice is laid out one unit at a time.** Each unit is its own top at the small build's
  parameters, with its ports timed against a virtual clock that follows its own clock tree. The
  wires between the units, one clock tree for the whole slice and the large build are not laid
  out. The virtual clock takes one insertion delay for both corners, from the earliest arrival at
  BC to the latest at WC, so port paths are timed more pessimistically than either corner's tree.
- **The synthesis figures above predate the port clock.** Since the ports are timed against
  `clk_ports`, synthesis counts their budgets from the registers' clock edge, so input paths no
  longer gain the estimated depth of the clock tree and output paths no longer lose it.
  `akg_front`, whose RTL did not change, went from +67.6 to +141.0 ps in `make synth
  SYNTH_TOP=akg_front BUILD=small`, and `akg_data` misses the clock by 2.9 ps there on the RTL of
  this release (`make pnr` lays it out anyway, and the layout meets the clock).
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
