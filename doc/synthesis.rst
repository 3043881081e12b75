Synthesis
=========

Each unit is synthesized on its own with the stock OpenROAD flow for ASAP7, from one configuration (``syn/config.mk``) and one constraint file (``syn/constraint.sdc``). Yosys reads the sources through the slang frontend with ``QS_ASAP7_MACROS`` defined, so every ``qs_ram_1r1w`` instance becomes a tile of ``fakeregfile_64x64`` macros. Synthesis is hierarchical for every unit but ``qs_issue_loop``, which ``syn/run_flow.sh`` synthesizes flat with the ``il_te_*`` nets kept, because a net from stage two to all 64 banks of the timing engine could not be buffered across module boundaries. Yosys's own ABC pass is skipped (``SYNTH_ARGS = -noabc``) and ``ADDER_MAP_FILE`` is empty, so the logic is mapped by the flow's ABC speed script. OpenSTA then times the netlist before placement, with ideal clocks and no wire parasitics.

Running
-------

A unit is synthesized with::

   make synth UNIT=qs_scheduler BUILD=<build folder>

Results, logs and reports go below ``<build folder>/syn/<unit>``, and a unit synthesized with parameters (``UNIT_PARAMS="PORT_ID 1"``) gets a folder of its own (``qs_host_port__PORT_ID_1``). ``syn/run_flow.sh`` runs the flow's ``synth`` target with ``NUM_CORES=4`` unless ``NUM_CORES`` is set, then ``syn/synth_timing.tcl``, which prints one summary line::

   SYNTH qs_regs cells 18268 wns_ps 930.6 tns_ps 0.0

Cells are the instances of the netlist, macros included, and WNS and TNS are setup figures at the slow corner (WC) in picoseconds. The run fails, and prints no summary, when synthesis fails, a figure cannot be read or the unit has no constrained path. ``synth_timing.rpt`` in the unit folder adds the worst endpoints, the worst hold slack at the fast corner (BC) and the worst recovery and removal slack of ``rst_n``, and ``synth_paths.rpt`` in the unit's reports the worst paths.

The sources are ``rtl/qs.f`` followed by ``syn/syn.f``, the synthesis-only sources, which is empty at present. A successful run leaves ``sources.sha256`` in the unit folder, a hash of the sources, the three ``syn`` files of the constraint and configuration, the parameters and the Yosys version.

Constraints
-----------

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Clock ``clk``
     - 2778 ps (360 MHz)
   * - Maximum input and output delay
     - 694.5 ps (a quarter of the period) on every port except ``clk`` and ``rst_n``
   * - Minimum input and output delay
     - 20 ps less the skew budget of 80 ps, on every port except ``clk`` and ``rst_n``
   * - Maximum input delay of ``rst_n``
     - 1131.5 ps, the synchronizer's clock-to-Q of 131.5 ps at WC and 1000 ps for the top-level reset tree
   * - Minimum input delay of ``rst_n``
     - -35.7 ps, the synchronizer's clock-to-Q of 44.3 ps at BC less the skew budget
   * - Reference of every port delay after clock tree synthesis
     - the clock pin of the unit's earliest register or macro at the corner being checked
   * - Skew budget between the trees of two units
     - 80 ps
   * - ``rst_n`` of ``qs_ddrc``
     - false path, because it is the asynchronous board reset into the synchronizer
   * - Corners
     - WC (SS libraries and ``fakeregfile_64x64``) and BC (FF libraries and ``fakeregfile_64x64``), setup, hold, recovery and removal at both

The constants are in ``syn/io_budget.tcl``. The quarter-period budget assumes registered unit outputs and a top-level clock tree balanced across the units. From clock tree synthesis on, ``syn/launch_reference.tcl`` re-issues the port delays against the earliest sink before each timing repair and in the final report, so that the minimum delays model a neighbouring register clocked up to the skew budget earlier (for an input) or later (for an output). The budget is above the largest skew measured at BC inside a unit, 72.6 ps between the macro and register clock pins of ``qs_host_port`` after global routing, against 30.9 ps on ``qs_ras``, the largest of a finished layout. A unit whose own skew exceeds it fails the layout report, because the budget would then not cover a neighbour built the same way.

The ``rst_n`` of a unit is the synchronized reset from the last flop of ``qs_reset_sync`` (``DFFASRHQNx1`` and an ``INVx3``, 131.5 ps at WC into 10 fF and 44.3 ps at BC into 1 fF). Every unit must leave reset on the same edge, because the phase counters of the scheduler's first stage and their copies rely on it, so recovery and removal are repaired and checked on each unit's reset tree. The top-level tree has not been laid out. Its 1000 ps are about twice an estimate of 500 ps for a repeated route across the 0.7 mm die that the controller's cells take at 40% utilization, and its shortest delay is zero. Every timing script turns the recovery and removal checks of OpenSTA on explicitly.

With the ideal clocks of synthesis timing, the minimum port delay is simply 20 ps less the skew budget, and ``rst_n`` reaches every pin at its input delay with no slew. Its recovery and removal slacks then measure the budget alone and are not judged, and neither is hold at BC, because the layout repairs both after clock tree synthesis.

