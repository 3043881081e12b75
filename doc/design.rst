Microarchitecture
=================

Quickstep-DDRC runs on one clock, ``clk``, at 360 MHz, which is one eighth of the 2880 MHz DDR5 CK. The reset input ``rst_n`` is asserted asynchronously and released through a two-stage synchronizer (``qs_reset_sync``) in ``qs_ddrc``. Every unit resets from the synchronized copy. One controller cycle carries eight CA slots and one BL16 burst per subchannel, so the datapath moves one 64-byte line per cycle in each subchannel.

Four host ports split AXI bursts into line requests. One admission unit inserts at most one request per cycle into each of the two subchannels. A subchannel contains a command queue, a scheduler, a timing engine, a refresh unit, an init and power unit, the ECC datapath and a PHY interface, and it ends at its own DFI-style phase-slot interface. Read data returns through ECC into the reorder buffer of the requesting port. The register block drives the configuration bundle ``qs_cfg_t`` from flops to every unit, and the RAS manager collects error events from both subchannels.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 18 20 8 8 46

   * - Unit
     - Module
     - Tag
     - Instances
     - Holds
   * - Host port
     - ``qs_host_port``
     - hp
     - 4
     - Burst splitters, address map, write buffers, B ordering
   * - QoS and admission
     - ``qs_qos_admit``
     - qa
     - 1
     - Share and hammer buckets, billing, per-source queue occupancy, reserved and shared entries, escalation and throttling, one arbiter per subchannel
   * - Command queue
     - ``qs_cmd_queue``
     - cq
     - 2
     - 96 read and 64 write entries, address dependencies, forwarding, merge-slot and release bookkeeping
   * - Scheduler
     - ``qs_scheduler``
     - sch
     - 2
     - Stage one (per-bank-group CAS, ACT and PRE winners), write batching, hit counters, service record
   * - Issue loop
     - ``qs_issue_loop`` (``qs_il_stage2``, ``qs_il_maint``)
     - il
     - 2
     - Stage two, maintenance choice, issue results, DFI command records, and the timing engine
   * - Timing engine
     - ``qs_timing_engine``
     - te
     - 2
     - Rule timers in whole cycles per bank, bank group and rank, bank table, rank power states, registered legal and soon bits
   * - Refresh and row hammer
     - ``qs_refresh_rh``
     - rh
     - 2
     - Refresh credits, REFab and REFsb requests, RAA counts, row trackers, RFM requests and billing
   * - ECC
     - ``qs_ecc`` (``qs_ecc_wr``, ``qs_ecc_rd``)
     - ecc
     - 2
     - Encoder, syndrome, decoder, merge buffer, correction buffer
   * - Init and power
     - ``qs_init_power`` (``qs_ip_rank``)
     - ip
     - 2
     - Power-up sequence, mode-register mailbox, periodic ZQ, power-down and self-refresh
   * - PHY interface
     - ``qs_phy_if``
     - phy
     - 2
     - Command register, write data alignment, read tags, read burst gathering
   * - Read return
     - ``qs_read_return``
     - rr
     - 4
     - Two 64-line reorder-buffer banks per port, per-ID order, R channel
   * - Registers
     - ``qs_regs``
     - reg
     - 1
     - APB4 slave, register file, start check, counters, interrupt
   * - RAS manager
     - ``qs_ras``
     - ras
     - 1
     - Error log, per-device counters, device marks and automatic marking, patrol scrub, write-back buffers

``qs_subchannel`` instantiates the per-subchannel units, with the timing engine inside ``qs_issue_loop``. The unit tags form the source and destination part of signal names (``cq_phy_rd_tag``), and the suffix ``_q`` marks a flop output. The issue loop is the scheduler's second stage, so the signals it exchanges with the queue, ECC, refresh and init units keep the scheduler's tag (``sch_cq_cas``, ``rh_sch_maint``). Data outputs are registered at their source. The exceptions are the readies and slot numbers of the host-port handshakes, the write-buffer read mux in ``qs_subchannel``, and the tags that the command queue derives from its registered CAS input. The issue loop, from the stage-two picks through the timing engine back to its legal bits, is combinational only inside ``qs_issue_loop``, and every output of ``qs_issue_loop`` and ``qs_scheduler`` is registered.

Interfaces between units
~~~~~~~~~~~~~~~~~~~~~~~~

Interfaces with a ready signal use the AXI valid and ready rule. Interfaces without one carry no back-pressure, and the receiver must accept each valid cycle. The sender guarantees room by its accounting, as noted in the last column.

.. list-table::
   :header-rows: 1
   :widths: 26 10 10 54

   * - Signal group
     - From
     - To
     - Content and flow control
   * - ``hp_qa_rd_*``, ``hp_qa_wr_*``
     - hp
     - qa
     - ``qs_line_req_t`` at the head of each request FIFO, one read and one write FIFO per subchannel. Valid and ready.
   * - ``hp_rr_alloc_*``, ``rr_hp_alloc_*``
     - hp
     - rr
     - Reorder-buffer slot for one read line (``qs_rd_alloc_t`` and AXI ID). Valid and ready, and the slot number returns in the same cycle.
   * - ``qa_sc_insert*``
     - qa
     - cq
     - One ``qs_line_req_t`` per cycle. No ready, because admission counts free entries.
   * - ``sc_qa_retire``
     - cq
     - qa
     - Entries retired per source and queue in the previous cycle.
   * - ``sc_qa_service``
     - sch
     - qa
     - Bursts, ACTs and billed turnaround of the cycle with the source charged for each, and the RFM time billed to every source. Admission registers it before use.
   * - ``sc_qa_hold``
     - ip
     - qa
     - Stops admission to the subchannel. Tied low.
   * - ``sc_hp_wbuf_rd``, ``hp_sc_wbuf_data``
     - sc
     - hp
     - Write-buffer read request (port and slot). The line and strobes follow two cycles later.
   * - ``sc_hp_wbuf_rel``
     - cq
     - hp
     - Write-buffer slot release.
   * - ``sc_rr_data``, ``sc_rr_status``
     - ecc
     - rr
     - Return stream, at most one line write and one status per cycle. No ready, because the slot was allocated before the request was offered.
   * - ``sc_ras_event``
     - ecc
     - ras
     - One error event per cycle per subchannel.
   * - ``ras_sc_mark``
     - ras
     - ecc
     - Device mark per subchannel and rank.
   * - ``ras_qa_*``
     - ras
     - qa
     - Scrub read and write-back requests, one of each per subchannel. Valid and ready, payload held until taken except that the urgent bit of a scrub read may rise.
   * - ``reg_sc_mr_req``, ``sc_reg_mr_rsp``
     - reg
     - ip
     - Mode-register mailbox request pulse and completion pulse.
   * - ``sc_reg_status``
     - sc
     - reg
     - Init done, quiescent, self-refresh state and per-cycle event pulses decoded from the DFI command slots.

Inside a subchannel the units exchange the following.

.. list-table::
   :header-rows: 1
   :widths: 30 10 10 50

   * - Signal group
     - From
     - To
     - Content and flow control
   * - ``cq_sch_rd_entry``, ``cq_sch_wr_entry``
     - cq
     - sch
     - Registered summary (``qs_cq_entry_t``) of all 96 read and 64 write entries.
   * - ``sch_il_cas_win``, ``sch_il_act_win``, ``sch_il_pre_win``
     - sch
     - il
     - Stage-one winners, one CAS, one ACT and one PRE record per bank group (``qs_sch_cas_win_t``, ``qs_sch_act_win_t``, ``qs_sch_pre_win_t``, 16 of each). Registered, except the row of the CAS record, which a 4-to-1 select takes from registered open rows.
   * - ``sch_il_drain``, ``sch_il_work``, ``sch_il_row_held``
     - sch
     - il
     - Batch direction, queued work per rank and bank index (8 bits) for the maintenance choice, and the row hold of every bank (64 bits) for soft closes. Registered.
   * - ``il_sch_issue``
     - il
     - sch
     - Issue record of the previous cycle (``qs_sch_issue_t``, 351 bits): entry and bank of the CAS and the ACT, the banks changed, and the close mask with its soft part, the chosen request's banks and the banks that its PREab closes. Registered.
   * - ``il_te_cas_pick``, ``il_te_act_pick``, ``il_te_pre_pick``
     - il
     - te
     - Stage-two picks of the cycle, each a valid bit and a bank index, with the write and auto-precharge bits of the CAS and the row of the ACT (9, 25 and 7 bits). Combinational, inside ``qs_issue_loop``.
   * - ``il_te_maint``
     - il
     - te
     - Maintenance command chosen a cycle ahead (``qs_dfi_cmd_t``, 62 bits). Registered.
   * - ``il_te_maint_issue``
     - il
     - te
     - The maintenance command issues in this cycle (1 bit). Combinational, inside ``qs_issue_loop``.
   * - ``te_il_act_legal``, ``te_il_rd_legal``, ``te_il_wr_legal``, ``te_il_pre_legal``
     - te
     - il
     - Per bank (64 bits each), the command is legal in this cycle. Registered.
   * - ``te_il_maint_legal``
     - te
     - il
     - Per rank, the legal bit of each maintenance kind in this cycle (``qs_te_maint_legal_t``, 2 x 18 bits). Registered.
   * - ``te_sch_act_rdy``, ``te_sch_rd_rdy``, ``te_sch_wr_rdy``, ``te_sch_pre_rdy``
     - te
     - sch
     - Per bank (64 bits each), the command is legal in the next cycle if this cycle issues nothing. Registered.
   * - ``te_cq_bank_open``, ``te_cq_open_row``
     - te
     - cq, sch
     - Bank table after the previous cycle's commands (64 open bits and 64 rows of 18 bits). Registered.
   * - ``sch_cq_cas``, ``sch_cq_bank_evt``
     - il
     - cq
     - CAS issued (queue, index, RD or WR, auto-precharge) and up to four bank events (ACT, PRE, auto-precharge, PREab). Registered.
   * - ``il_phy_slots``
     - il
     - phy
     - Eight command records (``qs_dfi_cmd_t``, 8 x 62 bits) with each command at its fixed slot, in the cycle after the commands issue. Registered.
   * - ``cq_phy_rd_tag*``
     - cq
     - phy
     - ``qs_rd_tag_t`` of the RD in ``il_phy_slots``, in the same cycle.
   * - ``cq_ecc_wr_tag*``
     - cq
     - ecc
     - ``qs_wr_tag_t`` of the WR in ``il_phy_slots``, in the same cycle.
   * - ``ecc_phy_wr_*``
     - ecc
     - phy
     - Encoded 640-bit burst, four cycles after the WR tag.
   * - ``phy_ecc_rd_*``
     - phy
     - ecc
     - Whole 640-bit read burst and its tag.
   * - ``ecc_sch_rd_credit_ok``, ``sch_ecc_rd_issue``
     - ecc
     - il
     - Correction-buffer credit for the next RD, and the RD issued.
   * - ``ecc_cq_merge_done``
     - ecc
     - cq
     - Old data of a read-modify-write is in the merge buffer, with its poison flag.
   * - ``cq_fwd_wbuf_rd``, ``cq_ecc_fwd``, ``ecc_cq_fwd_ready``
     - cq
     - hp, ecc
     - Forward of a full-line write to a queued read.
   * - ``rh_sch_maint``, ``sch_rh_maint_ack``
     - rh
     - il
     - Refresh or RFM request and its registered acknowledge. Urgent requests are held until acknowledged, except a ready REFsb whose index is no longer ready or is held back by its rank's round, and any request whose rank can no longer take a command, and others may be withdrawn.
   * - ``rh_sch_act_block``
     - rh
     - sch, il
     - Per-bank ACT block.
   * - ``rh_sch_close``, ``rh_sch_urgent``
     - rh
     - il
     - Per bank, its refresh target is urgent, and the OR of those bits. Registered.
   * - ``sch_rh_act``
     - il
     - rh
     - Every ACT issued, with its row and source.
   * - ``sch_rh_hi_work``
     - sch
     - rh
     - Banks with queued high-class work, for the REFsb index choice.
   * - ``sch_il_work``
     - sch
     - rh
     - The same rank and bank indexes with queued work, for the due REFsb.
   * - ``te_rh_refsb_ready``
     - il
     - rh
     - REFsb legal bits of the timing engine, for the ready REFsb.
   * - ``rh_qa_service``
     - rh
     - qa
     - RFM billing and the new-row bill, merged into the subchannel's service record.
   * - ``ip_sch_maint``, ``sch_ip_maint_ack``, ``ip_run``
     - ip
     - il
     - Init, power, ZQ and mailbox commands, and permission to serve the queues.
   * - ``ip_sch_act_block``
     - ip
     - sch, il
     - Banks of ranks in self-refresh or waiting for the refresh after SRX, ORed into the refresh unit's ACT block.
   * - ``ip_rh_rank_asleep``
     - ip
     - rh
     - Ranks in self-refresh, from the cycle after the SRE acknowledge to the SRX acknowledge. Their interval counting and requests stop, and their credits are held, a negative one raised to zero.
   * - ``rh_sch_maint`` (ungated), ``cq_rank_busy``
     - rh, cq
     - ip
     - Refresh wanted and queued work per rank, the wake and idle inputs of the power logic.
   * - ``ip_qa_hold``
     - ip
     - qa
     - Admission hold during self-refresh entry (``sc_qa_hold``).

Host port
---------

A host port holds, per direction, a burst splitter and a small mapped-line FIFO, and per subchannel an eight-entry request FIFO. The write side adds a four-entry write descriptor FIFO, a one-line staging register, one write buffer per subchannel (``qs_ram_1r1w``, 64 x 576 bits, line and strobes) with a 64-bit free map, and the B tracker of 32 outstanding bursts.

Lines leave each mapped-line FIFO in order, so a line that waits for the full request FIFO of one subchannel also holds back the port's lines for the other. The request FIFOs are eight deep to shorten those waits. Sixteen entries would take the port past its layout budget of 40,000 cells (33,430 cells after synthesis, against 25,423 at eight).

Splitting and mapping
~~~~~~~~~~~~~~~~~~~~~

