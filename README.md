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
  writes per line and byte-masked writes. Read data of different IDs may be
  interleaved, and every line leaves on data out as two consecutive beats.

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
| `make formal` | SymbiYosys proofs of the arbiters, the output arbiter, snoop issue, the sharer encoder, the back-invalidation walker, the write buffer, the tracker pool, the line lock, the atomic unit's arithmetic, the I/O bridge's write order, the ingress's refused atomics and the tracker's re-issue wait bound, some at small sizes |
| `make ci` | Lint, elaboration, every test built with coverage, the protocol models, the formal proofs, the mutants and their proofs as targets of one make under one job limit, then the coverage report; this is what `.ci/run` calls |
| `make ci MUTANTS=0 CI_COVERAGE=0` | As `make ci`, without the mutants and their proofs and without coverage |
| `make mutants` | Every row of `dv/mutants/mutants.tsv` applied to a copy of the source and run against its test (`doc/implementation.rst`) |
| `make sim T=<test> SIM_OPT=-O0 BUILD=build/debug` | One test on a debug build in its own directory, which compiles several times faster and runs slower |
| `make synth` | ASAP7 synthesis of every unit and slow-corner timing of the connected netlists of `lhn_top` (`doc/implementation.rst`) |
| `make pnr` | Layout of the units named in `PNR_UNITS` through the OpenROAD flow, with the figures of each at both corners (`make pnr-report` prints them again) |
| `make netlist-sim`, `make netlist-reset` | `top_smoke` (or the test named by `NETLIST_TEST`) on the synthesized netlist in Verilator, each unit netlist built alone, and the netlist leaving reset with every control output known in Icarus |

## Results