The issue loop lies inside ``qs_issue_loop`` (the scheduler's second stage, the maintenance choice and ``qs_timing_engine``), whose ports to ``qs_scheduler`` are registered on both sides. Its summary is followed by a ``LOOP`` line with the start, end, arrival and slack of the worst path through the picks and the maintenance command handed to the timing engine (nets ``il_te_*``), and the loop budget is 2.5 ns of arrival. Synthesized alone, ``qs_timing_engine`` has the quarter-period input delay on its pick and maintenance inputs, which stands for stage two.

Results
-------

The specification's budgets are at most 100,000 cells for ``qs_scheduler`` and at most 40,000 cells for ``qs_timing_engine`` per subchannel, each synthesizing within 30 minutes with no negative slack at 2778 ps, and for ``qs_issue_loop`` synthesis within 30 minutes with no negative slack and the issue loop under 2.5 ns. ``qs_timing_engine`` and ``qs_issue_loop`` meet their budgets.

Every figure below comes from ``make synth UNIT=<unit>`` at full size, with WNS at WC. The last column names the sources where they differ from the tree. The layout sizes are under Layout.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - WNS (ps)
     - Worst path
     - Sources
   * - qs_host_port (``PORT_ID`` 0)
     - 25423
     - 18
     - 1389.3
     - not recorded
     - the tree
   * - qs_qos_admit
     - 24626
     - 0
     - 309.4
     - ``sc_qa_hold[1]`` to ``hp_qa_wr_ready[4]``, an input-to-output path
     - the tree
   * - qs_cmd_queue
     - 152972
     - 0
     - 725.0
     - not recorded
     - the tree, also in ``make synth UNIT=qs_ddrc``
   * - qs_scheduler
     - 175156
     - 0
     - 6.0, TNS 0.0
     - ``il_sch_issue[343]`` (the entry of the previous CAS, which masks its leaf) through the miss trees to ``sch_il_pre_win[16]``
     - the tree
   * - qs_timing_engine
     - 39782
     - 0
     - 714.5
     - ``il_te_maint[59]`` to ``te_all_idle``
     - the tree
   * - qs_issue_loop (flat)
     - 53511
     - 0
     - 901.1
     - ``sch_il_drain`` to ``te_all_idle``. The loop line reports 1794.6 ps of arrival from ``sch_il_cas_win[277]``.
     - the tree
   * - qs_refresh_rh
     - 86844
     - 5
     - 658.0
     - ``cfg[598]`` to the ACT block register (``rh_sch_act_block``)
     - the tree
   * - qs_init_power
     - 2920
     - 0
     - 1134.8
     - ``cfg[294]`` to the maintenance request register (``ip_sch_maint``)
     - the tree
   * - qs_ecc_dec
     - 33806
     - 0
     - 1647.6
     - not recorded
     - the tree
   * - qs_ecc_rd
     - 93497
     - 13
     - 1266.3
     - not recorded
     - the tree
   * - qs_ecc
     - 111319
     - 21
     - 1309.0
     - ``ras_sc_mark[6]`` to the read enable of a correction-buffer macro
     - the tree
   * - qs_read_return (``PORT_ID`` 0)
     - 44700
     - 16
     - 703.1
     - ``sc_rr_data[517]`` to ``ram_bypass_q``
     - the tree
   * - qs_phy_if
     - 65879
     - 10
     - 1376.9
     - ``dfi_rddata_valid[2]`` to the read accumulator register
     - the tree
   * - qs_ras
     - 74635
     - 0
     - 380.5
     - ``cfg[383]`` to a marking count register, through the registered decay tick
     - the tree
   * - qs_regs
     - 18268
     - 0
     - 930.6
     - ``rst_n`` to ``pready``, with the start-time checks outside the 20 worst endpoints (at least 1099.9 ps)
     - the tree

Later runs of the same ECC sources gave 111,572 cells for ``qs_ecc`` (in ``make synth UNIT=qs_ddrc``) and 93,399 for ``qs_ecc_rd``, with the same WNS, for a cause not looked into. The mapping alone can move a path by about 300 ps, as the worst path of ``qs_read_return`` had 1012.7 ps before its ``BANK_ENTRIES`` parameter, which leaves the logic unchanged.

``qs_scheduler`` meets its slack budget by 6.0 ps and misses its cell budget. ``make synth UNIT=qs_scheduler`` has run at full size on twelve versions of the unit since stage one was rebuilt, and the fewest cells were 118,223 (WNS -2203.2 ps), on the second. The last three versions wrote stage one in logarithmic depth: each leaf's level comes as a thermometer, a leaf matches the best level by its two digits, the index and payload leave through one select per level of the index tree, the PRE priority loops and the work and high-work gathers are balanced selects or reductions, each miss candidate looks up its bank before the choice among candidates, and the row of the CAS winner is selected after the flops from registered open rows. The first of them gave 175,767 cells and -66.5 ps (TNS -446.7 ps) and the second 176,567 cells and 0.2 ps, against 171,558 cells and -270.6 ps on the sources before them. The third, in which every balanced OR of stage one is one function of ``qs_sch_pkg`` and the registered CAS record has no row field, gave the figure of the table, 2050 cells fewer than the second. Of its worst path, 504 ps lie between the input (after its quarter-period input delay) and the tree, 200 ps of them in the buffers that spread the input bit, 1146 ps in the miss tree and 395 ps in the miss record and the choice of the PRE winner, so a margin of 28.0 ps will not survive placement. The cells lie mostly in the pick trees and in the rest of the unit (about 57,000, of which about 12,000 decode the banks of the 160 entries into 64 work bits), and the 100,000 budget needs an architectural change. The worst hold slack at BC before placement is -70.0 ps, which the layout repairs.

The tree differs from the third version in one function: the OR that gives only the root folds its bits in place instead of building the whole node array, because with the array seed 1 of the scheduler's unit test took 344 s of CPU time in Verilator, against 113 s before the shared function and 141 s with the root folded in place, on a machine that ran other jobs. ``make synth UNIT=qs_scheduler`` on the tree gives the same 174,517 cells and 28.0 ps. Yosys proves the picks of both forms equal to the picks before the shared function, as described below.

The picks of the tree were proved equal to the picks before the shared OR function, with the Yosys passes ``equiv_make``, ``equiv_simple`` and ``equiv_induct`` over two steps on the flattened modules, at small sizes: ``qs_sch_prio_pick`` with 8 leaves and 4 levels, 6 leaves and 2 levels (the crossing picks), and 12 leaves and 32 levels, ``qs_sch_group_pick`` with 16 leaves served over four bank groups and with 12 leaves over two, and the lowest-bank choice of the PRE winner at four banks. A prio pick with one AND changed into an OR fails the same proof with three unproven points. Handing each pick the key and letting it form the thermometer and the digits itself was proved equal in the same way, and was not taken, because synthesis keeps every tree as a module of its own, so the 12 trees would each repeat the recoding of the 96 leaves that the scheduler now forms once, and no synthesis has shown its slack.

The close set of every urgent refresh target, the soft close of an RFM and the forced-PRE order were measured with ``make synth UNIT=qs_issue_loop`` and ``make synth UNIT=qs_scheduler UNIT_PARAMS="READ_DEPTH 8 WRITE_DEPTH 8"``, and both were run on the same machine on the sources before them (commit 54056ad). ``qs_issue_loop`` went from 52,455 to 53,511 cells, its WNS from 898.6 to 901.1 ps and the arrival of its loop from 1803.1 to 1794.6 ps. The soft part of the close set reaches stage two only through a register of the maintenance choice, and the scheduler's row hold only through the registered wait of the PREab, so neither input is on the loop. ``qs_scheduler`` at the layout size went from 35,094 cells and 570.0 ps to 36,104 cells and 577.9 ps. At full size it gave 175,156 cells and 6.0 ps on the same worst path as before, against 174,517 cells and 28.0 ps in the earlier run of the table, which was not repeated on this machine, so ``qs_scheduler`` still meets its slack budget by a margin that will not survive placement.

The crossing of a soft-held opener (Design review, Review of the soft-held opener crossing) took ``qs_scheduler`` at the layout size to 37,623 cells and 561.2 ps, and at full size to 180,948 cells and -18.4 ps (TNS -43.5 ps), on the worst path from ``il_sch_issue`` through the miss tree to ``sch_il_pre_win``. The unit therefore misses its slack budget on the present sources, and the figures of the table above are those before that change.

Two mends of that path were synthesized at full size, and neither is in the tree. Taking the opener flag clear and the opener CAS test from a registered copy of the issue record's CAS, a cycle later, gave 181,386 cells and -20.4 ps (TNS -102.0 ps), with the worst path from ``il_sch_issue[349]``, the top bit of the CAS entry. Decoding each half of the CAS entry as an AND of two decoded quarters as well gave 181,341 cells and -31.4 ps (TNS -59.6 ps) from ``il_sch_issue[343]``, and 38,032 cells and 541.9 ps at the layout size. In both netlists each bit of the CAS entry still drives about 35 loads through a chain of three buffers and an inverter before the decode, mostly the compares of the issue record's entry with the held CAS record of each of the 16 bank groups. The loads of the opener terms are therefore not the whole cause, and the next mend must take those compares off the input bits. The scheduler unit test passed on seeds 1 to 3 with each mend.

``qs_issue_loop`` was synthesized again on the tree, after the row of ``sch_il_cas_win`` moved behind a four-way select after the scheduler's flops, and gave the figures of the table unchanged, because its input delay stands for that select. Bit 688 of the loop line is the ``is_rd`` bit of bank group 14. Timed with OpenSTA alone on the same netlist and constraints, without the flow's wire settings, the row bits reach only the command slot registers (``il_phy_slots``), with 908.4 ps of arrival and 1858.2 ps of slack, and the worst path from the bank bits of the record arrives at ``te_all_idle`` after 1810.7 ps.

Loop chains outside the scheduler
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every RTL file was read for loops that carry an OR, AND, compare or select from one element to the next over more than about 16 elements. Outside the scheduler, the issue loop and the timing engine, such chains lie in ``qs_cmd_queue`` (16 to 96 elements), ``qs_read_return`` (64 to 128), ``qs_host_port`` (64), ``qs_regs`` (63) and ``qs_ecc_rd`` (32). On the netlists of ``make synth UNIT=<unit>`` from the sources before the logarithmic-depth picks of stage one, every path through them has at least 1111 ps of slack, and none was rewritten. The exception is the busy-rank scan of ``qs_cmd_queue``, whose registers were not found by name and which the unit's WNS of 725.0 ps bounds. ``qs_host_port`` and ``qs_regs`` have changed since.

The paths within 500 ps of the clock, in ``qs_qos_admit`` and ``qs_ras``, hold no chain. ``qs_refresh_rh``, ``qs_init_power``, ``qs_phy_if`` and ``qs_ecc`` have no loop longer than 13 elements and were not timed.

Whole controller
----------------

``make synth UNIT=qs_ddrc BUILD=<build folder>`` synthesizes the controller bottom-up, so no single Yosys run holds the generic logic of the whole design. Every unit is synthesized once for each parameter set that the top level uses (``SC_ID`` of ``qs_init_power``, ``PORT_ID`` of ``qs_host_port`` and ``qs_read_return``), as a single unit would be. The top level (``qs_ddrc``, ``qs_subchannel``, the reset synchronizer and the glue) is synthesized flat with the twelve unit modules as black boxes, because Yosys keeps no hierarchy around a black box of unknown size. ``syn/link_netlists.py`` binds every black box to its unit netlist, renaming the modules inside so that netlists of one unit with different parameters can be read together, and OpenSTA (``syn/ddrc_timing.tcl``) times the result with the WC libraries::

   DATA qs_ddrc wns_ps <slack> tns_ps <total>
   RESET qs_ddrc pins <loads> recovery_ps <slack> removal_ps <slack>
   SYNTH qs_ddrc cells <cells> wns_ps <slack> tns_ps <total>

A unit netlist whose ``sources.sha256`` matches is reused, and ``syn/qs_ddrc/units.txt`` lists every unit netlist with its figures, run time and peak memory. ``SYNTH_JOBS`` sets how many unit runs go at once (1 by default), and every unit run is the same as with one job. The units start longest first, and the full-size ``qs_scheduler`` always runs with no other unit beside it. A failed unit is reported once every unit run has ended.

The synchronizer's last flop and its net get the reset launch and tree budget, as a unit's ``rst_n`` does, because the one unbuffered net before placement would give a delay that says nothing about the design. ``SYNTH`` covers every path, ``DATA`` excludes the paths from the synchronizer, and ``RESET`` gives the pins that the reset reaches and their worst recovery and removal slack, at WC only.

The tree budget is set on the arcs of the reset net by walking the driver's edges once. ``set_assigned_delay -net`` is not used there, because it searches every edge of the driver for each load in Tcl, so its time grows with the square of the loads. On generated netlists of the synchronizer and one reset net (not kept in the tree), the command took 4 s for 1000 loads, 18 s for 2000 and 92 s for 4000, which comes to about 7.5 hours for the 68,160 loads of the controller. The one-pass form gave the same summary lines on those netlists and the same path report at 4000 loads, and without either form the recovery slack grew by the 1000 ps of the tree. It fails the run when a load has no arc from the driver.

Results of the whole controller
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth UNIT=qs_ddrc SYNTH_JOBS=3`` ran on the sources of commit 4818e25 in an empty build folder, beside other jobs at a load average of 12 to 15 on 8 cores. Every unit netlist has a TNS of 0.0 ps. A unit's run time sums the flow's canonicalization, synthesis and database steps, and its peak memory is that of the largest.

.. list-table::
   :header-rows: 1

   * - Unit netlist
     - Cells
     - WNS (ps)
     - Run time (s)
     - Peak memory (MB)
   * - qs_scheduler
     - 175,156
     - 6.0
     - 683
     - 1095
   * - qs_cmd_queue
     - 152,972
     - 725.0
     - 1862
     - 1696
   * - qs_issue_loop
     - 53,511
     - 901.1
     - 1014
     - 951
   * - qs_ecc
     - 111,572
     - 1309.0
     - 611
     - 546
   * - qs_read_return (``PORT_ID`` 0)
     - 44,700
     - 703.1
     - 176
     - 392
   * - qs_read_return (``PORT_ID`` 1)
     - 45,536
     - 1018.1
     - 251
     - 394
   * - qs_read_return (``PORT_ID`` 2)
     - 45,536
     - 1018.1
     - 210
     - 393
   * - qs_read_return (``PORT_ID`` 3)
     - 45,517
     - 726.8
     - 194
     - 393
   * - qs_refresh_rh
     - 86,844
     - 658.0
     - 446
     - 531
   * - qs_ras
     - 74,635
     - 380.5
     - 192
     - 472
   * - qs_qos_admit
     - 22,946
     - 243.5
     - 135
     - 336
   * - qs_phy_if
     - 65,879
     - 1376.9
     - 191
     - 441
   * - qs_host_port (``PORT_ID`` 0)
     - 25,423
     - 1389.3
     - 63
     - 348
   * - qs_host_port (``PORT_ID`` 1)
     - 25,409
     - 1360.6
     - 76
     - 349
   * - qs_host_port (``PORT_ID`` 2)
     - 25,409
     - 1360.6
     - 80
     - 348
   * - qs_host_port (``PORT_ID`` 3)
     - 25,412
     - 1354.9
     - 75
     - 348
   * - qs_regs
     - 18,268
     - 930.6
     - 96
     - 326
   * - qs_init_power (``SC_ID`` 0)
     - 2920
     - 1134.8
     - 21
     - 290
   * - qs_init_power (``SC_ID`` 1)
     - 2920
     - 1134.8
     - 26
     - 290

.. list-table::
   :header-rows: 1

   * - Step
     - Result
     - Run time (s)
     - Peak memory (MB)
   * - the 19 unit netlists, three at a time
     - 1,050,565 cells in the distinct netlists
     - 6402
     - 1696 (``qs_cmd_queue``)
   * - top level with the units as black boxes
     - 9293 cells of glue
     - 22
     - 211
   * - OpenSTA on the linked netlists, WC
     - 1,705,767 cells, WNS 392.9 ps, TNS 0.0 ps
     - 206 for both timings
     - 5361
   * - the same without paths from the reset synchronizer
     - WNS 392.9 ps, TNS 0.0 ps
     - included above
     - 5361
   * - recovery and removal of the synchronized reset
     - 68,160 pins, recovery 1659.0 ps, removal 1.5 ps
     - included above
     - 5361

The run took 3175 s of wall time. The unit netlists took 2938 s of it, 864 s for ``qs_scheduler`` alone and 2074 s for the other 18, of which ``qs_cmd_queue`` ran for 1903 s. The cell count of the timing counts the six subchannel units twice.

The worst path, with 392.9 ps of slack in each subchannel, starts at the rank state of ``qs_init_power`` (``g_rank[1].u_rank/state_q[0]``), leaves the unit 444 ps after the clock, inside the port budget of 694.5 ps, and ends in the miss trees of ``qs_scheduler`` at ``sch_il_pre_win[51]``. Every recovery path arrives at 1131.5 ps, the launch and tree budget. As for a single unit, the removal slack with ideal clocks measures the budget alone and is not judged.

Not run: the hold check at BC on the whole design, and a flat synthesis. The one flat attempt, on earlier sources, was killed for memory in Yosys's generic passes after 1 h 38 min.

Layout
------

``make pnr BUILD=<build folder>`` takes each unit of ``PNR_UNITS`` through the stock flow to a routed layout, from the configuration and constraint file of synthesis, and ``make pnr PNR_UNITS=qs_regs`` lays out one unit. The subchannel goes unit by unit, because it is far past the 40,000 cells that one layout run can take.

The die is square. Its core utilization is 40% unless the unit has too many ports for its area, when ``syn/run_flow.sh`` lowers it until every port bit fits on the die edge at about eight pin slots per micron (``qs_init_power`` has 1179 input bits for about 350 um² of logic). ``CORE_UTILIZATION`` in the environment overrides the derived value.

Because hold buffers crowd the inputs of registers and macros on the larger units, ``syn/repair_limits.tcl`` lets repair insert them up to 60% of the instances (``QS_MAX_BUFFER_PERCENT``, 20% in the stock flow) and lets legalization move a cell up to 3000 sites and 600 rows (``QS_MAX_DISPLACEMENT``, 500 and 100), before clock tree synthesis and global routing. It also moves the port delays onto the earliest clock sink before each repair. Hold is repaired to a margin of 20 ps (``HOLD_SLACK_MARGIN``), because detailed routing lost up to 10 ps of hold on register-to-macro paths of ``qs_host_port`` that repair had left at about zero. ``repair_timing`` takes the worst slack over WC and BC and repairs both corners together.

``syn/pnr_report.tcl`` reads the final database with the flow's extracted parasitics, the router's violation report and the routing log, and prints three lines per unit::

   PNR qs_init_power cells 4153 area_um2 439.8 tns_wc_ps 0.0 tns_bc_ps 0.0 wns_wc_ps 904.1 wns_bc_ps 1447.5 hold_wc_ps 67.3 hold_bc_ps 14.8 drc 0 routed 1 pass
   RESET qs_init_power pins 256 recovery_wc_ps 1185.1 recovery_bc_ps 1447.5 removal_wc_ps 87.7 removal_bc_ps 20.1
   CLOCK qs_init_power bc_min_ps 54.1 bc_max_ps 64.5 wc_min_ps 98.5 wc_max_ps 114.0 bc_skew_ps 10.4 wc_skew_ps 15.5 budget_ps 80.0

Cells and area exclude tap, filler and decap cells and include macros. The slacks are taken with propagated clocks and include recovery and removal, which ``RESET`` gives apart. ``drc`` counts the violations of the router's final report, which must agree with the routing log. ``CLOCK`` gives the earliest and latest clock edge at a register or macro pin, and the skew between them, at each corner.

A unit passes when every net is routed, no violation remains, no slack at either corner is negative and the skew at each corner is within the budget. The script fails, and prints no line, when a report is missing or unreadable, a corner has no constrained path or clock latency, or the unit has no recovery check. ``pnr_paths.rpt`` in the unit's reports holds the worst paths and the clock latencies.

Layout sizes
~~~~~~~~~~~~

A unit past 40,000 cells is laid out at a reduced size, which ``UNIT_PARAMS`` passes to the flow's ``VERILOG_TOP_PARAMS`` and ``make pnr`` takes from ``PNR_PARAMS_<unit>`` in the Makefile. Only a parameter of the unit's own module can set it, because ``VERILOG_TOP_PARAMS`` reaches the top module of the run and nothing else. The top level uses every default.

- ``qs_cmd_queue`` goes with 8 read and 8 write entries (``READ_DEPTH`` and ``WRITE_DEPTH``, ``RQ_DEPTH`` and ``WQ_DEPTH`` by default).
- ``qs_scheduler`` goes with 8 read and 8 write entries (the same parameters) and keeps every bank and bank group. Its port entry numbers keep the full layout, with writes from ``RQ_DEPTH`` on. The registered open rows of the 64 banks do not shrink with the depth, so 12 entries of each kind came to 42,152 cells.
- ``qs_ras`` goes with ``RECORD_DEVS`` at 3 (10 by default), which keeps the marking records of devices 0 to 2 of each subchannel and rank, 12 of the 40, and ties the others off. ``SCRUB_ROW_W`` (``ROW_W`` by default) can narrow the scrub row address.
- ``qs_phy_if`` goes with 16 write bursts and 16 read tags in flight (``WR_DEPTH`` and ``TAG_DEPTH``, 64 by default) and ``DATA_DEVS`` at 5 (``NUM_DEV`` by default). Neither depth changes the 640-bit burst datapath, most of its area. ``DATA_DEVS`` therefore keeps the data of devices 0 to 4 and masks the others to zero, which synthesis removes. The ports and the write-burst RAM keep their full width.
- ``qs_read_return`` goes with 32 entries in each reorder-buffer bank (``BANK_ENTRIES``, ``ROB_DEPTH`` by default). Its macros stay the same, because a bank of 32 words still takes whole ``fakeregfile_64x64`` macros.
- ``qs_refresh_rh`` goes with ``HAMMER_BANKS`` at 16 (``NUM_BANKS`` by default), which keeps the hammer state of banks 0 to 15 (bank groups 0 to 3 of rank 0) and ties the other 48 off, so that they never ask for an RFM, block an ACT or add to a bill. The refresh credits, both RAMs and every port keep their full size.
- ``qs_issue_loop`` goes with ``BUILT_BG`` at 4 (``NUM_BG`` by default), which builds bank groups 0 to 3 of each rank. The other groups have no timing-engine state, and their banks count as closed and idle. ``qs_timing_engine`` takes the same parameter.

``qs_ecc`` (whose RS(80,64) code fixes the encoder and syndrome trees) and ``qs_ecc_rd`` have no such parameter. ``PNR_UNITS`` lists ``qs_ecc_dec`` instead, which fits whole.

Yosys proves with ``equiv_simple`` and ``equiv_induct`` that the parameters of ``qs_read_return``, ``qs_phy_if``, ``qs_scheduler`` and ``qs_issue_loop`` leave the logic at the default size as it was before them, with the macros as black boxes and the read data of the write-burst RAM of ``qs_phy_if`` as one input shared by both sides. For ``qs_issue_loop`` ``equiv_struct`` runs first and the induction covers one step, because over the flat module it ran out of memory at 3.9 GB. ``qs_refresh_rh`` was proved flattened, with its RAMs mapped to flops, on all 69,859 equivalence points. The proof of ``qs_scheduler`` was made on the sources of its time and cannot be repeated on the tree, because stage one has been rewritten since the parameters were added, so the scheduler's layout size has no such proof now. ``qs_ras`` and ``qs_cmd_queue`` have no such proof. The unit testbenches build only the default sizes, so no simulation runs a reduced size.

The layout sizes give the following figures with ``make synth UNIT=<unit> UNIT_PARAMS="<parameters>"``:

.. list-table::
   :header-rows: 1

   * - Unit
     - Parameters
     - Cells
     - Macros
     - WNS (ps)
     - Worst path
     - Sources
   * - qs_cmd_queue
     - ``READ_DEPTH 8 WRITE_DEPTH 8``
     - 17045
     - 0
     - 964.7
     - not recorded
     - the tree
   * - qs_scheduler
     - ``READ_DEPTH 8 WRITE_DEPTH 8``
     - 36104
     - 0
     - 577.9
     - ``te_cq_bank_open[11]`` to the PRE winner record of bank group 0 (``sch_il_pre_win[1]``)
     - the tree
   * - qs_ras
     - ``RECORD_DEVS 3``
     - 27799
     - 0
     - 1236.8
     - ``cfg[387]`` to a marking count register
     - the tree
   * - qs_phy_if
     - ``WR_DEPTH 16 TAG_DEPTH 16 DATA_DEVS 5``
     - 29883
     - 10
     - 1388.7
     - ``dfi_rddata_valid[2]`` to the read burst register
     - the tree
   * - qs_read_return
     - ``BANK_ENTRIES 32``
     - 29321
     - 16
     - 730.6
     - ``sc_rr_data[515]`` to ``ram_bypass_q``
     - the tree
   * - qs_refresh_rh
     - ``HAMMER_BANKS 16``
     - 40321
     - 5
     - 614.5
     - ``cfg[599]`` to the ACT block register (``rh_sch_act_block[0]``)
     - the tree
   * - qs_issue_loop
     - ``BUILT_BG 4``
     - 28542
     - 0
     - 1081.0
     - ``sch_il_cas_win[77]`` to ``te_all_idle``, with a loop arrival of 1638.2 ps
     - the tree

``qs_refresh_rh`` at ``HAMMER_BANKS 16`` comes to 40,321 cells, 321 past the size meant for one layout run. A smaller ``HAMMER_BANKS`` has not been synthesized.

Layout results
--------------

The figures come from ``make pnr PNR_UNITS=<unit>`` with ``NUM_CORES=4``, on a machine that ran other jobs at the same time, and the peak memory is that of the detailed router. The table holds the runs under the present constraint and checks, all on the sources in the tree.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um²)
     - WNS at WC and BC (ps)
     - Hold at WC and BC (ps)
     - Recovery at WC and BC (ps)
     - Removal at WC and BC (ps)
     - Router violations
     - Skew at WC and BC (ps)
     - Result
     - Run time and peak memory
   * - qs_init_power
     - 4153
     - 439.8
     - 904.1 and 1447.5
     - 67.3 and 14.8
     - 1185.1 and 1447.5
     - 87.7 and 20.1
     - 0
     - 15.5 and 10.4
     - pass
     - 13 min, 2.8 GB
   * - qs_timing_engine, after global routing
     - 52234
     - 6561.5
     - 481.2 and 1200.3
     - 88.5 and 19.5
     - 843.3 and 1200.3
     - 137.1 and 40.2
     - not reached
     - 35.8 and 28.5
     - not finished, stopped for memory in detailed routing
     - 67 min to the stop, 13.4 GB
   * - qs_issue_loop at ``BUILT_BG 4``, after global routing
     - 38521
     - 4523.9
     - 307.5 and 1163.9
     - 83.7 and 19.6
     - 777.4 and 1208.1
     - 88.9 and 31.7
     - not reached
     - 71.8 and 56.8
     - not finished, stopped for memory in detailed routing
     - 43 min to the stop, 13.3 GB
   * - qs_regs
     - 23009
     - 2790.3
     - 621.9 and 803.8
     - 82.8 and 11.5
     - 786.6 and 1252.8
     - 89.2 and 25.9
     - 0
     - 24.7 and 16.2
     - pass
     - 30 min for the last detailed route and the rest of the flow, 7.6 GB
   * - qs_ecc_dec
     - 33960
     - 4393.8
     - 1226.7 and 1514.3
     - 79.8 and 12.4
     - 1352.6 and 1514.3
     - 133.2 and 36.2
     - 0
     - 34.3 and 24.9
     - pass
     - 60 min from global routing, 10.1 GB
   * - qs_cmd_queue at ``READ_DEPTH 8`` and ``WRITE_DEPTH 8``
     - 18567
     - 2254.7
     - 541.0 and 979.9
     - 79.7 and 9.2
     - 1190.5 and 1423.7
     - 111.1 and 28.0
     - 0
     - 33.5 and 21.9
     - pass
     - 30 min, 9.3 GB
   * - qs_phy_if at ``WR_DEPTH 16``, ``TAG_DEPTH 16`` and ``DATA_DEVS 5``
     - 29883 before placement
     - not reached
     - not reached
     - not reached
     - not reached
     - not reached
     - not reached
     - not reached
     - fail, global routing ended with congestion
     - 56 min, 1.4 GB