``qs_host_split`` registers an accepted burst and emits one line per cycle with its line address, beat count and a last flag. Beats that fall in one line are counted into one line. A FIXED burst, and a WRAP burst whose wrap region fits in one line, become one line. A larger WRAP burst wraps its line address inside the region. A WRAP burst with an illegal length is split as INCR, and an AxSIZE above 6 is taken as 6. The splitter accepts the next burst in the cycle that its last line leaves. AxLOCK, AxCACHE, AxPROT, AxQOS and WLAST are ignored, so an exclusive access is performed as a normal one and answered OKAY.

``qs_host_amap`` maps the line address between the splitter and the mapped-line FIFO without a register. Subchannel, rank, bank group, bank, row, low column and high column are each a run of line-address bits at a programmed offset. The rank run has zero width with one rank, and the bank and row widths follow the density. The subchannel, rank, bank-group and bank bits are XORed with the parity of a programmed mask over the row field. A line with any address bit set above the configured capacity is marked DECERR.

Reads
~~~~~

The line at the head of the read mapped-line FIFO asks the read return for a slot when the request FIFO of its subchannel has room. The slot number comes back in the same cycle and is written into the request. A DECERR line takes a slot, which is complete at once, and sends no request. The AR channel is not gated by reorder-buffer space, so a full reorder buffer holds lines in the mapped-line FIFO and then stalls the splitter. A single-line read leaves the splitter in cycle 1 after the AR handshake, takes its slot and enters the request FIFO in cycle 2, and is offered to admission in cycle 3.

Writes
~~~~~~

AWREADY requires a free B tag. WREADY requires a descriptor at the head of the write descriptor FIFO and, unless the line is DECERR, a free buffer slot and request FIFO room in its subchannel. Beats of one line merge into the staging register, later bytes over earlier ones. The last beat of the line writes data and strobes into the lowest free slot and pushes the request, with ``full`` set when all 64 strobes are set. A DECERR line drops its data. A single-beat write whose beat is waiting is offered to admission in cycle 3 after the AW handshake.

The B tracker counts, per burst, lines stored minus lines taken by admission. The head burst answers once its last line has been stored and its count is zero, so B is sent after every line of the burst has been granted by admission. Responses leave in AW order through one register. BRESP is DECERR when any line of the burst was out of range.

The subchannel reads a slot with ``sc_hp_wbuf_rd``. The RAM read and an output register make the data valid two cycles later, in ``hp_sc_wbuf_data``. A slot returns to the free map on ``sc_hp_wbuf_rel``. All readies stay low until the cycle after reset.

Line requests carry class NORMAL from the port. Admission replaces it with the programmed class of the port.

QoS and admission
-----------------

``qs_qos_admit`` holds the entry accounting and one arbiter per subchannel, and ``qs_qos_bucket`` holds the share and hammer buckets and turns them into a tier per source. Constants shared by the two are in ``qs_qos_pkg``. Every decision input is a flop, so there is no combinational path from the configuration or from the service reports to a ready.

Entry accounting
~~~~~~~~~~~~~~~~

Admission keeps, per subchannel, the number of read and write entries held by each of its five sources (four ports and the RAS manager) and the total per queue. The reserves, the shared capacity per queue (the queue depth minus the sum of the reserves), a quarter of the shared capacity and CTRL.HOLD are registered from the configuration. A requester is open when all of the following hold:

* the subchannel is not held (``sc_qa_hold``), and for a host port the registered hold is clear,
* the queue total is below its depth,
* the source holds fewer entries than its reserve, or the request is escalated and the queue's shared use is below the shared capacity, or the shared use is below the shared capacity minus ``ESC_HEADROOM`` (4, registered beside the capacity) and, when the source's registered in-profile flag is clear, below a quarter of the capacity. The quarter rule applies only while a source with its in-profile flag set holds more entries of the queue than its reserve (five compares of the registered counts), and it is skipped in a cycle that follows a service report without ``cas_valid``, registered per subchannel. For the read queue a slow reader does not count.
* for a read, the source holds fewer read entries than its registered read limit.

The slow level and the read limit come from two 7-bit saturating counts per subchannel and source, the read retirements of the current window of 256 cycles and those of the last one, with an 8-bit free-running window counter shared by both subchannels. The slow level (``TURNOVER_FLOOR``, 8, plus the larger count) and the limit (RSV_RD plus the slow level) are formed from the next-state counts and registered, so the eligibility path sees one registered compare per source. Both reset to all ones, so nothing is slow or limited before the first update.

Retirements arrive one cycle after the command queue retires the entries, so occupancy can read one entry high for a cycle, never low.

Billing pipeline
~~~~~~~~~~~~~~~~

``qs_qos_bucket`` registers both subchannels' ``sc_qa_service`` and then works in four stages.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Stage
     - Work
   * - 1
     - Per source, the cost of the report (bursts, turnaround and RFM cycles) and the hammer part (ACT_COST per ACT, RFM cycles). The new-row fields of the report are not read. The satisfied flag of each source, from its current level (at least 512), its refusal count (below 8), its want count (below 16) and a zero RFM part for it in the report. The source billed for each turnaround, the first set bit of ``turn_srcs`` after the source billed last, kept per subchannel. The total cost C of the cycle and the cost C_U of the sources that are not satisfied. The weight of each active source, their sum W and the sum W_U over the active sources that are not satisfied, from the registered activity flags. A compare of the weights with last cycle's, and the sources active now but not in the previous cycle.
   * - 2
     - Earnings w(s) * C or w(s) * C_U (4 x 11 bits) and charges cost(s) * W or cost(s) * W_U (11 x 7 bits) into flops, the pair chosen by the source's satisfied flag.
   * - 3
     - Share levels: a 20-bit sum of the 16-bit level, the earning and the negated charge, clamped to -32768 and the ceiling of 1024. A positive level enters the sum as zero when the weights changed with this report, or when its source has just become active after 1,023 inactive cycles, which a saturating 10-bit counter per source measures. Both flags are carried from stage 1 beside the report. Hammer levels: a 19-bit sum of the 17-bit level, the refill and the negated charge, clamped to plus or minus the budget.
   * - 4
     - Flags: in profile (sign of the level), throttled (level at or below zero sets it, a quarter of the budget rounded up clears it), and the tier of each source.

The out-of-profile tier needs the order of the five levels. Stage four compares every pair on the upper eight bits of the level (ten 8-bit comparisons with the sign bit inverted) and counts, for each source, the levels above its own. That count is the source's rank, and equal upper bits give equal ranks. Doing this once per cycle for five sources keeps level comparisons out of the per-subchannel arbiters, which only see a 4-bit tier. Ranking on the full level would let the highest source win every cycle until its charges arrive, about a queue residence later, so one port would fill the queue in long runs and leave the scheduler fewer streams to interleave. In steps of 256, close sources share a tier and take turns.

A source is active when any of its four requesters is valid or any of its four held counts is nonzero, registered once. It is refused when any of its four requesters is valid and not granted, other than a read of a slow reader in that subchannel, registered once, and a saturating 4-bit counter per source counts refused cycles up and other cycles down. A host port is short when one of its AXI AR, AW and W channels waits, neither subchannel grants it and it is a slow reader in neither, registered once from the top-level valid and the host port's ready, and a 6-bit counter per port adds 8 up to 63 in a short cycle and subtracts one otherwise. The refill timer is a free-running 6-bit counter from reset.

The satisfied flag needs all of its conditions. A saturating port also rises to the ceiling when another source pays large RFM charges, and if it then counted as satisfied the payer would be the only source left in the second sum and its charges would cancel, so a saturating port is kept out by its refusals. A port at its intake limit is still refused now and then when another source of its tier wins the round robin, and the band from 512 to the ceiling keeps it from dropping out for a single cycle, because every such exit hands its clipped earnings to the others as debt. The want count covers a port that admission never refuses but that takes less than its intake limit, because its reorder buffer or write buffer is full and its AXI transfers wait. Such a port waits in runs of a few cycles between runs of admissions, so the count rises by 8 and saturates at 63 to carry it through a run of 16 admissions, and its threshold of 16 keeps the single wait of an AXI handshake from taking a light port out of the satisfied set.

Arbitration
~~~~~~~~~~~

