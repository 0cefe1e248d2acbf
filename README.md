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
| `make formal` | SymbiYosys proofs of the arbiters, the output arbiter, snoop issue, the sharer encoder, the back-invalidation walker, the write buffer and the line lock at small sizes |
| `make ci` | Lint, elaboration, every test built with coverage, the protocol models, the formal proofs, the mutants and their proofs as targets of one make under one job limit, then the coverage report; this is what `.ci/run` calls |
| `make ci MUTANTS=0 CI_COVERAGE=0` | As `make ci`, without the mutants and their proofs and without coverage |
| `make mutants` | Every row of `dv/mutants/mutants.tsv` applied to a copy of the source and run against its test (`doc/implementation.rst`) |
| `make sim T=<test> SIM_OPT=-O0 BUILD=build/debug` | One test on a debug build in its own directory, which compiles several times faster and runs slower |
| `make synth` | ASAP7 synthesis of every unit and slow-corner timing of the connected netlists of `lhn_top` (`doc/implementation.rst`) |
| `make pnr` | Layout of the units named in `PNR_UNITS` through the OpenROAD flow, with the figures of each at both corners (`make pnr-report` prints them again) |
| `make netlist-sim`, `make netlist-reset` | `top_smoke` on the synthesized netlist in Verilator, and the netlist leaving reset with every control output known in Icarus |

## Results

Figures were measured with the make target named, in the clean-clone run of
`.ci/run` on revision `e01e955` unless the row says otherwise. Synthesis and
layout are run outside continuous integration.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Idle latency, request accepted to first snoop or ARVALID | 8 cycles or fewer | 8 cycles (read miss and snoop) | `make sim T=top_idle_latency` |
| Read bandwidth on the data-out channel, 64 cores, 120-cycle memory | 0.45 lines per cycle or more | 0.471 lines per cycle (1,799 retries in the run) | `make sim T=top_read_bw` |
| Workload mix, seed 2: reads, writes, mean sharers seen by writes, broadcast fraction of writes | 2/3, 1/3, 4, 0.1, each within a tenth | 0.683, 0.317, 4.00, 0.100, with 628 counted and 54 full-ack broadcasts | `make sim T=top_mix_2` |
| Accepted request rate with a way sweep at 60% load, against the undisturbed run on the same seed | 80% or more, no request over 2,000 cycles | 100.0% (0.2293 against 0.2294 requests per cycle, sweep of 8,250 cycles), longest wait 484 cycles | `make sim T=top_load_sweep` |
| Accepted request rate with a core leaving the domain at 60% load, against the undisturbed run | 80% or more, no request over 2,000 cycles | 100.0% (0.2293 against 0.2294 requests per cycle, leave of 8,501 cycles), longest wait 438 cycles | `make sim T=top_load_leave` |
| Saturation and 60% load, mix of the load tests, seed 1 | load is defined against the saturation rate | saturation 0.3823 accepted requests per cycle, 60% load 0.2293 offered and 0.2294 accepted, longest wait 646 cycles | `make sim T=top_load_undisturbed` |
| One set hammered by 24 cores beside the workload mix at 60% load on the other 40 | no request over 2,000 cycles, other cores at 80% or more of their rate | other cores at 100.0% and 100.1% of their rate on seeds 1 and 2, longest wait 1,477 and 1,568 cycles (hot cores) | `make sim T=top_hot_load_1` |
| Same-ID full-line I/O writes, 64 in a row | none stated | 0.082 lines per cycle with one ID, 0.311 with four IDs | `make sim T=top_io_stream` |
| Line and branch coverage of the RTL over the suite | 90% or more, per unit and in total | 99.3% of lines and 99.0% of branches, every unit at 93.0% or more, three exclusions (`doc/verification.rst`) | `make coverage` |
| Cover points of the test plan | every bin hit, or a reason listed | 172 of 182 bins hit, the other 10 listed with reasons, 8 of them open | `make coverage` |
| Formal proofs, 9 runs | every run proved | 7 unbounded, `trk_lock` bounded at depth 18 and `mem_wr` at depth 10 (`doc/verification.rst`) | `make formal` |
| Protocol models, message level and pipeline, 18 runs | every run gives its expected result | all 18 as expected, for example `msg_leave_join` 876,040 states and `pipe_two_lines` 4,989,699 states | `make protocol` |
| Mutants, 33 deliberate one-line faults | every mutant killed, proved equivalent, or one of at most two waived | 28 killed, 3 proved equivalent, 2 waived (`doc/implementation.rst`) | `make mutants` |
| Continuous integration, clean clone, eight jobs | half an hour | 16.2 minutes while a synthesis run shared the machine, 5,506 s of processor time in its targets, 186 passed, 0 failed, 5 known failures run, every model run, proof and mutant as expected | `bash .ci/run` |
| Worst setup slack of the full design, slow corner, no wires | 0 ps or more | −452.7 ps on `677bae2` (the RTL of this build), 2,000 or more failing endpoints, hold +2.2 ps, 732,829 cells, every unit timed. Every failing path runs from the ingress's granted-request buffer to a tracker's state in one cycle. −617.7 ps on `fa12b3b` with the new lock before the notice-offer change (`doc/implementation.rst`). A miss after two attempts | `make synth` |
| Layout at 533 MHz, both corners | every net routed, no DRC, no negative slack | `lhn_rsp_collect`, `lhn_out_arb` and `lhn_ctrl` laid out at full size and met every figure (worst setup +300.9 ps WC, worst hold +6.1 ps WC). `lhn_amo` laid out at full size fails hold at BC by 16.0 ps. The other units were not laid out (`doc/implementation.rst`). RTL of `4267b66`, unchanged since in these units | `make pnr` |
| Synthesized netlist out of reset, Icarus, from X | every control output known | every valid, ready, credit, interrupt and handshake output known in the last reset cycle and the 200 cycles after it, on the netlist of `fa12b3b` with the lock of `343cf86` | `make netlist-reset` |