The removal slack of ``qs_init_power`` at BC, 20.1 ps, is the hold repair margin. ``qs_issue_loop`` went at a core utilization of 14%, derived from its 5040 port bits. The figures of ``qs_timing_engine`` and ``qs_issue_loop`` are from the global-route database, because their detailed router passed 12 GB in its first iteration and was stopped above 13 GB, the most that one layout could take on the machine, with ``qs_timing_engine`` 70% through it at 5232 violations and ``qs_issue_loop`` 40% through it at 1934. Neither stop counts as an attempt, and both units must be laid out on a machine with more memory.

``qs_regs`` went with ``NUM_CORES=4`` on the sources of the tree. Its detailed route was stopped twice, once by the memory guard when a simulator build beside it left less than 1.5 GB of the machine free and once when the shell that had started it was restarted, and the flow was resumed each time from its global-route database, which does not count as an attempt. Its hold slack at BC, 11.5 ps, lies below the repair margin of 20 ps because detailed routing took some of it, and it is positive, so the unit passes. A layout of ``qs_ras`` at ``RECORD_DEVS 3`` with ``NUM_CORES=3`` reached the first optimization iteration of detailed routing (2948 violations at 70% of it, 9.9 GB) and was stopped after 102 minutes, when a simulator build beside it left less than 1.5 GB of the machine free. It does not count as an attempt.

