# Longitude-HN

Longitude-HN is the home node for one address slice of a 64-core MOESI
processor. It keeps a sparse directory of 32,768 entries (2048 sets of 16
ways, four sharer pointers per entry and an exact count beyond them), orders
every coherent transaction to its lines with 96 transaction trackers, snoops
the cores that may hold a line, executes atomics at home, serves an
I/O-coherent AXI4 slave and moves line data between the mesh and a 256-bit
AXI4 memory master. An APB register block changes the coherence domain, the
retired directory ways and the tracker quotas while traffic runs, and logs
directory errors. The target is ASAP7 at 533 MHz.

```
   mesh request in         AXI4 I/O slave                    APB
        |                       |                             |
  +-----v------+   +------------v--+                    +-----v------+
  | ingress    |   | I/O bridge    |                    | control    |--> hn_irq
  | queues,    |   | bursts, order |                    | registers, |
  | retry      |   +---+-------^---+                    | sequencer  |
  +-----+------+       |       | read data              +--+------+--+
        |              v       |                   domain |      | walks
        |   +----------+-------+----+   quotas, busy      |      |
        +-->| trackers and point of |<--------------------+      |
            | coherence, atomic and |                            |
            | I/O flows             |<-----------+               |
            +--+--------^-------+---+            |               |
        issue  |        |       |       +--------+---------+     |
            +--v--------+---+   |       | back-invalidation|<----+
            | directory     |---+------>| engine, sweeps,  |
            | pipeline, ECC,|   |       | leave scans      |
            | sharer encoder|   |       +--------+---------+
            +--+--------+---+   |                |
               |        |   +---v------+  +------v---------+
               |        |   | atomic   |  | snoop issue    |--> mesh snoop out
               |        |   | unit     |  +----------------+
               v        |   +----+-----+  +----------------+
        +------+-----+  |        |        | response       |<-- mesh response in
        | memory     |<-+--------+        | collection     |<-- mesh data in
        | interface  |<--------------------------------------+
        +--+------+--+   AXI4 memory master
           |      |
   output arbiter: mesh response out, mesh data out
```

## Features

The features listed here are built and tested by `make test`, with the
failing tests listed under Known issues.

- Four credited mesh channels (request with CORE and EVICT classes, snoop,
  response, data) in the formats of `doc/interface.rst`.
- Directory of seven pipeline stages with a 2-cycle SRAM read, 16-way tag match,
  victim choice with back-invalidation of conflict victims, and MOESI states
  with direct cache-to-cache forwarding and upgrades without data.
- Pointer mode with four pointers, counted broadcast beyond them (one
  broadcast to the domain mask less the owner, acks from the counted sharers
  only) and full-ack broadcast for unknown entries, with eviction notices that
  cross a broadcast absorbed or awaited.
- 96 trackers in one pool with live class quotas and reserves, 32 completion
  entries, one active transaction per line with wait chains, Retry with later
  CreditGrant and a granted-request buffer.
- Control block on APB with the register map of `doc/registers.rst` and
  `sw/lhn_regs.h`: domain leave and join sequencer, way retirement with
  sweeps that queue a back-invalidation behind a held line, tracker quotas,
  directory error counters, log, injection and interrupt.
- Back-invalidation engine for conflict victims, way sweeps, domain-leave
  scans and marker clears, paced by eviction-class headroom and the recent
  response-in traffic.
- Far atomics (RISC-V AMO operations and compare-and-swap, 32 and 64 bits)
  executed at home after the owner's data is recalled, in every directory
  mode.
- I/O-coherent 256-bit AXI4 slave: INCR bursts split into line operations,
  coherent reads, full-line and merged partial writes, same-ID writes visible
  in AW order, with a reserved share of the write data buffer.
- SECDED on both codewords of every directory entry, corrected and written
  back on every pass. An uncorrectable sharer word makes the entry unknown, an
  uncorrectable tag word is rebuilt from a held line or becomes an
  unknown-tag marker.