The model runs and their known-bad variants (each of which must find its named
error) are described in `doc/protocol.rst`. The load definition and the phases
of the load tests are given in `doc/verification.rst`.

## Known issues

`dv/tests/known_failures.txt` lists the tests below, which run in `make test`
but do not fail it.

- `top_amo_io_mix_1`, `_2`, `_3`, `_6` and `_8`. The random mix of core
  traffic, atomics and I/O on 64 lines has two or three requests per seed
  waiting over 2,000 cycles, with no reference-model error. The 64 lines fall
  in four directory sets, so the set hazard holds the pipeline near one pass
  per set every five cycles, and hot lines are handed on one transaction at a
  time. Core traffic alone on these lines waits as long, and the same mix on
  256 lines (`top_amo_io_wide_1` to `_3`) passes. No specified bound covers
  this load, and the design was not changed to meet it.

The following limits of this build are known.

- The full design misses timing by 452.7 ps at the slow corner before wires.
  Every failing path runs from the ingress's granted-request buffer through
  the presented request, the tracker's issue choice and allocation to the new
  transaction's state in one cycle. Closing it needs a register on that path,
  with the cycle paid back elsewhere because the idle latency is at its limit
  of 8 cycles.
- Layout (`make pnr`) has been run on four small units only, and `lhn_amo`
  fails hold at the fast corner by 16.0 ps. The failing path has not been
  traced. The other units,
  and the four above 40,000 cells (`lhn_dir_pipe`, `lhn_mem_if`,
  `lhn_ingress` and `lhn_tracker`, to be laid out as their sub-units or at
  reduced sizes), have not been laid out. `make netlist-sim` read and
  elaborated the full netlist but was stopped before it compiled; `top_smoke`
  passed on a build that mixes six unit netlists with the RTL.
- The idle latency is 8 cycles, at its limit.
- `lhn_mem_wr.sv` (712 lines) is past the size at which a module is split,
  and `lhn_trk_lock.sv` (679 lines), `lhn_tracker.sv` (658 lines, connections
  only) and `lhn_trk_state.sv` (607 lines) are near it.
- Same-ID I/O writes are passed to the home one at a time, each once the one
  ahead holds its line, which gives 0.082 lines per cycle for a stream of one
  ID. Writes with different IDs are not affected.
- The output arbiter lets a stream of atomic results pass a waiting memory
  read beat in every cycle that has no response credit, so memory read data
  has no wait bound while the mesh returns credits one at a time. The formal
  wait bound counts from the last cycle without a credit.
- The tracker pool has no formal proof (its reserves need at least 18
  trackers, and no run at 32 finished in five minutes), and the write-buffer
  proof is bounded at depth 10, at which a planted fault (the directory
  offering the line the bridge keeps) survives. Both are checked in
  simulation by their bound checkers.
- Eight cover-point bins are open: back-invalidation of an unknown entry by a
  sweep is seen at the snoop port but not by its cover point, no test evicts
  an unknown entry by conflict, and no test of this build has a holder of an
  unknown entry send its notice before the full-ack broadcast leaves.
- A granted resend that is still on the mesh when its core leaves and joins
  again, and the core has been granted again meanwhile, uses the new grant,
  and the core's real resend is answered `RSPO_ERROR`. The join sequence in
  `doc/registers.rst` has software make sure the core has no request
  outstanding, which excludes this.
- The reference model guesses which request a memory read belongs to and
  undoes wrong guesses, although the specification now ties the read's ARID
  to the home tag. Its victim check leaves out lines with a request that has
  arrived but has not been seen to start, and broadcast snoops' `comp_follows`
  is not checked.
- The random directory-pipeline test (`dir_pipe`) injects errors through the
  RAM model rather than through the injection port, which the top-level ECC
  tests drive.
- The equivalence proofs of mutants m21, m24 and m25 check that the changed
  reset value is never read before it is overwritten, over a list of readers
  taken from the source by hand. Mutant m34 is waived as equivalent on a
  written argument, without a formal proof. Rows m05 and m11 left the mutant
  table because the tracker split removed their lines.
- The end-of-test check of credits and pools reads internal signals of the
  slice through a list in `tb_top.sv`, so a renamed instance breaks the
  testbench build until the list follows.
- A design assertion stops the simulation without a `RESULT` line. The run
  still counts as failed.