Each requester's tier is 9 when it is escalated, and otherwise the registered tier of its source: 8, 7 and 6 for a port in profile with class high, normal and low, 5 for the RAS manager in profile, and 4 down to 0 for a source out of profile by rank. The eligible requesters mark the tiers present in a 10-bit vector, the highest one is isolated, and the requesters in it drive ``qs_rr_arb``. The arbiter's mask advances on every grant, whatever the tier. The grant is the ready of the requester, and the insert is registered, so ``qa_sc_insert`` follows the grant by one cycle. Admission sets the source, the class (the port's programmed class, or SCRUB for the RAS manager) and ``urgent`` when the request was escalated.

Escalation
~~~~~~~~~~

Each of the twenty requesters has a 16-bit wait counter that counts while its request waits and clears on a grant or when the request is absent. The escalation flag is registered as the next wait compared with ``esc_age``, so it is ready at the start of the cycle in which the wait reaches the threshold. A request that arrives with ``urgent`` set is escalated at once.

The command queue counts each entry's age in 16 bits, the width of ``esc_age``, and compares the full count, so every programmed ``esc_age`` escalates. The scheduler's summary keeps its 10-bit ``age`` field, which shows the count saturated at 1023.

Throttling
~~~~~~~~~~

Each port has a 16-bit gap counter, loaded with THROTTLE_INTERVAL minus one on every admission of the port in either subchannel and counted down to zero, and a turn bit that names the subchannel allowed first. A throttled port is eligible only while its gap is zero, and in the subchannel without the turn only when the other subchannel has no open request of the port. The turn moves to the other subchannel whenever only one subchannel admits the port. The gap runs for unthrottled ports as well, so a port that becomes throttled right after an admission waits out the interval.

Command queue
-------------

The command queue holds a 96-entry read table and a 64-entry write table in flops. Each entry keeps its request (source, class, slot, DRAM address), a state, a row-hit flag, a 16-bit saturating age and its dependency links. The queue also holds a 16-bit merge-slot free map, an eight-entry release FIFO and one forward request register.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Table
     - State
     - Meaning
   * - Read
     - NEED_RD
     - Waits for its RD.
   * - Read
     - BLOCKED
     - Waits for the WR of the write named in its dependency index.
   * - Read
     - FWD
     - Served from the write buffer of the write named at insert. Hidden from the scheduler.
   * - Write
     - NEED_RD
     - Partial write waiting for its read-modify-write RD.
   * - Write
     - WAIT_MERGE
     - RD issued, old line not yet in the merge buffer.
   * - Write
     - NEED_WR
     - Waits for its WR.

Insert
~~~~~~

An insert takes the lowest free index of its table and compares its line address with every valid entry of both tables in the same cycle. A write entry whose WR is applied in that cycle is treated as gone.

* A read whose youngest older write to the line is a full write enters FWD. Scrub reads do not forward, because they carry no reorder-buffer slot.
* A read whose youngest older write is partial, or a scrub read behind any write, enters BLOCKED on that write and sets the bit of its source in the write's ``dep_srcs``. The first such read, found while no other read waits on the write, clears the other bits.
* Any other read enters NEED_RD.
* A write links every older read to the line that has no link yet, and it cannot issue its WR while any read links to it.
* A write records the youngest older write to the line and cannot issue its RD or WR until that write's WR has issued. The older entry is marked as having a younger write, so later inserts find the youngest one.

The row-hit flag starts from the timing engine's bank table, corrected by the bank events of the same cycle. Every entry then updates its flag from the four bank events each cycle: an ACT to its bank sets it when the row matches and clears it otherwise, a PRE or auto-precharge to its bank clears it, and a PREab clears it for the rank. Every flag is held clear while ``cfg.start`` is low, because a stop closes the whole bank table, and the events of the last cycles before the stop must not leave a flag set against it.

Scheduler summary
~~~~~~~~~~~~~~~~~

The summary of each entry is registered. It is the state of the entry after this cycle's insert, issue and merge events, so a read inserted in cycle t reaches stage one of the scheduler in cycle t + 1. A write sets ``cas_ok`` one cycle later, because the links from its older reads are only written in its insert cycle. The priority fields (``urgent``, ``high`` and ``tier``) are formed here a cycle ahead, so stage one compares only a few bits per entry.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Field
     - Meaning
   * - ``valid``
     - Entry held. A read in FWD is not shown.
   * - ``cas_ok``
     - Read in NEED_RD. For a write, no older write to the line is pending, the write was not inserted this cycle, and either it is in NEED_RD with four free merge slots, or in NEED_WR with no linked read and room for four records in the release FIFO. The margin of four covers the CASes of the cycles that the summary has not yet seen, including a winner that stage one holds for a second cycle.
   * - ``need_rd``
     - Write in NEED_RD. A read entry shows it set while it waits for its RD.
   * - ``row_hit``
     - The bank is open on the entry's row.
   * - ``wr_dep``
     - Write that a BLOCKED read waits for.
   * - ``rd_dep``
     - Read that a younger write waits for.
   * - ``rd_blocked``
     - Read in BLOCKED, or write waiting for linked reads.
   * - ``urgent``
     - Inserted urgent, or age at or above ``esc_age``. The age is counted in 16 bits, so every ``esc_age`` escalates.
   * - ``high``
     - Class HIGH.
   * - ``tier``
     - Age tier: 0 below 32 cycles, 1 from 32, 2 from 128 and 3 from 512 cycles.
   * - ``dep_srcs``
     - One bit per source with a read in BLOCKED on this write, counted since the first of them. Zero for read entries.
   * - ``src``, ``addr``
     - Copied from the request.

Issue
~~~~~

``sch_cq_cas`` arrives registered, one cycle after stage two issued the CAS, and the queue acts on it in that cycle.

* An RD from the read table retires the entry and sends its tag (destination ROB, or SCRUB for the RAS manager) to the PHY interface.
* An RD from the write table allocates the lowest free merge slot, sends a tag with destination MERGE and moves the write to WAIT_MERGE. ``ecc_cq_merge_done`` later moves it to NEED_WR.
* A WR retires the entry, sends its tag to the ECC write path and pushes a release record. Reads BLOCKED on that write move to NEED_RD in the same cycle.

Retire counts, the per-rank busy flags for refresh and the empty flag are registered.

Forwarding and release
~~~~~~~~~~~~~~~~~~~~~~

One forward is in flight at a time, taken from the lowest-index read in FWD. The request reads the write buffer only when the ECC forward FIFO has room, and ``qs_subchannel`` grants the shared write-buffer read port to it only in cycles that the ECC write path leaves free. On the grant the read retires, and the line reaches the ECC read path two cycles later.

The release FIFO pops its head once no read in FWD names the same write-buffer slot, so a slot that a forward still needs is held. The release is registered, so the host port frees a write-buffer slot two or more cycles after the WR tag, after the ECC write path has read it. The merge slot of a partial write is freed at the same pop. The merge-ok and release-ok conditions keep the margin of four given under Scheduler summary.

Ordering rules
~~~~~~~~~~~~~~

* A read returns the data of the youngest write to its line that was inserted before it, by forwarding for a full write and by waiting for the WR of a partial one.
* A write issues its WR only after every older read to its line has issued its RD.
* Writes to one line issue in insertion order and are not merged. A younger write's RMW RD also waits for the older write's WR.
* A write that a BLOCKED read waits for may issue outside a drain batch (``wr_dep``), and the BLOCKED read does not count as pending for the drain decision.

Not built: write-back and scrub requests do not arrive, because the RAS manager does not generate them. The queue handles a RAS write as a partial write without a write-buffer slot.

Scheduler
---------

The scheduler picks, each cycle, at most one CAS (RD or WR, with or without auto-precharge), one ACT, one PRE and one maintenance command. Stage one (``qs_scheduler``) chooses a CAS, an ACT and a PRE winner per bank group from the registered queue summary and registers them. Stage two, the maintenance choice and the timing engine form ``qs_issue_loop``, which picks among the registered winners in the next cycle. ``qs_issue_loop`` registers what it issued (``il_sch_issue``), and both stages mask it in the next cycle. ``qs_scheduler`` also holds write batching, the hit counters, the high-class work bits for refresh and the service record for admission.

Stage one
~~~~~~~~~

Stage one sees the queue through two views of 96 leaves. The batch view holds the read table during a read batch and the write table during a drain (leaves 64 to 95 are then empty). The crossing view holds the other table, restricted to the commands that may issue against the batch: RMW reads and writes with ``wr_dep`` during a read batch, reads with ``rd_dep`` during a drain, and row hits that opened their row under a soft close (below). An RMW read in a drain is in the batch view. A leaf takes part when its entry is valid, has ``cas_ok`` and is not the entry of the previous cycle's CAS. That entry number is decoded in two halves of four bits, so each leaf ANDs one bit of each. It is a CAS leaf when it is a row hit and a miss leaf otherwise.

Per-bank conditions are formed once per bank from the timing engine's soon bits (``te_sch_*_rdy``, legal in the cycle after the coming one), the bank table, the hit counters and the previous cycle's issue record. A bank that received a command in the previous cycle or is in the close mask is blocked. A bank under a soft close whose row is held for its opener (described under Maintenance) is blocked for everything but its CAS, and for the CAS too in the cycle after the issue record shows one to it.

The hit counter of a bank counts the CASes of the issue record since the bank's last ACT. Stage one registers a winner before the previous one has issued, so up to two CASes to a bank are not yet counted: the CAS of the previous cycle, and the group's held winner, which may issue in the current cycle. The counter is compared with ``HIT_CAP`` less zero, one and two, and these compares are registered with the counter, because they feed the trees and the configuration input arrives late in the cycle. A bank is at its cap for its held winner when the counter plus the previous cycle's CAS reaches the cap, and for a new winner when the held winner on the bank also counts. A new winner of the same entry as the held one is therefore counted twice, so when the last CAS under the cap loses stage two in the cycle its tree turns, it waits for the next turn and the PRE may go first. The compares are loaded from the ``HIT_CAP`` input and the counter's next value, so a new cap applies to the winners formed from the cycle after it reaches the unit input, and at most two CASes chosen under the old cap issue after that.

A row is held for the entry that opened it. From its ACT until the first CAS to the bank no PRE is offered for a miss, escalated or not, because with tRCD ending after tRAS a PRE for another row could otherwise close every row before its CAS and neither request would ever be served. An entry of the batch view cannot issue while the batch has turned to the other table, so its hold is suspended then and resumes if the batch turns back. A drain can therefore close a row opened for a read, and a read batch one opened for a write. An entry that opened its row as a crossing command can issue in either direction and keeps its hold. The hold ends on the third tick of a free-running 64-cycle counter after the ACT, between 129 and 192 cycles later. Miss records are dropped when the batch turns, so the ACT of cycle t was chosen in the direction of cycle t - 1, and the opener counts as crossing when its table differs from that direction. The hold is one flop per bank, set from the next-cycle values of the counter, the opener's table and the direction. While the refresh unit blocks ACTs to the bank, the hold also covers an opener of the other table until the opener's own CAS, because a miss could not open its row before the RFM, whose close then serves the opener.

A second flop per bank is the hold of a soft close (described under Maintenance). It has no direction term, and it ends with the CAS of an entry that opened the row (below), at the hold age, or when the row reaches its hit cap, not with any CAS. Other row hits can therefore issue on the row while the opener waits, and none of them takes the row from it. At the hit cap the cap rule prevails and the opener loses the row. This flop also goes to the issue loop (``sch_il_row_held``), so an RFM never closes a row before its opener's CAS, whichever table the batch serves.

An opener of the other table issues through the crossing pick. Each queue entry has an opener flag, set by its ACT in the issue record and cleared by its own CAS, when the summary shows the entry free, and when it won the crossing pick for a soft bank whose row is no longer held. A second bit per entry, registered from the flag and the soft close of the entry's rank and bank index, places a row-hit entry in the crossing CAS view. A soft close covers whole bank indexes of a rank, so the lookup needs eight values. The crossing winner carries an opener bit, and such a winner takes its group only while its bank is soft and held. A winner whose bank is soft and held but whose CAS is not yet legal keeps the crossing pick, as a dependency does. Without the crossing, a read batch of a few cycles between forced drains opens a row whose RD becomes legal only in the drain, the RFM of that ACT closes the row there, and the read opens it again in the next batch, without end.

Every leaf selects its table with its own copies of the direction flop, one for the batch view and one for the crossing view. Each copy is an instance of ``qs_sch_drain_copy``, which synthesis keeps as a level of hierarchy so that the copies are not merged back into one flop. A bound assertion checks that every copy equals ``sch_il_drain``. The phase counters that turn the trees over their bank groups are copied the same way, because the next phase is known a cycle ahead. Every tree has one copy per slice of 16 leaves, which selects the bank conditions of the slice's group and drives the group compare of its leaves, and every bank group has one copy that selects between a new and a held record. No assertion checks the phase copies.

* RD or WR ready: the bank is open, its soon bit is set, it is not blocked for CAS, and its streak has not ended. A streak ends when the bank is at its hit cap and a miss waits for it, or when the group's miss record wants the bank for an escalated miss and the row has served a CAS or its hold has ended. An escalated miss therefore waits at most the bound of the hold for an opener that keeps losing stage two. A miss waits when the group's miss record wants the bank or when the bank held a miss leaf in the last pass of the group's miss tree, which each group has every four cycles. The cap also ends streaks of crossing commands, and the escalated miss does not. In the cycle after a CAS to the bank's group, the soon bit of the cycle before also counts.
* ACT ready: the bank is closed, its soon bit is set, it is not blocked and the refresh unit does not block ACTs to it.
* PRE ready: the bank is open, its PRE soon bit is set, it is not blocked, its row is not held, and the group's CAS winner is on another bank or the bank is at its hit cap for that winner.
* Miss ready: ACT ready, or the PRE condition without its soon bit when the bank is at its hit cap for a new winner. An escalated miss is also ready on any open row that is not held, and its PRE is ready there once the PRE soon bit is set, whatever the group's CAS winner.

Each tree (``qs_sch_group_pick``) serves one bank group in a cycle. It selects the leaves of that group and looks up their bank among the group's four conditions by the 2-bit bank address, so no leaf reads a 64-bank vector. The key is the entry's ``urgent``, ``high`` and ``tier`` bits from the summary, then one rotation bit, set when the leaf index is below the index that last received a CAS (or ACT) in the group. A tie goes to the higher index, so entries of one key are served in descending index order from the last served entry, wrapping at the top. An escalated entry is therefore served within one pass over the escalated entries of its group. The rotation compare is split into the upper index bits and the lowest three, and both parts are registered per tree a cycle ahead from the last served index of the group that the tree serves next, so each leaf forms its rotation bit with one gate.

The pick itself (``qs_sch_prio_pick``) finds the best level without a search over the levels. The scheduler gives each leaf's ``urgent``, ``high`` and ``tier`` bits, shared by all trees, as a thermometer of 15 bits (bit l set when the leaf's level is above l) and as two one-hot digits, one for ``urgent`` and ``high`` and one for ``tier``. Each tree ORs the thermometer bits of its valid leaves over balanced trees, which gives the thermometer of the best level directly. A leaf is at the best level when both of its digits equal those of the best level. The rotation bit then splits the marked leaves. The winner leaves through a tournament over the binary tree of the indexes: a node takes its upper half when that half holds a marked leaf with the rotation bit, or holds any marked leaf while the lower half has none with the rotation bit. The payload and the index therefore pass one select per level of that tree. The payload of leaf 0 is gated by its mark, so a tree that finds nothing gives a zero payload. A separate balanced tree over pairs of valid leaves gives ``found`` and, in the CAS trees, whether a second leaf is valid, which tells the adaptive page policy whether the winner was alone. Only the miss trees build the per-bank summary of their group. Every step grows with the logarithm of the leaf count. Every balanced OR of stage one, in the picks and in the lowest-bank choice of the PRE winner, is one function of ``qs_sch_pkg`` as wide as the larger queue (128 leaves), whose zero padding synthesis removes.

.. list-table::
   :header-rows: 1
   :widths: 16 18 66

   * - Tree
     - Instances
     - Bank groups served
   * - CAS
     - 8
     - Tree k serves group 2k + p, where p alternates every cycle.
   * - Miss
     - 4
     - Tree k serves group 4k + p, where p counts 0 to 3.
   * - Crossing CAS
     - 1
     - All groups. Its winner's bank is checked after the pick, within each group, with the soft hold for an opener.
   * - Crossing miss
     - 1
     - All groups. Its winner's bank is checked after the pick, within each group.

A group that is not served in a cycle keeps its record from the previous cycle. A held CAS record is dropped when its entry's CAS issued, its bank is no longer ready for it, the batch turned or a hold covers its direction. A new record needs no such check, because the trees and the crossing pick look at the bank before they choose. A held miss record is dropped when its ACT issued, its bank is blocked or the batch turns. A CAS tree serves each group every second cycle. A CAS holds the other banks of its group for tCCD_L, and when that ends three or more cycles later it can end on either parity of the turn. The soon bit of the cycle before the CAS therefore also makes a bank ready in the cycle after it, so a winner is in place by the first legal cycle (with tCCD_L of 17 nCK the next RD of the group follows three cycles later, not four). Stage two still requires the legal bit, and a winner formed this way that is not yet ready only holds its group's record for a cycle. The crossing winner replaces its group's record unless that record is escalated and the crossing one is not.

Every cycle each record is checked again against the current bank conditions, and only a record whose bank is ready leaves as a winner. The miss record becomes the ACT winner when its bank is closed and ACT ready, and the PRE winner when its bank is open and PRE ready. A bank that maintenance asks to close, that is open and whose PRE soon bit is set takes the PRE winner's place with the forced flag, unless the close is soft and the row is held, or the bank's rank is closed by the chosen PREab and the close is hard. Of several such banks in a group the lowest of the chosen request's own banks goes first, with the urgent flag, and then the lowest of the others. While CTRL.HOLD is set, an open bank with PRE soon and no entry of either queue takes the place next, as an urgent PRE without the forced flag, so rows left open by the open-page policy close without waiting for a refresh. The per-bank queue bits behind it are registered from the summary, like the work bits of the maintenance choice. The CAS winner's row is the timing engine's open row of its bank, and its column and source come from the tree. The open rows of all banks are registered, and the row of each CAS winner is selected after the flops by the registered bank, because the bank of a new winner leaves the tree too late for the select. The registered CAS record therefore has no row, and ``sch_il_cas_win`` carries the same row in every cycle as a row registered with the record.

The page policy sets auto-precharge on the CAS winner: always when closed and never when open. When adaptive, it is set when the winner was the only CAS leaf of its group in that tree. An RMW RD never carries auto-precharge, and a crossing WR carries it only under the closed policy.

Stage two
~~~~~~~~~

Stage two (``qs_il_stage2``) picks at most one CAS, one ACT and one PRE among the 16 registered winners of each kind. Every input it reads is a register: the winners, the timing engine's legal bits for the coming cycle, the previous cycle's issue record, the maintenance choice and the ACT block. A winner is a cycle old, so it is offered only while the legal bit of its bank and kind is set, and that bit already holds the bank-group, rank and data-bus rules of the previous cycle's commands. No queue command is picked while ``ip_run`` is low, except a PRE that closes a bank for maintenance.

.. list-table::
   :header-rows: 1
   :widths: 12 48 40

   * - Kind
     - Dropped when
     - Key, highest first
   * - CAS
     - its RD or WR legal bit is clear, its bank received a command in the previous cycle or is in the hard part of the close mask, it is the entry of the previous cycle's CAS, it is an RD without an ECC credit, its entry is not in the queue of the batch direction (the write queue during a drain, the read queue otherwise, so an RMW read goes with the drain) and stage one did not choose it as a crossing command, or the maintenance command excludes its rank
     - escalated, same rank or rank switch allowed, class HIGH, age tier, same rank, group above the last CAS group
   * - ACT
     - its legal bit is clear, its bank received a command in the previous cycle, is in the close mask or has its ACTs blocked, or the maintenance command excludes its rank
     - escalated, class HIGH, age tier, group above the last ACT group
   * - PRE
     - its legal bit is clear, its bank received a command in the previous cycle, it is forced and the close is no longer requested, the CAS winner of its group is a candidate to the same bank, or the maintenance command excludes its rank
     - forced, the chosen request's bank (forced) or escalated miss, group above the last PRE group

