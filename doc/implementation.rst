Implementation
==============

The block is synthesized for the ASAP7 PDK with the OpenROAD flow scripts,
which are found through ``$FLOW_HOME`` and bring the ASAP7 platform files with
them. ``make synth`` runs ``syn/synth.sh``, which calls the flow's own
synthesis step with ``syn/config.mk`` and then times the synthesized netlists
together with OpenSTA at the slow corner. Build products go to ``build/syn``,
or to ``SYN_WORK`` where it is set.

The design is synthesized bottom-up, because a flat run of ``lhn_top`` needs
more memory than a shared machine can be relied on to give, and the flat
``lhn_tracker`` alone spent more than 40 minutes in abc without finishing.
Every module named in ``SYN_SPLIT``
(by default ``lhn_top`` and ``lhn_tracker``) is synthesized as a shell whose
units, the ``lhn_`` modules that its own file instantiates, are black boxes.
Every unit is synthesized alone, flat, from the same configuration and
constraints, and the timing run reads all the netlists and links them into
one hierarchical design. Paths between units are therefore timed in full, but
synthesis does not optimize across a unit boundary, so the figures are
slightly pessimistic against a flat run. ``SYN_SPLIT=`` (empty) selects the
flat run on a machine that has the memory. The script also takes a module
name, so that one unit (for example ``lhn_dir_pipe``) can be synthesized and
timed alone, with the block's port budgets on its own ports.

Flow settings
-------------

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - Front end
     - slang, with ``LHN_ASAP7`` defined
     - The RAM wrappers then instantiate the PDK macros, so no memory over
       4,096 bits is left for the flow to infer.
   * - Macros
     - ``fakeram7_256x256``, ``fakeregfile_128x64``, ``fakeregfile_64x64``
     - Their LEF and Liberty views are given as ``ADDITIONAL_LEFS`` and
       ``ADDITIONAL_LIBS``.
   * - Corners
     - WC (SS, 0.63 V, 100 C) for synthesis, WC and BC for layout
     - The macro Liberty files have one corner and are added to both.
   * - ``SYNTH_ARGS``
     - ``-noabc``
     - Technology mapping is left to the flow's own abc pass.
   * - ``ADDER_MAP_FILE``
     - empty
     - Full adders are mapped by abc.

Synthesis of a unit writes ``results/asap7/<unit>/base/1_2_yosys.v``, and
that of a shell ``results/asap7/<module>/shell/1_2_yosys.v``. The flow's make
rules skip a unit whose netlist is newer than the RTL, so a second run
synthesizes only the units whose files changed. The report of the timing run
is ``<module>/timing_wc.rpt`` in the build directory, and the source revision
and file hashes that were read are recorded next to it in ``source.txt``.

Constraints
-----------

``syn/constraints.sdc`` holds every constraint of the block.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
   * - Clock ``clk``
     - 1876 ps (533 MHz)
   * - Input delay, maximum
     - 375 ps (20% of the period), every input except ``clk``
   * - Input delay, minimum
     - 94 ps (5% of the period), every input except ``clk``
   * - Output delay, maximum
     - 375 ps, every output
   * - Output delay, minimum
     - -94 ps, every output, which models a 94 ps hold time at the receiver
   * - Input drive
     - ``BUFx2_ASAP7_75t_R``
   * - Output load
     - 3.9 fF

There are no timing exceptions. ``rst_n`` is constrained like any other input,
because it only reaches the reset synchronizer.

Before placement only data pins are timed. The synchronized reset drives the
asynchronous reset pin of every flop and is not buffered until placement, so
recovery and removal checks are turned off in the synthesis timing run and are
left to layout. For the same reason a path that starts at the reset
synchronizer is listed in the report but is kept out of the slack figure and
the verdict. The report's ``UNITS`` lines give the worst path between each
pair of units among the 2,000 worst endpoints of each path group, and its
``RESULT`` lines
give the cell, flop and macro counts, the worst data slack with the number of
failing endpoints, and the verdict.

Results
-------

The figures below were taken at the slow corner (WC), without wire parasitics
and with high-fanout nets not yet buffered, on the RTL of ``8daa605``. A full
``make synth`` of ``32cf3ec`` synthesized every unit and both shells. Between
the two revisions only ``lhn_trk_pool`` and its bound checker changed, and the
pool, like the line lock, takes a parameter from ``lhn_tracker`` and is
therefore synthesized inside the tracker shell. Both shells were synthesized
again from ``8daa605``, the unit netlists were taken from the run of
``32cf3ec``, and the whole design was timed with the commands of
``syn/synth.sh``. The new shell of ``lhn_top`` equals that of ``32cf3ec``
apart from source attributes. ``source.txt`` records the hash of every RTL
file that the timing run read. The run of ``32cf3ec`` gave the figures of
``909363d`` exactly, whose full-size RTL elaborates to the same design, so the
second column is the design before the change of the spare rules in the pool.

.. list-table::
   :header-rows: 1

   * - Figure
     - ``8daa605``
     - ``32cf3ec``
   * - Worst setup slack, data paths
     - +119.2 ps (``u_tracker/u_pool`` to ``u_tracker/u_notice``)
     - +154.5 ps (``u_tracker/u_pool`` to ``u_tracker/u_notice``)
   * - Failing endpoints
     - 0
     - 0
   * - Worst hold slack
     - +2.1 ps
     - +2.1 ps
   * - Cells, macros included
     - 752,252
     - 751,697
   * - Flops
     - 86,117
     - 86,011
   * - Macros
     - 40 ``fakeram7_256x256``, 13 ``fakeregfile_128x64``,
       12 ``fakeregfile_64x64``
     - the same

The worst path is the one of earlier revisions, from the pool's
``new_issue_q`` through the notice offer to the claim registers of
``lhn_trk_notice``. It lost 35 ps to the eviction quota compare of the notice
check, which selects between two compares made from flops. The claim of the
spare in D5 only selects between the two registered variants of the class
checks, so it no longer reaches the checks' adders. The worst path between
each pair of units that appears among the 2,000 worst endpoints of each path
group is given below. Pairs that do not appear have more margin than the
2,000th endpoint.

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Slack (ps)
   * - ``u_tracker``
     - ``u_tracker``
     - 119.2
   * - ``u_io_bridge``
     - ``u_mem_if``
     - 189.9
   * - ``u_mem_if``
     - ``u_io_bridge``
     - 241.2
   * - ``u_tracker``
     - ``u_ingress``
     - 258.2
   * - inputs
     - ``u_ingress``
     - 266.3
   * - inputs
     - ``u_mem_if``
     - 310.2
   * - inputs
     - outputs (``hn_apb_pslverr``)
     - 528.6

Wires are not in these figures. The same path had +154.5 ps at ``32cf3ec``,
+102.4 ps at ``fb48009`` and +156.8 ps at ``b83b35e``.

Each unit was also timed alone on ``cd831d9``, with the port budgets of
``syn/constraints.sdc`` on its own ports (``syn/synth.sh <unit>``). A unit
alone sees 375 ps of input and output delay on every port, which is
pessimistic for a port driven by another unit's register and optimistic for a
port reached through another unit's logic, so these figures bound each unit's
internal paths only.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Area (square micrometres)
     - Macros
     - Worst slack alone (ps)
   * - ``lhn_dir_pipe``
     - 109,568
     - 16,131
     - 124,605
     - 40 ``fakeram7_256x256``
     - -744.8 (-215.1 between registers)
   * - ``lhn_mem_if``
     - 132,337
     - 18,879
     - 21,178
     - 8 ``fakeregfile_128x64``, 8 ``fakeregfile_64x64``
     - 445.9
   * - ``lhn_ingress``
     - 68,966
     - 10,974
     - 9,351
     -
     - 286.1
   * - ``lhn_io_bridge``
     - 18,887
     - 3,428
     - 3,532
     - 4 ``fakeregfile_64x64``
     - 686.5
   * - ``lhn_snoop_issue``
     - 25,242
     - 4,388
     - 3,483
     -
     - 408.9
   * - ``lhn_amo``
     - 8,857
     - 1,208
     - 2,510
     - 5 ``fakeregfile_128x64``
     - 671.0
   * - ``lhn_bi_engine``
     - 14,127
     - 2,571
     - 1,926
     -
     - 1,015.9
   * - ``lhn_ctrl``
     - 2,920
     - 421
     - 387
     -
     - 528.5
   * - ``lhn_out_arb``
     - 1,871
     - 382
     - 280
     -
     - 917.2
   * - ``lhn_rsp_collect``
     - 1,458
     - 314
     - 210
     -
     - 1,099.5
   * - ``lhn_trk_home``
     - 24,627
     - 2,043
     - 2,870
     -
     - 607.1
   * - ``lhn_trk_busy``
     - 10,445
     - 1,921
     - 1,607
     -
     - 935.8