- 256-bit AXI4 memory master with one read per tracker in flight, ordered
  writes per line and byte-masked writes.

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
| `make coverage` | Every test built with line, branch and cover-point coverage, merged and reported per unit and bin by bin (`doc/verification.rst`) |
| `make formal` | SymbiYosys proofs of the arbiters, the output arbiter, snoop issue, the sharer encoder, the back-invalidation walker, the write buffer, the tracker pool and the line lock, some at small sizes |
| `make ci` | Lint, elaboration, every test built with coverage, the protocol models, the formal proofs, the mutants and their proofs as targets of one make under one job limit, then the coverage report; this is what `.ci/run` calls |
| `make ci MUTANTS=0 CI_COVERAGE=0` | As `make ci`, without the mutants and their proofs and without coverage |
| `make mutants` | Every row of `dv/mutants/mutants.tsv` applied to a copy of the source and run against its test (`doc/implementation.rst`) |
| `make sim T=<test> SIM_OPT=-O0 BUILD=build/debug` | One test on a debug build in its own directory, which compiles several times faster and runs slower |
| `make synth` | ASAP7 synthesis of every unit and slow-corner timing of the connected netlists of `lhn_top` (`doc/implementation.rst`) |
| `make pnr` | Layout of the units named in `PNR_UNITS` through the OpenROAD flow, with the figures of each at both corners (`make pnr-report` prints them again) |
| `make netlist-sim`, `make netlist-reset` | `top_smoke` (or the test named by `NETLIST_TEST`) on the synthesized netlist in Verilator, each unit netlist built alone, and the netlist leaving reset with every control output known in Icarus |

## Results