Figures were measured with the make target named, in the clean-clone run of
`.ci/run` on revision `116ae23` unless the row says otherwise. The rows of
coverage, mutants and continuous integration are from the run on `a5558d4`. Synthesis and
layout are run outside continuous integration, and each row names the RTL
revision it was made on (`doc/implementation.rst`).

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Idle latency, request accepted to first snoop or ARVALID | 8 cycles or fewer | 8 cycles (read miss and snoop) | `make sim T=top_idle_latency` |
| Read bandwidth on the data-out channel, 64 cores, 120-cycle memory | 0.45 lines per cycle or more | 0.468 lines per cycle (1,803 retries in the run) | `make sim T=top_read_bw` |
| Workload mix, seed 2: reads, writes, mean sharers seen by writes, broadcast fraction of writes | 2/3, 1/3, 4, 0.1, each within a tenth | 0.682, 0.318, 4.00, 0.100, with 661 counted and 54 full-ack broadcasts | `make sim T=top_mix_2` |
| Accepted request rate with a way sweep at 60% load, against the undisturbed run on the same seed | 80% or more, no request over 2,000 cycles | 100.1% (0.2311 against 0.2309 requests per cycle, sweep of 8,220 cycles), longest wait 723 cycles | `make sim T=top_load_sweep` |
| Accepted request rate with a core leaving the domain at 60% load, against the undisturbed run | 80% or more, no request over 2,000 cycles | 100.1% (0.2311 against 0.2309 requests per cycle, leave of 8,337 cycles), longest wait 444 cycles | `make sim T=top_load_leave` |
| Saturation and 60% load, mix of the load tests, seed 1 | load is defined against the saturation rate | saturation 0.3850 accepted requests per cycle (longest wait 1,943 cycles in that overload phase), 60% load 0.2310 offered and 0.2309 accepted, longest wait 514 cycles | `make sim T=top_load_undisturbed` |
| One set hammered by 24 cores beside the workload mix at 60% load on the other 40 | no request over 2,000 cycles, other cores at 80% or more of their rate | other cores at 100.1% and 100.3% of their rate on seeds 1 and 2, longest wait 1,689 and 1,496 cycles (hot cores) | `make sim T=top_hot_load_1`, `top_hot_load_2` |
| Same-ID full-line I/O writes, 64 in a row | none stated | 0.090 lines per cycle with one ID, 0.335 with four IDs | `make sim T=top_io_stream` |
| Line and branch coverage of the RTL over the suite | 90% or more, per unit and in total | 99.8% of lines and 99.6% of branches, every unit at 92.9% or more, five exclusions (`doc/verification.rst`) | `make coverage` |
| Cover points of the test plan | every bin hit, or a reason listed | 179 of 182 bins hit, 2 listed as unreachable with their reasons and 1 (`cg_mode_op.mode_x_op.counted_x_back_inv`) reachable but hit by no test of the current traffic | `make coverage` |
| Formal proofs, 24 runs | every run proved | 14 unbounded (among them the atomic unit's arithmetic against the A extension, the I/O bridge's same-ID order and B responses, the snoop dispatch queue against the trackers' issue, the tracker pool at 8 trackers with two keep counts, the write-buffer offers and the write buffer's byte merge at 32 lines), 4 bounded (the re-issue wait bound at depth 28 with 2 trackers, refused atomics in the ingress at depth 20, `trk_lock` at depth 18, `mem_wr_aw` at depth 16 with 4 lines) and 6 cover runs, every one as expected. Every formal property also runs as a concurrent assertion in a bound checker (`doc/verification.rst`) | `make formal` |
| Protocol models, message level and pipeline, 18 runs | every run gives its expected result | all 18 as expected, for example `msg_leave_join` 876,040 states and `pipe_two_lines` 4,989,699 states | `make protocol` |
| Mutants, 35 deliberate one-line faults | every mutant killed, proved equivalent, or one of at most two waived | 30 killed, 3 proved equivalent, 2 waived (`doc/implementation.rst`) | `make mutants` |
| Continuous integration, clean clone, eight jobs | half an hour | 27.1 minutes on `a5558d4`, 12,554 s of processor time in its targets, 316 passed, 0 failed, 1 known failure run, every model run, formal run, mutant and proof as expected, coverage report passed (the first clean-clone run of that day timed out `io_wr_prove` at 900 s while a layout held the machine; the second passed it in 492 s) | `bash .ci/run` |
| Worst setup slack of the full design, slow corner, no wires | 0 ps or more | +119.2 ps, no failing endpoint, hold +2.1 ps, on the RTL of `8daa605` (752,252 cells with the 65 macros; unit netlists of `32cf3ec`, whose RTL of those units is the same, with both shells synthesized from `8daa605`); worst path from the tracker pool's new-issue flag to the notice claim registers | `make synth` |
| Layout at 533 MHz, both corners | every net routed, no DRC, no negative slack | `lhn_rsp_collect` and `lhn_ctrl` (RTL of `4267b66`, before the hold margin), `lhn_amo` and `lhn_trk_busy` (RTL of `d5eb6b8`), `lhn_out_arb`, `lhn_mem_wr_alloc`, `lhn_dir_ecc` and `lhn_trk_walk` (RTL of `4fe28bd`; `lhn_mem_wr_alloc` has since gained one term in its I/O class check and was not laid out again), `lhn_dir_resolve` (RTL of `53937c5`) and `lhn_bi_engine` (RTL of `909363d`) laid out alone at full size and met every figure: worst setup +36.4 ps (WC, `lhn_dir_resolve`), worst hold +6.3 ps (WC, `lhn_ctrl`) and +12.9 ps (BC, `lhn_amo`). The whole tracker at 8 trackers (`LHN_LAYOUT_REDUCED`, RTL of `cfaf18a`, 52,645 cells) met every figure: setup +71.6 ps WC and +629.4 ps BC, hold +40.6 ps WC and +21.2 ps BC, no DRC. The pool RTL changed after it (`8daa605`: the class checks registered in two variants, walk-queued back-invalidations out of the keep count, the notices' last-tracker rule) and its layout on that RTL (+18.5 ps WC setup after global routing) was killed for memory at 16.3 GB in detailed routing beside the clean-clone CI run, so it has no routed result. The other units have no layout result (`doc/implementation.rst`) | `make pnr` |
| Synthesized netlist, top-level tests in Verilator | `top_smoke` passes | `top_smoke` passed on the netlist of `909363d`; the build step of the testbench with the unit netlists took 22 minutes at two jobs with a peak of 8.2 GB. `top_random_1`, `top_amo_io_wide_1`, `top_idle_latency` and `top_io_stream` passed on the release netlist of `fb48009` and were not run on the new one ; none was run on the netlist of `8daa605` | `make netlist-sim` |
| Synthesized netlist out of reset, Icarus, from X | every control output known | every valid, ready, credit, interrupt and handshake output known in the last reset cycle and the 200 cycles after it, on the netlist of `909363d`, not run on that of `8daa605` | `make netlist-reset` |

The model runs and their known-bad variants (each of which must find its named
error) are described in `doc/protocol.rst`. The load definition and the phases
of the load tests are given in `doc/verification.rst`.

## Known issues

`dv/tests/known_failures.txt` lists the test below, which runs in `make test`
but does not fail it.

- `top_wdb_race_partial` asks that a mesh fill and an I/O fill of one
  write-buffer line and beat meet in one cycle in at least one of its 48
  trials, and none does (see the limit below). Its data checks pass.

The following limits of this build are known.

- A ReadShared of a line shared with no owner holds the line through its
  memory read and CompAck, so a hot line in that state serves one such read
  at a time. With the testbench's earlier traffic, `top_hot_load_1` had seven
  requests on one hot line of the hammered set wait over 2,000 cycles
  (longest 2,037): each was retried for want of a tracker, joined the line's
  chain about 1,000 cycles later and was then served in chain order behind
  ReadShared transactions that read memory. No starvation fault was found.
  The testbench's traffic has since changed (Verification chapter,
  Testbench models) and the test passes with 1,670 cycles, but the rule is
  unchanged and a seed with such a line can still exceed 2,000 cycles in the
  hammered-set test. On a line offered more requests than it can serve this
  way, a request's wait is bounded by the wait rule of a line (concurrency
  chapter), not by 2,000 cycles. The 64-line atomic and I/O mix and the
  steered hot-line runs of the mix are held to that rule.