The dispatch from D4 is the unit's own budget problem. Alone, ``lhn_dir_pipe``
fails by 744.8 ps from ``ctrl_dir_retired_ways`` to ``dir_trk_bi_claim_d4``
and by 469.0 ps from ``occupied_d4`` to the same port, both with 375 ps of
output delay standing in for the tracker's logic.

The granted-request buffer of ``lhn_ingress`` holds 16 whole request flits in
3,104 flops (16 of the 3,120 bits are constant and were removed), which take
1,131 square micrometres. The logic that only those flops use, the shift and
load multiplexers, adds 907 square micrometres in 9,691 cells, so the buffer
takes about 2,040 square micrometres, 22% of ``lhn_ingress`` and 4% of the
logic area of the design without the tracker (macros left out).

Hold was checked at the slow corner only, with an ideal clock. Routed timing
at both corners, with the reset network buffered, is given under Layout for
the units that were laid out.

Layout
------

``make pnr`` lays out the units named in ``PNR_UNITS`` one after another
through the whole flow (synthesis, floorplan, placement, clock tree, routing
and the final report), with the same ``syn/config.mk`` and
``syn/constraints.sdc`` as synthesis. ``syn/pnr.sh <unit>`` lays out one unit,
and the flow's own make rules redo only the steps whose inputs changed. Build
products go to ``build/pnr``, or to ``PNR_WORK`` where it is set. The revision,
defines, size parameters and core utilization of each run are written to
``<unit>/source.txt``.

A unit is laid out alone, so the port budgets of the constraints apply to its
own ports. The block is laid out unit by unit because the full design is about
730,000 cells, and a flat layout of 60,000 cells already takes 18 GB on ASAP7.
A unit past 40,000 cells is laid out through its own units or at a reduced
size (see Reduced sizes below).

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - ``CORE_UTILIZATION``
     - 40, or lower for a unit with many ports
     - Room for the hold buffers on the outputs. See below for the lower
       values.
   * - ``PLACE_DENSITY``
     - 0.55
     -
   * - ``MACRO_PLACE_HALO``
     - 2 2 (micrometres)
     - The macros of the RAM wrappers (``fakeram7_256x256`` and the register
       files) are placed by the flow.
   * - Corners
     - WC and BC, each with the macro Liberty files
     - Setup and hold are signed off at both.
   * - Hold repair limit
     - 100% of the instances (``syn/pnr_repair.tcl``, before clock tree
       synthesis and global routing)
     - See below.
   * - Hold repair margin
     - 20 ps at each corner (``syn/pnr_repair.tcl``)
     - See below.

Every output must hold for 94 ps after the clock edge (the -94 ps minimum
output delay), and a flop drives an output port through its port buffer in
about 64 ps at the fast corner. Every output driven straight from a flop
therefore gets hold buffers. ``lhn_amo`` has 763 such endpoints, mostly its
write-data outputs and the write-data pins of its register files, and needs
more than the 20% of added instances that the repairer allows by default. The
limit is raised rather than the budget. Port and hold buffers are counted in
the cell figures below, which is why a laid-out unit has more cells than its
synthesized netlist.

The repairer works on estimated parasitics, from placement after clock tree
synthesis and from global routing after that, and nothing repairs hold after
detailed routing. With a repair target of 0 ps the final extraction left
``lhn_amo`` 16.0 ps short of hold at BC, so hold is repaired to 20 ps at both
corners. The margin adds buffers on every short path, and the setup figures
below include them.

A unit alone has every port on the die edge, and the pin placer takes about
ten pins per micrometre of edge (two tracks apart on M4 and M5). Several units
have more port bits than the edge of a die at 40% utilization can hold
(``lhn_trk_walk`` has 4,405 on a die of 214 micrometres around), so
``syn/pnr.sh`` counts the port bits of the synthesized netlist and lowers the
utilization until the edge takes them with 15% to spare. The lower utilization
only spreads the cells. Cell counts and area are those of the unit.

After the final extraction, ``syn/pnr_corners.tcl`` writes the worst setup and
hold slack of each corner and the number of signal nets that have two or more
pins and no wire to ``6_corners.rpt``, and the five worst paths of each corner
and check to ``6_corner_paths.rpt``. ``syn/pnr_report.py`` then reads the
flow's reports of each unit (``6_report.json``, ``5_2_route.json``, the final
netlist and constraints, and ``6_corners.rpt``) and prints one line per
layout. It fails on a missing report or section or a line it cannot read. A
layout meets its figures when every net is routed, the detailed router leaves
no DRC violation, every port bit other than ``clk`` has both a minimum and a
maximum delay in the final constraints, and the setup and hold slack at WC and
BC are not negative. ``make pnr-report`` prints the table again without
running the flow.

Reduced sizes
~~~~~~~~~~~~~

A unit past 40,000 cells is split into its own units, each laid out alone, or
laid out with smaller values of its size parameters. The values are set in
``syn/pnr.sh`` and reach the flow as top-level parameters of the layout, so
the RTL and the design's own instances keep their full sizes. The whole
tracker and the whole ingress are reduced through the package instead (see
below). A reduced run is kept in the flow's ``reduced`` variant, apart from a
full-size run of the same unit.

A reduced layout keeps the unit's logic per entry, its ports and its pipeline,
but its searches and selections span fewer entries, so their trees are
shallower than at full size. Its setup slack is therefore an upper bound for
the full unit, while its hold, routing and DRC figures carry over.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells at full size
     - Laid out as
   * - ``lhn_trk_lock``
     - 113,767
     - ``Trackers=24 Completions=8`` (32 lock entries of 128), 30,596 cells
       after the flow's synthesis
   * - ``lhn_trk_state``
     - 102,598
     - ``Trackers=24``
   * - ``lhn_mem_if``
     - 132,337
     - Its units: ``lhn_mem_rd`` at ``Trackers=24`` (69,469 cells at full
       size, 26,605 reduced), and the write side ``lhn_mem_wr`` as
       ``lhn_mem_wr_alloc`` (1,891), ``lhn_mem_wr_order`` (15,349) and
       ``lhn_mem_wr_buf`` at ``Lines=16`` (43,783 at full size)
   * - ``lhn_dir_lookup``
     - 46,110
     - ``Banks=2`` (2 bank read ports of 8), 30,564 cells after the flow's
       synthesis. Its unit ``lhn_dir_ecc`` (11,746 cells) is also laid out
       alone at full size.

Cell counts in this table are those of the flow's synthesis of each unit
alone, from the RTL of this revision and before port and hold buffers.

``lhn_dir_lookup`` receives the read data of every bank, 1,280 bits each, and
selects one row in D2, so its ports and the bank multiplexer grow with the
number of banks. At full size it has 12,902 port bits, and a die whose edge
takes them is about 370 micrometres a side, for 5,583 square micrometres of
cells. Its ``Banks`` parameter defaults to ``DirBanks`` and sets the number of
bank ports, which cuts the port bits to 5,156 at ``Banks=2``. With fewer banks
than the package gives, sets alias in the banks, so the reduced unit is used
by the layout only. An elaboration check accepts a power of two from 2 to
``DirBanks``. At full size the RTL with the parameter was shown equal to the
RTL before it by a Yosys equivalence check of the flattened unit
(``equiv_make``, ``equiv_simple -seq 2`` and ``equiv_induct``), which proved
all 22,381 compared signal bits. With a planted change of the D2 bank select
the same check failed to prove the error-correction inputs that the D3 row
feeds, and was stopped after 41 such failures.

A layout of ``lhn_dir_lookup`` at ``Banks=2`` (``syn/pnr.sh lhn_dir_lookup``,
RTL of ``af72a41``) has no routed result. Global routing left no overflow,
with a worst setup slack of +123.9 ps at WC. After clock tree synthesis the
hold repair found 2,064 short endpoints, the worst at -282.5 ps, on registers
loaded from input ports (``issue_d2``, ``held_word_d3``, ``row_d3`` and the
reset pin of ``pass_d2`` among the first repaired), and inserted 27,799 hold
buffers, which took the unit from 36,720 to 65,028 instances. Detailed routing
then grew past 13 GB within the first fifth of its first pass and was stopped,
because the shared machine had no more memory.