Among winners of equal class and tier the CAS stays on the rank of the previous CAS, because every rank switch costs the rank-to-rank gap on the data bus, and the tier bounds how long the other rank waits. A CAS makes the other rank's RD and WR illegal for the next one or two cycles, so a winner of the other rank is never legal while the current rank streams. Stage two therefore holds every CAS of the rank of the last CAS for a cycle (``yield``) when a winner of the other rank has a higher key in escalation, class and tier than that last CAS and a rank switch is allowed (or the winner is escalated). The hold is formed from registers and registered, so it is not on the issue loop, and it repeats each cycle until the other rank's winner has issued or has gone. The rank switch counter counts consecutive CASes that change rank. At the programmed limit the CAS key prefers the current rank above class. A limit of zero leaves switching free, and a hit cap of zero leaves streaks unlimited.

A PRE and a CAS to one bank can only come from the same bank group, so the PRE winner is dropped when its group's CAS winner is a candidate to the same bank. This is decided per group before the picks, so the PRE never waits for the CAS pick. The PRE is offered again in the next cycle.

Each pick (``qs_il_pick``) compares every pair of its 16 keys at once. The keys depend only on registers, so the candidate bits reach the grant through one AND of 16 terms. A tie goes to the lower group, and the round-robin bit starts the rotation above the group served last. The grant is one-hot, and the pick leaves as an encoded bank index (``il_te_cas_pick``, ``il_te_act_pick``, ``il_te_pre_pick``). These nets are the issue loop: through the timing engine's load enables and the selection of its prepared next state, the path must arrive within 2.5 ns.

A command issued in cycle t is seen by the queue summary from cycle t + 2. Stage two in cycle t + 1 masks the entry of cycle t's CAS and the banks that cycle t changed, because the winners it sees were formed before they issued. Stage one in cycle t + 1 masks them against the summary it reads.

Maintenance
~~~~~~~~~~~

The maintenance choice (``qs_il_maint``) is made from the requests and registered one cycle ahead, so no request from the refresh or init unit reaches stage two combinationally. The init unit's request wins unless an urgent refresh waits. While the refresh unit offers the REFab or REFsb of a target in ``rh_sch_close``, or such a refresh issued in the last three cycles and the next may not show yet, the init unit's MRW, MRR, MPC, PDE and SRE wait, and only PDX, SRX and its REFab after SRX are taken, so that at most the command chosen in the cycle before falls into the close-outs. A request of a rank that cannot take a command does not reach the maintenance choice, and blocking RFMs do not count, so an urgent target on a powered-down rank holds nothing back, and the init unit's waiting command goes ahead of the PDX that the rank needs. A refresh or RFM request is taken when it is urgent, or when no queued entry targets its rank and bank index (stage one registers one work bit per rank and bank index). A request is ignored in the cycle its command issues and in the next one, because the requester still shows it until it sees the acknowledge.

The choice register holds the command (``il_te_maint``), its requester, the close mask, a one-hot select of its legal bit, and the same-cycle exclusions. REFab, RFMab and SRE with an open bank in their rank are replaced by a PREab. REFsb and RFMsb are chosen as they are and wait for their banks to close. The close mask holds the target banks of REFab, RFMab, REFsb, RFMsb and SRE, and every bank of ``rh_sch_close``, the banks of every urgent refresh target, whichever request is chosen. Stage two keeps CAS and ACT off those banks from the cycle the mask is registered, and stage one from the next cycle, through ``il_sch_issue.close``. Stage one then offers forced PREs for the open banks of the mask, one per bank group and the chosen request's own banks first, and stage two takes one PRE a cycle, forced PREs first and in turn over the groups above the last PRE. A rank that the chosen PREab closes takes no single forced PRE, so in the REFab modes every PRE slot goes to the other urgent rank (a soft close, described next, is the exception). The close-outs of all urgent targets therefore overlap, and the refresh unit's offers only decide the order of the refreshes. A refresh that falls due in a row-hit streak ends the streak after the CAS already issued.

An RFMab or RFMsb chosen while ``rh_sch_urgent`` is clear closes its banks softly (``il_sch_issue.soft_close``). A row of a soft bank that is held for its opener (the row hold of Stage one, without its direction term) keeps its CAS, and an opener of the other table crosses the batch for it. Stage two refuses CASes only to the hard part of the close mask, a register of its own, so the soft part adds nothing to the issue loop. Stage one forms CAS winners for a soft bank only while its row is held, so the row serves its opener and at most one more CAS, a winner registered in the cycle of the opener's CAS, besides row hits that issue before the opener. Any soft bank can also take, in the first cycle of the close, the CAS winner that stage one registered before it saw the close. No forced PRE goes to a held row. A soft bank whose row is not held takes single forced PREs even while the chosen PREab waits to close its rank, because its row hits would otherwise keep the crossing pick from an opener that the PREab waits for. The PREab of an RFMab waits, without its exclusions, while in the cycle before an open bank of the rank was held or had taken an ACT in the cycle before that, which a register formed from the hold and the issue record gives, and in the first cycle that it is chosen, because that register cannot see an ACT of the cycle just before. ACTs stay refused. When the hold ends, the close goes on as a hard one. Every other close is hard, and a soft close becomes hard in the cycle after ``rh_sch_urgent`` rises. A row opened for a request is therefore never closed by an RFM before its first CAS, unless a refresh falls urgent or the hold runs out, so settings at which every ACT makes its bank need a blocking RFM still serve every request.

The registered command issues when the legal bit of its kind and rank is set, the requester still shows the request it was chosen from, and, for a PREab that closes banks, its rank still has an open bank and, under a soft close, no held row. The first term alone drives the exclusions, so the compare with the live request stays off the pick path, and a request withdrawn in that cycle only costs the cycle's other picks to its rank.

.. list-table:: Exclusions of a maintenance command
   :header-rows: 1
   :widths: 30 35 35

   * - Command
     - While it issues
     - While an init command waits
   * - REFab, RFMab, REFsb, RFMsb
     - ACT to its rank
     - not applied
   * - PREab, MRW, MPC, PDE, PDX, SRE, SRX
     - CAS, ACT and PRE to its rank
     - CAS, ACT and PRE to its rank
   * - MRR
     - every CAS, and ACT and PRE to its rank
     - every CAS, and ACT and PRE to its rank

A waiting init or power command keeps its rank quiet, so that no command restarts one of its rules, and an MRR also keeps every CAS off the data bus. An urgent refresh needs no such hold, because the close mask already stops every command that bounds it. Neither can be starved by queue traffic. The acknowledges are registered, one cycle after the command issues. A PREab that closes banks for a refresh or SRE is not acknowledged.

Write batching
~~~~~~~~~~~~~~

The write occupancy counts write entries that do not wait for older reads, less the WRs issued in the last two cycles that the summary does not show yet. A pending read is a read-table entry that needs its RD and is not BLOCKED. Neither side counts an entry that waits for the other direction, so a drain never waits for reads it cannot issue, and a read batch never waits for a write that a read holds.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Transition
     - Condition
   * - Start a drain
     - The write queue is full, or writes are queued and no read is pending, or occupancy reaches ``wq_high``, or an escalated write that does not wait for a read is queued. The last two are held off while a high-class read is pending after a cut.
   * - End a drain
     - Occupancy reaches zero, or reads are pending, occupancy is at or below ``wq_low`` and no escalated write is queued.
   * - Cut a drain
     - A high-class or escalated read is pending, the queue is not full and at least ``min_batch`` WRs were issued in the drain.

A stream of CASes in the batch direction leaves the data bus no gap to turn around, so a dependency could wait behind it without bound. While a write with ``wr_dep`` is a row hit outside a drain, every RD is held back, and while a read with ``rd_dep`` is a row hit in a drain, every WR is held back, until the dependency has issued. An entry in the crossing view as a soft-held opener holds back the other direction in the same way.

No CAS winner is registered in the cycle that the batch turns, so the winners that stage two sees always match ``sch_il_drain``. A batch turn therefore costs one cycle without CAS winners.

Issue results
~~~~~~~~~~~~~

Every result of the issue loop is registered and valid in the cycle after the commands issue.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Output
     - Contents
   * - ``il_sch_issue``
     - entry and bank of the CAS and the ACT, the banks changed by an ACT, PRE, auto-precharge CAS or PREab, and the close mask in force with its soft part
   * - ``sch_cq_cas``
     - queue, index, direction and auto-precharge of the CAS
   * - ``sch_cq_bank_evt``
     - ACT with its row, PRE, auto-precharge, and PREab of a rank, in positions 0 to 3
   * - ``sch_ecc_rd_issue``
     - an RD issued, for the correction-buffer credit
   * - ``sch_rh_act``
     - bank, row and source of the ACT
   * - ``sch_rh_maint_ack``, ``sch_ip_maint_ack``
     - the requester's command issued
   * - ``il_phy_slots``
     - the command records at their fixed slots, with an MRR in the CAS slot

Hit counters per bank count CASes since the bank's last ACT.

``qs_scheduler`` registers the service record for admission one cycle after the issue record, so two cycles after issue. A WR issued outside a drain for an entry with ``wr_dep`` reports the data-bus turnaround with the mask of sources whose reads wait for it (``dep_srcs``, carried as ``turn_srcs``), and admission bills it to one of them in turn. A flag set by such a WR and cleared by the next RD keeps a second WR let out before any RD from reporting the same turnaround again. The WR of an opener that crosses a read batch under a soft close reports no turnaround, because no read waits for it. The bill is ``ceil((rtw + cwl + wtr_s - 8) / 8)`` controller cycles, saturated at 15, with the programmed values in nCK and the BL16 burst of 8 nCK. It counts the idle data bus before the write burst (tRTW + CWL - CL - 8) and after it up to the next read burst of the same rank (tWTR_S + CL). This is the cost when the reads that follow are to the same rank. When the next read goes to the other rank less is lost, and the bill is an upper bound.

``sch_rh_hi_work`` has one bit per bank, set when a valid entry of class HIGH targets the bank. Stage one gathers it over eight cycles, 20 entries a cycle, and updates the output every eight cycles, so it lags the queue by up to 16 cycles.

The RFM fields of the scheduler's service record are zero, because the subchannel takes them from the refresh unit. High-class ACTs are not exempt from a pending refresh. Age order is exact only between tiers, as described under Stage one.

Timing engine
-------------

The timing engine keeps the timing rules of a subchannel as timers counted in whole controller cycles, and it presents, for the coming cycle, a registered legal bit per bank and command kind and per rank and maintenance kind. Every command kind has a fixed slot (CAS 0, maintenance 2, PRE 5, ACT 6), so a rule of length t nCK from a command of kind A to a later command of kind B is met exactly when the two commands are at least C = ceil((t + slot(A) − slot(B)) / 8) cycles apart, and at least one. The engine also keeps the bank table (open and row per bank) and the power state of each rank.

The engine trusts its picks. Stage two offers a command only while its legal bit is set and combines kinds in one cycle only as the same-cycle table of the interface specification allows, and the bound checker asserts both.

Configuration stage
~~~~~~~~~~~~~~~~~~~

``qs_te_cfg`` turns the timing registers into cycle counts and registers them, so no adder sits on a timing path. Each count is (t + slot(A) − slot(B) + 7) >> 3, and a timer is loaded with that count less one, saturated at zero, which is what still has to run in the cycle after the command. The timing registers change only while the controller is quiescent, when no queue command is in flight. Refresh still runs then, so a refresh or RFM issued in the cycle after such a write is timed with the previous values. The rank 1 enable is read from the configuration directly, which makes the legal bits right in the first cycle after reset.

Rules that chain two intervals are formed from their summed length, because two rounded counts added together would be late.

.. list-table:: Rule lengths beyond single register values
   :header-rows: 1
   :widths: 40 60

   * - Rule
     - Length in nCK
   * - ACT to ACT or refresh through an auto-precharge
     - tRAS + tRP
   * - RDA to ACT or refresh
     - tRTP + tRP
   * - WRA to ACT or refresh
     - CWL + 8 + tWR + tRP
   * - WR to PRE
     - CWL + 8 + tWR
   * - WR to RD, same rank
     - CWL + 8 + tWTR_S, and CWL + 8 + tWTR_L in the same bank group
   * - WR to RD of the other rank
     - the larger of 8 and CWL + 8 + tRTRS − CL
   * - RD to RD or WR to WR of the other rank
     - 8 + tRTRS
   * - WR to WR in one bank group
     - the larger of tCCD_L and tCCD_L_WR
   * - RD or MRR to PDE
     - CL + 9
   * - WR to PDE
     - CWL + 8 + tWR + 1
   * - REFab to any command
     - tRFC1 in REF_MODE 0, tRFC2 otherwise

Timers
~~~~~~

A timer (``qs_te_timer``) holds a count c and, for each later target slot it serves, an early bit. A command in the timer's strictest slot is legal when c = 0. A command in a later slot is also legal when c = 1 and its early bit is set, because its own cycle count is one smaller. One timer therefore serves the PRE and the PREab of a bank, or the ACT and the refresh of a bank, exactly. The count falls by one each cycle.

Each timer is loaded by one kind of command, and a load always starts the rule afresh. The command that loads a timer is legal only after the timer's earlier count has run out, or the earlier count belongs to the same rule and started earlier, so it is never the larger one. Where two rules overlap, such as tRAS and tRTP before a PRE, each has its own timer and their flags are ANDed, so no count is compared with another.

