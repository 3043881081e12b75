Synthesis
=========

Each unit is synthesized on its own with the stock OpenROAD flow for ASAP7, from one configuration (``syn/config.mk``) and one constraint file (``syn/constraint.sdc``). Yosys reads the sources through the slang frontend with ``QS_ASAP7_MACROS`` defined, so every ``qs_ram_1r1w`` instance becomes a tile of ``fakeregfile_64x64`` macros. Synthesis is hierarchical for every unit but ``qs_issue_loop``, which ``syn/run_flow.sh`` synthesizes flat with the ``il_te_*`` nets kept, because a net from stage two to all 64 banks of the timing engine could not be buffered across module boundaries. Yosys's own ABC pass is skipped (``SYNTH_ARGS = -noabc``) and ``ADDER_MAP_FILE`` is empty, so the logic is mapped by the flow's ABC speed script. The netlist is then timed by OpenSTA before placement, with ideal clocks and no wire parasitics.

Running
-------

A unit is synthesized with::

   make synth UNIT=qs_scheduler BUILD=<build folder>

The flow writes its results, logs and reports below ``<build folder>/syn/<unit>`` (``build-syn`` in the repository is ignored by git). A unit synthesized with parameters, such as ``UNIT_PARAMS="PORT_ID 1"``, gets a folder of its own (``qs_host_port__PORT_ID_1``). ``syn/run_flow.sh`` runs the flow's ``synth`` target with ``NUM_CORES=4`` unless ``NUM_CORES`` is set, and then ``syn/synth_timing.tcl`` through the flow's ``run`` target. The script prints one summary line per unit::

   SYNTH qs_regs cells 14991 wns_ps 1240.2 tns_ps 0.0

The cell count is the number of instances in the synthesized netlist, macros included. WNS and TNS are setup figures at the slow corner (WC) in picoseconds. The run fails, and prints no summary, when synthesis fails, when a figure cannot be read, or when the unit has no constrained path. ``synth_timing.rpt`` in the unit folder also contains the three worst endpoints, the worst hold slack at the fast corner (BC) and, for a unit with ``rst_n``, a ``reset`` line with the worst recovery slack at WC and the worst removal slack at BC (see Constraints), and ``reports/asap7/<unit>/base/synth_paths.rpt`` contains the 20 worst endpoints and the five worst paths in full.

The sources are ``rtl/qs.f`` followed by ``syn/syn.f``, the list of synthesis-only sources, which is empty at present. A file listed in both is read once. After a successful run the unit folder holds ``sources.sha256``, a hash of every source, ``syn/config.mk``, ``syn/constraint.sdc``, ``syn/io_budget.tcl``, the parameters and the Yosys version, which the whole-controller run compares before it reuses the netlist.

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

The quarter-period budget assumes that unit outputs are registered. The top-level clock tree is balanced across the units, so the register in a neighbouring unit that drives an input is clocked at about the same time as the capturing unit's own registers, and the same holds for the register that captures an output. Before clock tree synthesis the clock is ideal and the port delays are taken from the clock edge. From clock tree synthesis on, ``syn/launch_reference.tcl`` re-issues every port delay relative to the clock pin of the unit's earliest sink, before each timing repair and again in the final report, so that OpenSTA takes that pin's insertion at each corner as the launch of an input and the capture of an output. The minimum delays then model a neighbouring register clocked up to the skew budget earlier (for an input) or later (for an output) than the earliest sink. The constants are in ``syn/io_budget.tcl``, which the constraint file and the layout scripts read.

