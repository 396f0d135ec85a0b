# Driffield-ACL 1.0

This is release 1.0 of Driffield-ACL. The read-only `VERSION` register at
offset 0x008 reads 0x00010000, major version 1 and minor version 0
(`doc/interface.rst`, section 6, and `DACL_VERSION_VALUE` in
`sw/dacl_regs.h`).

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
| `doc/` | Specification, interface specification, microarchitecture, design review, test plan, known issues, formal proofs, mutants, timing, layout |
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

Each target of the specification, the interface specification and CI is
given below with its limit and the figure the documents give for it, with
the make target and test that measured it. Top-level figures are at 3 tiles
and 16 TCAM entries unless a size is named. "Not measured" means the
documents give no figure; where a test checks the limit without printing a
figure, the test is named.

### Performance

| Target | Limit | Measured |
|---|---|---|
| Lookup latency | Fixed, at most 28 cycles (23 by design) | 23 cycles for every header (`make test`, `LatencyTest`) |
| Throughput, no update | 1 header per cycle | 1.000, also with the scrubber at its fastest interval (`make test`, `ThroughputIdleTest`, `ScrubThroughputIdleTest`) |
| Throughput, update batches back to back | At least 300 million headers per second (2/3 header per cycle at 450 MHz) | 0.977, also with the scrubber at its fastest interval; 0.933 with denser batches; 0.859 with the engine busy in 99.7 % of the cycles (`make test`, `ThroughputUpdatesTest`, `ScrubThroughputUpdatesTest`, `MaintenanceShareTest`, `MaintenanceShareDenseTest`) |
| Maintenance slots while a header waits | At most one in any four consecutive cycles | 14.1 % of the cycles with a header waiting, never more than one in four cycles (`make test`, `MaintenanceShareDenseTest`); 6.7 % (`MaintenanceShareTest`) |
| Insert or delete landing, full lookup load | At most 1,200 cycles from the command's start | 430 cycles worst, 360 with the scrubber running, 354 and 357 when the walk meets one or two E words under rebuild (`make test`, `LandingTimeTest`, `ScrubLandingTimeTest`, `LandingRebuildTimeTest`); in the engine testbench 641 cycles over 30 forced signature collisions, 1,087 over 62, 1,095 for the planned worst case of 63 touched IDs and 1,100 to 1,109 when that insert's walk meets E words under rebuild (`make test`, `test_engine.py`) |
| E word rebuild and re-reads within a landing | Rebuild within 16 cycles of its answer, 10 when slots were already requested; re-reads within 50 cycles | 13 cycles, and 6 to 7 cycles; last re-read 8 to 19 cycles after the last walk read (`make test`, `landing_plan_*` cases of `test_engine.py`) |
| Commit drain and resync, no output stall | At most 330 cycles | At most 168 cycles from the push, at most 200 when the resync meets words of E under rebuild (`make test`, `CommitTimeTest`, `CommitRebuildTimeTest`) |
| Initialization after reset | At most 3,300 cycles; header input ready in cycle `256 NumTiles + TcamEntries + 1` | Cycle 273 at 1 tile and 785 at 3 tiles (`make test`), 3,137 at 12 tiles and 64 entries (`make test-full`), all `InitEndTest` |
| Register access after reset | From the second cycle after the reset release (cycle 1) | A read waiting at the release has its handshake in cycle 1 (`make test`, `test_read_waiting_at_release`) |
| Scrub pass, fastest interval, no traffic | 6,663, 9,991 and 25,099 cycles at 1, 3 and 12 tiles | 9,991 cycles (`make test`, `ScrubPassTest`); the 1-tile case passes against 6,663 (`make test`, `test_scrubber_top`); 25,095 cycles per pass on average at 12 tiles and 64 entries (`make test-full`, `ScrubPassTest`) |
| Scrubber starvation guard `G` | At most one header in `max(G, 4)` cycles | 0.0458 of the headers at `G` = 16 and 0.0884 at `G` = 4, against 0.0625 and 0.25 (`make test`, `ScrubGuardSixteenTest`, `ScrubGuardFourTest`) |

### Capacity