.. list-table:: Timers (widths in cycles, plus early bits)
   :header-rows: 1
   :widths: 12 18 10 24 36

   * - Scope
     - Timer
     - Bits
     - Targets (strict, early)
     - Loaded by
   * - Bank (64)
     - ``open``, ``row``
     - 1, 18
     - bank table
     - ACT, PRE, PREab, RDA, WRA
   * - Bank
     - ``rcd``
     - 6
     - RD, WR
     - ACT (tRCD)
   * - Bank
     - ``rc``
     - 5
     - ACT
     - ACT (tRC)
   * - Bank
     - ``ras``, ``rtp``, ``wrr``
     - 6 + 1, 5 + 1, 7 + 1
     - PREab, PRE
     - ACT (tRAS), RD (tRTP), WR (write recovery)
   * - Bank
     - ``rp``
     - 6 + 1
     - refresh, ACT
     - PRE, and PREab to every bank of its rank (tRP)
   * - Bank
     - ``ap_act``, ``ap_rd``, ``ap_wr``
     - 7 + 1, 6 + 1, 7 + 1
     - refresh, ACT
     - ACT, RD and WR with the auto-precharge lengths
   * - Group (16)
     - ``act``
     - 5
     - ACT
     - ACT in the group (tRRD_L)
   * - Group
     - ``ccd``, ``wtr``
     - 5, 7
     - RD
     - RD (tCCD_L), WR (tWTR_L)
   * - Group
     - ``wr``
     - 5
     - WR
     - WR (tCCD_L, tCCD_L_WR)
   * - Rank (2)
     - ``rrd``
     - 5
     - ACT
     - ACT (tRRD_S)
   * - Rank
     - ``faw``
     - 4 x 5
     - ACT
     - ACT (tFAW), a shift register of the last four ACTs
   * - Rank
     - ``rd_rd_same``, ``wr_rd_same``, ``rd_rd_other``, ``wr_rd_other``
     - 4 x 7
     - RD, MRR
     - RD or MRR and WR of this rank and of the other rank
   * - Rank
     - ``rd_wr``, ``wr_wr_same``, ``wr_wr_other``
     - 3 x 7
     - WR
     - RD or MRR of either rank (tRTW), WR of this rank and of the other rank
   * - Rank
     - ``any``
     - 10 + 3
     - CAS, then maintenance, PRE, ACT
     - REFab, RFMab, MRW, MRR, MPC ZQCAL latch, PDX, SRX
   * - Rank
     - ``wide``
     - 10 + 1
     - MRR, then maintenance
     - RFMsb (tRFMsb)
   * - Rank
     - ``sbrd``
     - 5
     - ACT
     - REFsb (tREFSBRD)
   * - Rank
     - ``busy``
     - 4 x (10 + 1)
     - refresh, ACT of the bank index
     - REFsb (tRFCsb), RFMsb (tRFMsb)
   * - Rank
     - ``exit``
     - 5
     - PDX, SRX
     - PDE, SRE (tPD)
   * - Rank
     - ``rd_pde``, ``wr_pde``
     - 7, 7
     - PDE
     - RD and MRR, WR of the rank
   * - Rank
     - ``pde_near``
     - 1
     - PDE
     - ACT, PRE, PREab, REFsb, RFMsb of the rank
   * - Rank
     - ``power_down``, ``self_refresh``, ``refresh_owed``
     - 1, 1, 1
     - every command
     - PDE and PDX, SRE and SRX, SRX and REFab

The auto-precharge lengths run from every ACT, RD and WR. After an explicit PRE or PREab they are implied by the PRE rules and tRP, so they apply whatever closed the bank, and an RDA or WRA needs no logic of its own beyond closing the bank.

The fixed 9 nCK before a PDE come to exactly two cycles from the ACT, PRE and maintenance slots, so ``pde_near`` only blocks the cycle after such a command. A same-rank rule and its bank-group rule both apply inside a group (tRRD_S with tRRD_L, tCCD_S with tCCD_L, tWTR_S with tWTR_L), which is exact because the long values are never below the short ones.

Legal bits
~~~~~~~~~~

Each legal bit is the AND of the conditions below, all for the coming cycle. A rank is active when it is neither powered down nor in self-refresh. It is awake when it is active and owes no REFab after an SRX, because that REFab must reach the rank before any other command (a flag per rank, set by SRX and cleared by REFab). Rank 1 counts only with two ranks configured.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Bit
     - Conditions
   * - ``te_il_act_legal``
     - bank closed, ``rp``, ``ap_act``, ``ap_rd``, ``ap_wr`` and ``rc`` run out, group ``act``, rank ``rrd``, ``faw``, ``sbrd``, ``busy`` of the bank index and ``any``, rank awake
   * - ``te_il_rd_legal``
     - bank open, ``rcd``, group ``ccd`` and ``wtr``, the four rank timers toward a RD, ``any``, rank awake
   * - ``te_il_wr_legal``
     - bank open, ``rcd``, group ``wr``, the three rank timers toward a WR, ``any``, rank awake
   * - ``te_il_pre_legal``
     - bank open, ``ras``, ``rtp``, ``wrr`` and rank ``any``, rank awake
   * - REFab
     - rank active, ``any`` and ``wide``, every bank of the rank closed with ``rp`` and the ``ap`` timers run out, every ``busy`` of the rank run out
   * - RFMab, SRE
     - as REFab, and the rank awake
   * - REFsb, RFMsb of index i
     - rank awake, ``any``, the eight banks of index i closed with ``rp`` and the ``ap`` timers run out, ``busy`` of index i
   * - PREab
     - rank awake, ``any`` and ``wide``, ``ras``, ``rtp`` and ``wrr`` run out in every open bank of the rank
   * - MRW, MPC
     - rank awake, ``any`` and ``wide``
   * - MRR
     - rank awake, ``any``, ``wide`` and the rank timers toward a RD
   * - PDE
     - rank awake, ``any``, ``wide``, ``rd_pde``, ``wr_pde`` and ``pde_near``
   * - PDX, SRX
     - rank powered down or in self-refresh, ``exit`` and ``any``

An MRR takes the CAS slot and returns a burst, so it loads the rank data-bus and ``rd_pde`` timers as a RD does, and ``any`` with tMRR. It belongs to no bank group. A PREab restarts tRP in every bank of its rank, open or closed. The tRFCsb or tRFMsb of a bank index keeps REFab, RFMab and SRE off the rank as well as ACT and refresh of that index, because those commands need every bank precharged and idle. tRFMsb also applies to every command that covers the whole rank, and tPD bounds SRX as it bounds PDX.

The soon bits ``te_sch_*_rdy`` are formed in the same way from the soon flags of the timers (c at most one more than its legal limit) and the bank state, so a soon bit set in cycle n means the command is legal in n + 2 if nothing is issued in n + 1. ``te_all_idle`` is set when every bank is closed and every bank, bank-group and data-bus rule has run out, together with tRRD, tFAW and the read and write rules before power-down entry. The rules that refresh, RFM, mode-register, ZQ and power commands start are left out, because refresh goes on under ``CTRL.HOLD`` and a running tRFC must not end ``STATUS.QUIESCENT``. The bank table ``te_cq_bank_open`` and ``te_cq_open_row`` is the bank state itself.

Next-state selection
~~~~~~~~~~~~~~~~~~~~

The configuration stage registers, with every load value, its early bits and its legal and soon flags. An early bit needs no second sum, because a later target slot saves a cycle exactly when the count is at least two and the low three bits of t + slot(A) − slot(B) + 7 fall below the distance between the two target slots. Each timer forms the flags of its decremented count from the present count (c at most one for legal, at most two for soon, with the early bits at two and three), so no subtraction precedes a compare. The picks are only compared with the constant index of each bank, group and rank, which gives one-hot load enables. The enables select between the decremented count and the load value, and between their flags, by AND-OR. The next legal bits are the AND of the selected flags, and they are registered. No compare, add or variable-index write follows the picks.

Each bank is a ``qs_te_bank`` with nine timers, and the four banks of a group with the group timers form one ``qs_te_group``, which also registers the group's legal and soon bits. Each rank is a ``qs_te_rank``, which registers its maintenance legal bits.

The parameter ``BUILT_BG`` of ``qs_issue_loop`` (default ``NUM_BG``) sets how many bank groups of each rank are built, counted from group 0. The top level uses the default, and only the reduced layout build sets it lower. A group past it has no ``qs_te_group``. Its legal, soon and open bits are tied low, its banks count as closed and ready in the maintenance rules of its rank, and stage two never takes its winners.

Stop
~~~~

The engine registers ``!cfg.start`` as ``stop_q``. While it is set, the command decode shows a PREab to every rank, which closes the bank table and restarts tRP, and each rank clears its power-down, self-refresh and owed-refresh flags. The stop reaches the bank table in the second cycle after ``cfg.start`` falls, and the last picks of stage two come in the first, so a pick and the stop never conflict. The rule timers are not cleared. They run out long before the next power-up reaches its first MRW, and a clear of every timer bit would cost a gate per bit in a unit that is within a few dozen cells of its budget.

Assertions
~~~~~~~~~~

The bound checker ``qs_timing_engine_chk`` asserts that every pick and every issued maintenance command had its legal bit in that cycle, that the picks of a cycle keep to the same-cycle table, that legal and soon bits agree with the bank table and the power states, that the bank table follows the picks, and that after a cycle without commands or a stop the legal bits equal the soon bits of the cycle before.

Refresh and row hammer
----------------------

``qs_refresh_rh`` holds the refresh credits and the request to the scheduler. Four parts sit beside it: ``qs_rh_raa`` (RAA counts), ``qs_rh_tracker`` (row trackers), ``qs_rh_bill`` (RFM billing, with ``qs_rh_allowance`` inside it) and ``qs_rh_row_bill`` (the new-row bill for the share buckets). Every output is registered.

.. list-table:: Ports of ``qs_refresh_rh``
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``ip_rh_run``
     - in
     - Power-up has ended. While low the timer, credits, counts, trackers and request are cleared.
   * - ``cq_rank_busy``
     - in
     - The rank has queued work.
   * - ``sch_rh_hi_work``
     - in
     - The bank has queued high-class work, registered in the scheduler.
   * - ``sch_rh_work``
     - in
     - Queued work per rank and bank index, registered in the scheduler (``sch_il_work``).
   * - ``te_rh_refsb_ready``
     - in
     - REFsb legal bit of each rank and bank index for the current cycle, from the timing engine.
   * - ``sch_rh_act``
     - in
     - ACT issued in the previous cycle, with bank, row and source.
   * - ``rh_sch_maint``, ``sch_rh_maint_ack``
     - out, in
     - Refresh or RFM request and its registered acknowledge.
   * - ``rh_sch_act_block``
     - out
     - Per-bank ACT block.
   * - ``rh_sch_close``
     - out
     - Per-bank close set, every bank of an urgent target.
   * - ``rh_sch_urgent``
     - out
     - The OR of ``rh_sch_close``.
   * - ``rh_qa_service``
     - out
     - RFM billing and the new-row bill, only those fields set.
   * - ``rh_refab_pulse``, ``rh_refsb_pulse``, ``rh_rfm_pulse``
     - out
     - One cycle per acknowledged command. The event counters do not use them, because they count from the DFI command slots.

Credits and refresh choice
~~~~~~~~~~~~~~~~~~~~~~~~~~

An interval timer advances eight nCK per cycle and ticks once per tREFI (tREFI1 in 1x mode, tREFI2 in both 2x modes). A tREFI of eight nCK or less ticks every cycle. Seven stagger points, floor(p * tREFI / 8) for p = 1 to 7, are registered from the timing register (a constant multiply and a shift), and the timer reports for each whether its phase has passed it. It starts at phase zero in the first cycle with ``ip_rh_run`` high. ``qs_init_power`` raises ``ip_run`` on the acknowledge of the last power-up ZQCAL latch, which comes one cycle after the latch issues, and the PHY interface puts a command on the DFI two cycles after it issues, so that first cycle is the DFI cycle that carries the latch. A tick in the cycle that contains a boundary is seen in the credit from the next cycle.

The credit is a six-bit signed count per rank and bank index, eight in all. A tick adds one to every present index, and an acknowledged REFab subtracts one from every index of its rank, a REFsb from its own index. Indexes absent with 8 Gb devices and the absent rank stay at zero. While ``ip_rh_rank_asleep`` is set for a rank (self-refresh), its credits are held and do not tick, and a negative credit is raised to zero, so the rank leaves self-refresh with max(credit, 0). Each rank and index adds one to its credit for the urgency and due tests once the phase has passed its stagger point. The point is 4 for rank 1 and none for rank 0 in the REFab modes, which staggers the ranks by half an interval. In REFsb mode it is 2i + r (4i + 2r with two indexes), so indexes whose banks never close under load turn urgent one after another across the interval instead of together at one boundary.

Each rank computes a request kind and a bank index from its credits, ``cq_rank_busy``, ``sch_rh_work``, ``te_rh_refsb_ready`` and the OR of ``sch_rh_hi_work`` over the eight bank groups of each index. The kinds rank: urgent refresh, blocking RFM, ready REFsb, RFM, due refresh, pull-in. A ready REFsb is sent as urgent, so that the issue loop takes it although its index holds queued work, and a due REFsb is sent as not urgent, so that the issue loop takes it only while no work is queued to its index. In REFsb mode the index is found by a rotating find-first over four bits, starting after the rank's last REFsb, on the candidates without high-class work if there are any.

Each rank also keeps its round as a four-bit mask (``sb_round_q``, cleared while ``ip_rh_run`` is low). The acknowledge of a REFsb or RFMsb sets the bit of its index, or, when that would complete the present indexes, leaves only that bit set. An index of the round is removed from the ready and pull-in candidates (``sb_repeat``) while ``sch_rh_work`` is set for it and an allowed index lies outside the round. The due candidates need no term, because a due index has no queued work. An index leaves tRFCsb closed, so without this term a postponed index was ready again in the first cycle in which the ACT of a read waiting on it was legal, and the held REFsb won, which gave reads two to four tRFCsb in a row. A mask of the last index alone was not enough, because two postponed indexes then released each other and took turns every tRFCsb. Urgency does not look at the term, so the postponement limit is kept as before.

In the REFab modes a rank is due when every index is allowed, its credit with the stagger is at least 1, ``cq_rank_busy`` is low and ``te_rh_refsb_ready`` is set for every present index of the rank. The last term stands for every bank closed and ready, because the REFab legal bit itself is not exported. It also excludes a powered-down rank. A due REFab is sent as not urgent, so the issue loop takes it only while no work is queued to the rank, and with every bank closed it needs no PREab.