The ``rst_n`` of a unit is the synchronized reset. It is released on a clock edge by the last flop of ``qs_reset_sync`` in ``qs_ddrc`` and clears every flop of the unit through its asynchronous reset or set pin, and every unit must leave reset on the same edge (the phase counters of the scheduler's first stage and their copies rely on it). The port therefore carries its own input delays, re-issued against the earliest sink like the others, so that recovery and removal are repaired and checked on the unit's reset tree. The launch is that flop (``DFFASRHQNx1``) and its output inverter (``INVx3``), 131.5 ps at WC into 10 fF and 44.3 ps at BC into 1 fF, read with OpenSTA from the Liberty files of the flow. The top-level tree from the synchronizer to the unit pins has not been laid out. It is budgeted at 1000 ps, about twice an estimate of 500 ps for a repeated route across a die of about 0.7 mm, which is the size of the controller's cells at 40% utilization, with the flow's signal wire resistance and capacitance and a fanout to the units. Its shortest delay is taken as zero. The ASAP7 flops with an asynchronous reset (``DFFASRHQNx1``) have recovery and removal arcs on ``RESETN`` and ``SETN`` in both the SS and the FF libraries, and OpenSTA checks them in its ``asynchronous`` path group. These checks are on by default in the OpenSTA and OpenROAD of the flow, and every timing script of the project turns them on explicitly.

Before placement the port has no driving cell and no wire, so the reset reaches every pin at its input delay with no slew. Synthesis timing keeps ``rst_n`` constrained, so that a path from it through logic is timed, and its recovery and removal slacks then measure the budget alone. They are reported apart from the summary and are not judged there, because the unit's reset tree is built from placement on and is repaired and judged in the layout.

The skew budget stands for the difference between the insertion of two units at one corner, which the balanced top-level tree keeps small. It is 80 ps, which is above 30 ps and above the largest skew measured at BC inside the tree of a unit (72.6 ps on ``qs_host_port``, between its macro and register clock pins, from the global-route database of an earlier attempt, against 30.9 ps on ``qs_ras``, the largest of a finished layout). The layout report fails a unit whose own skew exceeds the budget at either corner, because the budget would then not cover a neighbour built the same way. Synthesis timing uses ideal clocks, where the minimum delay is simply 20 ps less the budget. The issue loop is the exception. It lies inside ``qs_issue_loop``, which holds the scheduler's second stage, the maintenance choice and ``qs_timing_engine``, so the loop is timed by synthesizing that module (``make synth UNIT=qs_issue_loop``). Its ports to ``qs_scheduler`` are registered on both sides. For ``qs_issue_loop`` the summary is followed by a ``LOOP`` line, the worst path through the picks and the maintenance command handed to the timing engine (nets ``il_te_*``), with its start, end, arrival and slack. The loop budget is 2.5 ns of arrival. When ``qs_timing_engine`` is synthesized alone, its pick and maintenance inputs carry the quarter-period input delay, which stands for stage two, and its outputs are registered.

Results
-------

Every figure below was measured with ``make synth UNIT=<unit>`` on the sources of the unit at the time. Cells include the ``fakeregfile_64x64`` macros, whose count is given separately. WNS and TNS are setup figures at the WC corner before placement. The specification's budgets are at most 100,000 cells for ``qs_scheduler`` and at most 40,000 cells for ``qs_timing_engine`` per subchannel, each synthesizing within 30 minutes with no negative slack at 2778 ps, and for ``qs_issue_loop`` synthesis within 30 minutes with no negative slack and the issue loop under 2.5 ns.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - WNS (ps)
     - TNS (ps)
     - Worst path
   * - qs_host_port
     - 25423
     - 18
     - 1389.3
     - 0.0
     - not recorded for this run
   * - qs_qos_admit
     - 22786
     - 0
     - 243.5
     - 0.0
     - ``hp_qa_rd_req[177]`` to ``hp_qa_rd_ready[0]``, an input-to-output path
   * - qs_cmd_queue
     - 152966
     - 0
     - 660.5
     - 0.0
     - ``sch_cq_cas[0]`` to ``cq_phy_rd_tag[10]``, an input-to-output path
   * - qs_scheduler
     - 171863
     - 0
     - -283.4
     - not recorded for this run
     - ``il_sch_issue`` (the bank of the previous CAS) through the CAS trees to ``sch_il_cas_win``
   * - qs_timing_engine
     - 39782
     - 0
     - 714.5
     - 0.0
     - ``il_te_maint[59]`` to ``te_all_idle``
   * - qs_issue_loop (flat)
     - 52455
     - 0
     - 898.6
     - 0.0
     - ``sch_il_drain`` to ``te_all_idle``. The loop line reports 1803.1 ps of arrival through the ``il_te_*`` nets, from ``sch_il_cas_win[688]`` to the same register.
   * - qs_refresh_rh
     - 59714
     - 5
     - 577.7
     - 0.0
     - ``cfg[598]`` to the ACT block register (``rh_sch_act_block``)
   * - qs_init_power
     - 2920
     - 0
     - 1134.8
     - 0.0
     - ``cfg[294]`` to the maintenance request register (``ip_sch_maint``)
   * - qs_ecc_dec
     - 33806
     - 0
     - 1647.6
     - 0.0
     - not recorded
   * - qs_ecc_rd
     - 93497
     - 13
     - 1266.3
     - 0.0
     - not recorded
   * - qs_ecc
     - 111319
     - 21
     - 1309.0
     - 0.0
     - ``ras_sc_mark[6]`` to the read enable of a correction-buffer macro
   * - qs_read_return
     - 44700
     - 16
     - 703.1
     - 0.0
     - ``sc_rr_data[517]`` to ``ram_bypass_q``
   * - qs_phy_if
     - 65879
     - 10
     - 1376.9
     - 0.0
     - ``dfi_rddata_valid[2]`` to the read accumulator register
   * - qs_ras
     - 74635
     - 0
     - 380.5
     - 0.0
     - ``cfg[383]`` to a marking count register, with the decay tick registered (141.1 ps before)
   * - qs_regs
     - 17503
     - 0
     - 1339.5
     - 0.0
     - not recorded for this run

The size parameters of ``qs_read_return``, ``qs_phy_if``, ``qs_scheduler`` and ``qs_issue_loop`` leave their logic at the default sizes unchanged, which Yosys's ``equiv_simple`` and ``equiv_induct`` prove against the sources before the parameters, with the macros as black boxes. For ``qs_issue_loop`` the proof runs ``equiv_struct`` first and then ``equiv_induct`` over one step on what ``equiv_simple`` leaves unproven, because the induction over the whole flat module ran out of memory at 3.9 GB. The netlists of three of them differ all the same. The earlier sources gave 44,733 cells and 1012.7 ps on the same path for ``qs_read_return``, so the slack of that path varies by about 300 ps with the mapping alone, and 132,057 cells, -2415.3 ps and a TNS of -3,188,880.6 ps for ``qs_scheduler``. ``qs_phy_if`` gave the same figures as before with the two depths. The same proof holds at the default of its ``DATA_DEVS`` parameter, with the read data of the write-burst RAM cut to one input that both sides share. That parameter changed the netlist at the default all the same. The sources before it gave 65,594 cells and 1357.0 ps, from ``dfi_rddata_valid[1]`` to the read tag count register. The sources of ``qs_issue_loop`` before its ``BUILT_BG`` gave 52,676 cells, 906.0 ps and a loop arrival of 1808.3 ps. The timing-engine and scheduler unit tests pass at the default. ``qs_timing_engine``, which takes the same parameter, gives the figures of the table at its default.

The whole-controller run (see Whole controller) synthesized the units again on the sources in the tree. Its figures match the table except for ``qs_host_port`` (21,817 cells and 1250.4 ps at ``PORT_ID`` 0) and ``qs_ecc`` (111,572 cells). The cause of these differences has not been looked into. ``qs_scheduler`` has changed since that run, so its row comes from its own synthesis.

``qs_timing_engine`` meets its cell and slack budgets. Its worst path starts at the maintenance command input, whose quarter-period input delay stands for stage two. ``qs_issue_loop``, synthesized flat, meets its slack budget and the 2.5 ns loop budget. Both figures come from the sources in the tree. ``qs_scheduler`` misses both its budgets after two attempts. The first attempt on the rebuilt stage one gave 162,216 cells and -2677.2 ps and the second 118,223 cells and -2203.2 ps. The fixes found by the first top-level runs (the ready bit of the cycle after a CAS to a bank group) and the closing of idle banks under HOLD then added flops and a per-bank OR over every queue entry, which gave 132,007 cells and -2368.7 ps (TNS -3,134,404.3 ps), with the critical path from the drain flop through the direction multiplexer of the batch view. The hit cap registered in the unit and a copy of the direction flop per leaf and view give the figures above. The worst paths now start at the queue summary input (and at ``il_sch_issue``) and run through the leaf selection and the 96-leaf pick trees, so the unit still misses both budgets. Those figures came from picks that found the best key one bit at a time and the highest index through chains of ORs (-547.6 ps, 132,613 cells, TNS -389,420.1 ps).

The picks have since been rebuilt in logarithmic depth (see the design description). Three synthesis runs of ``make synth UNIT=qs_scheduler`` at full size followed, each on the sources of its time:

.. list-table::
   :header-rows: 1

   * - Stage one
     - Cells
     - WNS (ps)
     - TNS (ps)
     - Worst path
   * - tournament of key and index, payload through the node choices
     - 179,671
     - -572.0
     - -388,540.1
     - ``il_sch_issue[151]`` through the leaf mask and a miss tree (1.47 ns in the tree) to ``sch_il_pre_win``
   * - levels found at once, leaf level compared with the best, phase copies, registered rotation
     - 154,675
     - -410.8
     - -338,415.3
     - ``il_sch_issue[158]`` through the leaf mask, the crossing miss pick and its 64-bank lookup to ``sch_il_pre_win``
   * - as above with the best level reached by a suffix OR, the previous CAS entry decoded in halves and the crossing lookup within each group
     - 164,332
     - -267.1
     - -40,884.6
     - ``il_sch_issue[152]`` through the leaf mask and a miss tree to ``sch_il_pre_win``

The row hold after each ACT and the hit cap counted with the CASes in flight then gave 171,863 cells and -283.4 ps, with the worst path from the bank of the previous CAS through the CAS trees to ``sch_il_cas_win``, and the reduced size was not synthesized again with them. The unit still misses both budgets. Of the worst path of the version before them, 505 ps lie between the input (after its 694.5 ps of input delay) and the tree, where the entry of the previous CAS masks its leaf, 1349 ps in the miss tree, and 485 ps in the miss record and the choice of the PRE winner. Inside the tree, the leaf's group, bank condition and mask take 171 ps, the level ORs, the search and the grant 888 ps, and the payload OR over the 96 leaves 290 ps, mapped as an AO222 followed by a chain of four OR4 cells. The path from ``cas_phase_q`` that failed in the whole-controller run is gone, because no phase flop reaches the leaves or the records any more. At the reduced size (``UNIT_PARAMS="READ_DEPTH 12 WRITE_DEPTH 12"``) that version gave 37,700 cells and 256.2 ps (the row below), against 34,277 cells and 154.5 ps before the rebuild.

The worst path of ``qs_cmd_queue`` runs from an input port to an output port without a register, so it uses the input and the output budget in one cycle. ``qs_regs`` had such a path from ``paddr`` to ``prdata`` (715.3 ps of slack), through the decode of a transfer whose setup phase fell in reset. Its response registers now load in every setup phase, in reset as well, and the figure above is measured after that change. ``qs_cmd_queue``, ``qs_scheduler``, ``qs_issue_loop``, ``qs_refresh_rh``, ``qs_ecc_rd``, ``qs_ecc``, ``qs_read_return``, ``qs_phy_if`` and ``qs_ras`` are past the 40,000 cells that one layout run can take.

With the earlier minimum input delay of 20 ps, the hold check at BC before placement failed by about 30 ps on ``qs_host_port``, ``qs_read_return``, ``qs_phy_if`` and ``qs_refresh_rh``, and by 2 ps on ``qs_ecc``. In each case a port drives a macro pin through little or no logic. These units have not been synthesized again with the 270 ps minimum input delay, and hold before placement matters little, because hold is repaired after clock tree synthesis.

Loop chains outside the scheduler
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every RTL file was read for loops whose body carries an OR, AND, compare or select from one element to the next over more than about 16 elements, and each such chain outside the scheduler, the issue loop and the timing engine was timed on its unit's netlist with OpenSTA (``make synth UNIT=<unit>`` on the sources before the logarithmic-depth pick, then register-to-register paths through the chain). None lies on a path within 500 ps of the clock, so none was rewritten. The flow maps these loops with its ABC speed script, which restructures a chain of ORs and selects, and the 64-entry free search of ``qs_cmd_queue``, for example, comes out as about eight logic levels plus buffers.

.. list-table::
   :header-rows: 1

   * - Unit
     - Chain
     - Arrival and slack of the worst path through it (ps)
   * - qs_cmd_queue
     - lowest free merge-buffer slot, 16
     - 447 and 1636 to ``cq_phy_rd_tag``, 1006 and 1760 to ``wr_cas_ok_q``
   * - qs_cmd_queue
     - youngest matching write (index, full line, source, slot), OR over 64
     - 652 to 695, slack at least 2064
   * - qs_cmd_queue
     - lowest free read entry, 96, and lowest free write entry, 64
     - 943 to 989 (slack at least 1770) and 661 to 854 (at least 1887)
   * - qs_cmd_queue
     - writes that a read waits on or depends on, 96 reads into 64 flags
     - 584 to 589, slack at least 2155
   * - qs_cmd_queue
     - a read that still names a released slot, OR over 96, and the next forward request, lowest of 96
     - 634 (slack 2108) and 948 to 958 (at least 1809)
   * - qs_cmd_queue
     - busy ranks over 96 reads and 64 writes
     - its registers were not found by name in the netlist; bounded by the unit's WNS of 725.0
   * - qs_read_return
     - grant to index, 128; lowest free slot per bank, 64; link to the previous line of one ID, 128
     - slack at least 1111, 1416 and 1798
   * - qs_host_port
     - lowest free write-buffer slot, 64
     - slack at least 1696
   * - qs_regs
     - APB read select and register hit flags, 63
     - 447 and 2312 from ``store_q``, 1329 and 1430 from ``paddr``
   * - qs_ecc_rd
     - lowest free correction-buffer slot, 32
     - 846 and 1912

The units with a path within 500 ps of the clock are ``qs_qos_admit`` (243.5 ps, about 25 cells of admission checks from ``hp_qa_rd_req`` to ``hp_qa_rd_ready``, with loops of at most ten elements) and ``qs_ras`` (380.5 ps, from ``cfg`` through the decay tick of the marking records into one gate that drives 196 loads before placement). Neither is a chain. The figures of this search were ``SYNTH qs_cmd_queue cells 152972 wns_ps 725.0``, ``SYNTH qs_ras cells 74635 wns_ps 380.5``, ``SYNTH qs_read_return cells 44700 wns_ps 703.1``, ``SYNTH qs_qos_admit cells 23315 wns_ps 243.5``, ``SYNTH qs_regs cells 17376 wns_ps 1272.9``, ``SYNTH qs_host_port cells 21817 wns_ps 1250.4`` and ``SYNTH qs_ecc_rd cells 93399 wns_ps 1266.3``. qs_refresh_rh, qs_init_power, qs_phy_if and qs_ecc were read but not timed for this search, because none of their loops is longer than 13 elements.

Layout
------

``make pnr BUILD=<build folder>`` takes each unit of ``PNR_UNITS`` through the stock flow to a routed layout, from the same configuration and constraint file as synthesis. The units of the subchannel go one by one, because a subchannel is far past the 40,000 cells that one layout run can take. A unit past that size is laid out at a reduced size, which ``UNIT_PARAMS`` sets through the flow's ``VERILOG_TOP_PARAMS`` as a list of parameter names and values (``UNIT_PARAMS="RECORD_DEVS 3"``). ``make pnr`` takes the reduced size of a unit from ``PNR_PARAMS_<unit>`` in the Makefile. ``qs_ras`` goes with ``RECORD_DEVS`` at 3, which keeps the marking records of devices 0 to 2 of each subchannel and rank, 12 of the 40, and ties the others off. ``qs_read_return`` goes with 32 entries in each reorder-buffer bank (``BANK_ENTRIES``) in place of 64. Its macros stay the same, because a bank of 32 words still takes whole ``fakeregfile_64x64`` macros. ``qs_refresh_rh`` goes with ``HAMMER_BANKS`` at 16, which keeps the rolling activation counts, the row tracker state and the per-source activation counts of banks 0 to 15 (bank groups 0 to 3 of rank 0) and ties the other 48 off. A bank that is tied off never asks for an RFM, never blocks an ACT and adds nothing to a bill. The refresh credits, both RAMs and every port keep their full size. ``qs_issue_loop`` goes with ``BUILT_BG`` at 4, which builds bank groups 0 to 3 of each rank, 8 of the 16. The timing engine builds no state for the other groups. Their legal, ready and open bits are tied low, their banks count as closed and idle in the rules of their rank, and stage two never takes their winners. Both ranks, the maintenance choice and every port keep their full size. ``qs_scheduler`` goes with 12 read and 12 write entries (``READ_DEPTH`` and ``WRITE_DEPTH``) and keeps every bank and bank group. Entry numbers at its ports keep the layout of the full queues, with writes from ``RQ_DEPTH`` on. It meets the clock at that size (see the table below). Most of the area of ``qs_phy_if`` is the datapath of the 640-bit bursts (the write prefetch, the phase rotation of write data and the gathering of read phases), which neither depth changes. On the sources before ``DATA_DEVS``, ``make synth UNIT=qs_phy_if UNIT_PARAMS="WR_DEPTH 16 TAG_DEPTH 16"`` gave 51,183 cells, and 4 of each gave 45,705. It goes with 16 of each and ``DATA_DEVS`` at 5, which keeps the data of devices 0 to 4 in both beats of every phase. The data registers of devices 5 to 9 are read through a mask of zeros, so synthesis removes them with their input logic, while the ports and the write-burst RAM keep their full width. ``make pnr PNR_UNITS=qs_regs`` lays out one unit, and the flow may be given ``NUM_CORES``.

Only a parameter of the unit's own module can set a reduced size, because ``VERILOG_TOP_PARAMS`` reaches the top module of the run and nothing else. The sizes of the other units are constants of ``qs_pkg`` or local parameters, which a layout run cannot change. The units past 40,000 cells are:

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Parameter that sets a reduced size
     - Constants that set the size
   * - qs_cmd_queue
     - 152,972
     - ``READ_DEPTH`` and ``WRITE_DEPTH`` (read and write entries, ``RQ_DEPTH`` and ``WQ_DEPTH`` by default)
     - ``NUM_BANKS`` (64), through the bank state that each entry compares
   * - qs_scheduler
     - 171,863
     - ``READ_DEPTH`` and ``WRITE_DEPTH`` (read and write queue entries that it takes, ``RQ_DEPTH`` and ``WQ_DEPTH`` by default)
     - ``NUM_BANKS`` (64)
   * - qs_ecc
     - 111,572
     - none
     - the RS(80,64) code, which fixes the encoder and syndrome trees
   * - qs_ras
     - 74,635
     - ``RECORD_DEVS`` (marking records per subchannel and rank, 10 by default) and ``SCRUB_ROW_W`` (row bits of the scrub address, ``ROW_W`` by default)
     - ``NUM_DEV``, ``ROW_W``
   * - qs_phy_if
     - 65,879
     - ``WR_DEPTH`` and ``TAG_DEPTH`` (write bursts and read tags in flight, powers of two, 64 each by default) and ``DATA_DEVS`` (devices whose data the burst datapath carries, ``NUM_DEV`` by default)
     - ``CW_W`` and ``NUM_SLOTS``, which set the burst datapath
   * - qs_refresh_rh
     - 58,722
     - ``HAMMER_BANKS`` (banks whose hammer state is built, ``NUM_BANKS`` by default)
     - ``NUM_BANKS`` and ``TRACKER_ENTRIES`` (4, local)
   * - qs_issue_loop
     - 52,676
     - ``BUILT_BG`` (bank groups built in each rank, ``NUM_BG`` by default)
     - ``NUM_RANKS`` and ``NUM_BA``
   * - qs_read_return
     - 44,700
     - ``BANK_ENTRIES`` (entries per reorder-buffer bank, a power of two, ``ROB_DEPTH`` by default)
     - ``NUM_SC``

The cell counts are those of the whole-controller run (see Whole controller). The sizes that ``make pnr`` takes from ``PNR_PARAMS_<unit>`` give the following figures with ``make synth UNIT=<unit> UNIT_PARAMS="<parameters>"``:

.. list-table::
   :header-rows: 1

   * - Unit
     - Parameters
     - Cells
     - Macros
     - WNS (ps)
     - TNS (ps)
     - Worst path
   * - qs_cmd_queue
     - ``READ_DEPTH 8 WRITE_DEPTH 8``
     - 17045
     - 0
     - 964.7
     - 0.0
     - not recorded
   * - qs_scheduler
     - ``READ_DEPTH 12 WRITE_DEPTH 12``
     - 37700
     - 0
     - 256.2
     - 0.0
     - ``te_cq_bank_open[17]`` through the bank conditions and the miss record to ``sch_il_pre_win``
   * - qs_ras
     - ``RECORD_DEVS 3``
     - 27799
     - 0
     - 1236.8
     - 0.0
     - ``cfg[387]`` to a marking count register
   * - qs_phy_if
     - ``WR_DEPTH 16 TAG_DEPTH 16 DATA_DEVS 5``
     - 29883
     - 10
     - 1388.7
     - 0.0
     - ``dfi_rddata_valid[2]`` to the read burst register
   * - qs_read_return
     - ``BANK_ENTRIES 32``
     - 29321
     - 16
     - 730.6
     - 0.0
     - ``sc_rr_data[515]`` to ``ram_bypass_q``
   * - qs_refresh_rh
     - ``HAMMER_BANKS 16``
     - 24937
     - 5
     - 581.0
     - 0.0
     - ``u_bill/s2_q[67]`` to ``u_bill/last_src_q[2]``
   * - qs_issue_loop
     - ``BUILT_BG 4``
     - 28542
     - 0
     - 1081.0
     - 0.0
     - ``sch_il_cas_win[77]`` to ``te_all_idle``. The loop line reports 1638.2 ps of arrival on the same path.

The cells of ``qs_refresh_rh`` lie mostly in the per-bank state of its parts. The synthesis keeps each part as a module of its own, and its statistics give the following counts with ``make synth UNIT=qs_refresh_rh``, at the default size and with ``UNIT_PARAMS="HAMMER_BANKS 16"``. The counts at 16 banks come from the sources before the REFsb round and the stagger per bank index, which added 924 cells to the refresh credits and the request at the default size (3178 before).

.. list-table::
   :header-rows: 1

   * - Part
     - Cells at 64 banks
     - Cells at 16 banks
   * - ``qs_rh_bill`` (per-source activation counts and the bill)
     - 32821
     - 11340
   * - ``qs_rh_raa`` (rolling activation counts)
     - 15419
     - 3926
   * - ``qs_rh_tracker`` (row trackers, without the RAM)
     - 4602
     - 3812
   * - ``qs_refresh_rh`` (refresh credits and the request)
     - 4102
     - 3083
   * - ``qs_rh_row_bill`` (new-row bill, without the RAM)
     - 2761
     - 2767
   * - RAM macros of the tracker and the new-row bill
     - 9
     - 9
   * - Total
     - 59714
     - 24937

Most of what remains of ``qs_rh_bill`` at 16 banks is the sum over the triggering banks and the choice of the source, which do not depend on the number of banks built.

At the default size the logic is the same as without the parameter. On the sources before the REFsb round, ``make synth UNIT=qs_refresh_rh`` gave 58,722 cells and 529.6 ps, and Yosys proved the flattened module, with its RAMs mapped to flops, equivalent to the module before the parameter was added (``equiv_make -inames``, then ``equiv_simple``, which proved every one of the 69,859 equivalence points, and ``equiv_induct``). The unit testbench builds only the default size, so the tied-off banks are not simulated.

Before the rebuilt picks, at its reduced size ``qs_scheduler`` gave 34,246 cells and -75.6 ps (TNS -2,138.4 ps), with the worst path from ``cfg[649]``, a bit of the hit cap, through the hit compare and a miss tree to ``pre_urgent_q``. With the hit cap registered in the unit the worst path moved to the direction flop, whose single net to every leaf was mapped to a chain of 17 buffers, and gave 34,491 cells and -138.8 ps. With both changes, the second being a copy of the direction flop per leaf and view, it gave 34,277 cells and 154.5 ps, with the worst paths from the queue summary input, whose selected leaf field drove 76 loads of the pick trees from one unbuffered gate (325 ps) before placement. The figures in the table are from the rebuilt picks.

``qs_ecc_dec`` (33,806 cells) is the one part of ``qs_ecc`` that ``PNR_UNITS`` lists, because it fits whole. The other units in the table can be laid out only whole until they get a parameter for their size.

The die is square. Its core utilization is 40% unless the unit has many ports for its area, in which case ``syn/run_flow.sh`` lowers it so that every port bit fits on the die edge at about eight pin slots per micron, from the port count and area in the synthesis statistics. The configuration bundle alone gives ``qs_init_power`` 1179 input bits for about 350 um² of logic, so at 40% its ports would not fit on the edge and pin placement would fail. ``CORE_UTILIZATION`` set in the environment overrides the derived value.

Units with many input registers and macros can still need many hold buffers, and two limits of the stock flow stop that repair on the larger units, so ``syn/repair_limits.tcl`` changes them before clock tree synthesis and before global routing. Repair may insert hold buffers up to 60% of the instances (``QS_MAX_BUFFER_PERCENT``) in place of 20%, and the legalization that follows repair may move a cell up to 3000 sites and 600 rows (``QS_MAX_DISPLACEMENT``) in place of 500 sites and 100 rows, because hold buffers crowd the input pins of registers and macros. The same script moves the port delays onto the unit's earliest clock sink before each repair (see Constraints).

The flow calls ``repair_timing`` after placement, after clock tree synthesis and after global routing without naming a corner, and in the OpenROAD of the flow the command has no corner option. It takes the slack of every endpoint as the worst over the defined corners (WC and BC), so setup and recovery are repaired at both corners together, and so are hold and removal from clock tree synthesis on, with the margin of 20 ps.

After the flow, ``syn/pnr_report.tcl`` reads the final database with the parasitics extracted by the flow, the router's violation report and the routing log, and prints three lines per unit::

   PNR qs_init_power cells 4153 area_um2 439.8 tns_wc_ps 0.0 tns_bc_ps 0.0 wns_wc_ps 904.1 wns_bc_ps 1447.5 hold_wc_ps 67.3 hold_bc_ps 14.8 drc 0 routed 1 pass
   RESET qs_init_power pins 256 recovery_wc_ps 1185.1 recovery_bc_ps 1447.5 removal_wc_ps 87.7 removal_bc_ps 20.1
   CLOCK qs_init_power bc_min_ps 54.1 bc_max_ps 64.5 wc_min_ps 98.5 wc_max_ps 114.0 bc_skew_ps 10.4 wc_skew_ps 15.5 budget_ps 80.0

Cells and area exclude tap, filler and decap cells and include macros. The ``PNR`` line gives the total and the worst setup slack and the worst hold slack at each corner, with propagated clocks. These slacks include the recovery and removal checks of the asynchronous reset and set pins, which the ``RESET`` line also gives apart, with the number of pins that have a recovery check. ``drc`` counts the violations in the router's final report, which must agree with the last count in the routing log, and ``routed`` is 1 when every net is routed. The ``CLOCK`` line gives the insertion delay of the clock tree that the layout built, the earliest and the latest arrival of the rising clock edge at a register or macro clock pin at each corner, the skew at each corner (the difference of the two) and the skew budget of the constraint. A unit passes when every net is routed, no violation remains, no slack at either corner is negative and the skew at each corner is within the budget. The script fails, and prints no line, when a report is missing, a line of the violation report cannot be read, a corner has no constrained path or no clock latency, or the unit has no recovery check, and ``syn/run_flow.sh`` fails when one of the three lines cannot be parsed. ``reports/asap7/<unit>/base/pnr_paths.rpt`` holds the worst setup and hold endpoints and paths at both corners and the full clock latency reports.

Gate-level checks
-----------------

``make gate BUILD=<build folder>`` simulates synthesized netlists in Icarus Verilog. Before Icarus reads a netlist, ``scripts/gen_cell_models.py`` writes every standard-cell instance inline into the module that holds it, from the ``function`` of each output pin in the flow's WC Liberty files (the RVT SS libraries that ``syn/config.mk`` selects). An ``ff`` group becomes an always block on its clock edge and on the edges of its ``clear`` and ``preset``, with the active levels and the ``clear_preset_var`` values of the Liberty, and a ``latch`` or ``statetable`` group becomes a level-sensitive always block. The sum-of-products functions are factored (``OA211x2`` becomes ``B & C & (A1 | A2)``) and every factoring is checked against the truth table of the Liberty function. Unknown values spread by the Verilog operators alone, with no UDP and no specify block. Every net and every other instance is kept, so a signal of the netlist keeps its name. With ``GATE_CELLS=modules`` the netlists are instead read with ``dv/gate/asap7_cells.v``, one module per cell of the same libraries, generated by the same script::

   scripts/gen_cell_models.py dv/gate/asap7_cells.v <WC Liberty files without fakeregfile_64x64.lib>

The register-file macro is simulated with ``dv/gate/fakeregfile_64x64.v``, a model written from its Liberty pin list. The model writes the bits that ``wmask_in`` selects on ``wclk``, reads on ``rclk`` into a register, and returns the old word when one address is read and written in one cycle, as the behavioral ``qs_ram_1r1w`` does. An unknown enable or address makes the words it could reach unknown. The netlists of ``qs_ecc_enc`` and ``qs_init_power`` are synthesized first with ``make synth`` when they are missing below ``<build folder>/syn``. The controller is simulated from the linked netlists of an earlier ``make synth UNIT=qs_ddrc`` in the same build folder (``syn/qs_ddrc/netlists.txt``), and both of its checks fail while they are missing. Its flattened netlist (``gate/ddrc_netlist_inline.v``) is reused while it is newer than the netlists and the generator. ``GATE_BENCHES`` selects the controller checks (``reset smoke`` by default). A simulation that fails to compile, outgrows ``GATE_MEM_GB`` (10 GB by default) or runs past ``GATE_TIMEOUT`` (5400 s by default) fails its check, and the target prints the compile and run time and the peak memory of each check of the controller. On a shared machine ``GATE_RESERVE_GB`` can be set to the memory that other jobs need, and each compile and run of the controller then waits until ``GATE_MEM_GB`` plus that figure is available. The two controller testbenches take their signals, the ``qs_ddrc`` instance, the clock and the PHY's answer to ``dfi_init_start`` from ``dv/gate/tb_gate_ddrc.svh``.

Every flop of a netlist starts unknown. The checks are:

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
     - after a 16-cycle reset the registers are programmed with the performance timing set, two ranks of 16 Gb, ECC in correct mode and the MR table of the top-level testbench, START is set and STATUS.INIT_DONE must follow within 30,000 cycles. Each port then writes one full line (AWLEN 0, all strobes set), the lines falling on both subchannels. Once the four lines have reached the DRAM model, each port reads its line back, and at least four RDs must reach a written line. B must be OKAY, and R must return the written data with OKAY, RLAST, no poison and the request's ID. The DRAM model of the testbench stores each burst by rank, bank, open row and column, checks that the write data of every WR starts at the phase given by CWL and PHY_WRLAT, and returns read data at CL plus PHY_RDLAT (see the DFI-style phase-slot interface in the specification).

Whole controller
----------------

``make synth UNIT=qs_ddrc BUILD=<build folder>`` synthesizes the controller bottom-up, so no single Yosys run holds the generic logic of the whole design. Every unit is synthesized once for each parameter set with which the top level instantiates it, in its own folder and from the same configuration and constraint file as a single unit. The subchannel units are the same in both subchannels except ``qs_init_power``, whose ``SC_ID`` differs, and ``qs_host_port`` and ``qs_read_return`` differ per ``PORT_ID``. ``qs_issue_loop`` contains ``qs_timing_engine`` and is synthesized flat, as on its own. The top level (``qs_ddrc``, ``qs_subchannel``, the reset synchronizer and the glue between the units) is then synthesized with the twelve unit modules as black boxes. It is flattened, because Yosys keeps no hierarchy around a black box whose size it does not know. ``syn/link_netlists.py`` binds every black box to the netlist of its unit and parameter set and renames the modules inside each unit netlist, so that netlists of one unit with different parameters can be read together. OpenSTA (``syn/ddrc_timing.tcl``) reads the linked netlists with the WC libraries and ``syn/constraint.sdc``, and the run ends with three lines for the whole design::

   DATA qs_ddrc wns_ps <slack> tns_ps <total>
   RESET qs_ddrc pins <loads> recovery_ps <slack> removal_ps <slack>
   SYNTH qs_ddrc cells <cells> wns_ps <slack> tns_ps <total>

``syn/run_flow.sh`` clears the make command line (``MAKEFLAGS``) before it calls the flow, because a variable given there, such as ``UNIT=qs_ddrc``, would override the unit that the script sets for each netlist. A unit netlist is reused when its ``sources.sha256`` matches (see Running), so a ``make synth UNIT=<unit>`` run in the same build folder is reused as long as nothing has changed since. ``<build folder>/syn/qs_ddrc/units.txt`` lists every unit netlist with its figures, whether it was built or reused, and the run time and peak memory of its synthesis steps as the flow's logs give them. The timing is before placement, with ideal clocks and no wire parasitics, as for a unit.

Before placement the synchronized reset would reach every flop of the controller through one unbuffered net from the last flop of the synchronizer, with a delay that says nothing about the design. ``syn/ddrc_timing.tcl`` therefore gives that flop and its output inverter the launch of the budget (131.5 ps longest, 44.3 ps shortest) and the net the top-level tree budget (1000 ps longest, zero shortest) with no slew, which is how a unit's ``rst_n`` is timed on its own (see Constraints). The trees inside the units are ideal before placement, as in a unit. The summary covers every path, the reset's included. The ``RESET`` line gives the number of pins that the synchronized reset reaches and the worst recovery and removal slack from the synchronizer, and the ``DATA`` line repeats the timing with every path from the synchronizer excluded. The whole design is timed with the WC libraries only, so its removal check is made at WC. ``synth_timing.rpt`` in ``<build folder>/syn/qs_ddrc`` holds the three worst endpoints of the full timing and of the timing without the reset, and ``synth_paths.rpt`` the 20 worst endpoints and five worst paths of the full timing.

Results of the whole controller
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The figures marked new come from ``make synth UNIT=qs_ddrc`` in an empty build folder, on the sources described below the table, which built every unit netlist itself. The run time of a unit is the sum of the flow's canonicalization, synthesis and database steps, and the peak memory is that of the largest of them. The machine ran a layout, simulator builds and other synthesis at the same time.

.. list-table::
   :header-rows: 1

   * - Unit
     - Parameters
     - Instances
     - Cells
     - WNS (ps)
     - Run time (s)
     - Peak memory (MB)
     - Netlist
   * - qs_init_power
     - SC_ID 0
     - 1
     - 2,920
     - 1134.8
     - 11
     - 291
     - new
   * - qs_init_power
     - SC_ID 1
     - 1
     - 2,920
     - 1134.8
     - 11
     - 290
     - new
   * - qs_regs
     - default
     - 1
     - 17,376
     - 1272.9
     - 38
     - 324
     - new
   * - qs_qos_admit
     - default
     - 1
     - 23,315
     - 243.5
     - 79
     - 337
     - new
   * - qs_host_port
     - PORT_ID 0
     - 1
     - 21,817
     - 1250.4
     - 33
     - 340
     - new
   * - qs_host_port
     - PORT_ID 1
     - 1
     - 21,834
     - 1256.7
     - 31
     - 340
     - new
   * - qs_host_port
     - PORT_ID 2
     - 1
     - 21,834
     - 1256.7
     - 29
     - 340
     - new
   * - qs_host_port
     - PORT_ID 3
     - 1
     - 21,827
     - 1256.7
     - 29
     - 340
     - new
   * - qs_read_return
     - PORT_ID 0
     - 1
     - 44,700
     - 703.1
     - 84
     - 392
     - new
   * - qs_read_return
     - PORT_ID 1
     - 1
     - 45,536
     - 1018.1
     - 83
     - 394
     - new
   * - qs_read_return
     - PORT_ID 2
     - 1
     - 45,536
     - 1018.1
     - 90
     - 394
     - new
   * - qs_read_return
     - PORT_ID 3
     - 1
     - 45,517
     - 726.8
     - 93
     - 394
     - new
   * - qs_issue_loop
     - default
     - 2
     - 52,676
     - 906.0
     - 468
     - 937
     - new
   * - qs_refresh_rh
     - default
     - 2
     - 58,722
     - 529.6
     - 156
     - 420
     - new
   * - qs_phy_if
     - default
     - 2
     - 65,879
     - 1376.9
     - 103
     - 441
     - new
   * - qs_ras
     - default
     - 1
     - 74,635
     - 380.5
     - 111
     - 472
     - new
   * - qs_ecc
     - default
     - 2
     - 111,572
     - 1309.0
     - 263
     - 547
     - new
   * - qs_cmd_queue
     - default
     - 2
     - 152,972
     - 725.0
     - 952
     - 1713
     - new
   * - qs_scheduler
     - default
     - 2
     - 132,613
     - -547.6
     - 461
     - 1460
     - new

The new run took 3580 s of wall time in all, with 3133 s in the flow's steps of the 19 unit netlists. Its sources are those of the tree with the registered hit cap and the copies of the direction flop in ``qs_scheduler``, and with the size parameters of ``qs_refresh_rh`` and ``qs_phy_if``, but before the ``BUILT_BG`` parameter of ``qs_issue_loop``, which leaves the logic at the default size unchanged. Compared with the run before, whose sources predated the owed REFab of the refresh unit and the size parameters, ``qs_scheduler`` (132,007 cells and -2368.7 ps), ``qs_phy_if`` (65,594 cells and 1357.0 ps) and ``qs_read_return`` at ``PORT_ID`` 1 to 3 changed, and the whole design had 1,543,757 cells and a WNS of -2415.5 ps without the reset paths.

.. list-table::
   :header-rows: 1

   * - Step
     - Result
     - Run time (s)
     - Peak memory (MB)
   * - the 19 unit netlists, one after another
     - 964,201 cells in the distinct netlists
     - 3133
     - 1713 (``qs_cmd_queue``)
   * - top level with the units as black boxes
     - 9172 cells of glue
     - 16
     - 177
   * - OpenSTA on the linked netlists, WC
     - 1,547,807 cells, WNS -373,673.5 ps, TNS -19,034,840,242.6 ps
     - 134 for both timings
     - 4736
   * - the same without paths from the reset synchronizer
     - WNS -304.3 ps, TNS -176,020.2 ps
     - included above
     - 4736

The cell count of the whole design is that of the distinct netlists, with the six subchannel units counted twice, plus the glue. The worst endpoints of the full timing are the asynchronous set and reset pins of the write-buffer free list of ``qs_host_port`` and the ``pready`` output, all launched by the reset synchronizer. Without those paths the worst path lies inside ``qs_scheduler``, in both subchannels, from ``cas_phase_q`` to ``sch_il_cas_win[422]`` (-304.3 ps), and the next from ``cas_phase_q`` to ``sch_il_pre_win[71]`` (-295.5 ps). The slack is better than the -547.6 ps of the unit alone, because there the inputs carry the quarter-period input delay, while in the linked design they arrive from the registers of the neighbouring units. No failing path between units has been found in the report, whose endpoints were read only as far as the scheduler's. The budgets are those of the units (see Results), and the whole design has no budget of its own. Synthesis of the whole design does not meet the clock, because ``qs_scheduler`` does not.

These figures were measured before the reset was budgeted, when the reset paths were timed through the unbuffered net and the units' ``rst_n`` was a false path. ``make synth UNIT=qs_ddrc`` has not been run with the budget, so the whole design has no ``RESET`` line yet. The budget was tried on a hand-written netlist of the synchronizer and two units, where the recovery paths arrived at 1131.5 ps.

Not run: ``make synth UNIT=qs_ddrc`` with the ``BUILT_BG`` parameter of ``qs_issue_loop``, the hold check at BC on the whole design, and a flat synthesis. The one flat attempt was killed for memory in Yosys's generic passes after 1 h 38 min.

Layout results
--------------

The figures below come from ``make pnr`` at 2778 ps, with the flow's own parasitic extraction, with four router threads on a machine that ran other builds and simulations at the same time. The first table holds the runs with the constraint and checks of this document: port delays against the unit's earliest clock sink with a skew budget of 80 ps, ``rst_n`` constrained from the synchronizer, a hold repair margin of 20 ps (``HOLD_SLACK_MARGIN`` in ``syn/config.mk``), and setup, hold, recovery, removal and skew judged at both corners. Each unit was laid out on the sources of the tree at the time, in a fresh copy, with ``make pnr PNR_UNITS=<unit>`` and ``NUM_CORES=4``. The peak memory is the largest resident size of one process of the run, which is that of the detailed router.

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

The lines of the report are:

.. code-block:: text

   PNR qs_init_power cells 4153 area_um2 439.8 tns_wc_ps 0.0 tns_bc_ps 0.0 wns_wc_ps 904.1 wns_bc_ps 1447.5 hold_wc_ps 67.3 hold_bc_ps 14.8 drc 0 routed 1 pass
   RESET qs_init_power pins 256 recovery_wc_ps 1185.1 recovery_bc_ps 1447.5 removal_wc_ps 87.7 removal_bc_ps 20.1
   CLOCK qs_init_power bc_min_ps 54.1 bc_max_ps 64.5 wc_min_ps 98.5 wc_max_ps 114.0 bc_skew_ps 10.4 wc_skew_ps 15.5 budget_ps 80.0

Clock tree synthesis of ``qs_init_power`` found 314 endpoints with hold violations, reset pins among them, and inserted 638 hold buffers, which left a worst hold slack of 20.1 ps, the repair margin. That figure is the removal slack at BC in the final report.

``qs_timing_engine`` went whole at a core utilization of 40%, and ``qs_issue_loop`` at ``BUILT_BG 4`` at 14%, which the script lowered for its 5040 port bits. Clock tree synthesis inserted 3868 and 3734 hold buffers and global routing 415 and 188, with no setup violation at either step. Their figures above are read by the layout report from the global-route database with the flow's global-route parasitics, because detailed routing did not finish. The detailed router with four threads passed 12 GB in its first iteration on both units and was stopped above 13 GB, because a layout may take at most 13 GB on the machine that ran them. ``qs_timing_engine`` was 70% through that iteration with 5232 violations, 36 minutes into detailed routing, and ``qs_issue_loop`` 40% through it with 1934 violations, after 7 minutes. Neither stop counts as an attempt, and both units must be laid out on a machine with more memory (``make pnr PNR_UNITS=qs_timing_engine`` and ``make pnr PNR_UNITS=qs_issue_loop``).

The other units of ``PNR_UNITS`` (``qs_qos_admit``, ``qs_regs``, ``qs_host_port``, ``qs_read_return``, ``qs_ras``, ``qs_ecc_dec``, ``qs_cmd_queue``, ``qs_scheduler``, ``qs_refresh_rh`` and ``qs_phy_if``) have no layout under these checks.

The runs below used the same port delays with ``rst_n`` as a false path, and judged setup at WC only and hold and skew at BC only. None of them is judged with the present checks.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um²)
     - WNS (ps)
     - Hold at BC (ps)
     - Router violations
     - Clock insertion at BC (ps)
     - Skew at BC (ps)
     - Result
     - Run time and peak memory
   * - qs_host_port, first attempt, without the hold margin
     - 31400
     - 7973.9
     - 1052.5
     - -9.9
     - 0
     - 128.0 to 184.0
     - 56.1
     - fail (hold)
     - 75 min, 11.6 GB
   * - qs_ecc_dec
     - 33953
     - 4393.3
     - 1214.0
     - 12.1
     - 0
     - 100.5 to 125.1
     - 24.6
     - pass
     - 28 min of detailed routing after a resume, 11.2 GB