The worst paths of the connected design before wires cross the boundaries of
units (from a tracker's line in ``lhn_trk_pool`` to the mask of the re-issue
arbiter in ``lhn_trk_issue``, then from the inputs into ``lhn_ingress`` and
from the ingress to the tracker), so a layout of each unit alone does not time
them. ``lhn_tracker`` and ``lhn_ingress`` are therefore also laid out whole.
Their units size themselves from the package, not from parameters of their
own, so ``syn/pnr.sh`` defines ``LHN_LAYOUT_REDUCED`` for these two units only,
and ``rtl/lhn_pkg.sv`` then gives the counts below. Every width stays
(``TrkW``, ``CmpW``, ``HtagW``, ``LockW``, ``QuotaW`` and the flit formats), as
do the three request classes, the directory modes and every operation. Lint,
elaboration, the tests and ``make synth`` never set the define, and without it
the package gives exactly the values of the full build.

.. list-table::
   :header-rows: 1

   * - Package value
     - Full size
     - Layout of the whole tracker and ingress
   * - ``NumTrk``
     - 96
     - 8
   * - ``NumCmp`` (``NumLock`` follows)
     - 32 (128)
     - 4 (12)
   * - ``QuotaCoreDefault``, ``QuotaIoDefault``, ``QuotaEvictDefault``
     - 64, 16, 16
     - 3, 2, 3
   * - ``ReserveCore``, ``ReserveIo``, ``ReserveEvict``
     - 8, 2, 8
     - 1, 1, 2
   * - ``EvictKeepFromBi``
     - 4
     - 1
   * - ``CoreQueueDepth``
     - 16
     - 2
   * - ``GrantBufDepth``
     - 16
     - 2

A constant function of the package stops elaboration under the define when the
reduced values are inconsistent: a tracker, completion or lock count that does
not fit its width, default quotas that do not add up to ``NumTrk``, a reserve
of zero or above its class's default quota, a core queue of fewer than two
entries or an empty grant buffer. Another one stops elaboration in both
configurations unless ``EvictKeepFromBi`` is above zero and below
``ReserveEvict``, the least eviction quota that TRK_QUOTA accepts. Slang, Yosys
(``read_slang``) and Verilator stop on a planted wrong quota, and on a keep of
zero or equal to the eviction reserve in either configuration.

A layout must stay under about 13 GB, because the machine's 23 GB is shared
with other builds and a layout of 60,000 cells on ASAP7 takes 18 GB. The hold
repair also adds buffers after synthesis. The target is therefore about 40,000
cells of synthesized logic. The flow's synthesis of the tracker
(``PNR_TARGET=synth syn/pnr.sh lhn_tracker``, four completion entries) gave
39,802 cells at 8 trackers, 53,184 at 12 and 65,138 at 16, about 3,200 cells
per tracker on top of about 14,000 that do not scale with the count. Eight
trackers is the size chosen. Nine were not tried. The full-size tracker was
not synthesized whole by the flow.

The ingress cannot get that small. Its eviction queue has an entry per core,
whose lines leave the unit as ``ing_trk_evq_line`` (2,688 bits), and its retry
list has ``NumCores + 1`` entries, so these and their arbitration are sized by
``NumCores``, which stays. With the smallest queue depths the check accepts
(two core queue entries and two grant buffer entries) the flow's synthesis
gave 45,211 cells, against 50,310 at four and four and 82,986 at full size. The
ingress is laid out at the smallest depths and after the tracker, alone.

``lhn_trk_pool`` and ``lhn_trk_lock`` size their tracker indices by an
``IdxW`` parameter, which defaults to ``$clog2(Trackers)`` for their own unit
tests and formal runs and which ``lhn_tracker`` sets to ``TrkW``. The reduced
tracker therefore keeps every index and home tag at its full width, with the
generation bit of a home tag at bit 7 in every unit, as at full size. An
elaboration check stops a build whose ``IdxW`` cannot hold the index of every
tracker. With the define set, Verilator ``-Wall`` on ``lhn_tracker`` reports
only bit-selects of 8-entry vectors by 7-bit indices and the unused upper index
bits in ``lhn_trk_walk``.

Layout results
~~~~~~~~~~~~~~

