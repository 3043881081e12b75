Synthesis
=========

Each unit is synthesized on its own with the stock OpenROAD flow for ASAP7, from one configuration (``syn/config.mk``) and one constraint file (``syn/constraint.sdc``). Yosys reads the sources through the slang frontend with ``QS_ASAP7_MACROS`` defined, so every ``qs_ram_1r1w`` instance becomes a tile of ``fakeregfile_64x64`` macros. Synthesis is hierarchical. Yosys's own ABC pass is skipped (``SYNTH_ARGS = -noabc``) and ``ADDER_MAP_FILE`` is empty, so the logic is mapped by the flow's ABC speed script. The netlist is then timed by OpenSTA before placement, with ideal clocks and no wire parasitics.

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

The quarter-period budget assumes that unit outputs are registered. The issue loop is the exception. It lies inside ``qs_issue_loop``, which holds the scheduler's second stage, the maintenance choice and ``qs_timing_engine``, so the loop is timed by synthesizing that module (``make synth UNIT=qs_issue_loop``). Its ports to ``qs_scheduler`` are registered on both sides. For ``qs_issue_loop`` the summary is followed by a ``LOOP`` line, the worst path through the picks handed to the timing engine (nets ``sch_te_req``), with its start, end, arrival and slack. The loop budget is 2.5 ns of arrival. When ``qs_timing_engine`` is synthesized alone, its request ports carry the quarter-period input delay and its ``te_sch_placed`` output the output delay, which stand for the two halves of the loop. ``rst_n`` is released by the synchronizer in the top level, and its tree is unbuffered before placement, so it is not timed here.

Results
-------

Every figure below was measured with ``make synth UNIT=<unit>`` on the sources of the unit at the time. Cells include the ``fakeregfile_64x64`` macros, whose count is given separately. WNS and TNS are setup figures at the WC corner before placement. The budgets of the plan are at most 80,000 cells for ``qs_scheduler`` and at most 40,000 cells for ``qs_timing_engine`` per subchannel, each synthesizing within 30 minutes, with the issue loop under 2.5 ns.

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
     - ``sch_cq_cas[1]`` to ``cq_phy_rd_tag[10]``, an input-to-output path
   * - qs_scheduler
     - 208722
     - 0
     - 2.1
     - 0.0
     - ``cfg[648]`` to ``sch_il_pre_win[21]``. Measured on an earlier version of the rebuilt stage one with a two-bit key. The version in the tree did not finish synthesis in 40 minutes.
   * - qs_timing_engine
     - 55018
     - 0
     - -1125.8
     - not recorded
     - an input through the index decode (fanout 92), the mask muxes, the four placements, a 13-bit compare and a broadcast to 64 banks (fanout 71) to ``te_all_idle``, arriving at 3871 ps
   * - qs_issue_loop
     - 69666
     - 0
     - -3591.8
     - -9631025.1
     - ``rh_sch_maint[36]`` (the maintenance choice) through stage two and the placements to ``u_timing_engine/te_all_idle``, arriving at 6337 ps. The loop line reports 6198 ps through the picks.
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
     - ``te_phy_slots[119]`` to ``u_wr_target_fifo/storage_q[45][10]``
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

``qs_timing_engine`` misses both its budgets after two attempts. The figure above is the first attempt, whose RTL is in the tree. A second attempt that took the wide compares off the slot path and read bank state through a one-hot decode gave 68,723 cells and -1775.6 ps and was reverted. ``qs_scheduler`` misses its area budget by a factor of about 2.6. Its 32 pick trees over 160 entries take about 126,000 cells, and the rest about 82,500. A second attempt on the version in the tree did not finish in 40 minutes, in the final ABC step. ``qs_issue_loop`` did not finish synthesis in 40 minutes at the first attempt. The second attempt, with the timing engine in the tree, finished in about 14 minutes and gives the loop: the worst path through the picks handed to the timing engine arrives at 6198 ps against the 2.5 ns budget, starting at the refresh unit's maintenance request and ending at the timing engine's state registers. The loop budget is therefore missed by a factor of about 2.5.

The worst paths of ``qs_cmd_queue`` and ``qs_regs`` run from an input port to an output port without a register, so each uses the input and the output budget in one cycle. ``qs_cmd_queue``, ``qs_scheduler``, ``qs_timing_engine``, ``qs_ecc_rd``, ``qs_ecc``, ``qs_phy_if`` and ``qs_ras`` are past the 40,000 cells that one layout run can take.

Before placement the hold check at BC fails by about 30 ps on ``qs_host_port``, ``qs_read_return``, ``qs_phy_if`` and ``qs_refresh_rh``, and by 2 ps on ``qs_ecc``. In each case a port drives a macro pin through little or no logic, with only the 20 ps minimum input delay in front of it. The figure is given for completeness, because hold is repaired after clock tree synthesis.
