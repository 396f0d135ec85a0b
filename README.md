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
- SECDED on every table, with a parity bad flag and a repair port on every
  flop table, lookup and master copies of the slot records, and a background
  scrubber with a starvation guard.
- Per-rule packet and byte counters in two generations, command and
  completion queues behind AXI4-Lite.

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | SystemVerilog sources and the file list `dacl.f` |
| `dv/` | cocotb testbenches, the reference model and test inputs |
| `doc/` | Specification, interface specification, design review, test plan, known issues |
| `syn/` | Elaboration script and flow configuration |
| `sw/` | Register header for software |

## Building and testing

The test command is `make lint coverage elab formal mutants`. It needs
Verilator, slang, Yosys with `read_slang`, SymbiYosys, lcov, Python 3 and the
Python packages pinned in `.ci/run`, which installs them (and ccache for the
simulation builds) and runs these five targets. `make coverage` runs the
tests of `make test` on instrumented builds, so CI runs every test once.
Worker counts follow the number of CPUs that CI may use.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the 1, 3 and 12 tile builds |
| `make test` | Unit and top-level cocotb tests under pytest, at 1, 3 and 12 tiles |
| `make coverage` | The same tests with line and branch coverage of `rtl/` and the cover points of the test plan (`doc/testplan.rst`, section 5) |
| `make elab` | Yosys elaboration of each build, failing on latches, loops and undriven or multiply driven nets |

Further targets:

| Target | What it runs |
|---|---|
| `make formal` | SymbiYosys proofs of result order, epoch drain and lane vector accounting (`doc/formal.rst`) |
| `make mutants` | The deliberate one-line RTL faults of `dv/mutants/mutants.tsv` against their tests (`doc/mutants.rst`) |
| `make test-full` | The top-level tests that CI leaves out, most of them full-size (12 tiles, 64 TCAM entries) (`doc/testplan.rst`) |
| `make synth-unit UNIT=... PARAMS=...` | Yosys synthesis of one unit on the ASAP7 cells and slow-corner timing at 450 MHz (`doc/timing.rst`) |
| `make synth` | Every unit synthesized once with the parameters of the 12-tile top level, then the joined netlist timed |
| `make pnr-unit UNIT=... PARAMS=...` | Layout of one unit by the OpenROAD flow on ASAP7, checked at the slow and fast corners (`doc/layout.rst`) |
| `make pnr` | The layout of every unit in the list of the Makefile, outside CI |
| `make gate` | Reset from X and the five-rule test on the synthesized 1-tile netlist in Icarus, outside CI |

## Measured results

The figures below were measured by the top-level tests of `make test` at 3
tiles and 16 TCAM entries, and by `make synth` for the clock.

| Target | Limit | Measured |
|---|---|---|
| Lookup latency | Fixed, at most 28 cycles | 23 cycles for every header |
| Throughput, no update | 1 header per cycle | 1.000, also with the scrubber at its fastest interval |
| Throughput, back-to-back updates | At least 2/3 header per cycle | 0.977, also with the scrubber at its fastest interval, 0.933 with denser batches, 0.859 with the engine busy 99.7 % of the time |
| Insert or delete landing, full load | At most 1,200 cycles | 430 cycles worst, 357 for an insert whose walk meets words of E that a tile rebuilds; in `test_engine.py` 641 with 30 forced signature collisions, 1,087 with 62 on shadow-only vectors, 1,095 for three slot operations over 63 touched IDs and 1,100 to 1,109 when that insert's walk meets one or two E words under rebuild |
| Commit drain and resync | At most 330 cycles | At most 168 cycles, 200 when the resync meets words of E that the tiles rebuild |
| RTL coverage | 90 % of lines and branches, every reachable cover-point bin | 97.16 % of lines and 96.11 % of branches, and every bin not marked unreachable (`make coverage`) |
| Clock, 450 MHz on ASAP7 | Positive slack at the slow corner | Met before placement by the whole design timed as one, 340.4 ps worst; every unit alone 254.5 ps or more (`make synth`, `doc/timing.rst`) |
| Layout, 3 tiles and 16 TCAM entries | Every net routed, no router DRC violation, no negative setup or hold slack at WC and BC | Met by 32 of the 35 runs of `make pnr`, each made alone by `make pnr-unit`: 21 units and engine sub-units whole, the tile at 2 of 13 chunks with its chunk table, report and vector path also laid out alone, the port range at 11 of 127 boundaries per list, the TCAM at 2 entries, the resolver slice and the resolver at 16 of 256 slots, and the update lane at 16 of 64 IDs with its two sub-units whole; setup slack 74.0 ps or more and hold slack 1.8 ps or more at either corner. Not met by the command queue (at 16 of 32 command words), the rebuild unit and the tile port unit, listed after two or more attempts without a finished detailed route. The units changed by the release fixes have not been laid out again, and the engine's own logic, the top-level glue and the full block have no layout (`doc/layout.rst`, `doc/known_issues.rst`) |

The full design has not been laid out. `make synth` maps each unit once
(the resolver as one slice per tile) and times the glue with a timing model
of every unit; the whole design comes to 5.76 million cells and 601,537
flops before placement. The synthesized netlist of the 1-tile top with 16
TCAM entries leaves reset from X with every control output known and passes
the five-rule test in Icarus (`make gate`, `doc/timing.rst` section 6). The
open items are listed in `doc/known_issues.rst`.

CI (`bash .ci/run`) starts the proofs first and runs the tests and the
mutants beside them in the idle scheduling class, so that no proof runs out
of its time limit. CI must finish within 120 minutes. The target is at most
30 minutes on 8 cores and at most 90 minutes confined to two CPUs, both on
an idle machine, and it is met. On a clean clone on an idle 8-core machine,
`CI=true taskset -c 0,1 bash .ci/run` passed in 89.4 minutes and 10,531 s
of CPU time on the current sources, 0.6 minutes inside the target.
`CI=true bash .ci/run` passed in 22.6 minutes and 9,919 s before the
release fixes and has not been repeated since. Section 7.3 of
`doc/testplan.rst` gives the CPU time of each stage.
