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

## Measured results

Figures are filled in as the tests that measure them pass. The open items are
listed in `doc/known_issues.rst`.