Clock tree synthesis of ``qs_host_port`` inserted 5299 hold buffers and global routing 46 more, against 11,131 with the fixed 70 ps delay, and legalization placed them all. Its earliest sink is the read clock of a write-buffer macro. Detailed routing then lost up to 10 ps of hold on paths from registers to the address and data pins of the write-buffer macros (the worst at ``raddr_in[4]``, -9.9 ps), which the repair had left at about zero, so the hold repair margin of 20 ps was added to the configuration for the runs after it. A first run of ``qs_host_port`` with a skew budget of 40 ps was stopped after clock tree synthesis (2660 hold buffers) when the budget was raised above the 72.6 ps measured earlier on ``qs_host_port``, so it does not count. ``qs_ecc_dec``, the first unit laid out with the margin, passed. Clock tree synthesis inserted 393 hold buffers and global routing 335. Its detailed route was stopped by the kernel for memory while other jobs ran and was resumed from the global-route database, which does not count as an attempt. The other units have no layout with those checks.

The runs below used the earlier constraint, a fixed minimum input delay that assumed a launching clock insertion, and none of them is judged with the current constraint.

.. list-table::
   :header-rows: 1

   * - Unit
     - Minimum input delay (ps)
     - Cells
     - Area (um²)
     - WNS (ps)
     - TNS (ps)
     - Hold at BC (ps)
     - Router violations
     - Clock insertion at BC (ps)
     - Result
     - Peak memory
   * - qs_regs
     - 70
     - 20903
     - 2589.7
     - 1115.6
     - 0.0
     - 25.3
     - 0
     - 91.4 to 109.5
     - pass
     - 7.0 GB
   * - qs_qos_admit
     - 70
     - 27696
     - 3274.5
     - 69.3
     - 0.0
     - 24.1
     - 0
     - 99.6 to 119.9
     - pass
     - 8.3 GB
   * - qs_cmd_queue at ``READ_DEPTH 8 WRITE_DEPTH 8``
     - 70
     - 18070
     - 2216.5
     - 596.8
     - 0.0
     - 34.2
     - 0
     - 97.4 to 121.5
     - pass
     - 9.3 GB
   * - qs_ras at ``RECORD_DEVS 3``
     - 70
     - 31431
     - 4536.2
     - 934.7
     - 0.0
     - 35.3
     - 0
     - 125.4 to 156.3
     - pass
     - 10.0 GB
   * - qs_regs
     - 180
     - 20479
     - 2558.8
     - 1116.4
     - 0.0
     - 37.4
     - 0
     - 90.4 to 109.3
     - pass under the earlier figure
     - 7.1 GB