| Target | Limit | Measured |
|---|---|---|
| Rules | 3,072 IPv4 or 1,024 IPv6 rules in 12 tiles of 256 slots, and 64 TCAM entries | Not measured |
| Build parameters | `NumTiles` 1, 3, 6, 9 or 12; `TcamEntries` 1 to 64 | Not measured at 6 or 9 tiles; the top level is linted, elaborated and tested at 1, 3 and 12 tiles with 16 or 64 entries (`make lint`, `make elab`, `make test`) |
| Vectors per chunk memory | 64, ID 0 included | 63 host rules fill a chunk memory and the next distinct vector is refused with `NO_VECTOR_SPACE` (`make test`, `BudgetRefusalTest`) |
| Port boundaries | 127 per field | 127 destination boundaries held, the next refused with `BOUNDARY_LIST_FULL` (`make test`, `BoundaryListFullTest`) |
| Command queue | 64 commands; a push into a full queue gets SLVERR and a sticky overflow | Not measured as a level; a push into a full queue is refused, `OVERFLOW` is set and a later commit is refused until the cause is cleared (`make test`, `QueueOverflowTest`, `test_full_queue_overflow`) |
| Rule counters | Saturate at 2^32 - 1 packets and 2^48 - 1 bytes | Not measured at the top level; checked in the counter unit (`make test`, `saturation`, `saturation_corners`) |

### Errors and repair

| Target | Limit | Measured |
|---|---|---|
| `ERR_COUNTS` | Every error counted, also errors that coincide in one unit and cycle; 16 bits per kind, saturating | Not measured; checked in the units (`make test`, `test_error_counts_added`, `test_error_logs_counts`, `coincident_error_counts`) |
| Error report of one unit in one cycle | Up to 255 errors of each kind for a tile, 63 for any other unit | Not measured; 64 corrected errors of a tile in one cycle are checked at full size (`make test`, `error_counts_above_report_limit`) |
| Single-bit upset, port boundaries | Corrected by the start of cycle `t + 4` | `t + 4` for every one of the 512 records under a header every cycle (`make test`, `upset_every_record` of `test_port_range`); the top-level tests allow 16 cycles (`BoundarySingleTest`) |
| Single-bit upset, slot records | Rewritten 5 cycles later | 5 cycles for each of 12 lookup records (`make test`, `upset_repair_window` of `test_prio_resolve`); the top-level tests allow 16 cycles (`SlotLookupCommitTest`) |
| Single-bit upset, TCAM | Corrected by the start of cycle `t + 8` | `t + 3` to `t + 8` over 192 records at 64 entries and 48 at 16 entries (`make test`, `upset_every_entry` of `test_tcam`); the top-level tests allow 16 cycles (`TcamSingleTest`) |
| Even-weight upset, slot records | Rewritten within one sweep pass, 512 cycles with no update | At most 507 cycles from an upset to its rewrite (`make test`, `test_prio_resolve`); wrong results over 503 cycles (`make test`, `SweepPeriodTest`) |
| Even-weight upset, port boundaries | Poisoned within 515 cycles | 513 cycles at worst over upsets of all 512 records at once, one at each phase of the sweep (`make test`, `sweep_period` of `test_port_range`) |
| Even-weight upset, TCAM | Found within `4 x TcamEntries + 4` cycles (260 at 64 entries) | 258 cycles at 64 entries and 66 at 16 entries, for an upset 2 cycles before the sweep would report its entry (`make test`, `sweep_period` of `test_tcam`) |
| Master slot record rebuild | Written within 32 enabled cycles of its start under any header traffic | 24 enabled cycles in each of 5 rebuilds with every header matching in every tile (`make test`, `rebuild_under_matching_traffic` of `test_prio_resolve`); logged 224 cycles after the insert's completion against 560 (`make test`, `MasterRebuildMatchingTest`) |
| Lane metadata rebuild | At most 800 cycles without traffic, 2,300 under saturated input | 372 cycles without traffic (`make test`, `MetadataRestart` tests); not measured under saturated input alone |
| Lane metadata rebuild under commands | Within 1,824 cycles of being held without traffic, 3,324 under saturated input, plus the running command | 1,728 cycles against 3,324 plus 204 (`make test`, `MetadataSaturatedBoundTest`); 1,342, 1,055 and 1,452 cycles against 1,824 (`make test`, `test_engine.py`) |
| Command delayed by a paused rebuild | 1 cycle in the chunk-table walk, at most 15 in the vector reads | Not measured |

