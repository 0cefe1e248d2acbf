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

The features listed here are built and tested by `make test`, with the
failing tests listed under Known issues.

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
- Counted broadcast. The fifth holder of a line turns its entry counted, with
  an exact count of the sharers besides the owner. A ReadUnique of a counted
  entry sends one broadcast to the domain mask less the owner and waits for
  acks from the counted sharers only.
- Full-ack broadcast for unknown entries. One broadcast goes to the whole
  domain mask, every core acks, and dirty data returns to the home and is
  written to memory before the requester's data is read.
- Eviction notices that cross a broadcast are absorbed, lowering the expected
  count, or awaited, and a transaction that broadcast holds its line until
  the mesh reports the broadcast delivered.
- One eviction notice outstanding per core, with a 64-entry eviction queue
  (one entry per core) that the trackers search by line.

Not built in this release: the I/O bridge, the atomic unit, the APB control
block (domain join and leave, way retirement, quota registers, ECC log), and
uncorrectable-error recovery. Their ports are held inactive as
`doc/interface.rst` describes. Until recovery is built, an entry becomes
unknown only through the testbench's directory backdoor.

## Use

The specification is `doc/interface.rst`, with the protocol, registers and
concurrency chapters it includes. `doc/microarchitecture.rst` describes the
units, `doc/verification.rst` the testbench and the test plan, and
`sw/lhn_regs.h` gives the register map as C definitions.

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall`, slang and Verible over the shipped RTL |
| `make elab` | Yosys elaboration of `lhn_top`, failing on latches, loops, undriven or multiply driven nets |
| `make protocol` | rumur model checks of the protocol in `dv/protocol/` |
| `make test` | Every unit and top-level test; the last line reads `N passed, N failed` |
| `make sim T=<test>` | One test, for example `top_read_bw`; the tests are declared in `dv/tests/tests.mk`, `dv/ref/ref_tests.mk` and `dv/unit/*/unit.mk` |
| `make ci` | Lint and elaboration, then the protocol models beside the tests; this is what `.ci/run` calls |
| `make ci MUTANTS=1` | As `make ci`, with the mutants beside the tests |
| `make mutants` | Every row of `dv/mutants/mutants.tsv` applied to a copy of the source and run against its test (`doc/implementation.rst`) |
| `make sim T=<test> SIM_OPT=-O0 BUILD=build/debug` | One test on a debug build in its own directory, which compiles several times faster and runs slower |
| `make synth` | ASAP7 synthesis and slow-corner timing of `lhn_top` (`doc/implementation.rst`) |

## Results

Figures were measured with the make target named, on the build before counted
broadcast and full-ack mode were added, and are to be remeasured on this
build. Synthesis is run outside continuous integration.

| Figure | Target | Measured (to be remeasured) | Make target |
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

The first run of the top-level tests with counted broadcast and full-ack mode
built failed the tests below. Their causes are not yet found.
`dv/tests/known_failures.txt` still lists the counted, full-ack and workload
mix tests with reasons from before the two modes were built, most of which
now pass.

- `top_owner_wb_late` (3 errors). It replays the `msg_await_early` trace, an
  owner's WriteBack reaching the home before its forward.
- `top_mix_1` to `top_mix_4` (101 errors each), the workload mix with counted
  and full-ack broadcasts.
- `top_random_2` and `top_random_3` (101 and 102 errors), which passed before
  the two modes were built.
- `top_reset` (traffic did not drain after the reset), which passed before the
  two modes were built.

The following limits of this release are known.

- The I/O bridge, the atomic unit, the control block and uncorrectable-error
  recovery are not built. `REQ_AMO` is answered with `RSPO_ERROR`, and every
  APB access ends with PSLVERR.
- A hit whose sharer word has an uncorrectable error uses the uncorrected
  word, and a correctable error found by an operation that writes nothing is
  neither written back nor counted. No test injects an uncorrectable error.
- The grant accounting of the ingress assumes that the core free count
  changes only through core allocations, which holds for the fixed default
  quotas of this release but not once quotas can be written.
- No top-level test drives a burst of requests to one directory set and
  checks that no request waits over 2,000 cycles. The granted-request buffer
  now passes over resends of a set blocked by a staged re-issue, which
  `ing_hot_sets` tests at the unit level.
- With most requests retried, each line costs three request flits (first try,
  resend and eviction notice) on a channel of one flit per cycle, which caps
  the read bandwidth near 0.33 lines per cycle.
- `top_random` offers 6 requests per 1,000 cycles per core. At twice that
  load almost every request was retried and many waited over 2,000 cycles,
  which is above the 60% load of the requirements. The figure for a way sweep
  or a core leaving at 60% load is not measured, because neither is built.
- The synthesized D4 path has no margin for wires. Layout (`make pnr`),
  coverage and formal proofs are not run yet, and the mutant table has not
  been drawn.
- A design assertion stops the simulation without a `RESULT` line. The run
  still counts as failed.
