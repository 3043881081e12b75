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

Every figure below was measured with ``make synth UNIT=<unit>`` on the sources in the tree at the time. Cells include the ``fakeregfile_64x64`` macros, whose count is given separately. WNS and TNS are setup figures at the WC corner.

.. list-table::
   :header-rows: 1

   * - Unit
     - Make target
     - Cells
     - Macros
     - WNS (ps)
     - TNS (ps)
     - Corner
   * - qs_host_port
     - ``make synth UNIT=qs_host_port``
     - 21589
     - 18
     - 1371.0
     - 0.0
     - WC
   * - qs_qos_admit
     - ``make synth UNIT=qs_qos_admit``
     - 5758
     - 0
     - 588.8
     - 0.0
     - WC
   * - qs_read_return
     - ``make synth UNIT=qs_read_return``
     - 44733
     - 16
     - 1012.7
     - 0.0
     - WC
   * - qs_phy_if
     - ``make synth UNIT=qs_phy_if``
     - 64465
     - 10
     - 1153.8
     - 0.0
     - WC
   * - qs_refresh_rh
     - ``make synth UNIT=qs_refresh_rh``
     - 661
     - 0
     - 1646.5
     - 0.0
     - WC
   * - qs_init_power
     - ``make synth UNIT=qs_init_power``
     - 1078
     - 0
     - 1741.5
     - 0.0
     - WC
   * - qs_regs
     - ``make synth UNIT=qs_regs``
     - 14991
     - 0
     - 1240.2
     - 0.0
     - WC
   * - qs_cmd_queue
     - ``make synth UNIT=qs_cmd_queue``
     - 134926
     - 0
     - 709.8
     - 0.0
     - WC

Worst paths
-----------

.. list-table::
   :header-rows: 1

   * - Unit
     - Start
     - End
     - Slack (ps)
   * - qs_host_port
     - ``u_wbuf/beat_q[5]``
     - ``hp_reg_idle``
     - 1371.0
   * - qs_qos_admit
     - ``cfg[461]``
     - ``hp_qa_wr_ready[1]``
     - 588.8
   * - qs_read_return
     - ``sc_rr_data[517]``
     - ``ram_bypass_q``
     - 1012.7
   * - qs_phy_if
     - ``te_phy_slots[119]``
     - ``u_wr_target_fifo/storage_q[45][10]``
     - 1153.8
   * - qs_refresh_rh
     - ``cfg[566]``
     - ``rh_sch_maint[35]``
     - 1646.5
   * - qs_init_power
     - ``cfg[651]``
     - ``wait_q[12]``
     - 1741.5
   * - qs_regs
     - ``sc_reg_status[0]``
     - ``evt_cnt_q[191]``
     - 1240.2
   * - qs_cmd_queue
     - ``sch_cq_cas[1]``
     - ``cq_phy_rd_tag[18]``
     - 709.8

The worst paths of ``qs_qos_admit`` and ``qs_cmd_queue`` run from an input port to an output port without a register (configuration to the ready outputs, and the scheduler's CAS issue to the RD tag for the PHY interface), so each uses the input and the output budget in one cycle. Both meet timing under these budgets, but the neighbouring unit must also keep its side of such a path within a quarter of the period. ``qs_cmd_queue`` is far past the 40,000 cells that one layout run can take.

Before placement the hold check at BC fails by 30 ps on ``qs_host_port``, ``qs_read_return`` and ``qs_phy_if``. In each case a port drives a macro address or data pin (hold time 50 ps) through no logic, with only the 20 ps minimum input delay in front of it. The figure is given for completeness, because hold is repaired after clock tree synthesis.

Units not measured
------------------

.. list-table::
   :header-rows: 1

   * - Unit
     - Reason
   * - qs_timing_engine
     - Synthesis did not finish. Technology mapping in ABC ran for more than 20 minutes on about 424,000 generic gates and was stopped so that the other units could be measured.
   * - qs_scheduler
     - Synthesis did not finish. It was stopped after 10 minutes, still in the generic optimization passes before technology mapping, so that the figures could be recorded.
   * - qs_issue_loop_syn
     - Not run, because it contains the timing engine and the scheduler. The issue loop delay is therefore not measured.
   * - qs_ecc
     - Not run, for lack of time after the units above.
