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
| `make ci` | Lint, elaboration, every test, the protocol models, the mutants and their proofs as targets of one make under one job limit; this is what `.ci/run` calls |
| `make ci MUTANTS=0` | As `make ci`, without the mutants and their proofs |
| `make mutants` | Every row of `dv/mutants/mutants.tsv` applied to a copy of the source and run against its test (`doc/implementation.rst`) |
| `make sim T=<test> SIM_OPT=-O0 BUILD=build/debug` | One test on a debug build in its own directory, which compiles several times faster and runs slower |
| `make synth` | ASAP7 synthesis and slow-corner timing of `lhn_top` (`doc/implementation.rst`) |

## Results

Figures were measured on this build with the make target named, in the
clean-clone run of `.ci/run` unless the row says otherwise. Synthesis is run
outside continuous integration.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Idle latency, request accepted to first snoop or ARVALID | 8 cycles or fewer | 8 cycles (read miss and snoop) | `make sim T=top_idle_latency` |
| Read bandwidth on the data-out channel, 64 cores, 120-cycle memory | 0.45 lines per cycle or more | 0.475 lines per cycle (1,748 retries in the run) | `make sim T=top_read_bw` |
| Workload mix, seed 2: reads, writes, mean sharers seen by writes, broadcast fraction of writes | 2/3, 1/3, 4, 0.1, each within a tenth | 0.680, 0.320, 3.94, 0.100, with 752 counted and 54 full-ack broadcasts | `make sim T=top_mix_2` |
| Accepted request rate with a way sweep at 60% load, against the undisturbed run on the same seed | 80% or more, no request over 2,000 cycles | 100.0% (0.2425 against 0.2425 requests per cycle, sweep of 8,272 cycles), longest wait 421 cycles | `make sim T=top_load_sweep` |
| Accepted request rate with a core leaving the domain at 60% load, against the undisturbed run | 80% or more, no request over 2,000 cycles | 99.9% (0.2422 against 0.2425 requests per cycle, leave of 8,443 cycles), longest wait 466 cycles | `make sim T=top_load_leave` |
| Saturation and 60% load, mix of the load tests, seed 1 | load is defined against the saturation rate | saturation 0.4039 accepted requests per cycle, 60% load 0.2423 offered and 0.2425 accepted, longest wait 554 cycles | `make sim T=top_load_undisturbed` |
| Protocol models, message level and pipeline, 18 runs | every run gives its expected result | all 18 as expected, for example `msg_leave_join` 876,040 states and `pipe_two_lines` 4,454,143 states | `make protocol` |
| Mutants, 35 deliberate one-line faults | every mutant killed, proved equivalent, or one of at most two waived | 30 killed, 3 proved equivalent, 2 waived (`doc/implementation.rst`) | `make mutants` |
| Worst setup slack of the full design, slow corner | 0 ps or more | not measured on this build: synthesis of the full design was stopped by the machine's memory limit while other builds ran | `make synth` |
| Worst setup slack of single units alone, slow corner, no wires | 0 ps or more | `lhn_ctrl` +528 ps, `lhn_io_bridge` +687 ps, `lhn_mem_if` +446 ps, `lhn_snoop_issue` +409 ps, `lhn_dir_pipe` +111 ps between flops but −177 ps from D4 to its output `dir_trk_bi_claim_d4` with 375 ps of output delay | `make synth SYN_TOP=<unit>` |

The model runs and their known-bad variants (each of which must find its named
error) are described in `doc/protocol.rst`. The load definition and the phases
of the load tests are given in `doc/verification.rst`.

## Known issues

`dv/tests/known_failures.txt` lists the tests below, which run in `make test`
but do not fail it.

- `top_mix_1` and `top_mix_4`. Requests of several cores to one line wait
  over 2,000 cycles (from cycle 9,152 and 12,480), with no reference-model
  error. The testbench changes of this build shifted the random traffic of
  these seeds, and the RTL from before this round fails the same way with the
  new testbench. The generator's write steering then sends about 45
  ReadUniques to one widely shared line, which the home serves one at a time
  as the protocol requires. Whether such traffic is within the specified mix
  is not decided. `top_mix_2` and `top_mix_3` pass.
- `top_hot_set` and `top_hot_set_2`. Many cores hammer one set while the others
  run the random mix, and requests to the hot lines wait just over 2,000
  cycles. The reference model then reports a WriteBack started while a
  ReadUnique of the line still waits for an ack (seed 1), and a
  back-invalidation while the set has a free way (seed 2). Whether the design
  or the model is wrong there is not decided.
- `top_amo_io_mix_1` to `_3`. In the random mix of core traffic, atomics and
  I/O, the reference model reports a memory read that no request needs on a
  line that an I/O read has just used (seeds 1 and 3), and on seed 2 requests
  to three lines wait over 2,000 cycles. The directed atomic and I/O tests
  pass.

The following limits of this build are known.

- The D4 path of the directory pipeline has no register split. Alone, the unit
  misses its output budget by 177 ps on the path from D4 to the trackers'
  line claim, and the full design has not been synthesized since counted mode,
  reconfiguration, atomics, I/O and error recovery were added. Layout
  (`make pnr`), coverage and formal proofs of the protocol properties are not
  run.
- `lhn_tracker.sv` (1,040 lines) and `lhn_dir_pipe.sv` (964 lines) are past
  the size at which a module is split.
- The random directory-pipeline test (`dir_pipe`) injects errors through the
  RAM model rather than through the injection port, which the top-level ECC
  tests drive.
- The equivalence proofs of mutants m21, m24 and m25 check that the changed
  reset value is never read before it is overwritten, over a list of readers
  taken from the source by hand. Mutant m34 is waived as equivalent on a
  written argument, without a formal proof.
- `.ci/run` took 14.5 minutes on a clean clone with eight jobs on the otherwise
  idle eight-core machine (104 minutes of processor time), against the
  ten-minute aim: 161 tests passed, 0 failed, 7 known failures run, every model
  run and mutant as expected (`doc/implementation.rst`).
- A design assertion stops the simulation without a `RESULT` line. The run
  still counts as failed.