``qs_ecc_dec`` and ``qs_phy_if`` went with ``NUM_CORES=3``. The detailed route of ``qs_ecc_dec`` was stopped once for memory, when simulator builds beside it left less than 1.5 GB of the machine free, and the flow was resumed from its global-route database, which does not count as an attempt. Its hold slack at BC, 12.4 ps, lies below the repair margin for the same reason as that of ``qs_regs``. ``qs_phy_if`` is a first attempt that failed: clock tree synthesis repaired hold at 4780 endpoints with 15,292 buffers, and global routing then ended with an overflow of 45 (at most 3 horizontal and 4 vertical) at a total usage of 19.6%, which the flow refuses. A lower core utilization or a smaller hold repair at its ports has not been tried.

``qs_ecc_dec`` and ``qs_init_power`` have not changed since their layouts.

``qs_cmd_queue`` went with ``NUM_CORES=4`` at a core utilization of 16%, derived from its 3524 port bits. Its hold slack at BC, 9.2 ps, lies below the repair margin for the same reason as that of ``qs_regs``, and its removal slack at BC is 28.0 ps. A layout of ``qs_read_return`` at ``BANK_ENTRIES 32`` with ``NUM_CORES=4`` left 14,215 violations after the initial detailed route and was stopped in the first optimization iteration at a peak of 14.2 GB, so that simulator builds could run. It does not count as an attempt.

