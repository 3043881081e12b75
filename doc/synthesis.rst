Synthesis
=========

Each unit is synthesized on its own with the stock OpenROAD flow for ASAP7, from one configuration (``syn/config.mk``) and one constraint file (``syn/constraint.sdc``). Yosys reads the sources through the slang frontend with ``QS_ASAP7_MACROS`` defined, so every ``qs_ram_1r1w`` instance becomes a tile of ``fakeregfile_64x64`` macros. Synthesis is hierarchical for every unit but ``qs_issue_loop``, which ``syn/run_flow.sh`` synthesizes flat with the ``il_te_*`` nets kept, because a net from stage two to all 64 banks of the timing engine could not be buffered across module boundaries. Yosys's own ABC pass is skipped (``SYNTH_ARGS = -noabc``) and ``ADDER_MAP_FILE`` is empty, so the logic is mapped by the flow's ABC speed script. The netlist is then timed by OpenSTA before placement, with ideal clocks and no wire parasitics.

Running
-------

A unit is synthesized with::

   make synth UNIT=qs_scheduler BUILD=<build folder>

The build folder must be outside the repository, because the flow writes its results, logs and reports below ``<build folder>/syn/<unit>``. ``syn/run_flow.sh`` runs the flow's ``synth`` target with ``NUM_CORES=4`` unless ``NUM_CORES`` is set, and then ``syn/synth_timing.tcl`` through the flow's ``run`` target. The script prints one summary line per unit::

   SYNTH qs_regs cells 14991 wns_ps 1240.2 tns_ps 0.0

The cell count is the number of instances in the synthesized netlist, macros included. WNS and TNS are setup figures at the slow corner (WC) in picoseconds. The run fails, and prints no summary, when synthesis fails, when a figure cannot be read, or when the unit has no constrained path. ``synth_timing.rpt`` in the unit folder also contains the three worst endpoints and the worst hold slack at the fast corner (BC), and ``reports/asap7/<unit>/base/synth_paths.rpt`` contains the 20 worst endpoints and the five worst paths in full.

The sources are ``rtl/qs.f`` followed by ``syn/syn.f``, the list of synthesis-only sources, which is empty at present. A file listed in both is read once.

Constraints
-----------

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Clock ``clk``
     - 2778 ps (360 MHz)
   * - Maximum input and output delay
     - 694.5 ps (a quarter of the period) on every port except ``clk``
   * - Minimum input and output delay
     - 20 ps on every port except ``clk``
   * - ``rst_n``
     - false path
   * - Setup corner
     - WC (SS libraries and ``fakeregfile_64x64``)
   * - Hold corner
     - BC (FF libraries and ``fakeregfile_64x64``)

The quarter-period budget assumes that unit outputs are registered. The issue loop is the exception. It lies inside ``qs_issue_loop``, which holds the scheduler's second stage, the maintenance choice and ``qs_timing_engine``, so the loop is timed by synthesizing that module (``make synth UNIT=qs_issue_loop``). Its ports to ``qs_scheduler`` are registered on both sides. For ``qs_issue_loop`` the summary is followed by a ``LOOP`` line, the worst path through the picks and the maintenance command handed to the timing engine (nets ``il_te_*``), with its start, end, arrival and slack. The loop budget is 2.5 ns of arrival. When ``qs_timing_engine`` is synthesized alone, its pick and maintenance inputs carry the quarter-period input delay, which stands for stage two, and its outputs are registered. ``rst_n`` is released by the synchronizer in the top level, and its tree is unbuffered before placement, so it is not timed here.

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
     - 21589
     - 18
     - 1371.0
     - 0.0
     - ``u_wbuf/beat_q[5]`` to ``hp_reg_idle``
   * - qs_qos_admit
     - 19808
     - 0
     - 304.5
     - 0.0
     - ``sc_qa_hold[0]`` to ``hp_qa_rd_ready[4]``
   * - qs_cmd_queue
     - 151285
     - 0
     - 721.8
     - 0.0
     - ``sch_cq_cas[1]`` to ``cq_phy_rd_tag[10]``, an input-to-output path. Measured before the summary gained the ``high``, ``tier`` and ``dep_src`` fields, and not measured since.
   * - qs_scheduler
     - 118223
     - 0
     - -2203.2
     - not recorded
     - the drain flop (fanout 524, unbuffered before placement) through the direction multiplexer of the batch view into a pick tree
   * - qs_timing_engine
     - 39986
     - 0
     - 688.3
     - 0.0
     - ``il_te_maint`` to ``te_all_idle``
   * - qs_issue_loop (flat)
     - 53559
     - 0
     - 922.1
     - 0.0
     - not recorded. The loop line reports 1777.6 ps of arrival through the ``il_te_*`` nets.
   * - qs_refresh_rh
     - 54859
     - 3
     - 786.6
     - 0.0
     - ``u_bill/s2_q`` (the billing index sums) through the per-source totals, the largest total and the rotating tie pick to ``rh_qa_service``
   * - qs_init_power
     - 2932
     - 0
     - 1168.9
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
     - 44733
     - 16
     - 1012.7
     - 0.0
     - ``sc_rr_data[517]`` to ``ram_bypass_q``
   * - qs_phy_if
     - 64465
     - 10
     - 1153.8
     - 0.0
     - the command slot input (then ``te_phy_slots[119]``) to ``u_wr_target_fifo/storage_q[45][10]``. Measured before the input became ``il_phy_slots`` with fixed slots, and not measured since.
   * - qs_ras
     - 74673
     - 0
     - 141.1
     - 0.0
     - ``cfg[387]`` to a marking count register
   * - qs_regs
     - 17567
     - 0
     - 715.3
     - 0.0
     - ``paddr[5]`` to ``prdata[2]``, the decode of a transfer whose setup phase fell in reset

``qs_timing_engine`` meets its cell and slack budgets. Its worst path starts at the maintenance command input, whose quarter-period input delay stands for stage two. ``qs_issue_loop``, synthesized flat, meets its slack budget and the 2.5 ns loop budget. That run used the timing engine one edit before the version in the tree and has not been repeated on the final version. ``qs_scheduler`` misses both its budgets after two attempts. The first attempt on the rebuilt stage one gave 162,216 cells and -2677.2 ps, and the second, whose RTL is in the tree, gives the figures above. The drain flop of its critical path selects the read or the write table for every leaf of the batch view.

The worst paths of ``qs_cmd_queue`` and ``qs_regs`` run from an input port to an output port without a register, so each uses the input and the output budget in one cycle. ``qs_cmd_queue``, ``qs_scheduler``, ``qs_issue_loop``, ``qs_refresh_rh``, ``qs_ecc_rd``, ``qs_ecc``, ``qs_read_return``, ``qs_phy_if`` and ``qs_ras`` are past the 40,000 cells that one layout run can take.

Before placement the hold check at BC fails by about 30 ps on ``qs_host_port``, ``qs_read_return``, ``qs_phy_if`` and ``qs_refresh_rh``, and by 2 ps on ``qs_ecc``. In each case a port drives a macro pin through little or no logic, with only the 20 ps minimum input delay in front of it. The figure is given for completeness, because hold is repaired after clock tree synthesis.
