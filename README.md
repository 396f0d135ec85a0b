# Driffield-ACL

Driffield-ACL is an algorithmic multi-field packet classifier for the ingress
policy stage of a switch. It holds up to 3,072 IPv4 or 1,024 IPv6 five-tuple
rules in 12 bit-vector tiles plus a 64-entry ternary overflow, classifies one
header per clock at a fixed latency, and takes rule inserts, deletes and
commits under traffic without any lookup seeing a half-applied change.

## Block diagram

```
             AXI4-Stream header (1024 b + tkeep + tuser)
                              |
                       +-------------+        +------------------+
                       |   ingress   |<-------|  epoch control   |
                       | slots, epoch|        | commit, drain,   |
                       +-------------+        | resync           |
                              |               +------------------+
                       +-------------+                 ^
                       | key extract |                 |
                       +-------------+        +------------------+
                         |         |          |  update engine   |
                +-------------+  +------+     |  39 lanes        |
                | port ranges |  | TCAM |<----|  signatures,     |
                +-------------+  +------+     |  counts, budget  |
                       |            |         +------------------+
         +-----------------------+  |            ^            ^
         | tiles x 12            |<-|------------+            |
         | 13 chunk tables       |  |                  +-------------+
         | 13 vector memories    |  |                  | cmd / cpl   |
         | AND, gang AND         |  |                  | queues      |
         +-----------------------+  |                  +-------------+
                       |            |                         ^
                +----------------------+               +-------------+
                | priority resolve     |               |  registers  |<-- AXI4-Lite
                | slot records, merges |               +-------------+
                +----------------------+
                       |
             +-------------------+   +----------+
             | action and result |---| counters |
             +-------------------+   +----------+
                       |
              result stream (64 b)
```

## Features

- Chunked bit-vector classification in tiles of 256 rules, with deduplicated
  vectors and incremental in-place update.
- IPv4 tiles or IPv6 gangs of three tiles, assigned at run time and changed
  through a commit.
- Exact port ranges through 127 elementary-interval boundaries per field.
- Ternary overflow branch, merged with the tiles by priority and rule ID.
- Double-banked rule state with epoch-tagged headers, so every result equals
  a linear search over one committed rule set.
- SECDED on every table, per-rule packet and byte counters in two
  generations, command and completion queues behind AXI4-Lite.

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | SystemVerilog sources and the file list `dacl.f` |
| `dv/` | cocotb testbenches, the reference model and test inputs |
| `doc/` | Specification, interface specification, design review, test plan, known issues |
| `syn/` | Elaboration script and flow configuration |
| `sw/` | Register header for software |

## Building and testing

The test command is `make lint test elab`. It needs Verilator, slang, Yosys
with `read_slang`, Python 3 and the Python packages pinned in `.ci/run`,
which installs them and runs the same three targets.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the 1, 3 and 12 tile builds |
| `make test` | Unit and top-level cocotb tests under pytest |
| `make elab` | Yosys elaboration of each build, failing on latches, loops and undriven or multiply driven nets |

Further targets, run outside `make test`:

| Target | What it runs |
|---|---|
| `make formal` | SymbiYosys proofs of result order, epoch drain and lane vector accounting (`doc/formal.rst`) |
| `make mutants` | The 30 deliberate one-line RTL faults of `dv/mutants/mutants.tsv` against their tests (`doc/mutants.rst`) |
| `make synth-unit UNIT=... PARAMS=...` | Yosys synthesis of one unit on the ASAP7 cells and slow-corner timing at 450 MHz (`doc/timing.rst`) |

## Measured results

The figures below were measured by the top-level tests of `make test` at 3
tiles and 16 TCAM entries, and by `make synth-unit` for the clock.

| Target | Limit | Measured |
|---|---|---|
| Lookup latency | Fixed, at most 28 cycles | 23 cycles for every header |
| Throughput, no update | 1 header per cycle | 1.000 |
| Throughput, back-to-back updates | At least 2/3 header per cycle | 0.984 |
| Insert or delete landing, full load | At most 1,200 cycles | 418 cycles worst |
| Commit drain and resync | At most 330 cycles | At most 168 cycles |
| Clock, 450 MHz on ASAP7 | Positive slack at the slow corner | 679 ps or more for seven lookup units timed alone before placement |

The full design has not been synthesized or laid out. The open items are
listed in `doc/known_issues.rst`.