Not run: a layout under these checks of ``qs_qos_admit``, ``qs_host_port``, ``qs_read_return`` (stopped, above), ``qs_ras`` (stopped, above), ``qs_scheduler`` and ``qs_refresh_rh``.

Layouts under earlier constraints
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The units below have no layout under the present checks. Their last layouts are kept here and are not judged by the present checks. "Earlier checks" means the present port delays with ``rst_n`` as a false path, setup judged at WC only and hold and skew at BC only. "70 ps" means a fixed minimum input delay of 70 ps, 20 ps plus an assumed launching clock insertion of 50 ps, with setup judged at WC and hold at BC. No run left a router violation.

.. list-table::
   :header-rows: 1

   * - Unit
     - Constraint and sources
     - Cells
     - Area (um²)
     - WNS at WC (ps)
     - Hold at BC (ps)
     - Result
     - Run time and peak memory
   * - qs_host_port
     - earlier checks without the hold repair margin, sources before the request FIFOs were deepened to eight entries
     - 31400
     - 7973.9
     - 1052.5
     - -9.9
     - fail (hold), skew 56.1 ps at BC
     - 75 min, 11.6 GB
   * - qs_ecc_dec
     - earlier checks
     - 33953
     - 4393.3
     - 1214.0
     - 12.1
     - pass, skew 24.6 ps at BC
     - 28 min of detailed routing after a resume, 11.2 GB
   * - qs_regs
     - 70 ps, sources before tRTRS above 8 nCK was refused at start
     - 20903
     - 2589.7
     - 1115.6
     - 25.3
     - pass
     - 48 min, 7.0 GB
   * - qs_qos_admit
     - 70 ps, sources before the share buckets were billed in bursts
     - 27696
     - 3274.5
     - 69.3
     - 24.1
     - pass
     - 61 min, 8.3 GB
   * - qs_cmd_queue at ``READ_DEPTH 8 WRITE_DEPTH 8``
     - 70 ps
     - 18070
     - 2216.5
     - 596.8
     - 34.2
     - pass
     - 35 min, 9.3 GB
   * - qs_ras at ``RECORD_DEVS 3``
     - 70 ps
     - 31431
     - 4536.2
     - 934.7
     - 35.3
     - pass
     - 35 min, 10.0 GB