- Layout (`make pnr`) has results for ten units laid out alone and for the
  whole tracker at a reduced size of 8 trackers, which meet every figure. The
  whole tracker was laid out on the RTL of `cfaf18a`. Its layout on the
  pool's later changes of `8daa605` was killed for memory in detailed routing
  and has no routed result. The whole ingress at its smallest
  queue depths (45,211 cells) reached +0.8 ps of setup slack after global
  routing, and its router was killed at 11.3 GB in its one attempt.
  `lhn_mem_wr_order` reached detailed routing five times and was stopped each
  time for memory, and `lhn_dir_lookup` at `Banks=2` has no routed result.
  The other units have no layout result (`doc/implementation.rst`).
  `lhn_rsp_collect` and `lhn_ctrl` were laid out before the hold margin. On
  dies sized for many ports the hold repair adds many buffers (27,799 in
  `lhn_dir_lookup`).
- A hang found by reading the pool and not reproduced: while the spare is
  held, the core and I/O classes may take every tracker beyond the reserves
  when the quotas add up to more than 96. If a walk then queues the spare
  behind a line whose head is a miss that needs the spare, and every other
  tracker waits behind such heads, no tracker is left for the next spare.
  The pool owes the spare a tracker only while none is held. No test builds
  this case.
- The netlist simulations ran on the netlist of `909363d`, each unit netlist
  built alone, and not on that of `8daa605`. The testbench build of the whole netlist needs about 13 GB.
