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
  strobes.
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

## Measured results

| target | requirement | large | small | measured by |
| --- | --- | --- | --- | --- |
| read-hit latency, AR handshake to first R beat | at most 10 cycles | 9 cycles | 9 cycles | `make test` (`read_hit_latency`) |
| read-hit bandwidth, random IDs | at least 28 bytes per cycle | 31.86 | 31.86 | `make test` (`read_hit_bandwidth`) |
| streaming read misses, 60-cycle memory | at least 85 % (large), 45 % (small) of 32 bytes per cycle | 91.3 % (29.20 bytes per cycle) | 46.2 % (14.77 bytes per cycle) | `make test` (`stream_miss`) |
| MSHR turnaround with a 60-cycle memory | design budget 68 cycles | 69.2 cycles | 69.0 cycles | `make test` (`stream_turnaround`) |
| line and branch coverage of the RTL, both builds and unit testbenches together | at least 90 % | lines 98.0 %, branches 99.5 %, 35 of 35 cover points | | `make coverage` |
| mutants | 30, each killed or at most two waived | 28 killed, 2 waived | | `make mutants` |

Synthesis of the large build at the slow corner (`make synth BUILD=large`, one run): 198,148
cells, 345 SRAM macros, about 1.0 mm2 of cell and macro area. Worst setup slack per unit against
the 1,667 ps clock:

| unit | worst slack | worst stage |
| --- | --- | --- |
| akg_front | -95.5 ps | read return (`u_rdata`), from the data unit's return slot |
| akg_tagpipe | -2.9 ps | T4 victim dirty bit |
| akg_repl | -0.5 ps | state RAM write data |
| akg_mshr | +25.0 ps | fill queue store |
| akg_data | +114.0 ps | work queue data |
| akg_wbuf | +121.8 ps | completion |
| akg_regs | +681.6 ps | read data |

Eight of 249 stages miss, six of them in akg_front. The same logic moved by about 100 ps between
runs during the timing work, so one run is an estimate, not sign-off.

## Known issues

Each line is a feature not yet built, a test that fails, a missed target or a weakness found by
review, with its reason.

- **Buffer RAMs without check bits.** The read data buffer, the write data buffer, the write-back
  data RAM and the MSHR line buffer store data without check bits, so one flipped bit there is
  returned or written back with OKAY. The test `flip_buffers` shows it and fails in both builds
  (listed in `dv/tests/known_failures.txt`); the fix is (72,64) check bits in all four RAMs.
- **Failed-line table not built.** A dirty line whose write-back fails twice is dropped, and a
  later read returns memory's older copy with OKAY. The rules the table will follow, including
  SLVERR on every miss while its overflow flag is set, are in the specification.
- **Retire operations and the patrol scrubber not built.** Uncorrectable data is answered SLVERR
  and logged, but the line is not retired, and rows are not scrubbed in idle cycles.
- **Maintenance, error log registers, counters and the interrupt not built.** The register map
  reserves their ranges, the tag pipe already sends counter and error events, and `irq` is held
  low.
- **Timing not closed everywhere.** `make synth BUILD=large` at the slow corner misses 600 MHz
  by up to 95.5 ps in eight stages, mostly the front's read return (see Measured results).
- **One ID streaming single-beat reads gets about half the R rate.** The front registers its
  read-return pick to meet 600 MHz, so a slot drains two cycles after the previous slot of the
  same ID. Lines of two beats, or several IDs, still give back-to-back R beats, and the read-hit
  bandwidth target (random IDs) is met.
- **MSHR turnaround over its design budget.** `stream_turnaround` measures 69 cycles per MSHR
  against the plan's 68. The streaming targets are met in both builds.
- **Hazards against older commits are replays.** An op whose line one of the three commits ahead
  of it allocated, merged or wrote through replays instead of taking a bypass, which costs
  throughput under heavy same-line traffic.
- **Poisoned evictions are not forwarded.** A read of such a line waits for its write-back and then
  misses, because the forward path carries no error code.
- **Error events can be lost.** The write-back buffer's four-entry error queue drops an event when
  it is full; an assertion reports it. The error log that would read them is not built.
- **Not measured or not run yet.** The scan-resistance measurement, the single-outstanding
  prediction of hits, misses and victims, `make pnr` and equivalence checking.
- **Pending tests for parts not built.** A fifth line failing its write-back twice while the
  failed-line table is full, a failed read-modify-write on a clean line followed by its retire,
  and an invalidate walked by sets over a fill in flight each need the part they test; the rules
  are in the specification and the cases in `doc/design_review.rst` (rows 15, 17, 19, 24 to 27).
- **Review findings without their own test.** Finding 2 (an error fill whose clean victim was
  rewritten elsewhere) and finding 21 (a sweep of merges around a fill's grant) are covered only by
  broader tests, as `doc/design_review.rst` says.
- **Same-row read and write in the two-port RAM.** The behavioral model returns the old row; the
  platform's macros do not say, so no unit may rely on it after synthesis. Only the replacement
  unit's designer checked that it does not.
- **Formal proofs are unit-level.** The three invariants are proved on akg_repl, akg_mshr and
  akg_wbuf with the tag pipe's rules as assumptions; the write landing bound of akg_data is not
  proved.