The runs with 180 ps (20 ps and an insertion figure of 160 ps) measured an earliest BC insertion of 53.6 ps on ``qs_init_power``, below the figure, so the constraint was changed to 50 ps and the layouts started again. A first run of ``qs_regs`` with 50 ps was stopped in detailed routing, unfinished, to free the machine. Its second run finished in 48 minutes, and ``qs_qos_admit`` followed in 61 minutes, each with four router threads while simulator builds and synthesis ran beside them. ``qs_cmd_queue`` at eight read and eight write entries then took 35 minutes at a core utilization of 16%, which the script lowered for its 3524 port bits. The peak memory of each is that of the detailed router. ``qs_qos_admit`` passes with 69.3 ps of setup slack, far less than the 243.5 ps of its synthesis, so its path from ``hp_qa_rd_req`` to ``hp_qa_rd_ready`` is the one to watch when the admission logic changes. The earlier runs below used 20 ps (``qs_init_power`` and the first attempt at ``qs_host_port``) or 270 ps.

``qs_ras`` at ``RECORD_DEVS 3`` is the first unit laid out with the raised limits on hold repair and legalization (see Layout). Clock tree synthesis found 1198 endpoints with hold violations and repaired them with 2044 hold buffers. The run took 35 minutes, 21 of them in detailed routing with four threads, at a core utilization of 40%.