``qs_cmd_queue`` went at a core utilization of 16%, derived from its 3524 port bits. The 69.3 ps of setup slack of ``qs_qos_admit``, far below the 243.5 ps of its synthesis, make its path from ``hp_qa_rd_req`` to ``hp_qa_rd_ready`` the one to watch. The resume of ``qs_ecc_dec`` after the kernel stopped its detailed route for memory does not count as an attempt.

``qs_host_port`` misses its layout (``make pnr PNR_UNITS=qs_host_port``). Its best figure is the hold slack of -9.9 ps at BC after detailed routing, in its one attempt under the earlier checks. Two attempts with the 70 ps figure and one with 20 ps failed in clock tree synthesis, and runs with minimum input delays of 270 ps and 180 ps were stopped for memory in detailed routing and do not count. The cause is hold at the write-buffer macros, where routing lost up to 10 ps on register paths to the address and data pins (the worst at ``raddr_in[4]``) and the earlier attempts reached the stock limits on hold buffers and legalization, since raised.

``qs_read_return`` at ``BANK_ENTRIES 32`` has no layout result. Its run with the 70 ps figure (19,732 hold buffers) was stopped in detailed routing to free the machine, 32 minutes in, with 6434 violations after the second iteration and 15.4 GB resident. It does not count as an attempt and must be repeated alone on a machine with at least 17 GB free. ``qs_scheduler``, ``qs_refresh_rh`` and ``qs_phy_if`` have no layout result at all.