Each unit below was laid out by ``syn/pnr.sh``, the step that ``make pnr``
runs for each unit, and its figures were printed by ``make pnr-report``. Cells
are standard cells after layout, fill cells left out. Area is the area of the
placed instances, macros included. The RTL column gives the revision whose RTL
was laid out. The release RTL changed ``lhn_mem_wr_alloc`` after its layout
(one added term in the I/O class bit of the pipeline's offer), which was not
laid out again. ``lhn_rsp_collect`` and ``lhn_ctrl`` were laid out before the
hold margin and the port-driven die size were added to the flow, and their RTL
is unchanged since. ``lhn_amo`` and ``lhn_trk_busy`` were laid out with the
hold margin at 40% utilization. ``lhn_trk_busy`` is unchanged since. In
``lhn_amo`` only the round-robin arbiter has changed, to take its pick from
``lhn_rr_pick``, which was shown equal to the old arbiter (see Results).
``lhn_bi_engine`` was laid out again with the same flow after its victim queue
depth became the package's ``VictimQueueDepth`` (16, as before).

The RTL after ``909363d`` changed only the package's reduced values, an
elaboration check in the package and one in ``lhn_trk_pool``, and a bound
checker. The full-size design that Yosys elaborates (``read_slang``, ``proc``
and ``opt_clean`` of ``lhn_top``, written without source attributes) is
identical at ``2111c63`` and at ``4d6bc56``, and the flow's synthesis
(``PNR_TARGET=synth syn/pnr.sh``) of each of the ten units below gives the same
netlist at ``2111c63`` and at ``830e80c``, apart from source attributes. No
unit with a layout result was therefore laid out again.

.. list-table::
   :header-rows: 1

   * - Unit
     - RTL
     - Size
     - Cells
     - Area (square micrometres)
     - Setup WC (ps)
     - Hold WC (ps)
     - Setup BC (ps)
     - Hold BC (ps)
     - DRC
     - Target
   * - ``lhn_rsp_collect``
     - ``4267b66``
     - full
     - 1,916
     - 239.9
     - 920.4
     - 12.3
     - 1,196.7
     - 26.1
     - 0
     - ``make pnr PNR_UNITS=lhn_rsp_collect``
   * - ``lhn_ctrl``
     - ``4267b66``
     - full
     - 3,784
     - 434.1
     - 300.9
     - 6.3
     - 745.1
     - 31.7
     - 0
     - ``make pnr PNR_UNITS=lhn_ctrl``
   * - ``lhn_amo``
     - ``d5eb6b8``
     - full
     - 14,403, 5 macros
     - 2,922.2
     - 358.1
     - 53.6
     - 994.1
     - 12.9
     - 0
     - ``make pnr PNR_UNITS=lhn_amo``
   * - ``lhn_trk_busy``
     - ``d5eb6b8``
     - full
     - 17,329
     - 2,105.3
     - 692.0
     - 41.9
     - 1,105.8
     - 42.0
     - 0
     - ``make pnr PNR_UNITS=lhn_trk_busy``
   * - ``lhn_bi_engine``
     - ``909363d``
     - full
     - 14,629
     - 2,029.7
     - 369.0
     - 48.2
     - 899.3
     - 36.7
     - 0
     - ``make pnr PNR_UNITS=lhn_bi_engine``
   * - ``lhn_out_arb``
     - ``4fe28bd``
     - full
     - 3,476
     - 384.0
     - 795.2
     - 25.3
     - 1,008.9
     - 33.5
     - 0
     - ``make pnr PNR_UNITS=lhn_out_arb``
   * - ``lhn_mem_wr_alloc``
     - ``4fe28bd``
     - full
     - 2,068
     - 230.3
     - 409.3
     - 47.2
     - 949.6
     - 18.9
     - 0
     - ``make pnr PNR_UNITS=lhn_mem_wr_alloc``
   * - ``lhn_dir_resolve``
     - ``53937c5``
     - full
     - 10,803
     - 1,072.3
     - 36.4
     - 34.6
     - 611.7
     - 35.4
     - 0
     - ``make pnr PNR_UNITS=lhn_dir_resolve``
   * - ``lhn_dir_ecc``
     - ``4fe28bd``
     - full
     - 16,898
     - 1,608.4
     - 43.7
     - 95.9
     - 600.6
     - 45.4
     - 0
     - ``make pnr PNR_UNITS=lhn_dir_ecc``
   * - ``lhn_trk_walk``
     - ``4fe28bd``
     - full
     - 12,178
     - 1,272.9
     - 596.8
     - 29.6
     - 894.9
     - 30.0
     - 0
     - ``make pnr PNR_UNITS=lhn_trk_walk``
   * - ``lhn_tracker``
     - ``cfaf18a``
     - 8 trackers (``LHN_LAYOUT_REDUCED``)
     - 52,645
     - 6,084.4
     - 71.6
     - 40.6
     - 629.4
     - 21.2
     - 0
     - ``make pnr PNR_UNITS=lhn_tracker``

Every layout above has every net routed and every port bit with a minimum
and a maximum delay, and meets its figures.

The RTL of ``4fe28bd`` failed setup in ``lhn_dir_resolve`` at WC by 68.8 ps
(9,498 cells, hold 40.7 ps at WC and 36.9 ps at BC, setup 601.0 ps at BC). Its
worst paths started at the ``marker_d4`` inputs, which mark ways as retired
for the victim choice, and ran through the key build and the four-level
compare tree of ``u_victim`` to the victim way, which then selected the tag
and sharer words of the victim from the 16 ways of the row (a net of 62 loads)
into ``victim_line_d5`` and ``victim_shr_d5``. After routing that path took
1,684 ps from the input pin to the flop, on top of the 375 ps input budget.
It was 25.1 ps short after clock tree synthesis and 86.7 ps short after
global routing, so the repairer could not close it. In ``01b8ed9`` the victim
choice carries each way's tag, sharer word and owner flag through the compare
tree along with its key, so the select after the tree is gone. That layout
found no setup violation after clock tree synthesis, and its worst WC path is
now the combinational one from ``hit_d4`` to the ``entry_d4`` outputs.

The RTL of ``53937c5``, whose entry write select of a miss also needs a hit or
an allocation, was laid out again with the same flow. The repair after clock
tree synthesis closed 23.7 ps at ``valid_d5`` and the one after global routing
closed 28.5 ps at ``entry_d4[0]``. After routing the worst WC setup path is
still from ``hit_d4`` to ``entry_d4``, at 36.4 ps, and the worst WC hold path
is from ``set_d4`` to ``victim_line_d5``. Alone, ``make synth
SYN_TOP=lhn_dir_resolve`` on the same RTL gives 8,507 cells and 99.9 ps of
setup slack at WC on that path, without wires.

``lhn_trk_walk`` has 4,404 port bits, which give it a die of 16,089 square
micrometres at 6.8% utilization. Its first detailed routing was stopped for
lack of memory after 73 minutes at a peak of 7.5 GB. It was resumed from its
global route and then finished.

``lhn_dir_ecc`` has no flops, so every path runs from an input to an output
through the SECDED decoders and the row repair, within the 1,126 ps that the
input and output budgets leave. Its worst setup path at WC, from ``row_in`` to
``marker``, has 43.7 ps to spare. With 4,592 port bits its die was sized for
the pins, at 7.8% utilization.

``lhn_amo`` had failed hold at BC by 16.0 ps with a repair target of 0 ps. With
the 20 ps margin, the repair after clock tree synthesis brought 852 short
endpoints to the margin with 3,301 hold buffers, and the repair after global
routing found none short. After detailed routing and extraction the worst BC
hold path is from the ``result_q`` flops to the write-data pins of the result
register file (``u_result_ram``), at 12.9 ps, so about 7 ps of the margin was
taken back there. The register file's Liberty view has one corner, so its
hold requirement does not shrink at BC while the flop ahead of it gets faster,
which is why these pins are the tightest hold paths at BC. Setup at WC went
from 420.8 ps to 358.1 ps.

In ``lhn_trk_busy`` the repair after clock tree synthesis brought 1,954 short
endpoints to the margin with 4,410 buffers. The routed hold slack came out at
41.9 ps at WC (input ``pool_busy_core`` to ``cmp_core_q``) and 42.0 ps at BC
(the hold loop of a ``cmp_bdone_q`` flop).

``make pnr`` lays out ``lhn_rsp_collect`` and ``lhn_ctrl`` again with the
hold margin, because the repair settings are an input of the clock tree and
global routing steps.

The whole ``lhn_tracker`` and ``lhn_ingress`` are laid out at the sizes of
Reduced sizes (RTL of ``e47f3ef``), one after the other, because each is close
to the memory that one layout may take. A layout that has not finished has no
row in the table above.

The first layout of the whole tracker (``syn/pnr.sh lhn_tracker``, the step of
``make pnr PNR_UNITS=lhn_tracker``, RTL of
``e47f3ef``) has no routed result. Its 4,880 port bits set the die, 140
micrometres a side at 27.4% utilization. After clock tree synthesis it had no
setup violation, and the hold repair brought 1,804 short endpoints (the worst
at -35.0 ps) to the margin with 3,473 buffers. Global routing left no
overflow, with 50,963 instances, a worst setup slack of +29.7 ps at WC (from
``u_notice.scan_head_q`` to the claim register of ``lhn_trk_notice``) and a
worst hold slack of +20.2 ps at BC (``ing_trk_core_req`` to
``trk_amo_alloc_req``, a path through the unit). Detailed routing reported no
violation at 10% and 20% of its first pass, but had grown to 10.7 GB at 20%
and 13.2 GB soon after, and was stopped, because a layout must stay under
about 13 GB on the shared machine.

The first layout of the whole ingress (``make pnr PNR_UNITS=lhn_ingress``,
RTL of ``b572d45``, the same RTL) has no routed result either. Its 3,597 port
bits fit on the edge of a die at 40% utilization. After clock tree synthesis
it had no setup violation, and the hold repair brought 5,154 short endpoints
(the worst at -115.5 ps, on the ``refuse_seen_q`` registers) to the margin
with 3,356 buffers. Global routing left no overflow, with 53,556 instances.
The repair after it found three setup violations of up to -8.0 ps in
``lhn_ing_notice`` and closed them, which left a worst setup slack of +0.8 ps
at WC, from ``mesh_hn_req_flit[193]`` (an opcode bit of the request flit) to
``u_notice.offer_line_q[40]``, and a worst hold slack of +40.7 ps at BC.
Detailed routing again reported no violation at 10% and 20% of its first pass
and reached 9.8 GB at 20%. The router was then killed by signal 9 at a peak of
11.3 GB, while other builds held the rest of the machine's memory.

Both routers grew by about 0.4 to 0.5 GB per percent of the first pass without
reporting a violation, on a die sized for the pins (the tracker) and on one
sized by the utilization (the ingress), so the pin-driven die size alone does
not explain the growth.

A second attempt at the tracker runs ``syn/pnr.sh lhn_tracker`` again with
one router thread (``PNR_CORES=1``), which redoes only detailed routing from
the saved global route, to find whether the growth follows the number of
threads. It does not: the router reached 6.2 GB at 10% and 10.5 GB at 20% of
the first pass. At 30% the router reported 3,941 violations for the first time,
to be cleared by later passes, and its size then held at 12.2 to 12.5 GB.
That attempt was stopped at 30% of the first pass after 14 minutes of
detailed routing, to leave memory for a test run, and has no result. It is
not counted as a failed attempt.

The second counted layout of the whole tracker ran the whole flow again on
the RTL of ``efa070c`` (``syn/pnr.sh lhn_tracker``, four router threads), in
which the pool and the lock take the full index width. Synthesis to global
routing took 45 minutes, with at most 1.8 GB. Global routing left no overflow,
with 53,223 instances at 32% utilization (6,178 square micrometres of cells), a
worst setup slack of +34.8 ps at WC (from ``u_pool.new_spare_q`` to
``trk_ing_core_ready``) and a worst hold slack of +20.3 ps at BC
(``ing_trk_core_req`` to ``trk_amo_alloc_req``, a path through the unit).
Detailed routing finished its first pass after 69 minutes with 18,026
violations and a peak of 16.5 GB, and its first repair pass was at 20% after
five more minutes when it was stopped, because at that rate the repair passes
would not have finished within the time left and the memory was needed for
the release netlist simulations. With two attempts made, the whole tracker is
recorded as a miss.

A third layout ran the whole flow on the RTL of ``830e80c``, with four router
threads. Synthesis
gave 40,023 cells, and global routing left 52,895 instances at 32%
utilization, a worst setup slack of +57.6 ps at WC (from
``u_pool.new_issue_q`` to ``trk_bi_walk_ready``) and a worst hold slack of
+20.3 ps at BC (``ing_trk_core_req`` to ``trk_amo_alloc_req``). Detailed
routing reported 12,961 violations at 80% and at 90% of its first pass (after
31 and 37 minutes), and the router was then killed by the kernel for lack of
memory at a peak of 17.0 GB, while tests of other builds held the rest of the
machine. It has no routed result.

A fourth layout ran the whole flow on the RTL of ``cfaf18a`` with four router
threads and no other large build on the machine, and met every figure (row
``lhn_tracker`` of the table above). It took 90 minutes, of which 52 in
detailed routing, whose peak was 18.3 GB. The first pass ended with 18,507
violations and the repair passes brought them to none. The pool RTL
of the current revision (``8daa605``) differs from ``cfaf18a`` in the
registered class checks, which are kept in two variants and selected by the
spare's flag, in the notice check, which selects between two compares, in the
back-invalidations that a walk queues, which leave the keep count, and in the
notices' rule, which now leaves the spare a tracker only while the
back-invalidations leave it room. A layout of that RTL with the same flow
had a worst setup slack of +18.5 ps at WC after global routing, and its router
was killed by the kernel for lack of memory at 16.3 GB at 70% of its first
pass, while the clean-clone run of ``.ci/run`` held the rest of the machine.
It has no routed result.

Neither layout times the design at full size. The full-size tracker was timed
only before wires, as part of the connected design (``make synth``). It was
not placed, and no timing with placement parasitics was run for it, because
its units add up to well over 200,000 cells (113,767 in ``lhn_trk_lock`` and
102,598 in ``lhn_trk_state`` alone), several times the 60,000 cells that took
18 GB. The whole-tracker layout times the paths between its units, among them
the pool to the re-issue arbiter, with routed wires, but over 8 trackers
instead of 96, so its setup slack is an upper bound. The path from the ingress
to the tracker is timed by neither layout with the logic of both sides,
because each layout sees the port budgets in place of the other unit.

Units not laid out
~~~~~~~~~~~~~~~~~~

Every unit of ``lhn_top`` is laid out alone or through its own units, except
those below. ``PNR_UNITS`` lists by default every unit that can be laid out,
smallest first.

.. list-table::
   :header-rows: 1

   * - Unit
     - Synthesized cells
     - Reason
   * - ``lhn_trk_issue``, ``lhn_io_bridge``, ``lhn_trk_notice``,
       ``lhn_ing_grant_buf``, ``lhn_trk_home``, ``lhn_snoop_issue``,
       ``lhn_ing_notice``, ``lhn_trk_pool``
     - up to 35,001 (``lhn_trk_pool``)
     - Under the limit and in ``PNR_UNITS``, without results at this
       revision.
   * - ``lhn_ing_retry``
     - not synthesized alone
     - In ``PNR_UNITS``, without results at this revision.
   * - ``lhn_trk_lock``, ``lhn_trk_state``, ``lhn_mem_rd``,
       ``lhn_mem_wr_buf``
     - see Reduced sizes
     - In ``PNR_UNITS``, without results at this revision.
   * - ``lhn_mem_wr_order``
     - 15,349
     - Full size. The layout of ``efa070c`` (``syn/pnr.sh lhn_mem_wr_order``)
       has no routed result. After clock tree synthesis the hold repair
       brought 370 short endpoints to the margin with 84 buffers. Global
       routing left 15,851 instances on a die of 5,799.7 square micrometres
       at 41.4% utilization, with a worst slack of +252.3 ps for setup and
       +37.4 ps for hold at WC, and its repair found no violation. The first
       pass of detailed routing ended with 4,108 violations and the first
       optimization pass with 563, at a peak of 5.6 GB after 27 minutes. The
       router was then stopped because the shared machine had less than 2 GB
       of memory left. Four later runs of detailed routing from the saved
       global route were stopped for the same reason within their first pass.
   * - ``lhn_dir_lookup`` outside ``lhn_dir_ecc``
     - see Reduced sizes
     - Not a unit of its own, and sized by the package.
   * - ``lhn_dir_pipe`` outside ``lhn_dir_lookup`` and ``lhn_dir_resolve``
     - 108,633 for the whole pipeline, 40 ``fakeram7_256x256``
     - Its other units (``lhn_dir_bank``, ``lhn_dir_row``, ``lhn_dir_disp``,
       ``lhn_dir_ecc_log``) have not been synthesized alone and are not in
       ``PNR_UNITS``.
   * - ``lhn_ingress`` outside its three units
     - 77,444 for the whole unit before ``lhn_ing_retry`` was split off
     - The request queues and their arbitration sit in the unit itself, in
       ``lhn_fifo`` instances sized by the package. The whole ingress at the
       reduced package depths (Reduced sizes) has no routed result.
   * - ``lhn_rst_sync``
     - two flops
     - Not laid out alone. Its output is the ``rst_n`` input of the other
       units, whose layouts see it through the port budgets.

Netlist simulation
------------------

Two targets simulate the synthesized netlist of ``lhn_top`` that ``make
synth`` leaves in ``build/syn`` (or in ``SYN_WORK``). ``dv/netlist/netlists.sh``
walks the hierarchy as ``syn/synth.sh`` does and lists the shells of
``lhn_top`` and ``lhn_tracker`` and the netlist of every unit, and fails if
one is missing. With ``-b`` it prints each netlist with its module and parent
instead. Both targets are built again only when a netlist changes, and the
Verilator build only in the units whose netlist changed.

.. list-table::
   :header-rows: 1

   * - Target
     - Simulator
     - Test
     - Passes when
   * - ``make netlist-sim``
     - Verilator
     - ``top_smoke`` on the top-level testbench, or the test of that
       testbench named by ``NETLIST_TEST``
     - the test prints its pass line
   * - ``make netlist-reset``
     - Icarus
     - ``dv/netlist/tb_netlist_reset.sv``
     - every control output is known in the last reset cycle and in each of
       the 200 cycles after reset

The PDK gives its macros timing and layout views only, so ``dv/netlist`` holds
a simulation model of each macro that the RAM wrappers instantiate under
``LHN_ASAP7``. ``fakeram7_256x256`` has a model of its own, and
``fakeregfile_128x64`` and ``fakeregfile_64x64`` are both the register file
model ``lhn_nl_regfile`` at two sizes. Each follows the behaviour of its
wrapper's generic model: registered read data held until the next read, a
write that leaves the read port alone on the one-port macro, and the old
contents for a register file row read at the edge that writes it. An unknown
enable or address destroys the contents, so that an unknown control reaching a
macro shows up. The standard cells are the PDK's own Verilog models.
Verilator takes no UDP, so its build replaces the two flops that synthesis
uses (``DFFASRHQNx1_ASAP7_75t_R`` and ``DFFHQx4_ASAP7_75t_R``) with models in
``dv/netlist``, while Icarus reads the PDK's flop models unchanged.

Verilator build
~~~~~~~~~~~~~~~

The Verilator build is hierarchical. ``dv/netlist/vsim.mk`` verilates every
unit netlist and the tracker shell on its own into a library, reading only
that netlist, the wrappers of its children and the cell and macro models. The
top is then verilated from the top shell, the testbench and the wrappers of
the units, and linked with the libraries. The blocks are verilated and
compiled ``JOBS`` at a time, and the C++ is compiled at ``-O0``
(``NETLIST_OPT``).

The build follows the layout of Verilator's own ``--hierarchical`` mode, but
not its file lists. That mode passes every source file to every block, so each
Verilator process parses the whole netlist. On this netlist the first process
alone reached 7.3 GB, and the build passed 9 GB as soon as two blocks started.
The build therefore passes the options that the hierarchical mode gives its
blocks (``--lib-create``, ``--hierarchical-child`` and
``--hierarchical-block``), which Verilator documents as internal. They were
used with Verilator 5.052 and must be checked again with another version.

The top-level testbench is built on the netlist without the bound checkers,
which look at signals inside the units. Three other parts of the testbench
look inside the design as well, so the netlist build compiles copies of them:

- A directory backdoor access is a testbench error.
- The sweep tests' probes of the directory pipeline read zero.
- The end-of-test check of the slice's credits and pools reads as clean. The
  end state of the mesh is still checked, and the test's other checks are
  unchanged.

Tests that use the backdoor or the probes are not run on the netlist. The
units are separate models, so no signal inside a unit can be read from the
testbench.

Reset test
~~~~~~~~~~

The reset test first checks that the control outputs are unknown before
``rst_n`` falls, so that a simulator that starts flops at zero cannot pass
it. It then drives every input to its idle value (valid low, ready high,
data zero), holds ``rst_n`` low for 16 cycles and checks every valid, ready
and credit output, the AXI and APB handshake outputs (``pready`` and
``pslverr`` included) and ``hn_irq``.
Data, address and ``last`` outputs are not checked, because a receiver
ignores them while their valid is low.

Results
~~~~~~~

Both targets read the netlists of ``make synth`` of revision ``4fe28bd``
(738,653 cells with the 65 macros, 112 MB of Verilog), with ``SYN_WORK``
pointing at that run. The testbench was that of the same revision.

.. list-table::
   :header-rows: 1

   * - Target
     - Result
   * - ``make netlist-sim``
     - Passed. ``top_smoke`` checked 8 transactions, 4 snoops, 2 read lines
       and 1 memory write against the reference model in 1,000 cycles, which
       took 12.0 s.
   * - ``make netlist-sim NETLIST_TEST=top_random_1``
     - Passed. 12,929 transactions, 3,762 snoops, 4,095 read lines and 2,382
       memory writes were checked in 20,500 cycles, which took 349 s.
   * - ``make netlist-sim NETLIST_TEST=top_amo_io_wide_1``
     - Passed. 12,368 transactions, 484 atomics, 983 I/O read beats and 691
       I/O line writes were checked in 20,500 cycles, which took 363 s.
   * - ``make netlist-sim NETLIST_TEST=top_idle_latency``
     - Passed, with an idle latency of 8 cycles for a read miss and for a
       snoop, as on the RTL.
   * - ``make netlist-sim NETLIST_TEST=top_io_stream``
     - Passed. The 64 same-ID line writes took 713 cycles and the 64 writes
       on four IDs 191 cycles, as on the RTL.
   * - ``make netlist-reset``
     - Passed. Every control output was unknown before reset, and all 20
       control output bits were known in the last reset cycle and in each of
       the 200 cycles after it. The Icarus compile took 2.6 minutes and
       8.4 GB, and the run 3.1 minutes.

The traffic of a random test on the netlist differs from that on the RTL with
the same seeds (7,445 requests and 81 retries in ``top_random_1`` against
7,500 and 57 on the RTL), so the counts of the random tests are not compared
with the RTL. The RTL run gave the same traffic with
``+verilator+rand+reset+0`` and with another ``+verilator+seed`` value, so the
initial state of the design does not reach the traffic there. The cause of the
difference was not traced further.

The build of ``make netlist-sim`` took 59.2 minutes with ``JOBS=2`` on a
shared machine whose load average was about 20, and 2,726 s of processor
time. Its largest process, the C++ compile of ``lhn_ingress``, took 4.9 GB.
The largest Verilator processes took 2.5 GB (``lhn_trk_lock``), 2.3 GB
(``lhn_trk_state``), 2.2 GB (``lhn_mem_if``) and 1.9 GB (``lhn_dir_pipe``),
and the longest verilation (``lhn_mem_if``) took 17.3 minutes. Each step
writes its wall time and the peak size of its largest process next to its log
(``verilate.time``, ``compile.time`` and ``build.time``).

The build was checked against a planted fault on the netlist of ``677bae2``.
A copy of the ``fakeram7_256x256`` model that reads the neighbouring row was
built into ``lhn_dir_pipe`` alone, with the commands of ``make netlist-sim``,
and ``top_smoke`` then failed with 48 testbench errors, the first a memory
read that no request needs.

Tracker synthesis
-----------------

``lhn_tracker`` is synthesized as a shell with eight units, each flat, with
the flow settings of this chapter: ``lhn_trk_busy``, ``lhn_trk_home``,
``lhn_trk_issue``, ``lhn_trk_lock``, ``lhn_trk_notice``, ``lhn_trk_pool``,
``lhn_trk_state`` and ``lhn_trk_walk``. No flow option differs from the other
units.

The line lock did not map at first because of its logic. The held-line gather
for the tag rebuild was written as an indexed write into the array of 16 ways
inside the loop over the 128 lock entries. The front end builds that as a
chain of 128 multiplexer stages over the whole 496-bit array of way tags,
209,000 of the 267,000 cells that reached abc, and abc had not finished after
32 minutes. The gather is now one AND-OR plane per way. The lock reaches abc
with 205,000 simple gates, 126,000 of them in the held tags, because each of
the 496 tag bits is an OR over all 128 entries. abc then takes about 16
minutes of processor time with the flow's speed script, and the rest of the
run about two. The other one-hot selections of the tracker (the staged
re-issue, the moving tracker's line, the chain successor and the index
encoders) are written the same way.

The figures below are from ``make synth SYN_TOP=<unit>``, each unit timed
alone with the 375 ps port budgets at the slow corner, without wire
parasitics. The lock figures are from revision ``343cf86``, whose lock has the
same logic as the split tracker (``9c97a7e``) under the old port names. The
other units are from ``9c97a7e``. Synthesis time is wall time on a shared,
overloaded machine, with the processor time of the synthesis step in
parentheses.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Area (square micrometres)
     - Worst slack alone (ps)
     - Between registers (ps)
     - Synthesis time
   * - ``lhn_trk_lock``
     - 113,767
     - 5,648
     - 13,886
     - 182.8 (to ``lock_state_resolve_d5``)
     - 668.3
     - 18 min (17.4 min)
   * - ``lhn_trk_pool``
     - 35,001
     - 5,988
     - 4,909
     - 496.1 (to ``pool_issue_alloc_trk``)
     - 1,077.6
     - 7 min (1.4 min)
   * - ``lhn_trk_home``
     - 23,912
     - 2,043
     - 2,808
     - 571.4 (to ``trk_io_done_tag``)
     - 898.0
     - 13 min (2.0 min)
   * - ``lhn_trk_issue``
     - 10,553
     - 368
     - 1,244
     - 493.7 (to ``issue_pool_stage_load``)
     - 1,045.4
     - 9 min (1.8 min)
   * - ``lhn_trk_busy``
     - 10,445
     - 1,921
     - 1,607
     - 935.8
     - 1,357.7
     - 2 min (0.4 min)
   * - ``lhn_trk_walk``
     - 8,005
     - 841
     - 1,060
     - 726.1 (to ``trk_dir_walk_room``)
     - 1,237.9
     - 4 min (0.7 min)
   * - ``lhn_trk_notice``
     - 19,624
     - 255
     - 2,384
     - 599.5 (from ``state_notice_able``)
     - 892.5
     - 11 min (4.2 min)
   * - ``lhn_trk_state``
     - 102,598
     - 8,560
     - 12,919
     - 339.9 (to ``state_home_rd_take``)
     - 574.3
     - 19 min (12.9 min)

Every unit meets the period alone, and its paths between registers have
574 ps of slack or more. The tracker shell was not synthesized
and the tracker was not timed together on this revision. ``make synth
SYN_TOP=lhn_tracker`` on ``9c97a7e`` was stopped in the lock's abc, because
the machine ran about 30 processes on 8 processors and each synthesis got 15
to 40% of a processor, so the run could not end in the time available. The
shell holds no state and a few hundred gates (the flags of chained notices),
so its own paths are the units' ports.

Module splits
-------------

A module whose logic passes about 600 lines is split by job into units of
its own files. A split moves logic into a sub-unit unchanged, so the flops,
their resets and every output of the parent stay as they were, and the
synthesis and layout flows flatten a sub-unit into its parent. The split of
``lhn_trk_issue`` also folds the set match of every waiting re-issue
(``reissue_set_busy``) into the loop that matches the new issue, the staged
re-issue and the walk pass against the same sets ahead. Each split was checked
against the parent before it by a Yosys equivalence check of the flattened
parent, run as follows:

1. Each version is read with ``read_slang`` (``--top`` the parent), then
   ``proc``, ``flatten`` and ``opt_clean``, and written out.
2. In the split version every net of the sub-unit instance is renamed to its
   name in the unsplit unit (``u_retry.pending_q`` to ``pending_q``) wherever
   the parent has no net of that name, so that ``equiv_make`` pairs the moved
   flops and nets by name.
3. ``equiv_make``, ``async2sync``, ``equiv_simple -seq 2``,
   ``equiv_induct -seq 2`` and ``equiv_status -assert``.

The same check was then run against a copy of the split version with one
planted operator, a deliberate test bug, and must fail.

.. list-table::
   :header-rows: 1

   * - Parent unit
     - Sub-units
     - Compared signal bits
     - Result
     - Deliberate test bug
   * - ``lhn_ingress``
     - ``lhn_ing_retry``
     - 27,280 (27,255 by ``equiv_simple``, 25 by ``equiv_induct``)
     - All proved, 15 minutes, 1.5 GB
     - ``&&`` to ``||`` in ``list_new_push`` of ``lhn_ing_retry``: that
       bit unproved, the other 27,279 proved, check failed
   * - ``lhn_trk_state``
     - ``lhn_trk_send``
     - 30,041 (28,791 by ``equiv_simple``, 1,250 by ``equiv_induct``)
     - All proved, 32 minutes, 2.2 GB
     - ``&&`` to ``||`` in ``rsp_load`` of ``lhn_trk_send``: 2 bits
       unproved, check failed
   * - ``lhn_trk_lock`` with ``Trackers`` 24 and ``Completions`` 8
     - ``lhn_trk_lock_search``, ``lhn_trk_lock_pick``
     - 6,256 (6,214 by ``equiv_simple``, 42 by ``equiv_induct``)
     - All proved, 3 minutes, 1.2 GB
     - ``&&`` to ``||`` in ``mv_pick`` of ``lhn_trk_lock_pick``, at the
       same size: 2 bits unproved, check failed
   * - ``lhn_trk_lock`` at full size
     - as above
     - 21,948
     - Not finished. ``equiv_simple`` had proved 4,320 cells, none failed,
       after 17 minutes and was stopped. This is no result.
     - Not run
   * - ``lhn_trk_issue``
     - ``lhn_trk_reissue``
     - 11,658 (11,532 by ``equiv_simple``, 126 by ``equiv_induct``)
     - All proved, 2 minutes, 0.5 GB
     - ``&&`` to ``||`` in the folded ``reissue_set_busy`` match: 192 bits
       unproved, check failed

The lock was checked at the reduced size of its layout, because the check at
full size proceeds slowly through the held-tag planes, each an OR over all 128
entries. At full size it remains to be run to the end.

On the split RTL, ``make lint`` and ``make elab`` passed, every test of
``dv/unit/ing/unit.mk`` passed after the ingress split, every test of
``dv/unit/trk/unit.mk`` passed on the RTL with all four splits, and the
formal runs that instantiate a split unit (``ingress_amo_bound``,
``ingress_amo_cover``, ``trk_lock`` and ``trk_issue_bound``) passed. The
top-level tests were not run on the split RTL. Their testbench was built by
Verilator with every bound checker, and the C++ compile was stopped before it
ended.

Simulation builds
-----------------

Every test is built by Verilator from its own file list, declared in
``dv/unit/*/unit.mk``, ``dv/tests/tests.mk`` and ``dv/ref/ref_tests.mk``.
``make sim T=<test>`` compiles into ``build/sim/<build>`` and runs the test
there. The top-level tests share one build of ``tb_top`` (build directory
``top``), and a few unit tests share a build in the same way.

.. list-table::
   :header-rows: 1

   * - Verilator option
     - Reason
   * - ``--binary --timing``
     - The testbenches use delays, events and clocked tasks.
   * - ``--assert``
     - Concurrent assertions of the bound checkers are evaluated in every test.
   * - ``-Wall -Wno-fatal``
     - Warnings go to the build log. ``make lint`` is the check that fails
       on them.
   * - ``--x-assign unique --x-initial unique``
     - X and uninitialized values are random, seeded from ``SEEDS`` with
       ``+verilator+rand+reset+2``, so nothing relies on initial values.
   * - ``-O2 -CFLAGS -O1``
     - Full Verilator optimization, and C++ optimization that keeps the
       compile short.
   * - ``-fno-inline-funcs-eager``
     - Functions are inlined after the design is flattened, which makes the
       process that runs the top-level tests about half as large.
   * - ``-j $(JOBS)``
     - Threads for Verilation and jobs for the C++ compile.

Verilator generates the code of a module's functions once for every instance,
and it inlines every module task and function into each process that calls
it. The testbench is written so that neither rule multiplies the code by the
64 cores:

* The core model keeps its state and its functions in a class (``core_model``
  in ``dv/tb/lhn_tb_core_pkg.sv``), so the 64 instances share one copy of
  that code. ``tb_top`` keeps a handle to every instance in ``core_h``, which
  test code indexes by core number at run time.
* Per-core test code is written once, as static class tasks and functions
  that take the core number (``core_steps`` in ``tb_top`` and ``mix_cores``
  in the workload mix). The per-core processes that call them are a few lines
  each.
* Every test is started in a ``fork`` branch of its own, which Verilator
  builds as a separate C++ function. Without it, all tests are inlined into
  the one process that selects them.
* The loops over all cores in ``busy_cores``, ``stop_random`` and
  ``network_count`` are marked ``/*verilator unroll_disable*/``, because they
  are inlined wherever a test waits for the traffic to drain.

The effect on ``make simbuild T=top_smoke JOBS=8`` is given below. Both builds
were timed on an 8-core machine while three other single-file compiles were
running, so the times are an upper bound. The earlier build had not finished
when it was last measured, because its largest file alone had taken 40 minutes
of CPU time.

.. list-table::
   :header-rows: 1

   * - Measure
     - Before
     - After
   * - Generated C++
     - 49.5 MB in 54 files
     - 27.6 MB in 77 files
   * - Largest file
     - 21.7 MB
     - 1.6 MB
   * - Largest function
     - 260,366 lines (the test process)
     - 18,752 lines (clocked RTL logic)
   * - Build time
     - more than 43 min
     - 1 min 48 s

Continuous integration
----------------------

``.ci/run`` installs rumur with ``apt-get`` when it is missing, stops with an
error when any other tool it needs is not on the path, and runs
``make ci JOBS=$(nproc)``.

``make ci`` makes every check a target of one make (``make -k -j JOBS
ci-runs``), so all checks share one limit of ``JOBS`` jobs:

* ``make lint`` and ``make elab``;
* every simulation build and every test;
* every rumur model run;
* every mutant and every formal run of a surviving mutant, unless
  ``MUTANTS=0`` is given.

Verilator finds the make jobserver and compiles its C++ within the same
limit, so a build takes as many compile jobs as are free. Every target frees
its job when it ends. Make starts every target that it can before it returns
to those whose prerequisites were busy. The top-level build, its tests and the
mutant whose test runs on that build are therefore made by a second make,
which shares the job limit, so that the top-level tests start as soon as
their build is done. The workload mix, hot-set and random tests start first
among them. Beside it, targets start in this order:

#. the model runs that must pass, the pipeline model first because its state
   space is the largest;
#. the model runs that must find a counterexample;
#. the formal runs;
#. the unit builds, then the other mutants, lint and elaboration;
#. the unit tests, once every target above has started.

A model run that must pass uses two threads (``PROTOCOL_THREADS``) but counts
as one job. On two threads ``pipe_two_lines`` took 268 s of processor time in
all, most of the 300 s that one thread would be allowed. A run that must find
a counterexample uses one thread, so that the error it reports is always the
same.

Each test writes ``<test>.log`` and ``<test>.status`` into its build
directory. A test passes when its log holds ``RESULT <test> PASS``. A test
that runs past ``TEST_TIMEOUT`` (1800 s) fails. Tests named in
``dv/tests/known_failures.txt`` run and are reported with their reason, but
do not fail the run.

When every target has ended, ``make ci`` prints the make log and then the
results of the model runs, the formal runs, the mutants and the tests, so the
last line of the output reads ``N passed, N failed``. The run fails if make
reports an error (lint, elaboration or a build), or if any model run, formal
run, mutant or test fails or left no result. A test whose build failed is
counted as failed. ``make test``, ``make protocol``, ``make mutants`` and
``make mutant-proofs`` run their own targets in the same way, each with its
own limit of ``JOBS``.

The C++ optimization of a build is chosen by how long its tests run.

.. list-table::
   :header-rows: 1

   * - Builds
     - C++ optimization
     - Reason
   * - ``trk`` (``SIM_OPT_BUILDS``)
     - ``SIM_OPT``, ``-O1`` by default
     - The tracker build takes 57 s instead of 121 s at ``-O0``, but its seven
       tests take 120 s instead of 24 s.
   * - ``top``
     - ``-O0``
     - With the reconfiguration, load, error, atomic and I/O tests, the test
       class of the top-level testbench compiles to one C++ file of 18.7 MB,
       whose ``-O1`` compile alone ran for more than 25 minutes of processor
       time without finishing. At ``-O0`` the build takes a few minutes, and
       the tests run up to six times slower (``top_mix_1`` 145 s instead of
       28 s on the earlier build).
   * - Every other unit build
     - ``-O0``
     - The compile takes about 15% to 65% less processor time (``ing_tb`` 54 s
       instead of 157 s, ``shr_enc`` 63 s instead of 171 s), and every test
       still runs in under two seconds.
   * - Every mutant build
     - ``-O0``
     - Each mutant runs its test once, so the shorter compile always wins.

Mutants
-------

A mutant is a deliberate one-line fault, planted in a copy of the source to
show that a test catches it. Mutants are never built into the product and
never switched on by a parameter or define. The mutants are kept in one table,
``dv/mutants/mutants.tsv``, with one tab-separated row each.

.. list-table::
   :header-rows: 1

   * - Column
     - Contents
   * - id
     - ``m01``, ``m02`` and so on, never reused
   * - file
     - RTL file, for example ``rtl/lhn_tracker.sv``
   * - line
     - Line number in that file
   * - old text
     - The whole line as it stands, without its indentation
   * - new text
     - The line with the fault
   * - test
     - The test that must catch the fault, for example ``trk_rand``
   * - waiver reason
     - Empty, or why a surviving mutant is accepted

``dv/mutants/draw.sh <table> <count> <seed> <files>`` draws rows with
``shuf``, using a random source made from the seed, so the same inputs give
the same draw. Candidates are statements in ``always_ff`` and ``always_comb``
blocks and continuous assignments. Half of the rows come from control lines
(conditions, and lines that name valids, readies, states, counters, credits,
enables, locks and similar signals) and half from datapath lines. The fault is
picked from a fixed list of operators that the line allows:

* ``==`` and ``!=`` exchanged, ``&&`` and ``||`` exchanged;
* ``+`` and ``-`` exchanged, ``<`` to ``<=``, ``>`` to ``>=``, ``>=`` to ``>``;
* a ``1'b0`` or ``1'b1`` constant flipped;
* an ``if`` condition's first operand negated, a ``!`` or ``~`` dropped;
* ``&`` and ``|`` exchanged.

The test is the first unit test whose file list holds the file, or
``top_random_1`` for a file that only the top-level build contains. The table
is committed before any run. A row is removed only if it does not build or
its line no longer exists. When an edit moves a drawn line, the row's line
number is corrected with the edit. Later draws only add rows.

``make mutants`` (``dv/mutants/run.sh``) runs every row ``JOBS`` at a time.
For each row it finds the row's line, copies ``Makefile``, ``rtl/`` and
``dv/`` to ``build/mutants/<id>/src``, replaces that line with the new text,
builds the row's test and runs it.

A row's line is found in two steps, because edits of the RTL move lines. The
recorded line is first carried through the changes that git shows for the
file since the commit that last wrote the table, and is taken if it still
holds the old text. Otherwise the occurrence of the old text nearest to that
place is taken. Text is compared without its indentation and with every run
of blanks taken as one space. A row is not applied, and the run fails, when
its file or its text is gone, when two occurrences are equally near, or when
rows with the same text would change their order.
``dv/mutants/realign.sh --write dv/mutants/mutants.tsv`` rewrites the line
numbers of moved rows in the table and is run after every merge that changes
a file named in the table. ``--drop-gone`` also removes the rows whose text
is gone. A gone row is never moved to another file, and an ambiguous row is
never changed.

.. list-table::
   :header-rows: 1

   * - Result
     - Meaning
   * - killed
     - The test failed: a check, the reference model, an assertion or the
       testbench's cycle watchdog reported an error.
   * - survived
     - The test passed with the fault in place.
   * - build error
     - The copy did not compile. This is no kill.
   * - not applied
     - The line does not hold the old text. This is no kill.
   * - time-out
     - The run passed the wall-clock limit ``MUTANT_TIMEOUT`` (1200 s by
       default). This is no kill.
   * - no verdict
     - The run ended without a result line, an error message or a failed
       assertion, for example in a crash. This is no kill.

``make mutants`` prints one line per row and a count, and fails unless every
row is killed or is a waived survivor. At most two rows may be waived. A
survivor otherwise gets a new test, or is shown equivalent to the original
with eqy or mcy and then waived with that reason.

``make mutant-proofs`` runs the formal checks of survivors in
``dv/mutants/eqy``, one SymbiYosys file per mutant, ``JOBS`` at a time. Each
file reads the unmodified RTL and plants its fault in the Yosys netlist, so no
faulty source is kept. The target fails if any run ends in a status other than
the one its file expects or passes the 1800 s limit.

.. list-table::
   :header-rows: 1

   * - Mutant
     - Check
     - Result
   * - m21, m24, m25
     - Bounded check from reset, depth 5, on ``lhn_tracker`` with
       ``lhn_tracker_reset_chk.sv`` bound in. Every reader of the changed
       shadow flop is masked until the flop and its copies further down the
       pipeline hold their normal values again, by the fourth clock edge after
       any reset.
     - Proved equivalent
   * - m22
     - Miter of ``lhn_ram_1r1w`` against the fault, with ``LHN_ASAP7`` defined
       and the parameters of the read data buffer (192 by 256)
     - Not equivalent, as expected by the file

The depth-5 check is complete for the tracker claim, because that claim covers
only the cycles before the fourth edge after a reset, the last of which is step
4, and the check starts in reset with every flop that has no reset left free.

For m22 the macro models in ``fakeregfile.sv`` hold their output while the
read enable is low. A read
followed by a cycle without a read, whose address falls in the same 128-entry
row, then changes ``rd_data`` in the faulty copy only. ``lhn_mem_rd`` takes
``rd_data`` only in the cycle after a read, so the fault cannot be seen at its
ports, and the behavioral branch that the unit tests build does not contain
the changed line.

m10 left the table because the ingress rewrote its line for domain-leave
refusals, and m20 follows its statement, which the formatter reflowed from two
spaces to one. Six rows (m31 to m36) were drawn with seed 2 for the control
block, the atomic unit and the I/O bridge once their unit tests passed. The
draw named ``ctrl_regs`` for m36 in the sequencer, and the row names
``ctrl_walk``, the unit test that starts walks, instead. The proofs of m21,
m24 and m25 read the tracker with its walk, busy and home units. m37 and m38 were
not drawn. They plant the two faults of the eviction class's rules in
``lhn_trk_pool``: a notice check without the spare's tracker, and the
back-invalidation keep counted by the whole eviction usage.

m34 survives ``amo_alu`` and is waived as equivalent. It forces the sign
extension of word operands for MINU and MAXU. An unsigned compare of two
sign-extended words orders them as the words themselves, an equality compare is
unchanged, and every word result uses the low word of the operands only. No
formal proof was written for it.

The clean-clone run of ``.ci/run`` on this build gave the following result for
the 35 rows.

.. list-table::
   :header-rows: 1

   * - Result
     - Mutants
   * - killed
     - 30 (m01 to m04, m06 to m09, m12 to m20, m23, m26 to m33, m35 to m38)
   * - survived, proved equivalent
     - 3 (m21, m24, m25)
   * - survived, waived
     - 2 (m22, the macro mapping that only synthesis compiles, and m34, an
       equivalent sign extension)

Run time of continuous integration
----------------------------------

``make ci`` runs lint, elaboration, every build and test, the model runs, the
mutants and their proofs as targets of one make under one job limit. Every
target records its wall-clock and processor time with ``/usr/bin/time`` in
``build/times``, and ``make ci`` ends with the total and the 15 largest.

The top-level testbench is compiled in two parts. Verilator writes one C++
file per unit (``--output-groups 0``). The files that hold the test processes
(the initial-block coroutines, which hold every test task) are compiled at
``-O0``, because ``-O1`` takes tens of minutes on them, and the design,
models and checkers at ``-O1``, one file a job. Every test is started in a
``fork`` branch of its own, so that no single function holds all tests. The
Verilator runtime is compiled once for each optimization level and reused by
every build. Long top-level tests start first, in the order of their measured
processor time.

The clean-clone run of ``.ci/run`` on revision ``e01e955``, with an empty
``HOME`` and eight jobs, took 16.2 minutes of wall-clock time while a
synthesis run shared the machine. Its tests were built with coverage, and its
timed targets took 5,506 s of processor time. It ran 191 tests (186 passed, 0
failed and the 5 known failures), the 18 model runs, the 9 formal runs, the 4
mutant proofs and the 33 mutants, every one with its expected result, and the
coverage report passed. The largest targets are given below.

.. list-table::
   :header-rows: 1

   * - Target
     - Processor time
     - Wall-clock time
   * - Top-level testbench, C++ compile, with coverage
     - 492 s
     - 211 s
   * - Mutant m02 (its own top-level build and ``top_random_1``)
     - 376 s
     - 240 s
   * - ``pipe_two_lines``
     - 285 s
     - 352 s
   * - ``msg_leave_join``
     - 125 s
     - 190 s
   * - ``msg_two_lines``
     - 124 s
     - 198 s
   * - ``msg_line_live``
     - 113 s
     - 236 s
   * - Tracker unit testbench build
     - 107 s
     - 64 s
   * - Formal runs of m21, m24, m25
     - 84 s each
     - 98 to 110 s each

The aim of half an hour is met. The run is bound by its total processor time
rather than by one chain: 5,506 s over eight jobs is 11.5 minutes. About 72 s
of every message-model run is the ``-O2`` compile of the C that rumur
generates, and the top-level mutant repeats the top-level build.