``qs_host_port`` misses its layout after two attempts with the 70 ps figure (``make pnr PNR_UNITS=qs_host_port``), both stopped in clock tree synthesis, where 3257 endpoints had hold violations (worst -280.6 ps, total -380.2 ns). In the first attempt, at 40%, hold repair stopped at the stock flow's limit of 5688 buffers with -194.4 ps left. Resumed with the limit raised, it reached +0.011 ps with 11,131 buffers (10.6% more area), and legalization then failed to place six cells, input and hold buffers beside the write-buffer macros. The second attempt, at a core utilization of 30% given in the environment, failed to legalize a clock buffer before hold repair. The raised legalization limit of ``syn/repair_limits.tcl`` came after both attempts. With that limit, ``detailed_placement`` given by hand to the database that a failed run of ``qs_read_return`` (19,732 hold buffers) left behind placed every cell, with a largest move of 42.5 um. The best figure of ``qs_host_port`` is the hold slack of +0.011 ps after repair in the first attempt. Its clock tree had 4 or 5 buffers from the root to a register, against 3 to its 36 macro pins.

``qs_read_return`` at ``BANK_ENTRIES 32`` has no result. Clock tree synthesis found 3888 endpoints with hold violations, most of them write data pins of the reorder-buffer macros, and repaired them with 19,732 hold buffers (17.7% more area), after which the stock legalizer failed on crowded hold buffers. Resumed with the raised legalization limit, the run passed clock tree synthesis and global routing, and detailed routing with four threads left 19,483 violations after its first iteration and 6434 after its second, 32 minutes in, with 15.4 GB resident. It was then stopped to free the machine for the final checks, so it does not count as an attempt. It must be repeated alone on a machine with at least 17 GB free (``make pnr PNR_UNITS=qs_read_return``).