A pull-in needs a rank that has been idle for the tRFC of the mode (tRFC1, tRFC2 or tRFCsb), rounded up to cycles and registered from the timing registers as W. The idle count is a 10-bit saturating count per rank of the cycles without ``cq_rank_busy``, cleared in any cycle with ``cq_rank_busy`` and while ``ip_rh_run`` is low, so the level is formed in the (W + 1)th consecutive idle cycle. W is at most 512, so the saturation never shortens the wait. ``rh_ip_rank_want`` is registered from the same rank levels as the choice, so the power unit sees a pull-in in the same cycle the request register can load it.

While a ready REFsb is in the request register, and in the cycle it is loaded, the ACT block covers the eight banks of its index, so that from the next cycle no ACT reaches the index before the REFsb. The readiness seen when the request was chosen is a cycle old, so an ACT issued in that cycle can still take the index. The legal bit then falls, and the request is withdrawn in the next cycle whatever its urgent flag. The issue loop cannot issue it in between, because it issues only on the same legal bit.

RFM choice
~~~~~~~~~~

Per-bank needs from the RAA counts and the trackers are ORed over the bank groups of each rank and index. In REFsb mode the eight rank and index pairs are the RFM targets, and in the REFab modes each rank is one target, kept in the index 0 position. A rotating find-first over the eight positions picks among the blocking targets, or among all targets with a need, starting after the previous RFM.

Request and acknowledge
~~~~~~~~~~~~~~~~~~~~~~~

The best of the rank choices and the RFM choice is loaded into the request register when it is empty. Only ranks that the subchannel reports as ready take part (``ip_rh_rank_ready``: active in power terms and not between SRX and the REFab after it), so a rank waiting out tXS or powered down never holds the other rank's refresh. The ranks with a refresh or RFM wanted at any level, ready or not, are registered separately as ``rh_ip_rank_want`` for the power unit. The issue loop acknowledges, one cycle later, the request that it saw in the cycle the command issued, so the acknowledge always refers to the request register's contents, which are kept after the valid bit falls. A request that is not urgent is withdrawn when a better kind appears, a REFab that is not urgent when its rank's own level falls below the level it was loaded at (queued work, or a due rank whose banks are no longer closed and ready), a ready REFsb when its index is no longer ready, a REFsb below the urgent level when its index enters ``sb_repeat``, and any request when its rank stops being ready. Nothing is loaded in the cycle after a withdrawal, because the withdrawn request may still be acknowledged then, nor in the cycle of an acknowledge, because the credits and counts have not yet seen it. Other urgent requests stay until acknowledged.

An acknowledge produces a mask of the covered banks (a rank, or a rank and index), which drives the credit update, the RAA decrement, the tracker clear, the billing and the rotation pointers.

RAA counts
~~~~~~~~~~

``qs_rh_raa`` keeps a 10-bit count per bank in flops. An ACT adds one, saturating, and an acknowledge subtracts RH_RAA_DEC or RAAIMT from every covered bank, floored at zero. The increment is applied before the decrement when both arrive in one cycle, which matches command order because an ACT and a refresh of the same bank never issue in one cycle. Request and block flags are compares on the registered counts.

Row trackers
~~~~~~~~~~~~

``qs_rh_tracker`` keeps K = 4 entries of an 18-bit row and a 16-bit estimate per bank, 136 bits, in one ``qs_ram_1r1w`` of 64 words per subchannel (three 64-by-64 register-file macros on ASAP7). A bank's four entries are one word, so an update reads, modifies and writes one word and nothing searches the RAM.

.. list-table:: Tracker pipeline
   :header-rows: 1

   * - Stage
     - Cycle
     - Work
   * - 0
     - ACT report
     - RAM read of the bank's word.
   * - 1
     - next
     - Bypass, row match against the four entries, smallest estimate, increment, new word.
   * - 2
     - next
     - RAM write, request and threshold flags set.
   * - 3
     - next
     - Copy of the word written in stage 2, for the bypass.

The RAM returns the old word when it is read and written at one address in one cycle. Stage 1 therefore takes the word from stage 2 if that stage holds the same bank, from stage 3 if that holds it, and from the RAM otherwise. A 64-bit live vector, cleared by reset and by an RFM covering the bank, marks banks whose RAM word is valid, so nothing depends on the RAM's contents after reset and an RFM clears a bank's tracker in one cycle. An RFM acknowledge also drops every stage that holds a covered bank, because those ACTs came before the RFM, and the clear wins over a flag set in the same cycle.

The flags of an ACT reported in cycle A are visible from cycle A + 3. ``trk_busy`` marks the banks in stages 0 to 2. Together with the scheduler's one-cycle mask of a bank that has just received a command, it keeps a bank from its next ACT until the flags of its previous ACT are visible. Stage 1 is the longest path, a 34-bit word mux, four row compares, a smallest-of-four on 16-bit estimates and a 16-bit increment.

Billing
~~~~~~~

``qs_rh_bill`` keeps the billing counts per bank and source, 8 bits each, 64 by 5 in flops. The bank's five counts share one incrementer, because a bank receives at most one ACT per cycle. A bank ages its counts when a refresh or RFM covering it is in stage 1: a refresh takes each source's allowance off its count with a floor at zero, and an RFM shifts all five right by one. A bank also shrinks (all five aged counts shifted right by one) when its ACT finds the aged count of its source at 255, and the ACT's own count is then the shifted value plus one.

``qs_rh_allowance`` forms the five allowances floor(RH_RAA_DEC * w(s) / W) with one restoring divider that produces a quotient bit a cycle. It loads a source's product and the weight sum, takes 14 steps and writes the allowance, clamped to 255, then moves to the next source, so all five are formed every 75 cycles and follow a change of the settings within 90.

Every refresh and RFM acknowledge loads stage 0 with the covered banks of its rank, and an RFM also with its triggering mask, which ``qs_refresh_rh`` forms as the covered banks with any RFM need in the acknowledge cycle. Nothing but flops hangs on the acknowledge.

The split of Interface specification, Refresh, RFM billing, is computed without a divide operator. Each part c(s) comes from a restoring division of T * S(s) by S, two quotient bits a stage. Eight quotient bits are enough because T is below 256, so the high part of each product is already below S. Every sum, the largest-source pick and the sum of the parts are balanced trees, because synthesis keeps the structure of the RTL.

.. list-table:: Billing pipeline
   :header-rows: 1

   * - Stage
     - Cycle
     - Work
   * - 0
     - acknowledge
     - Covered and triggering masks of the rank, and tRFM rounded up to cycles, registered.
   * - 1
     - next
     - For an RFM, the counts of the triggering banks summed per source and bank index over the eight bank groups, registered, each sum a tree of three adder levels. The covered counts are aged, and an ACT reported in this cycle counts after the aging.
   * - 2
     - next
     - The four index sums added per source into S(s), registered.
   * - 3
     - next
     - S as a tree of the five S(s), the products T * S(s) (8 by 13 bits), and the largest source by a tree of compares on S(s) extended by its distance from the last source billed, so a tie needs no rule of its own. The last source billed is updated here, so the next RFM sees it at once.
   * - 4 to 7
     - next four
     - Restoring division, two bits of every c(s) a stage, each bit a 17-bit subtract and select.
   * - 8
     - next
     - The sum of the five c(s), modulo 256, which is enough because the corrected part lies in 0 to 255.
   * - 9
     - next
     - T minus the sum added to the part of the largest source. ``rh_qa_service`` is registered.

``rh_qa_service`` carries the bill RFM_BILL_LAG (10) cycles after the acknowledge, one report per RFM, so RFMs in consecutive cycles need no queue. A zero S leaves ``rfm_valid`` low and the last source billed unchanged. Every stage drops its bill when the subchannel stops running. Two acknowledges are at least two cycles apart, so the aging of one is always done before the next reads the counts. The subchannel merges the RFM fields into the scheduler's service record field by field.

``qs_rh_row_bill`` keeps the row that each source last activated in each bank in a 64 x 90 ``qs_ram_1r1w`` (five 18-bit rows a word), and a valid bit per bank and source in flops, which a stop clears. An ACT of a known source reads its bank's word in the cycle it is reported. In the next cycle the source's field is compared with the ACT's row, the field is replaced and the word written back, and the valid bit is set. The bill, ``new_row_valid`` with the source, is registered, so it follows the ACT report by two cycles and the scheduler's ACT report by one. A bank takes no ACT while its previous ACT's tracker update is in flight, but a word written in the cycle of a read to the same bank is still forwarded from a register, as in the tracker.

ACT block
~~~~~~~~~

``rh_sch_act_block`` is registered from five sources: a bank whose RAA count is at RAAMMT, every bank of a target whose tracker has reached ROW_THRESHOLD, the banks in the tracker pipeline, the banks of the index of a ready REFsb held in the request register, and every bank of an urgent target. For an ACT issued in cycle P the scheduler masks the bank in P + 1, the pipeline covers P + 2 to P + 4, and a threshold flag set by that ACT blocks from P + 5.

Close set
~~~~~~~~~

``rh_sch_close`` is registered from the same urgent term as the fifth source of the ACT block, gated by ``ip_rh_run``: every bank of an urgent rank in the REFab modes, and the eight banks of an urgent rank and index in the REFsb mode. ``rh_sch_urgent`` is registered beside it as the OR of the same terms. A target stays urgent while its credit with the stagger is at POSTPONE_MAX or above. A bank therefore leaves the set in the second cycle after the acknowledge that brings the credit below, and never before a refresh of its target has issued. The issue loop adds the set to the close set of the request it has chosen, so the banks of every urgent target are closed together while the request register offers one refresh at a time. From an issue in cycle t the acknowledge arrives in t + 1, the request register is empty in t + 2 and loads the next request for t + 3, so urgent refreshes whose banks are closed issue four cycles apart.

ECC
---

The code is RS(80,64) over GF(2^8) with eight symbols per x4 device. The codeword wiring is fixed in ``qs_ecc_pkg``. Symbol j of device d is its nibble on beats 2j and 2j + 1, and line byte 4b + k travels on DQ[8k+7:8k] in beat b. The encoder and the syndrome are XOR trees from constant masks in ``qs_ecc_tables_pkg``.

Write path
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Cycle
     - Action
   * - 0
     - WR tag from the queue.
   * - 1
     - Write-buffer read request for a host write.
   * - 2
     - Merge-buffer read for a partial write.
   * - 3
     - Write-buffer data and old line valid. Bytes merge by strobe, a write-back takes no new bytes, and the encoder computes the check symbols. The check symbols are XORed with the poison pattern when the old line was poisoned.
   * - 4
     - Encoded burst to the PHY interface (``ecc_phy_wr_valid``).

A full write takes all bytes from the write buffer and ignores the merge buffer.

Read path
~~~~~~~~~

A burst from the PHY interface arrives with its tag in cycle A. The syndrome is computed from the raw burst in A. While no mark is set on the subchannel, the line goes straight to the verdict stage, which is registered in A+1.

* A+1: a line for the reorder buffer is written there unchecked (``done`` low, or high when ECC is off). A line for the merge buffer is written there. The syndrome is judged zero, poison or other.
* A+2: the status of a line that needs no decoding goes to the reorder buffer (OK, or POISON, or ERR for a nonzero syndrome in detect mode), ``ecc_cq_merge_done`` goes to the queue, and an event for a nonzero syndrome goes to the RAS manager.

MRR bursts go to the init unit and bypass ECC. Scrub lines produce an event only.

Erasure stage
~~~~~~~~~~~~~

``qs_ecc_erase`` sits between the syndrome and the verdict stage. While any mark of the subchannel is valid, every line passes its two registered stages, e1 and e2, so the verdict moves from A+1 to A+3 and the status from A+2 to A+4. A line uses the mark of its own rank as it stands in cycle A. A line of an unmarked rank passes unchanged.

* e1: the syndromes S1 to S16 are multiplied by the marked device's factors alpha^(-k(72-8d)) from ``ECC_ERASE_SCALE``. A device-d error pattern then has the syndromes of the same pattern on device 9.
* e2: two shared 64 x 64 GF(2) matrices give the eight erased symbols from the scaled S1 to S8 (``ECC_ERASE_VALUE_MASK``) and the scaled S9 to S16 they imply (``ECC_ERASE_IMPLIED_MASK``). The difference is the residual. In correct mode the erased symbols are XORed into the marked device's nibbles, and the corrected line is the one written into the reorder or merge buffer.

Factoring the per-device map into a scaling and shared matrices costs 16 GF multipliers and about 4,000 XOR inputs, where ten full per-device maps would need ten times the XOR trees and a wide select.

.. list-table:: Verdict of a line with a mark (correct mode)
   :header-rows: 1
   :widths: 40 60

   * - Condition
     - Result
   * - syndrome zero
     - clean, status OK
   * - syndrome equals ``ECC_POISON_SYN``
     - POISON status, event POISON
   * - residual zero
     - corrected by the erasure stage, status OK, event CORRECTED with the marked device's symbols counted and ``beyond_mark`` clear
   * - residual equals the device's ``ECC_ERASE_POISON_RES``
     - poisoned line whose marked device also fails, POISON status, event POISON
   * - otherwise
     - correction buffer and decoder with the device's eight erasures

The path switch cannot reorder lines. A line bypasses the stage only when no mark is valid and neither e1 nor e2 holds a line, so a bypassing line never meets a line leaving e2 at the verdict stage. Setting a mark under traffic leaves two cycles without a line entering the verdict stage, and clearing it keeps lines on the long path until the stage has drained in a gap of the read stream. A decoded line or a forward uses those free cycles.

Decoder and correction buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In correct mode a line that the verdict stage cannot close (a nonzero syndrome that is neither poison nor cleared by the erasure stage) is written into the correction buffer at its lowest free slot. The burst goes into a 32 x 640 RAM, the mark, syndrome and tag into a 32 x 181 RAM, and the slot number into a decode-order FIFO. The decoder takes one line at a time.

* ``qs_ecc_bm`` runs inversionless Berlekamp-Massey, one round per cycle. Without a mark it starts from the locator 1 at round 0 and length 0 and runs 16 rounds. With a mark the locator and its shadow start as the device's erasure locator (``ECC_ERASE_LOCATOR``) at round 8 and length 8, and the last eight rounds add up to four error positions. The locator has 13 terms.
* ``qs_ecc_chien`` computes the evaluator (12 terms), then tests eight positions per cycle over ten groups and applies Forney at each root. It overlaps with the next Berlekamp-Massey run.
* The line fails when the length exceeds eight (twelve with a mark), when the locator degree differs from the length or from the number of roots found, when the locator is degenerate, or when a repeated root is found.