Figures were measured with the make target named, in the clean-clone run of
`.ci/run` on revision `f14ba57` unless the row says otherwise. Synthesis and
layout are run outside continuous integration.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Idle latency, request accepted to first snoop or ARVALID | 8 cycles or fewer | 8 cycles (read miss and snoop) | `make sim T=top_idle_latency` |
| Read bandwidth on the data-out channel, 64 cores, 120-cycle memory | 0.45 lines per cycle or more | 0.468 lines per cycle (1,792 retries in the run) | `make sim T=top_read_bw` |
| Workload mix, seed 2: reads, writes, mean sharers seen by writes, broadcast fraction of writes | 2/3, 1/3, 4, 0.1, each within a tenth | 0.682, 0.318, 4.00, 0.100, with 632 counted and 54 full-ack broadcasts | `make sim T=top_mix_2` |
| Accepted request rate with a way sweep at 60% load, against the undisturbed run on the same seed | 80% or more, no request over 2,000 cycles | 100.1% (0.2339 against 0.2336 requests per cycle, sweep of 8,270 cycles), longest wait 522 cycles | `make sim T=top_load_sweep` |
| Accepted request rate with a core leaving the domain at 60% load, against the undisturbed run | 80% or more, no request over 2,000 cycles | 100.1% (0.2339 against 0.2336 requests per cycle, leave of 8,436 cycles), longest wait 553 cycles | `make sim T=top_load_leave` |
| Saturation and 60% load, mix of the load tests, seed 1 | load is defined against the saturation rate | saturation 0.3899 accepted requests per cycle (longest wait 2,028 cycles in that overload phase), 60% load 0.2339 offered and 0.2336 accepted, longest wait 644 cycles | `make sim T=top_load_undisturbed` |
| One set hammered by 24 cores beside the workload mix at 60% load on the other 40 | no request over 2,000 cycles, other cores at 80% or more of their rate | other cores at 100.1% and 99.8% of their rate on seeds 1 and 2, longest wait 1,572 and 1,776 cycles (hot cores) | `make sim T=top_hot_load_1` |
| Same-ID full-line I/O writes, 64 in a row | none stated | 0.090 lines per cycle with one ID, 0.335 with four IDs | `make sim T=top_io_stream` |
| Line and branch coverage of the RTL over the suite | 90% or more, per unit and in total | 99.3% of lines and 99.1% of branches, every unit at 93.0% or more, three exclusions (`doc/verification.rst`) | `make coverage` |
| Cover points of the test plan | every bin hit, or a reason listed | 179 of 182 bins hit, the other 3 listed with reasons, 1 of them open | `make coverage` |
| Formal proofs, 12 runs | every run proved | 9 unbounded (among them the tracker pool at 8 trackers and the write-buffer offers at 32 lines), `trk_lock` bounded at depth 18, `mem_wr_aw` bounded at depth 16 with 4 lines, and a cover run reaching a full tracker pool at step 9 (`doc/verification.rst`) | `make formal` |
| Protocol models, message level and pipeline, 18 runs | every run gives its expected result | all 18 as expected, for example `msg_leave_join` 876,040 states and `pipe_two_lines` 4,989,699 states | `make protocol` |
| Mutants, 33 deliberate one-line faults | every mutant killed, proved equivalent, or one of at most two waived | 28 killed, 3 proved equivalent, 2 waived (`doc/implementation.rst`) | `make mutants` |
| Continuous integration, clean clone, eight jobs | half an hour | 18.5 minutes, 7,922 s of processor time in its targets, 210 passed, 0 failed, 5 known failures run, every model run, proof and mutant as expected. The coverage report then failed on one unhit bin without a reason, which `dv/cov/waivers.txt` now lists; the report passed on the same run's data with it | `bash .ci/run` |
| Worst setup slack of the full design, slow corner, no wires | 0 ps or more | Not measured on the RTL of this build, whose ingress is that of `d5eb6b8`: −452.7 ps there, 2,000 or more failing endpoints, every one from the ingress's granted-request buffer to a tracker's state in one cycle. With a presented-request register in the ingress (`2c4f939`, since withdrawn, see Known issues) −168.8 ps, 1,545 failing endpoints, all inside the tracker unit, hold +2.2 ps, 742,630 cells (`doc/implementation.rst`). A miss | `make synth` |
| Layout at 533 MHz, both corners | every net routed, no DRC, no negative slack | `lhn_rsp_collect`, `lhn_out_arb` and `lhn_ctrl` (RTL of `4267b66`), `lhn_amo`, `lhn_trk_busy` and `lhn_bi_engine` (RTL of `d5eb6b8`) laid out at full size and met every figure: worst setup +300.9 ps (WC), worst hold +6.1 ps (WC) and +12.9 ps (BC, `lhn_amo`, which failed by 16.0 ps before hold was repaired to a 20 ps margin). The other units were not laid out (`doc/implementation.rst`) | `make pnr` |
| Synthesized netlist, top-level tests in Verilator | `top_smoke` passes | `top_smoke`, `top_random_1`, `top_amo_io_wide_1` and `top_idle_latency` (8 cycles) passed on the full netlist of `677bae2` (732,829 cells, the RTL of `d5eb6b8`, before this build's changes to the ingress, tracker pool, memory interface and output arbiter); build 50 minutes at two jobs, at most 4.8 GB | `make netlist-sim` |
| Synthesized netlist out of reset, Icarus, from X | every control output known | every valid, ready, credit, interrupt and handshake output known in the last reset cycle and the 200 cycles after it, on the same netlist of `677bae2` (5 minutes, 8.3 GB) | `make netlist-reset` |

The model runs and their known-bad variants (each of which must find its named
error) are described in `doc/protocol.rst`. The load definition and the phases
of the load tests are given in `doc/verification.rst`.

## Known issues

`dv/tests/known_failures.txt` lists the tests below, which run in `make test`
but do not fail it.

- `top_amo_io_mix_1`, `_2`, `_3`, `_6` and `_8`. The random mix of core
  traffic, atomics and I/O on 64 lines in four directory sets has core
  requests waiting over 2,000 cycles, with no reference-model error. The
  tracker unit's re-issue stage serves each of its preferences (woken chain
  heads, then re-issues whose set is clear) with a round-robin pointer that
  passes over a tracker whose set is busy at its turn, so the wait of a
  re-issue has no bound. Most long waiters had their re-issue request set for
  800 to 1,500 cycles while other trackers were staged. A change that stages
  a re-issue first once it has waited 255 cycles of an open stage removed the
  long waits of seeds 2 to 8 but left one on seed 1, and made the tracker unit
  test `trk_bcast_s2` fail on an ack beyond the expected count, so it is not
  in this build. Which seeds show long waits moves with any change to the
  testbench. No specified bound covers this load (the 2,000-cycle bound is
  stated for the workload mix at 60% load), but the unbounded re-issue wait is
  a defect of the design.