.. list-table::
   :header-rows: 1

   * - Unit
     - Size
     - Utilization (%)
     - Cells
     - Area (um²)
     - WNS (ps)
     - TNS (ps)
     - Hold at BC (ps)
     - Router violations
     - Result
     - Run time
   * - qs_host_port, first attempt (20 ps minimum input delay)
     - whole
     - 40
     - not reached
     - not reached
     - not reached
     - not reached
     - -256.6 after clock tree synthesis
     - not reached
     - fail
     - 88 min to the failure
   * - qs_host_port, second attempt (270 ps minimum input delay)
     - whole
     - 40
     - not reached
     - not reached
     - 825.0 after global routing
     - 0.0 after global routing
     - 1.0 after global routing
     - not reached
     - not finished, detailed routing stopped five times
     - 23 min to global routing
   * - qs_regs
     - whole
     - 40
     - not reached
     - not reached
     - 1063.1 after global routing
     - 0.0 after global routing
     - 40.5 after global routing
     - not reached
     - not finished, detailed routing killed for memory
     - 15 min to global routing

The first attempt at ``qs_host_port`` stopped in clock tree synthesis. Hold repair inserted 5686 buffers, reached the flow's limit on inserted buffers and left a worst hold slack of -256.6 ps (hold TNS -200,338 ps) at ``u_ar_split/offset_q[2]``, a register loaded from the AR inputs. The input ports carry the 20 ps minimum delay against an ideal clock, while the capturing registers see the propagated clock with its insertion delay, so hold on every input path is short by about that delay. At the top level the launching registers sit on the same clock tree, so the minimum input delay of a unit should include the insertion delay. The minimum input delay was then raised to 270 ps, 20 ps plus an assumed insertion delay of 250 ps (see Constraints).