- Two soaks ran every seeded top-level test on test seeds that the suite does
  not use, and `top_smoke` and the random tests on simulator seeds 2 to 5:
  seeds 101 to 110 on the RTL of `b83b35e` and seeds 111 to 120 on that of
  `efa070c` (all 268 runs of the second passed; the long kinds reached
  seeds 117 or 118). Both ran on the testbench before it drew from random
  sources of its own, so no soak has run on the current traffic, and neither
  ran the write-buffer class fix of the release RTL. Continuous integration
  runs every test on simulator seed 1.
- The idle latency is 8 cycles, at its limit.
- `lhn_tracker.sv` (710 lines of connections and the victim queue count that
  gates the back-invalidation spare) is past the size at which a module is
  split. The line lock's split was shown equal to the unsplit lock
  at 24 trackers and 8 completion entries, and the check at full size did not
  finish.
- Same-ID I/O writes are passed to the home one at a time, each once the one
  ahead holds its line, which gives 0.090 lines per cycle for a stream of one
  ID. Writes with different IDs are not affected.
- The bridge can give an I/O operation number to an operation of another line
  before every ack of the last operation with that number is in, so a
  snoop's operation number names an operation only together with its line.
- The re-issue wait bound (1,112 issue cycles from request to issue) is
  asserted in every simulation, but formally it is checked only to depth 28
  with 2 trackers and shortened ages. The tracker pool is proved at 8 trackers
  with reserves of 2, 1 and 2, and the induction did not finish at the
  package reserves. A live write-buffer line's single write address is proved
  only to depth 16 with 4 lines. The ingress's refused atomics are checked
  only to depth 20, because the induction no longer closes with the
  presented-request register.
- No simulation makes a mesh fill and an I/O fill of one write-buffer line
  and beat meet in one cycle. The bridge asks for its tracker only once
  every W beat of a line is in the buffer, so an owner's recalled data
  arrives 12 cycles plus twice the mesh delay after the I/O fill of its beat
  (`top_wdb_race_partial`, a known failure for this reason). The byte-merge
  proof covers the case, which dropped the mesh bytes from the memory write
  in an earlier build and is fixed.
- The wait rule's bound is loose (the longest request waits of the mix are at
  most a quarter of their bounds), so a stalled line is reported about 5,000
  cycles after its last completion, and the rule does not bound an I/O
  operation's own wait or the time from a Retry to its resend. Nor does it
  bound the wait of an eviction notice for an eviction-class tracker: at the
  reduced layout size of 8 trackers, with the earlier reduced quotas of 4, 2
  and 2, runs of the workload mix outside the suite showed notices over the
  rule's bound (488 cycles against 392). Those runs were not repeated at the
  current reduced quotas, and at full size no run has shown one.
- The tracker pool's class checks and the free count offered to the ingress
  see a release and a quota write one cycle late. This never allocates past a
  quota.
- An idle back-invalidation spare is given back when a lowered eviction quota
  leaves it among the trackers kept for notices. The random tracker tests
  never do this (`trk_quota` and `trk_quota_live` give back no spare), so only
  `trk_spare_quota`, `trk_reduced_spare_quota`, `top_reduced_evict_quota` and
  the tracker pool proofs reach it.
- While the back-invalidation engine holds 16 victims whose snoops have not
  left (possible only with an eviction quota above 20 and the snoop channel
  held back), a miss that needs a victim replays until one leaves, and its
  wait has no bound of its own. `top_bi_queue_held` turns its wait checks off
  for that hold.
- A ReadShared or ReadUnique miss in a full set with an unknown-tag marker has
  its victim back-invalidated first and is then replayed. If another miss of
  the set takes the freed way first, the miss sends another victim, so the
  number of replays of one request has no fixed bound, although every replay
  serves a request.
- A buffered resend of a core refused in cycle r is held back in cycles r and
  r+1 and answered `RSPO_ERROR` from r+2, because the grant buffer reads the
  refusals one cycle late.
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