The result stage reads the buffered burst, XORs the error pattern, counts corrected symbols per device and sets ``beyond_mark`` when a corrected symbol lies outside the marked device, or anywhere when the line had no mark. The corrected line leaves in a cycle in which no line enters or sits in the verdict stage, so DRAM data does not wait. A corrected line overwrites its first copy in the reorder buffer with ``done`` set, a failed line gets POISON status, and a merge line is written corrected into the merge buffer with its poison flag. The unit testbench measures 18 cycles per line without a mark and 15 with one.

Credits
~~~~~~~

The read path holds one credit per correction-buffer slot. A credit is taken for every RD (host, scrub or RMW) when the scheduler reports the issue, and returned when the line's syndrome is judged without decoding, or when its decoded result leaves. ``ecc_sch_rd_credit_ok`` is registered and requires two credits, because one RD may be picked before its issue is counted.

Poison and modes
~~~~~~~~~~~~~~~~

Poison is the check pattern ``ECC_POISON_CHECK`` added to the check symbols. A poisoned line has the constant syndrome ``ECC_POISON_SYN``, which the verdict stage compares against, and with a mark also the constant residual of its device.

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - Mode
     - Nonzero syndrome
     - Poison syndrome
     - Old line of an RMW or write-back
   * - Off
     - Data returned OK, no event
     - Data returned OK, no event
     - Never poisoned
   * - Detect
     - ERR status, event DETECTED
     - POISON status, event POISON
     - Poisoned when the syndrome is nonzero
   * - Correct
     - Corrected by the erasure stage or decoded. Corrected data, event CORRECTED, or POISON status and event UNCORR
     - POISON status, event POISON
     - Poisoned when the line is poisoned or decoding fails

A write-back is a write tag with ``rmw`` set and ``from_host`` clear, so the write path takes no new bytes and re-encodes the old line, adding the poison pattern when the merge buffer's flag for the slot is set. The flag is written with the line, from the verdict stage or from the decoder result.

Forwarded lines
~~~~~~~~~~~~~~~

A forwarded line arrives from the write buffer two cycles after its grant and waits in a four-entry FIFO. It is written into the reorder buffer, complete and OK, in a cycle in which no DRAM line for the reorder or merge buffer arrives and no decoded line leaves.

``ecc_mode`` is the only configuration field read. The write-buffer line arrives on one input (``hp_ecc_wbuf_data``), already selected in ``qs_subchannel`` by the port that was read, for write fetches and forwards alike.

Read return
-----------

Each port has a reorder buffer of two banks, one per subchannel, each a 64 x 512 ``qs_ram_1r1w``. Entry state is held in flops for all 128 entries: live, complete, head, issued, tail, waiting, predecessor, status, beat count, last flag and AXI ID.

Allocation takes the lowest free slot of the bank named by the line's subchannel. One cycle later the new entry links to the youngest live entry with the same ID. Without one, or when that entry has already been read out, the new entry is a head. Otherwise it waits until its predecessor is read from the RAM.

A line completes on a return-stream write with ``done`` set or on a status. An entry is eligible when it is live, complete, a head (or its predecessor is being read) and not yet read. A round-robin arbiter over 128 entries picks among eligible entries from registered state. When none is eligible, a line completing in this cycle is picked at once, and its data comes from a bypass register that holds the last line written into each bank, because the RAM returns the old word on a read during write. The RAM read is registered into a three-entry output FIFO, and the head of that FIFO drives the R channel one beat per cycle. An entry is freed when the last beat of its line is accepted. A line that completes in cycle t with no other line eligible gives its first R beat in cycle t + 2.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 40

   * - Status
     - RRESP
     - RUSER
     - RDATA
   * - OK
     - OKAY
     - 0
     - Line
   * - ERR
     - SLVERR
     - 0
     - Line as read
   * - POISON
     - SLVERR
     - 1
     - Line as read
   * - DECERR
     - DECERR
     - 0
     - Zero

Lines of one ID leave in allocation order. Lines of different IDs may interleave line by line.

PHY interface
-------------

Commands
~~~~~~~~

``dfi_cmd`` is ``il_phy_slots`` registered, so a command picked in cycle t is on the DFI in cycle t + 2. Each kind sits in its own slot, so RD, WR and MRR are always in slot 0 and at most one of them is present in a cycle.

Write data
~~~~~~~~~~

Each WR pushes its data start into a 64-entry target FIFO: the DFI cycle and phase given by slot 0 plus CWL plus the PHY write latency. Encoded bursts arrive from ECC four cycles after the WR tag. A burst that is due in the cycle it arrives bypasses the queue. Otherwise it goes into a four-entry prefetch FIFO while that has room and nothing waits in the RAM, and into a 64 x 640 burst RAM after that. The RAM refills the prefetch FIFO. At the due cycle the burst is rotated to its start phase, and the phases past phase 7 are sent in the next cycle. ``dfi_wrdata`` and ``dfi_wrdata_en`` are registered.

The path from the WR pick to the due cycle must cover the four ECC stages, so CWL plus the PHY write latency must be at least 32 nCK. The register block refuses to start with a smaller setting.

Read data
~~~~~~~~~

The RD tag from the queue, or an MRR tag made from the slot, enters a 64-entry tag FIFO. An RD and an MRR never share a cycle, so at most one tag is pushed per cycle and the FIFO holds them in issue order. Read data of either starts at slot 0 plus CL plus the PHY read latency. Valid read phases are gathered in order, and every eighth phase completes a burst. Phases past the eighth in one cycle start the next burst. A completed burst is registered with the tag at the head of the FIFO and goes to ECC, or to the init unit for an MRR (phase 0, bits 7:0). DDR5 returns reads in command order on a subchannel, so no other matching is needed.

Init and power
--------------

The init unit starts when ``cfg.start`` rises and returns to idle when it falls. It drives ``dfi_reset_n`` low only in the fourth cycle after the fall, because commands that stage two chose up to the cycle after it reach the DFI two cycles later.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - State
     - Action
   * - RESET
     - ``dfi_reset_n`` low for ``reset_cycles``.
   * - INIT_START
     - ``dfi_reset_n`` and ``dfi_init_start`` high until ``dfi_init_complete``.
   * - CKE_WAIT
     - Waits ``cke_cycles``.
   * - MRW
     - Sends each mode-register table entry to every rank, entry by entry.
   * - ZQ_START, ZQ_WAIT, ZQ_LATCH
     - Per rank, MPC ZQCAL START, waits tZQCAL rounded up to whole cycles, then MPC ZQCAL LATCH.
   * - RUN
     - ``ip_run`` and ``init_done`` set, so the scheduler serves the queues and refresh runs.

The init requests are urgent maintenance commands held until acknowledged. In RUN the software mailbox sends one MRW or MRR at a time. An MRW completes at its acknowledge, and an MRR completes when its data returns from the PHY interface. A mailbox command still open when ``cfg.start`` falls completes with data zero, so the busy flag cannot hang.

After power-up each rank has a ``qs_ip_rank`` instance that holds its power state, idle count, ZQ timer and ZQ wait counter, and offers at most one wanted command with a priority level. The top of the unit picks the highest level among the ranks and the mailbox, lower rank first, and loads it into the single request register, which is held until acknowledged. Every rank state change happens at the acknowledge of the command that causes it, whatever the rank's state is then, because a loaded request cannot be withdrawn and its cause may have gone. The power states follow :doc:`interface`.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Rank state
     - Wanted command
   * - ACTIVE
     - ZQCAL latch, ZQCAL start, or PDE once the idle count reaches PD_IDLE. A self-refresh cause moves the rank to SR_DRAIN.
   * - SR_DRAIN
     - Raises the admission hold and loads a settle counter of six cycles. SRE once the counter is zero, the rank has no queued work, no ZQ is in progress and the refresh unit does not block entry. A requested SRE is withdrawn when the block rises.
   * - PD
     - PDX when work, a refresh request, a mailbox command, an owed ZQ or a self-refresh cause appears.
   * - SR
     - SRX when the exit rule holds. Asserts ``ip_rh_rank_asleep`` and the rank's ACT block.
   * - SR_REFRESH
     - REFab, with the ACT block still set. Its acknowledge returns the rank to ACTIVE.

The refresh unit treats a rank in self-refresh as absent (no intervals, refresh or RFM requests) and holds its credits. It offers no request for a rank that is powered down, in self-refresh or between SRX and its REFab, and withdraws a loaded one when the rank enters one of these states, even an urgent one. The subchannel also hides such a request from the maintenance choice in the cycle the state changes, because an urgent refresh wins maintenance selection and the timing engine would veto it for as long as the rank stays down. The power logic wakes a powered-down rank on ``rh_ip_rank_want`` and sends PDX, after which the refresh is offered.

The refresh unit registers the block per rank. It is set while a credit of the rank is at POSTPONE_MAX, and while a credit is one below it and the interval timer is within four cycles of a boundary. The four cycles cover the registered block, the withdrawal in the power unit and the maintenance choice, which selects one cycle ahead, so an SRE issued before the block takes effect lies before the boundary and the boundary falls in self-refresh. A withdrawn SRE may still be acknowledged in the cycle after its withdrawal, and is then taken as placed.

The hold uses one settle counter instead of a handshake with admission. Six cycles cover the path from ``ip_qa_hold`` through admission to ``cq_rank_busy`` with margin, and a request that slips through is drained like any other before SRE.


Registers
---------

The register block is an APB4 slave with two-cycle transfers, described in :doc:`registers`. Address decode, error and read data are registered in the setup phase, and writes take effect in the access phase. Storage registers form one indexed file with a reset value and writable mask per register. The configuration bundle is decoded from that file without further registers, except ``cfg.start``.

Setting the start bit runs a three-cycle configuration check. When it passes, ``cfg.start`` rises. When it fails, the cause bits and the configuration-error interrupt are set. The check refuses:

* overlapping address-map runs, or runs that do not cover the configured line bits,
* CWL plus PHY write latency below 32 nCK,
* reserved ECC mode, refresh mode or page policy encodings,
* a zero value of tRCD, tRP, tRAS, tRC, tCCD_S, tCCD_L, tRFC1 or tREFI1, of tRFC2 or tREFI2 in the 2x modes, or of tRFCsb in the REFsb mode,
* read or write reserves that sum to more than the queue depth less four,
* timing values that leave no room for the refresh limit after a self-refresh exit, or a tRP of 8 nCK or less,
* timing values under which the urgent refreshes of every target and their close-outs do not fit in one interval (the refresh service condition),
* a tRTRS above 8 nCK, because a rank streaming CAS commands would then hold off every CAS of the other rank without bound,
* a tRRD_L, tCCD_L or tWTR_L below its short counterpart, for which the timing engine's legal bits would not be exact.

The refresh service condition is formed in the same two register stages as the other checks. The first rounds each rule to cycles, takes the maxima, doubles M with two ranks and forms P + N * T from the geometry (a shift of 12 in the REFsb mode, and 5, or 10 plus the rounded tRP, in the REFab modes). The second adds the eight terms in one sum and compares it with the interval.

A write to a quiescent-only register during the check restarts it. The block reports quiescent when the hold bit is set, admission and all ports are idle, no mailbox command is busy, and both subchannels have an empty queue, all banks closed and idle timers, and an idle PHY interface and ECC, and all of this has held for four cycles in a row, so that a write-back still inside the RAS manager is not missed. A write that clears CTRL.START is refused in its setup cycle, with the other PSLVERR causes, unless RUNNING is clear, no subchannel has finished power-up, or the block is held and quiescent. An accepted clear drops RUNNING in the edge of the write. Open banks with nothing queued are closed by the scheduler while the hold bit is set (Scheduler), so with the open page policy quiescence does not wait for a refresh. Interrupt causes are sticky, cleared by writing ones, and gated by the enable register.

RAS manager
-----------

The RAS manager is ``qs_ras`` with four submodules: ``qs_ras_mark`` (automatic marking and the mark registers), ``qs_ras_dev`` (the counting state of one device, 40 instances), ``qs_ras_wb`` (the write-back buffer, one per subchannel) and ``qs_ras_scrub`` (the patrol scrub). Sizes and shared types are in ``qs_ras_pkg``. Everything is held in flops, because the records of all ten devices of a rank are looked up by every event.

``qs_ras`` receives one event per subchannel per cycle from ECC. It logs the event, adds the corrected symbols to the device counters and raises causes 0, 1 and 7 directly from the event. It also registers a reduced copy of the event (``err_s1_q``: corrected, write-back wanted, beyond the mark, rank, line and the devices with corrected symbols), which feeds marking and write-back one cycle later.

.. list-table:: Timing from an event on ``sc_ras_event`` in cycle t
   :header-rows: 1
   :widths: 14 86

   * - Cycle
     - Effect
   * - t + 1
     - ERR_FIRST, ERR_LAST and DEV_CNT updated, causes 0, 1 and 7 on ``ras_reg_irq``. The reduced event is in ``err_s1_q``. The write-back decision is taken with the mark on ``ras_sc_mark`` in this cycle, and the request enters the buffer or is dropped at the end of it. The error is applied to the device records, after the decay of this cycle.
   * - t + 2
     - A new write-back at the head of an empty buffer is on ``ras_qa_wr_valid``. WB_DROPPED and cause 4 show a drop. Each device's over-limit flag is evaluated from the updated records with this cycle's settings and compared with the flag of the previous cycle.
   * - t + 3
     - An automatic mark is on ``ras_sc_mark``, with cause 2 or 3 on ``ras_reg_irq``.

A software mark write on ``reg_ras_mark_wr`` in cycle u is on ``ras_sc_mark`` in cycle u + 1.

Marking
~~~~~~~

Each ``qs_ras_dev`` holds a 16-bit error count, a row count of 0 to 8, four line slots of 30 bits (bank group, bank, row, column) with valid bits and a two-bit insert pointer, and seven row slots of 23 bits whose valid bits are implied by the row count. The lookup compares the line with the four line slots and its row with the valid row slots, and the update writes the line at the pointer and the row at the slot that the row count names. The decay is applied in the same cycle ahead of the lookup, so a device whose count decays to zero looks up empty records. The row record needs only seven slots for a limit of eight rows, because the eighth distinct row is recognised as absent from the seven and needs no slot of its own. Per device this is 307 flops, about 12,300 for the 40 devices, and it makes up most of the unit's area.