Gate-level checks
-----------------

``make gate BUILD=<build folder>`` simulates synthesized netlists in Icarus Verilog, with every flop starting unknown. ``scripts/gen_cell_models.py`` builds every standard-cell model from the ``function``, ``ff``, ``latch`` and ``statetable`` groups of the flow's WC Liberty files, and checks every factored function against its truth table. Unknown values spread by the Verilog operators, and every net keeps its name. Each output of a combinational cell becomes an instance of a UDP, whose table is the cell's expression evaluated on 0, 1 and x with the Verilog operators. A sequential cell stays an instance of a small module that holds its ``ff``, ``latch`` or ``statetable`` group as an always block on the module's own ports. Both forms keep the memory and compile time of Icarus about linear in the cells. An expression written into the netlist takes a gate and a net for every operator, and Icarus finds every signal that an always block reads by a linear search of the block's scope, which made a flop written into a large flat module such as ``qs_issue_loop`` cost time in proportion to the module.

``scripts/gate_sim.sh`` runs ``iverilog`` with ``-B`` on a folder of links to the Icarus base folder, whose ``vvp.conf`` lists ``cprop`` but not ``nodangle``. The ``nodangle`` functor removes unused nets and merges equal events, and its time grows with the square of the flops on one clock or reset net. ``GATE_CELLS=modules`` reads the netlists with ``dv/gate/asap7_cells.v`` instead, one module per cell from the same script::

   scripts/gen_cell_models.py dv/gate/asap7_cells.v <WC Liberty files without fakeregfile_64x64.lib>

``dv/gate/fakeregfile_64x64.v`` models the register-file macro from its Liberty pin list, like ``qs_ram_1r1w`` returning the old word when one address is read and written in one cycle, and an unknown enable or address makes every word it could reach unknown.

The unit netlists are synthesized when they are missing. The controller checks take the linked netlists of an earlier ``make synth UNIT=qs_ddrc`` in the same build folder and fail without them. ``GATE_BENCHES`` selects the controller checks (``reset smoke`` by default). A check fails when its simulation fails to compile, outgrows ``GATE_MEM_GB`` (10 GB by default) or runs past ``GATE_TIMEOUT`` (5400 s by default), and with ``GATE_RESERVE_GB`` set each controller compile and run waits until ``GATE_MEM_GB`` plus that much memory is free.