The second attempt passed clock tree synthesis. Hold repair there inserted 581 buffers and left +0.005 ps, and repair after global routing inserted 13 more. Global routing left no setup or hold violation. The figures in the table above are read from the global-route database with the flow's global-route parasitics, because detailed routing never finished. Detailed routing was stopped five times. Four times the kernel killed the router for lack of memory, at 5.6 to 7.9 GB, while other jobs on the machine held 15 to 21 GB. Once, with two router threads, it was ended at 3.6 GB by a termination signal from outside the flow. It was resumed from the global-route database each time. The unit has therefore no ``PNR`` line, and the run must be repeated on a machine with at least 10 GB free (``make pnr PNR_UNITS=qs_host_port``).

``qs_regs`` had no hold violation after clock tree synthesis or after global routing, and no setup violation at either step. Its detailed router was killed by the kernel for lack of memory twice, at 5.4 GB and then, after a resume, at 1.8 GB, when other jobs held about 22 GB. ``qs_qos_admit`` was synthesized for layout (19,759 cells) but not started, because no detailed route could live on the machine at the time, and ``qs_read_return`` had no reduced size at the time. Neither unit has a layout result.

The clock tree that the second attempt at ``qs_host_port`` built has the following insertion delay (rising edge at a register or macro clock pin, read with ``report_clock_latency`` from the global-route database):

.. list-table::
   :header-rows: 1

   * - Corner
     - Earliest (ps)
     - Latest (ps)
   * - BC
     - 163.0
     - 235.6
   * - WC
     - 253.3
     - 340.6

