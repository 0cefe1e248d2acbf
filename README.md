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
| Read bandwidth on the data-out channel, 64 cores, 120-cycle memory | 0.45 lines per cycle or more | 0.471 lines per cycle (1,799 retries in the run) | `make sim T=top_read_bw` |
| Workload mix, seed 2: reads, writes, mean sharers seen by writes, broadcast fraction of writes | 2/3, 1/3, 4, 0.1, each within a tenth | 0.683, 0.317, 4.00, 0.100, with 648 counted and 54 full-ack broadcasts | `make sim T=top_mix_2` |
| Accepted request rate with a way sweep at 60% load, against the undisturbed run on the same seed | 80% or more, no request over 2,000 cycles | 99.9% (0.2377 against 0.2379 requests per cycle, sweep of 8,256 cycles), longest wait 380 cycles | `make sim T=top_load_sweep` |
| Accepted request rate with a core leaving the domain at 60% load, against the undisturbed run | 80% or more, no request over 2,000 cycles | 99.9% (0.2377 against 0.2379 requests per cycle, leave of 8,500 cycles), longest wait 470 cycles | `make sim T=top_load_leave` |
| Saturation and 60% load, mix of the load tests, seed 1 | load is defined against the saturation rate | saturation 0.3963 accepted requests per cycle, 60% load 0.2377 offered and 0.2379 accepted, longest wait 548 cycles | `make sim T=top_load_undisturbed` |
| One set hammered by 24 cores beside the workload mix at 60% load on the other 40 | no request over 2,000 cycles, other cores at 80% or more of their rate | other cores at 100.1% of their rate on seeds 1 and 2, longest wait 1,509 and 1,729 cycles (hot cores) | `make sim T=top_hot_load_1` |
| Protocol models, message level and pipeline, 18 runs | every run gives its expected result | all 18 as expected, for example `msg_leave_join` 876,040 states and `pipe_two_lines` 4,989,699 states | `make protocol` |
| Mutants, 35 deliberate one-line faults | every mutant killed, proved equivalent, or one of at most two waived | 30 killed, 3 proved equivalent, 2 waived (`doc/implementation.rst`) | `make mutants` |
| Worst setup slack of the full design, slow corner, no wires | 0 ps or more | not measured: the tracker's synthesis did not finish (`lhn_trk_lock` still in abc after 32 minutes of processor time). The other units of `cd831d9`, timed together with the tracker left out, gave −249.6 ps, all on the D4 path that this build splits (`doc/implementation.rst`) | `make synth` |
| Worst slack of the split directory pipeline alone, slow corner, no wires, 375 ps port budgets | 0 ps or more | +232.5 ps between flops, +801.3 ps to outputs, on `fa535b2` before the set-hazard change (−215.1 ps and −469.0 ps on `cd831d9`) | `make synth SYN_TOP=lhn_dir_pipe` |
| Worst setup slack of other units alone, same conditions, on `cd831d9` | 0 ps or more | `lhn_ctrl` +528 ps, `lhn_snoop_issue` +409 ps, `lhn_ingress` +286 ps, `lhn_mem_if` +446 ps, `lhn_io_bridge` +687 ps, `lhn_amo` +671 ps, `lhn_trk_home` +607 ps, others above +900 ps | `make synth SYN_TOP=<unit>` |

The model runs and their known-bad variants (each of which must find its named
error) are described in `doc/protocol.rst`. The load definition and the phases
of the load tests are given in `doc/verification.rst`.

## Known issues

`dv/tests/known_failures.txt` lists the tests below, which run in `make test`
but do not fail it.

- `top_amo_io_mix_1` to `_3`. The random mix of core traffic, atomics and
  I/O uses only four directory sets, and core requests wait over 2,000 cycles
  from cycle 3,136 to 7,808 depending on the seed. On seeds 1 and 2 the
  reference model then reports a BRESP while an I/O write still waits for a
  counted ack, and I/O read data before the home served the read. Neither
  report has been traced to the design or the model. The directed atomic and
  I/O tests pass.

The following limits of this build are known.

- The full design has not been timed. The bottom-up synthesis of `make synth`
  did not finish the tracker, so no path into, out of or inside
  `lhn_tracker` has been timed, and the connected figure above predates the
  D4 split. Layout (`make pnr`), coverage and formal proofs of the protocol
  properties are not run.
- The idle latency is 8 cycles, at its limit, because the D4 split added a
  pipeline stage.
- `lhn_tracker.sv` (1,082 lines), `lhn_ingress.sv` (816) and
  `lhn_dir_pipe.sv` (786) are past the size at which a module is split.
- Same-ID I/O writes are passed to the home one at a time, each once the one
  ahead holds its line. A stream of writes with one ID is estimated at one
  line in about 10 cycles from the latency chain; this was not measured.
  Writes with different IDs are not affected.
- A granted resend that is still on the mesh when its core leaves and joins
  again, and the core has been granted again meanwhile, uses the new grant,
  and the core's real resend is answered `RSPO_ERROR`. The join sequence in
  `doc/registers.rst` has software make sure the core has no request
  outstanding, which excludes this.
- An idle slice was seen to hold 15 response-channel credits rather than the
  16 that the mesh model grants. The mesh model may return credits while the
  slice is still in its synchronized reset. This was not checked.
- A hot line with about 45 ReadUniques queued is served one hand-off at a
  time, about 68 cycles each when the response-in channel is saturated, so
  such a pile-up can exceed 2,000 cycles. `top_hot_line_1` and `_4`, which
  produce one by steering writes, pass on this build.
- The reference model guesses which request a memory read belongs to and
  undoes wrong guesses. Its victim check leaves out lines with a request that
  has arrived but has not been seen to start, and it does not check the
  `comp_follows` field of a SnpInv.
- The random directory-pipeline test (`dir_pipe`) injects errors through the
  RAM model rather than through the injection port, which the top-level ECC
  tests drive.
- The equivalence proofs of mutants m21, m24 and m25 check that the changed
  reset value is never read before it is overwritten, over a list of readers
  taken from the source by hand. Mutant m34 is waived as equivalent on a
  written argument, without a formal proof.
- `.ci/run` took 16.0 minutes on a clean clone with eight jobs and an empty
  `HOME`, against the ten-minute aim, while a synthesis run shared the
  machine at low priority (120 minutes of processor time, 7,198 s of it in
  the timed targets): 179 tests passed, 0 failed, 3 known failures run, every
  model run and mutant as expected. The mutant of the reset synchronizer
  (its own top-level build), the top-level build and `pipe_two_lines` are the
  largest parts.
- A design assertion stops the simulation without a `RESULT` line. The run
  still counts as failed.