The following limits of this build are known.

- The full design misses timing at the slow corner before wires, by
  452.7 ps on the ingress of this build (path from the granted-request buffer
  through the tracker unit's issue choice and allocation to the new
  transaction's state). A presented-request register in the ingress closed
  that path and left −168.8 ps inside the tracker unit (D1 issue register,
  set-hazard compare and issue choice of `lhn_trk_issue`, allocation of
  `lhn_trk_pool`), but it let the queue head of a refused core issue in the
  first cycle of the refusal (`top_leave_transit`), so it was withdrawn. The
  tracker pool keeps its registered class checks.
- Layout (`make pnr`) has been run on six units, which meet every figure.
  The other units, and the reduced-size layouts planned for the units above
  40,000 cells, have not been laid out (`doc/implementation.rst`).
- The idle latency is 8 cycles, at its limit.
- `lhn_trk_lock.sv` (679 lines), `lhn_tracker.sv` (658 lines, connections
  only) and `lhn_trk_state.sv` (607 lines) are near the size at which a
  module is split.
- Same-ID I/O writes are passed to the home one at a time, each once the one
  ahead holds its line, which gives 0.090 lines per cycle for a stream of one
  ID. Writes with different IDs are not affected.
- The tracker pool is proved at 8 trackers with reserves of 2, 1 and 2. At
  the package reserves (18 trackers or more) the induction did not finish
  within five minutes. A live write-buffer line's single write address is
  proved only to depth 16 with 4 lines. Two pool properties (the generation of
  a tracker handed out and the spare's home tag) have no concurrent
  assertion.
- The tracker pool's class checks and the free count offered to the ingress
  see a release and a quota write one cycle late. This never allocates past a
  quota, but it costs a little read bandwidth and lengthens the longest waits
  of the load tests slightly.
- A granted resend that is still on the mesh when its core leaves and joins
  again, and the core has been granted again meanwhile, uses the new grant,
  and the core's real resend is answered `RSPO_ERROR`. The join sequence in
  `doc/registers.rst` has software make sure the core has no request
  outstanding, which excludes this.
- The reference model's victim check leaves out lines with a request that has
  arrived but has not been seen to start, because nothing at the ports tells
  when such a request holds its line's lock.
- The random directory-pipeline test (`dir_pipe`) injects errors through the
  RAM model rather than through the injection port, which the top-level ECC
  tests drive.
- The equivalence proofs of mutants m21, m24 and m25 check that the changed
  reset value is never read before it is overwritten, over a list of readers
  taken from the source by hand. Mutant m34 is waived as equivalent on a
  written argument, without a formal proof. Rows m05 and m11 left the mutant
  table because the tracker split removed their lines.
- The netlist simulation builds each unit netlist with Verilator's internal
  hierarchical-block options, which are checked on Verilator 5.052 only. On a
  netlist the testbench does not read the slice's end state (credits and
  pools), only the mesh's.
- A design assertion stops the simulation without a `RESULT` line. The run
  still counts as failed.
