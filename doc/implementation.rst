Implementation
==============

The block is synthesized for the ASAP7 PDK with the OpenROAD flow scripts,
which are found through ``$FLOW_HOME`` and bring the ASAP7 platform files with
them. ``make synth`` runs ``syn/synth.sh``, which calls
the flow's own synthesis step with ``syn/config.mk`` and then times the
synthesized netlist with OpenSTA at the slow corner. Build products go to
``build/syn``. The script takes an optional module name, so that one unit
(for example ``lhn_dir_pipe``) can be synthesized from the same configuration
and constraints.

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

Synthesis writes ``1_2_yosys.v`` and ``1_synth.odb``. The report of the timing
run is ``build/syn/<module>/timing_wc.rpt``, and the source revision and file
hashes that were read are recorded next to it in ``source.txt``.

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
left to layout.

Results
-------

The figures below are from ``make synth`` on the full design at the slow
corner, without wire parasitics and with high-fanout nets not yet buffered.
Synthesis of the full design took about 25 minutes, most of it in abc.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Cells, macros included
     - 346,278
   * - Flops
     - 52,999
   * - Macros
     - 40 ``fakeram7_256x256``, 8 ``fakeregfile_128x64``, 4 ``fakeregfile_64x64``
   * - Worst setup slack, data paths
     - 7.2 ps
   * - Worst setup slack, all paths
     - -83,835 ps
   * - Worst hold slack
     - 2.2 ps

The worst data paths start at the uncorrectable-tag flags of stage D4
(``tag_bad_d4``) and pass through hit and victim choice into the tracker's
line register and the line-lock chain. Their slack leaves no room for wires,
so they must be shortened in the RTL before layout.

The negative figure for all paths comes from the synchronized reset, which is
one unbuffered net of 14,626 loads before placement and also reaches
``hn_apb_pready`` and ``hn_apb_pslverr``. Those two outputs must be timed
again once the reset net is buffered.

Layout (``make pnr``) has not been run.