The assumed 250 ps does not match the tree at BC, where hold is checked. It is 14 ps above the latest and 87 ps above the earliest clock pin at BC, and it is close to the earliest pin at WC instead. The hold check at the unit's inputs is therefore optimistic. With 163 ps, the earliest BC insertion delay, in place of 250 ps, the same global-route database has a worst hold slack of -21.9 ps at BC (TNS -935.5 ps), on write data inputs of the write-buffer macros. The constraint has not been changed, because every layout result here would have to be repeated with it.

The constraint now assumes 160 ps. A third route of ``qs_host_port`` with it completed global routing and was killed by the kernel for memory in detailed routing, after 50 minutes at 11.4 GB, while simulator builds ran beside it, so no layout has been judged with the new figure yet.

Gate-level results
------------------

``make gate BUILD=build-syn`` gives, with the cells written inline:

.. list-table::
   :header-rows: 1

   * - Testbench
     - Netlist
     - Result
   * - ``tb_gate_enc``
     - ``qs_ecc_enc``, 13,873 cells, WNS 899.2 ps before placement
     - pass, 256 codewords match galois. A vector file with one check bit changed fails with 1 of 256 codewords different, so the comparison is live.
   * - ``tb_gate_init_power``
     - ``qs_init_power``, 2920 cells
     - pass, every output known for the 413 sampled cycles, 16 of them in reset
   * - ``tb_gate_reset``
     - ``qs_ddrc``, linked from the unit netlists, 1,546,025 cells
     - fail, the compile did not finish (see below)
   * - ``tb_gate_smoke``
     - ``qs_ddrc``, the same netlists
     - not run, because its compile is the same as that of ``tb_gate_reset``

Both unit checks, and the changed vector file, give the same results with the PDK's RVT Verilog models, with ``dv/gate/asap7_cells.v`` and with the cells written inline. The generated cell modules were also compared with the PDK's models in Icarus by a testbench that is not kept in the tree. Every combinational cell gave the same outputs for every combination of known inputs, and every sequential cell gave the same output over 4000 changes of one input at a time, except at the start. There the PDK's flops stay unknown through a clock that rises from unknown, where the generated ones load their data, because Verilog counts a rise from unknown as a rising edge.

Memory
~~~~~~

Icarus spends its memory on the cell instances of a netlist and on the operators of the cell functions, not on the bodies of the cell models. The figures below are the peak resident memory (``/usr/bin/time``) of the ``iverilog -g2012`` compile and of the ``vvp -n`` run, with the commands of ``scripts/gate_sim.sh``, on netlists of ``make synth`` of the sources in the tree. The enc and init_power runs are the checks above, and for the other units the netlist was compiled alone and run without stimulus.

.. list-table::
   :header-rows: 1

   * - Netlist
     - Cells
     - PDK models, compile / run
     - ``asap7_cells.v``, compile / run
     - Inline, compile / run
   * - ``qs_init_power``
     - 2920
     - 57 MB / 20 MB
     - 45 MB / 20 MB
     - 25 MB / 13 MB
   * - ``qs_ecc_enc``
     - 13,873
     - 187 MB / 73 MB
     - 124 MB / 44 MB
     - 64 MB / 23 MB
   * - ``qs_qos_admit``
     - 23,315
     - 297 MB / 111 MB
     - 294 MB / 106 MB
     - 127 MB / 44 MB
   * - ``qs_read_return`` (``PORT_ID`` 0)
     - 44,700
     - 547 MB / 205 MB
     - 512 MB / 194 MB
     - 224 MB / 83 MB
   * - ``qs_host_port`` (``PORT_ID`` 0)
     - 21,817
     -
     -
     - 113 MB / 45 MB
   * - ``qs_regs``
     - 17,376
     -
     -
     - 97 MB / 38 MB
   * - ``qs_issue_loop``
     - 52,676
     -
     -
     - 286 MB / 103 MB
   * - ``qs_phy_if``
     - 65,594
     -
     -
     - 314 MB / 111 MB
   * - ``qs_ras``
     - 74,635
     -
     -
     - 347 MB / 128 MB

Nine of the unit netlists read together (``qs_ecc``, ``qs_ras``, ``qs_phy_if``, ``qs_refresh_rh``, ``qs_issue_loop``, ``qs_read_return`` and ``qs_host_port`` with ``PORT_ID`` 0, ``qs_qos_admit`` and ``qs_regs``, 470,337 cells) compiled inline in 73 s and 2.19 GB and loaded in ``vvp`` in 9 s and 759 MB, so the memory grows in proportion to the cells.

The cell modules save little, because every instance still costs Icarus a scope and its ports. Written inline, the netlists take 4.8 to 5.7 kB per cell to compile and 1.7 to 2.2 kB per cell to run. ``tb_gate_enc`` also ran in 2.5 s inline against 9.5 s with the PDK models. For the 1,543,757 cells of the controller that projects to between 7.0 and 8.4 GB for the compile and 2.5 to 3.3 GB for the run, inside the 10 GB of ``GATE_MEM_GB``.

The controller's netlist of the sources before the registered hit cap and the size parameters of ``qs_refresh_rh``, ``qs_phy_if`` and ``qs_issue_loop`` (``make synth UNIT=qs_ddrc``, ``SYNTH qs_ddrc cells 1546025 wns_ps -371282.7``) was simulated with ``GATE_BENCHES=reset GATE_MEM_GB=10 /usr/bin/time -v scripts/gate_sim.sh <build folder>``. Its unit netlists hold 972,310 cell instances, which become 1,546,025 cells because the subchannel units are instantiated twice. Writing them inline took under a minute and gave a 94 MB file. The compile of ``tb_gate_reset`` peaked at 5.93 GB (6,221,244 kB of resident memory), below the projection, and reached that within three minutes. It then spent more than nine further minutes of CPU time in the ``nodangle`` pass of Icarus's ``ivl`` (seen from a stack trace) without writing its output, and was stopped after 12.5 minutes, so the script reported ``FAIL gate reset: netlist did not compile``. The whole run took 13 min 50 s of wall time. ``tb_gate_smoke`` was not started. The compile time grows faster than the cells, as ``qs_issue_loop`` alone (52,676 cells) already takes 44 s against 10 s for ``qs_phy_if`` (65,594 cells), and grouping the flops of one clock into one always block made it slower (82 s). No gate-level check of the controller has passed yet, and no top-level test has run on its netlist.

Both controller testbenches also compile and run in Icarus against a module with the ports of ``qs_ddrc`` and nothing inside, where ``tb_gate_reset`` fails on the unknown outputs and ``tb_gate_smoke`` fails on its time-out, as they must.

A version of ``tb_gate_smoke`` that read each line back right after its write passed on the RTL in Verilator 5.052 (``verilator --binary --timing`` on ``rtl/qs.f`` and the testbench), with INIT_DONE 817 cycles after START and the test over after 1027 cycles. Those reads found their writes still queued and were answered from the write buffer, so the testbench now waits until all four lines have reached its DRAM model before it reads them back, and it requires exactly one DRAM read of a written line per read-back.

The present ``tb_gate_smoke`` passes on the RTL in the same way (built with -O1 C++ in 181 s and 0.65 GB, run in 0.3 s). INIT_DONE comes 817 cycles after START, the four lines reach the DRAM models by cycle 994, and the test is over after 1088 cycles, with all four reads answered by the DRAM models. Verilator ends a simulation only at the end of the time step of ``$finish``, so an earlier form of the testbench printed its PASS line after a failure as well, and it now prints exactly one verdict. In a copy of the testbench, each check was made to fail in turn: a wrong expected line, a read right after each write, a wrong expected B ID, write data expected one CK late, an extra read-data phase in the DRAM model, WR commands ignored by the DRAM model, a write to the unmapped address 0xFFC, a start refused for a tREFI1 of zero and a time-out of 500 cycles. Each of the nine runs printed its FAIL line and no PASS line, and the copy without a fault passed.

Icarus 13 cannot compile the RTL, so the smoke test has not run on it there. It rejects the packed-array parameters of ``qs_ecc_tables_pkg`` and the ``inside`` expressions (11 uses in ``qs_ras``, ``qs_ecc_rd``, ``qs_il_maint``, ``qs_ip_rank`` and ``qs_refresh_rh``), and it reports 23 syntax errors in ``qs_cmd_queue``, ``qs_scheduler``, ``qs_ras``, ``qs_ras_dev`` and ``qs_issue_loop``.