.. list-table::
   :header-rows: 1

   * - Testbench
     - Netlist
     - Check
   * - ``tb_gate_enc``
     - ``qs_ecc_enc``
     - the check bits of every codeword in ``dv/tests/cases/ecc_codewords.txt`` match galois
   * - ``tb_gate_init_power``
     - ``qs_init_power``
     - every output is known from the second cycle of a 16-cycle reset through 400 cycles after it, with a zero configuration and ``start`` set, and in reset ``dfi_reset_n`` is low and no maintenance command is offered
   * - ``tb_gate_reset``
     - ``qs_ddrc``
     - every AXI ready and valid, ``pready``, ``pslverr``, ``irq``, the valid bit of every DFI command slot, ``dfi_wrdata_en``, ``dfi_reset_n`` and ``dfi_init_start`` are known from the second cycle of a 16-cycle reset through 400 cycles after it, and in reset all of them but ``pslverr`` and ``dfi_init_start`` are low
   * - ``tb_gate_smoke``
     - ``qs_ddrc``
     - after a 16-cycle reset the registers are programmed (performance timing set, two ranks of 16 Gb, ECC in correct mode, the MR table of the top-level testbench) and START is set, and STATUS.INIT_DONE must follow within 30,000 cycles. Each port writes one full line, on both subchannels, and reads it back once the four lines have reached the DRAM model, where exactly four RDs must reach a written line. B and R must be OKAY, and R must return the written data with RLAST, no poison and the request's ID. The DRAM model checks that the write data of every WR starts at the phase given by CWL and PHY_WRLAT and returns read data at CL plus PHY_RDLAT. The testbench prints exactly one verdict.

Gate-level results
------------------

``make gate BUILD=<build folder> GATE_MEM_GB=7`` with UDPs and cell modules, on the sources of commit 4818e25 and the linked netlists of the ``make synth UNIT=qs_ddrc`` under Results of the whole controller, in the same build folder, gives:

.. list-table::
   :header-rows: 1

   * - Testbench
     - Netlist
     - Result
   * - ``tb_gate_enc``
     - ``qs_ecc_enc``, 13,873 cells
     - pass, 256 codewords match galois. A vector file with one check bit changed fails with 1 of 256 codewords different, so the comparison is live.
   * - ``tb_gate_init_power``
     - ``qs_init_power``, 2920 cells
     - pass, every output known for the 413 sampled cycles, 16 of them in reset
   * - ``tb_gate_reset``
     - ``qs_ddrc``, 1,059,661 cell instances
     - pass, every control output known for the 413 sampled cycles, 16 of them in reset. Compile 96 s and 6.0 GB, run 168 s and 2.6 GB
   * - ``tb_gate_smoke``
     - the same
     - pass, INIT_DONE 817 cycles after START, the four lines in the DRAM models by cycle 994, every read-back correct, over in 1088 cycles. Compile 82 s and 6.0 GB, run 320 s and 2.6 GB

The flattened netlist (101 MB of Verilog) writes each module once, so its 1,059,661 cell instances count the six subchannel units once and leave out the macros. Each controller check waited until 9 GB were free (``GATE_RESERVE_GB=2``) and ran beside other jobs, and both compiles peaked at 6.0 GB against the limit of 7 GB. Not run: a simulation with timing annotation.

The one attempt with the cells inline, on netlists of the sources before the registered hit cap of ``qs_scheduler``, failed (``GATE_BENCHES=reset GATE_MEM_GB=10``). The 972,310 cell instances of the unit netlists became 1,546,025 cells, because the subchannel units are instantiated twice. The compile peaked at 5.93 GB within three minutes, spent more than nine further minutes of CPU time in ``nodangle`` and was stopped after 12.5 minutes. The trials below found that cause and a second one, and they are the reason for the UDPs, the cell modules and the dropped functor.

With the cells written inline, the two unit checks, and the changed vector file, gave the same results with the PDK's RVT Verilog models and with ``dv/gate/asap7_cells.v``. A testbench not kept in the tree compared the inline cells with the PDK's models in Icarus, every combination of known inputs and, for a sequential cell, 4000 single-input changes, and found them equal except that a PDK flop stays unknown through a clock that rises from unknown.

The UDPs and cell modules were compared with the inline cells on two netlists, by the settled value of every net at every time step of a VCD dump. On ``qs_init_power`` under ``tb_gate_init_power`` the 1250 nets of the netlist agree at all 834 time steps. On ``qs_read_return`` (``PORT_ID`` 0), driven with random inputs for 300 cycles after a 5-cycle reset, the 45,382 nets that both forms have agree at all 601 time steps, against the inline cells compiled with both functors. The state variables inside the cell modules have no inline counterpart and were compared only through the cell outputs.

The compile of ``qs_read_return`` alone (44,684 cells) shows where the time went. The machine ran other jobs at a load average of about 24 on 8 cores, so the CPU time of ``iverilog`` is given, with its peak resident memory.

.. list-table::
   :header-rows: 1

   * - Cells
     - Functors
     - CPU time (s)
     - Peak memory (MB)
   * - inline
     - ``cprop`` and ``nodangle``
     - 113.7
     - 246
   * - inline
     - ``cprop``
     - 89.0
     - 281
   * - sequential cells as modules, the rest inline
     - ``cprop`` and ``nodangle``
     - 47.1
     - 262
   * - sequential cells as modules, the rest inline
     - ``cprop``
     - 2.8
     - 297
   * - UDPs and cell modules
     - ``cprop``
     - 2.4
     - 216

Ten unit netlists read together (the four of ``qs_host_port`` and of ``qs_read_return``, ``qs_issue_loop`` and ``qs_refresh_rh``, 394,970 cells) compiled with UDPs and cell modules in 20.3 s of CPU time and 1.72 GB, against 28.5 s and 2.48 GB with the combinational cells inline, and loaded in ``vvp`` in 16.1 s and 794 MB.

Both controller testbenches fail, as they must, against a module with the ports of ``qs_ddrc`` and nothing inside. ``tb_gate_smoke`` passes on the RTL in Verilator 5.052 (``verilator --binary --timing``, built in 181 s and 0.65 GB, run in 0.3 s), with INIT_DONE 817 cycles after START, the four lines in the DRAM models by cycle 994 and the test over after 1088 cycles. Each of its nine checks was made to fail in turn in a copy of the testbench, and each run printed its FAIL line and no PASS line.

The smoke test has not run on the RTL in Icarus 13, which cannot compile it. Icarus rejects the packed-array parameters of ``qs_ecc_tables_pkg`` and 11 ``inside`` expressions, and it reports 23 syntax errors in ``qs_cmd_queue``, ``qs_scheduler``, ``qs_ras``, ``qs_ras_dev`` and ``qs_issue_loop``.