``qs_ras_mark`` holds the 24-bit decay timer, which counts every cycle while RAS_MARK.DECAY_INTERVAL is nonzero, fires when it reaches DECAY_INTERVAL - 1 (or more, after the interval was lowered) and restarts from zero. The decay tick is registered, because it fans out to all 40 device records. It is formed a cycle ahead from the next timer value, so a new DECAY_INTERVAL reaches the compare a cycle later. The current DECAY_INTERVAL still gates the registered tick, so clearing it stops a tick that is already registered. It registers the over-limit flags of all devices, so a crossing is the rising edge of a flag, and it resolves the crossings of each rank in device order against the mark register and a software write in the same cycle. While AUTO_MARK is clear every ``qs_ras_dev`` is held cleared and the flags are low.

Write-back buffer
~~~~~~~~~~~~~~~~~

``qs_ras_wb`` is a collapsing queue of four addresses, with entry 0 on ``ras_qa_wr_*``. A request is compared with the valid entries, including one that admission takes in the same cycle, and a match absorbs it. Otherwise it is written behind the remaining entries if entry 3 was free at the start of the cycle, or dropped. The request carries ``is_write``, a clear ``full`` bit, class SCRUB and source RAS. The command queue turns it into a write entry without a write-buffer slot (``qs_wr_tag_t.from_host`` clear), whose RD lands in the merge buffer, and ``qs_ecc_wr`` then takes every byte from the merge buffer, so the corrected line is re-encoded, or written poisoned when the old data was uncorrectable.

Patrol scrub
~~~~~~~~~~~~

``qs_ras_scrub`` keeps one position (rank, bank group, bank, row, column) for both subchannels and one request register per subchannel. The interval timer counts while SCRUB_EN is set and marks a read due when it reaches SCRUB_INTERVAL - 1. A read is issued at the end of a cycle in which it is due (or was kept due) and every subchannel's request register is empty or handing its request to admission, so the new line is on ``ras_qa_rd_valid`` of both subchannels one cycle later. The position advances by a carry chain with the limits of the configured density and ranks, and fields left out of range by an earlier configuration are masked before use. The position returns to zero while SCRUB_EN is clear.

The urgent bit of a request is set when it is issued while behind, and it rises on a waiting request when the scrub falls behind. It is the only field of a request that may change while the request waits, and it only rises. The command queue gives a RAS read the destination SCRUB, so no reorder-buffer slot is used and ECC drops the data after its check.

The parameter ``SCRUB_ROW_W`` (default ``ROW_W``) caps the number of row bits that a sweep covers. The unit testbench sets it to 2 so that complete sweeps of every density fit in a simulation, and the top level uses the default.

Dependencies and size
~~~~~~~~~~~~~~~~~~~~~

Admission must pass the request's urgent bit through for escalation to take effect, and must give the scrub class its reserved entries and bucket. ECC must fill ``beyond_mark`` in each corrected event of a marked rank.

The synthesis figures of the unit (``make synth UNIT=qs_ras``) are given in :doc:`synthesis`.

RAMs
----

Every RAM goes through ``qs_ram_1r1w`` (one write port, one registered read port, and a read of the address being written returns the old word). With ``QS_ASAP7_MACROS`` defined, each instance is tiled from ``fakeregfile_64x64`` macros. The queue tables, the reorder-buffer entry state, the read tag FIFO and the small FIFOs are flops.

.. list-table::
   :header-rows: 1
   :widths: 30 30 12 14 14

   * - Use
     - Module
     - Instances
     - Words x bits
     - Macros each
   * - Write buffer (line and strobes)
     - ``qs_host_wbuf``
     - 8
     - 64 x 576
     - 9
   * - Reorder buffer bank
     - ``qs_read_return``
     - 8
     - 64 x 512
     - 8
   * - Merge buffer
     - ``qs_ecc_wr``
     - 2
     - 16 x 512
     - 8
   * - Correction buffer, bursts
     - ``qs_ecc_rd``
     - 2
     - 32 x 640
     - 10
   * - Correction buffer, marks, syndromes and tags
     - ``qs_ecc_rd``
     - 2
     - 32 x 181
     - 3
   * - Write burst queue
     - ``qs_phy_if``
     - 2
     - 64 x 640
     - 10

The row tracker RAM is not built.

Latencies
---------

The figures below are counted from the register stages in the RTL with an idle controller, ECC in correct mode and a clean line. They assume a read-table entry that the scheduler can issue (see Command queue), whose bank group has its turn on a stage-one tree in cycle 5, the first cycle in which the entry is in the summary. DRAM timing uses CL 48, tRCD 47 and a PHY read latency of 16 nCK, and the read data is taken to start CL plus the PHY read latency after the RD slot, as the testbench device model does. Cycle 0 is the AR handshake.

.. list-table:: Idle read, closed bank
   :header-rows: 1
   :widths: 10 18 72

   * - Cycle
     - Unit
     - Event
   * - 0
     - hp
     - AR accepted by the splitter.
   * - 1
     - hp
     - Line out of the splitter, mapped, pushed into the mapped-line FIFO.
   * - 2
     - hp, rr
     - Reorder-buffer slot allocated, request pushed into the request FIFO.
   * - 3
     - qa
     - Request granted.
   * - 4
     - cq
     - Insert and address compare.
   * - 5
     - sch
     - Entry in the summary. The miss tree that serves its bank group in this cycle registers it as the group's ACT winner.
   * - 6
     - il, te
     - Stage two issues the ACT. The timing engine loads tRCD as 7 cycles, from slot 6 to slot 0.
   * - 7
     - il, te, cq
     - ACT in ``il_phy_slots``, bank open in the bank table, ACT event into the queue.
   * - 8
     - phy, cq
     - ACT on the DFI, slot 6. Row hit in the summary.
   * - 12
     - te
     - RD soon bit set.
   * - 13
     - sch
     - RD legal bit set. The CAS tree that serves the bank group in this cycle registers the RD as the group's CAS winner.
   * - 14
     - il
     - Stage two issues the RD.
   * - 15
     - il, cq, phy
     - RD in ``il_phy_slots``, entry retired, RD tag pushed into the tag FIFO.
   * - 16
     - phy
     - RD on the DFI, slot 0.
   * - 24
     - phy
     - Data phases 0 to 7, CL + 16 nCK after the RD. The burst is complete.
   * - 25
     - ecc
     - Burst and tag arrive, syndrome computed.
   * - 26
     - ecc, rr
     - Raw line written into the reorder buffer.
   * - 27
     - ecc, rr
     - OK status, line picked and read from the RAM.
   * - 28
     - rr
     - Line in the output FIFO.
   * - 29
     - rr
     - First R beat valid.

An idle read to an open row skips the ACT and the tRCD wait. Stage one registers its RD in cycle 5 and stage two issues it in cycle 6. The RD is on the DFI in cycle 8, its data phases fill cycle 16, and the first R beat is valid in cycle 21. The controller adds 13 cycles to the DRAM time: four from AR to insert, four from insert to the first command on the DFI (stage one, stage two, the slot register and the DFI register), and five from the last read data phase to the first R beat. With ECC off the read return completes a cycle earlier, so the last figure is four. While a device of the subchannel is marked, the erasure stage adds two cycles to every read, so the last figure is seven.

A closed bank adds the ACT and the wait from ACT to RD. The ACT is in slot 6 of cycle 8 and the RD in slot 0 of cycle 16, 58 nCK apart for a tRCD of 47 nCK. The whole-cycle rule accounts for 3 nCK of the difference (7 cycles from slot 6 to slot 0 is 50 nCK). The remaining cycle is spent waiting for the bank group's turn on a CAS tree. The CAS trees serve a group every second cycle, in step with the miss trees, so the RD of a closed-bank read waits one cycle more than the rule whenever the tRCD rule comes to an odd number of cycles, as it does here.

When the bank group's first turn falls after cycle 5, every later event moves by the same amount, up to three cycles for a miss (a miss tree serves a group every fourth cycle) and one cycle for a row hit. An idle read therefore takes 29 to 32 cycles from AR to the first R beat for a closed bank, and 21 or 22 cycles for an open row.

.. list-table:: Idle write, AW to B
   :header-rows: 1
   :widths: 10 18 72

   * - Cycle
     - Unit
     - Event
   * - 0
     - hp
     - AW accepted, B tag allocated.
   * - 1
     - hp
     - Line out of the splitter into the descriptor FIFO.
   * - 2
     - hp
     - Descriptor at the head. The single W beat is accepted and written into the write buffer, and the request is pushed.
   * - 3
     - qa
     - Request granted. The B tracker sees the line stored.
   * - 4
     - hp
     - Pending count zero, B loaded.
   * - 5
     - hp
     - BVALID.

B does not wait for the write to reach DRAM. The write is inserted in cycle 4 and becomes eligible in cycle 6, and the drain rules decide when its WR issues. A WR issued by stage two in cycle t is on the DFI in slot 0 of cycle t + 2, its burst leaves ECC in cycle t + 5, and its data phases follow the WR slot by CWL plus the PHY write latency.

Assertions
----------

Each checker is a module in ``rtl/sva``, bound into its unit by a separate bind file.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Checker
     - Checks
   * - ``qs_host_port_chk``
     - AXI and line-request payloads held until taken, request FIFOs do not overflow, buffer slots taken only while free and read or released only while taken, no ready during reset.
   * - ``qs_qos_admit_chk``
     - One grant per subchannel and only to a valid requester, insert follows every grant, retirements do not exceed held entries, no insert overfills a queue, a request older than ``esc_age`` is inserted urgent, a throttled port is admitted in one subchannel at a time and not before its interval has passed.
   * - ``qs_cmd_queue_chk``
     - Each CAS, RMW RD, WR, forward and merge done targets an entry in the right state, write order and RMW order per line, write-buffer slots released once and forwarded only while held, fresh slots at insert, no insert into a full table.
   * - ``qs_scheduler_chk``
     - Each CAS winner a row hit of a valid entry in its own bank group, with the entry's bank, row, column and source, and in the batch direction unless it is a command allowed to cross the batch, an RMW read winner without auto-precharge, each ACT winner a miss of a valid entry of its group to a closed bank, each PRE winner on an open bank, at most one RD from a read entry and at most one RMW read and one WR from a write entry between two rises of the entry's valid bit in the summary, no RFM billing in the service record.
   * - ``qs_issue_loop_chk``
     - Every pick and every issued maintenance command had its legal bit, no CAS beside an MRR, no ACT to the rank of a refresh or RFM, no other command to the rank of a rank-wide maintenance command, no PRE to the bank of the CAS, no CAS from the entry of the previous cycle's CAS and no pick to a bank changed in the previous cycle, no CAS or ACT to a bank in the close mask or while ``ip_run`` is low, no CAS from one entry in two consecutive cycles, issue outputs consistent with each other and with the CAS and ACT slots of ``il_phy_slots``, RMW reads without auto-precharge, acknowledge pulses single and exclusive, an urgent refresh or init command served within 4096 cycles.
   * - ``qs_timing_engine_chk``
     - Every pick and every issued maintenance command had its legal bit, commands of one cycle to different banks and kept off the rank of a refresh, RFM, MRR or rank-wide command as the same-cycle rules require, no ACT legal or soon to an open bank and no RD, WR or PRE to a closed one, every bank closed while ``te_all_idle`` is set, the bank table following ACT, PRE and auto-precharge, one power state per rank with no bank command legal while asleep, PDX and SRX legal only while asleep, no ACT, RD or maintenance command legal for an absent rank, PDE and SRE entering their states, and after a cycle without commands or a stop legal bits equal to the soon bits of the cycle before, while the rules are steady.
   * - ``qs_refresh_rh_chk``
     - Refresh credits within the postpone and pull-in limits, command kind matching the refresh mode, requests only to a present rank, urgent requests held until acknowledged unless their rank stops being ready, requests loaded only for a ready rank, and every request dropped after, nothing loaded in the cycle after a withdrawal, no ACT to a blocked bank, banks at RAAMMT blocked, billing only in the RFM fields and only after an RFM.
   * - ``qs_ecc_chk``
     - Control outputs known, credit bounds and RD issue only with credit, correction-buffer and forward FIFO room, decoded lines only in cycles free of DRAM data, every line through the erasure stage while a mark is set, a bypass only with the stage empty and in the same cycle, no line lost in the stage, write pipeline timing (fetch one cycle and burst four cycles after the tag), no merge fill and read on one slot in one cycle.
   * - ``qs_read_return_chk``
     - Allocation and R payloads held, nonzero beat counts, completions address held incomplete lines, output FIFO room, no R while idle, round-robin bound on an eligible line.
   * - ``qs_phy_if_chk``
     - Every command in its fixed slot, at most one RD, WR or MRR per cycle, the slot after a two-slot command empty and no two-slot command in slot 7, RD tag in the cycle of its RD, room in the target FIFO, burst RAM, prefetch FIFO and tag FIFO, each write burst on time and ahead of its target, no overlap between head and tail phases, a tag for every completed burst.
   * - ``qs_init_power_chk``
     - Init handshake out of reset, no command in reset, maintenance request held until acknowledged, run only after start and only with init done, single response pulses, hold only while running, self-refresh status consistent with the refresh hold and the ACT block, only PDX or SRX requested for a sleeping rank, every rank active after a stop, single entry and exit pulses.
   * - ``qs_regs_chk``
     - APB protocol from the master, ready in each access and error only in the access phase, start and running consistent with the check, quiescent-only writes refused while running, a clear of START only when stopped, before power-up has finished or held and quiescent, mailbox and mark pulses.
   * - ``qs_ras_chk``
     - Outputs known, only the RAS interrupt causes, first error held until cleared, requests held until taken with only the scrub urgent bit rising, request kinds, both subchannels scrubbing one line, scrub addresses inside the configuration, marks name a valid device and change only by a software write or an automatic mark of an unmarked rank, device and dropped counters do not decrease, a drop raises cause 4.
