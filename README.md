# Longitude-HN

Longitude-HN is the home node for one address slice of a 64-core MOESI
processor. It keeps a sparse directory of 32,768 entries (2048 sets of 16
ways, four sharer pointers per entry), orders every coherent transaction to
its lines with 96 transaction trackers, snoops the cores that may hold a line
and moves line data between the mesh and a 256-bit AXI4 memory master. The
target is ASAP7 at 533 MHz.

```
   mesh request in                                       APB (not built)
        |
  +-----v------+    +-------------------+
  | ingress    |--->| trackers and      |<---------------------------+
  | queues,    |    | point of coherence|                            |
  | retry      |    +----+---------^----+                            |
  +-----+------+         | issue   | dispositions                    |
        |           +----v---------+----+      +------------------+  |
        |           | directory pipeline|----->| back-invalidation|  |
        |           | 8 banks, SECDED,  |      | engine           |  |
        |           | sharer encoder    |      +--------+---------+  |
        |           +----+---------+----+               |            |
        |                |         |           +--------v---------+  |
        |                |         +---------->| snoop issue      |--+--> mesh snoop out
        |                v                     +------------------+  |
  +-----v------+   +-----------+   AXI4        +------------------+  |
  | output     |<--| memory    |<------------->| response         |<-+--- mesh response in
  | arbiter    |   | interface |   master      | collection       |<----- mesh data in
  +-----+------+   +-----------+               +------------------+
        |
   mesh response out, mesh data out
```

## Features

The features listed here are built and tested by `make test`.

- Four credited mesh channels (request with CORE and EVICT classes, snoop,
  response, data) in the formats of `doc/interface.rst`.
- Pointer-mode directory with MOESI states, direct cache-to-cache forwarding
  and upgrades without data.
- Directory pipeline of six stages with a 2-cycle SRAM read, SECDED
  correction of every codeword read, 16-way tag match and victim choice with
  back-invalidation of conflict victims.
- 96 trackers in one pool with class quotas, 32 completion entries, one
  active transaction per line with wait chains, Retry with later CreditGrant
  and a granted-request buffer.
- 256-bit AXI4 memory master with one read per tracker in flight and ordered
  writes per line.

Not built in this release: counted and full-ack broadcast, the I/O bridge, the
atomic unit, the APB control block (domain join and leave, way retirement,
quota registers, ECC log), and uncorrectable-error recovery. Their ports are
held inactive as `doc/interface.rst` describes.

## Use

The specification is `doc/interface.rst`, with the protocol, registers and
concurrency chapters it includes. `doc/microarchitecture.rst` describes the
units, and `sw/lhn_regs.h` gives the register map as C definitions.

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall`, slang and Verible over the shipped RTL |
| `make elab` | Yosys elaboration of `lhn_top`, failing on latches, loops, undriven or multiply driven nets |
| `make protocol` | rumur model checks of the protocol in `dv/protocol/` |
| `make test` | Every unit and top-level test; the last line reads `N passed, N failed` |
| `make sim T=<test>` | One test, for example `top_read_bw`; the tests are declared in `dv/tests/tests.mk`, `dv/ref/ref_tests.mk` and `dv/unit/*/unit.mk` |
| `make ci` | Lint and elaboration, then the protocol models beside the tests; this is what `.ci/run` calls |
| `make synth` | ASAP7 synthesis and slow-corner timing of `lhn_top` (`doc/implementation.rst`) |

## Results

Figures were measured on the build described here with the make target named.
Synthesis is run outside continuous integration.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Idle latency, request accepted to first snoop or ARVALID | 8 cycles or fewer | 7 cycles (read miss and snoop) | `make sim T=top_idle_latency` |
| Read bandwidth on the data-out channel, 64 cores, 120-cycle memory | 0.45 lines per cycle or more | 0.473 lines per cycle (662 retries in the run) | `make sim T=top_read_bw` |
| Protocol model, message level, one line | passes | 1,296,072 states, 68 s | `make protocol` |
| Protocol model, message level, one line with liveness | passes | 446,684 states, 69 s | `make protocol` |
| Protocol model, message level, two lines (three requests) | passes | 558,697 states, 51 s | `make protocol` |
| Pipeline model, two sets of two lines | passes | 4,454,143 states, 114 s | `make protocol` |
| Pipeline model, three sets with liveness | passes | 996,000 states, 55 s | `make protocol` |
| Worst setup slack of data paths, slow corner, synthesized netlist without wires | 0 ps or more | +7.2 ps (346,278 cells, 40 directory macros) | `make synth` |

The synthesis figure is from the tree before the last changes to the
directory pipeline's slot handling and to the ingress, and before the APB
ready signal was taken from a register. In that run the synchronized reset
net reached `hn_apb_pready` and `hn_apb_pslverr` as a data path and failed
setup by 83,835 ps, which the register now removes. The worst remaining path
runs from the D4 tag check through hit and victim choice into the tracker's
line lock, with no margin for wire delay.

The model runs and their known-bad variants (each of which must find its named
error) are described in `doc/protocol.rst`.

## Known issues

Every test in `make test` passes, so `dv/tests/known_failures.txt` is empty.
The following limits of this release are known.

- Counted and full-ack broadcast, the I/O bridge, the atomic unit, the control
  block and uncorrectable-error recovery are not built. `REQ_AMO` is answered
  with `RSPO_ERROR`, and every APB access ends with PSLVERR.
- The fifth sharer of a line invalidates the sharer in pointer 3, because
  counted mode is not built.
- A transaction does not wait for the eviction notice of a core that answered
  "eviction pending". This is safe only while no entry can become counted or
  unknown. The rumur runs `msg_shortcut_counted` and `msg_shortcut_unknown`
  show the failure once either mode exists, so the wait must come with them.
- The eviction queue is served oldest first. The search by line that the
  architecture calls for comes with counted broadcast.
- A hit whose sharer word has an uncorrectable error uses the uncorrected
  word, and a correctable error found by an operation that writes nothing is
  neither written back nor counted. No test injects an uncorrectable error.
- The grant accounting of the ingress assumes that the core free count
  changes only through core allocations, which holds for the fixed default
  quotas of this release but not once quotas can be written.
- A burst of requests to one directory set throughput-limits the slice. A
  re-issue waiting for its set holds up the granted-request buffer head, and
  same-set operations replay each other. With each core streaming through
  consecutive lines (16 consecutive lines share a set), the read bandwidth
  test measured 0.316 lines per cycle. The test now uses random lines, as the
  requirements state.
- With most requests retried, each line costs three request flits (first try,
  resend and eviction notice) on a channel of one flit per cycle, which caps
  the read bandwidth near 0.33 lines per cycle.
- `top_random` offers 6 requests per 1,000 cycles per core. At twice that
  load almost every request was retried and many waited over 2,000 cycles,
  which is above the 60% load of the requirements. The figure for a way sweep
  or a core leaving at 60% load is not measured, because neither is built.
- The synthesized D4 path has no margin for wires. Layout (`make pnr`),
  coverage, formal proofs and mutants are not run yet.
- A design assertion stops the simulation without a `RESULT` line. The run
  still counts as failed.
