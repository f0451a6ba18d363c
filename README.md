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
make lint test elab
```

This is the test command that continuous integration runs (`.ci/run`). `make lint` runs Verilator
`-Wall` and slang on both builds, `make test` runs the unit and top-level tests on the simulator
and the top-level testbench under Verilator, and `make elab` has the synthesis front end refuse
latches, combinational loops, and undriven or multiply driven nets. `make model` runs the Murphi
models outside CI.

## Measured results

| target | requirement | large | small | measured by |
| --- | --- | --- | --- | --- |
| read-hit latency, AR handshake to first R beat | at most 10 cycles | | | `make test` |
| read-hit bandwidth, random IDs | at least 28 bytes per cycle | | | `make test` |
| streaming read misses, 60-cycle memory | at least 85 % (large), 45 % (small) of 32 bytes per cycle | | | `make test` |

## Known issues