### Implementation

| Target | Limit | Measured |
|---|---|---|
| Clock, 450 MHz on ASAP7 | Positive slack at the slow corner | Met before placement by the whole design timed as one, 340.4 ps worst; every unit alone 254.5 ps or more (`make synth` on commit aaeed65, `doc/timing.rst`). Not repeated on the release sources, where the port range alone gives 221.1 ps (`make synth-unit`, commit 24cafff) |
| Layout, 3 tiles and 16 TCAM entries | Every net routed, no router DRC violation, no negative setup or hold slack at WC and BC | Met by each of the 35 runs of `make pnr`, each made by its own `make pnr-unit` on the release sources of its unit, with a minimum input delay of 32 ps (the fastest flip-flop clock-to-output at BC). Every unit and engine sub-unit is laid out whole, but the tile and its vectors at 2 of 13 chunks, the port range at 11 of 127 boundaries per list, the TCAM at 2 entries, the resolver slice at 16 slots, the resolver at one tile, the lane at 16 IDs and the command queue at 16 of 32 words. Worst setup slack 47.6 ps (port range, WC) and worst hold slack 11.1 ps (action formatter, BC). The engine's own logic, the top-level glue and the full block have no layout (`doc/layout.rst`, `doc/known_issues.rst` section 3) |

### Verification and CI

| Target | Limit | Measured |
|---|---|---|
| Tests | Every test of `make test` passes | 323 of 323 tests passed in `make coverage` of the CI run confined to two CPUs on commit 104a4fc |
| Lint | Verilator `-Wall` and slang at 1, 3 and 12 tiles | Passed (`make lint`, same run) |
| Elaboration | No latch, loop, undriven or multiply driven net | Passed (`make elab`, same run) |
| RTL line coverage | At least 90 % of the lines of `rtl/`, less the excluded files | 97.15 % (1,841 of 1,895) (`make coverage`, same run) |
| RTL branch coverage | At least 90 % of the branches of `rtl/`, less the same files | 95.99 % (1,507 of 1,570) (`make coverage`, same run) |
| Cover-point bins | Every bin not marked unreachable | Every one of the 102 bins not marked unreachable; 107 of the 209 are marked (`make coverage`, same run) |
| Formal | Every proof passes, each within 900 s | Every proof passed (`make formal`, same run) |
| Mutants | Every row killed but the waived rows (at most two) and the known survivors | 86 rows killed, 3 counted as skipped (`make mutants`, same run) |
| CI time, 8 cores | At most 30 minutes on an idle machine | 27.1 minutes on commit 9b3bffb (`CI=true bash .ci/run`), before the compiler and test-order changes and thirteen 1-tile and eight engine tests; not measured on the release sources |
| CI time, two CPUs | At most 90 minutes on an idle machine | 75.9 minutes on commit 104a4fc (`CI=true taskset -c 0,1 bash .ci/run`) |
| CI time, limit | Within 120 minutes | 75.9 minutes, the longest idle run on the release sources |

`make synth` maps each unit once (the resolver as one slice per tile) and
times the glue with a timing model of every unit; the whole design comes to
5.76 million cells and 601,537 flops before placement (commit aaeed65). The
synthesized netlist of the 1-tile top with 16 TCAM entries leaves reset from
X with every control output known and passes the five-rule test in Icarus
(the steps of `make gate` on commit dad38a4, `doc/timing.rst` section 6).
Neither has been repeated on the release sources. The open items are listed
in `doc/known_issues.rst`.

CI (`bash .ci/run`) starts the proofs first and runs the tests and the
mutants beside them in the idle scheduling class, so that no proof runs out
of its time limit. CI must finish within 120 minutes. The target is at most
30 minutes on 8 cores and at most 90 minutes confined to two CPUs, both on
an idle machine. On a clean clone of commit 104a4fc on an idle 8-core
machine, `CI=true taskset -c 0,1 bash .ci/run` passed in 75.9 minutes and
9,079 s of CPU time, and on commit 9b3bffb `CI=true bash .ci/run` passed in
27.1 minutes on all cores. Section 7.3 of
`doc/testplan.rst` gives the CPU time of each stage.
