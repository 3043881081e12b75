Design review
=============

The architecture was reviewed before design work by reviewers who had no part in it and read only the requirements and the plan. Each finding below is a failing case worked through the plan, with its severity, the change made and the test or run that covers it. A second review of the plan added the cases numbered R1 to R6. Where a covering test does not exist yet, the entry says so.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Commands picked in one cycle were checked only against history. A refresh at its postpone limit during a row-hit streak put the last RD in slots 1 and 2 and the PREab in slot 3 (tRTP broken), and an RFM and an ACT to a covered bank could share a cycle.
     - high
     - Each command kind has a fixed slot (CAS 0, maintenance 2, PRE 5, ACT 6), and every rule is applied in whole cycles through the timing engine's registered legal bits, so commands of one cycle never depend on each other through a rule. A PREab shares a cycle with no CAS, ACT or PRE of its rank, and a REFab, RFMab, REFsb or RFMsb with no ACT of its rank. With the performance set the last RD of a streak and the PREab that closes it are three cycles apart (26 nCK against tRTP 22).
     - top test refresh_in_hit_streak (performance set and a set with tRTP of 2 nCK, tRCD of 8 nCK and a short tREFI), the scheduler unit test's urgent REFab in a row-hit streak, the timing-engine unit test (every legal bit against a model written from the specification), the timing-engine checker (every pick and maintenance command had its legal bit, and the picks of a cycle keep to the same-cycle table) and the device model's tRTP check
   * - 2
     - Stage one's per-bank summary lagged one cycle, so an entry could issue its CAS twice, and a CAS could follow a PRE or an auto-precharge to its bank in the next cycle.
     - high
     - Stage two masks the entry of the previous cycle's CAS and every bank that received a command in that cycle. Stage one drops a held winner whose entry issued and masks the same entry and banks, and the queue summary shows an issue from the second cycle after it. A CAS is offered only while the registered RD or WR legal bit of its bank is set, and that bit requires the bank open in the timing engine's bank table, so no CAS follows a PRE, a PREab or an auto-precharge to its bank.
     - top tests b2b_bank_hits (seeds 1 to 5) and adaptive_hit_before_rda, the scheduler unit test of back-to-back hits with tCCD_L = 8, the scheduler checker (each entry's CAS once per allocation, see B4 below) and the device model's bank-state check. b2b_bank_hits had failed on every seed in the reference model, which closed the last read of its first phase after the preload of the second phase in the same cycle. The reference model now closes the reads answered in a cycle before a preload of that cycle, and fails a read closed after a later preload of its line.
   * - 3
     - The issue loop (counter compare, 64-bank rotating pick, slot placement, counter reload) was about 3.2 ns against 2.78 ns and crossed two unit boundaries.
     - high
     - Stage one picks a winner per bank group with eligibility computed a cycle ahead, stage two picks among 16, and the loop is the one allowed boundary crossing, budgeted at 2.5 ns. The loop itself was rebuilt on fixed slots (I0 below).
     - ``make synth UNIT=qs_issue_loop``: loop arrival 1808.3 ps, WNS +906.0 ps. ``make synth UNIT=qs_timing_engine``: 39,782 cells, WNS +714.5 ps. ``make synth UNIT=qs_scheduler``: 133,254 cells, WNS -2435.8 ps, so the scheduler still misses its budgets (L6).
   * - 4
     - A row-tracker estimate at the threshold only requested an RFM, so with RAAMMT above the threshold the row was activated again before the RFM issued.
     - high
     - A request level below the threshold requests the RFM. At the threshold, ACTs to the covered banks are blocked until the RFM issues, and a bank takes no ACT while its previous ACT's tracker update is in flight.
     - the refresh unit test of the tracker pipeline, top tests rh_four_port_hammer (performance set) and rh_four_port_hammer_fast (tRC of 16 nCK)
   * - 5
     - A younger full-line write replaced an older one in place in the cycle the older entry was selected for WR, so the younger write's data was lost after its B response.
     - high
     - Writes are never merged or replaced. Each write takes its own entry and issues in order.
     - Murphi model cq_pipeline, the command-queue unit test of the same-cycle window, top test waw_two_ports_drain
   * - 6
     - The high-priority 99th-percentile read latency exceeded three times idle even in REFsb mode, because reads meeting a refreshing bank index waited the close-out time plus tRFCsb.
     - high
     - Urgency is raised ahead of the limit, REFsb picks a bank index without queued high-class work, and the PHY latency of the performance configuration is stated.
     - top test qos_hi_latency, which still misses the target (102 cycles against 81 in REFsb mode)
   * - 7
     - After a device was marked, every line of that rank needed a second reorder-buffer write, which the one-write-per-cycle return stream could not give.
     - medium
     - While any mark is set on a subchannel, every line passes the erasure stage with the same two added cycles and is written once.
     - the ECC unit test of mark switches under a line stream, top test ecc_device_fail_midburst (94% of the healthy utilization with the mark)
   * - 8
     - Sixteen correction-buffer credits, each held about 12 cycles plus the PHY read latency, capped RD issue below one per cycle.
     - medium
     - 32 entries, and a credit is released when the syndrome is known to be zero.
     - top tests perf_seq_read and max_phy_rdlat (93.5% and 93.3%), the ECC unit test of credits at 27 to 30 cycles from pick to data
   * - 9
     - A port making one ordinary ACT to a row could inherit a space-saving estimate near the threshold and be billed for the hammerer's RFM.
     - medium
     - Every RFM is billed to the port with the most ACTs, since the bank's last RFM, to the banks whose RAA count or tracker asked for it (the blocking banks alone when the RFM is blocking), not to every bank it covers. Billing over every covered bank charged an RFMab to a port streaming over the whole rank instead of the hammering port.
     - top tests rh_billing_bystander and qos_hammer_isolation, the refresh unit test's billing cases (a streaming source with more ACTs over the covered banks, a second bank at RAAIMT passed over by a blocking RFM, a tie)
   * - 10
     - With a dead device marked, a stuck bit in a second device of the same rank crossed the threshold and took the only mark.
     - medium
     - Once a rank has a mark, later crossings only log and interrupt. Only software moves or clears a mark.
     - the RAS unit test of a second device crossing on a marked rank, top test ras_stuck_cell_no_mark
   * - 11
     - A read waiting on a queued partial write could wait until escalation, because the write queue sat below its watermark and the blocked read counted as pending.
     - low
     - A write that a waiting read depends on may issue outside a drain, and such a read does not count as pending.
     - top test partial_write_then_read
   * - 12
     - A subchannel is far past 40,000 cells, so it cannot go through place and route whole.
     - low
     - Place and route takes the subchannel's units one by one from one configuration and SDC.
     - not run yet
   * - R1
     - One stuck cell read in a loop reaches the mark threshold and gets a healthy device marked. A later failure of another device then leaves every line of the rank uncorrectable.
     - medium
     - Automatic marking counts an error once per line among the four most recent lines of its device, requires errors on at least MARK_ROWS (at least two) distinct rows, and lowers its counts by one every DECAY_INTERVAL.
     - the RAS unit test of a stuck cell reported 4,000 times, top test ras_stuck_cell_no_mark
   * - R2
     - A write drain waits for older reads to its lines, while the drain holds those reads back, so write occupancy never falls to the low watermark and the subchannel stops.
     - high
     - A read that a queued write waits for may issue during a drain, and writes blocked that way are left out of the watermark, full-queue and minimum-batch decisions.
     - the scheduler unit test's write-drain cases, top test raw_during_drain
   * - R3
     - Raising refresh urgency one tRC before the limit is too late. Closing a bank activated just before can take tRCD + CWL + 8 + tWR + tRP = 235 nCK with the performance set.
     - high
     - Refresh becomes urgent as soon as the rank's refresh credit reaches the postponement limit, a full tREFI before the limit would be passed.
     - the refresh unit test's credit model over long runs, and the device model's refresh-credit check in every top test
   * - R4
     - A port idle for a long time returns with the highest bucket level and takes far more than its share until the levels meet.
     - medium
     - Tokens for each unit of service are shared only among ports with requests waiting at admission or queued.
     - the admission unit test of a port idle for 360,000 cycles, top test qos_idle_return (which fails on the shares measured before the return)
   * - R5
     - A tenant forces unbilled bus turnarounds with partial writes followed by reads of the same lines.
     - medium
     - The turnaround cycles lost to a write issued outside a drain are billed to the port of the read that waits on it, found by line address.
     - the scheduler unit test of the turnaround bill, and top test qos_turnaround, which judges the other ports' shares (no register shows the bill itself)
   * - R6
     - Resetting the RAA counter to zero on each RFM lets the DRAM's count run past RAAMMT when RFMs are delayed.
     - high
     - An RFM lowers the RAA count by RAAIMT, floored at zero, and RFMs are requested while the count stays at or above RAAIMT. The controller and the device model use the same rule.
     - the refresh unit test of the RAA arithmetic, top test rh_rfm_under_load (the device model compares its count after each RFM with an independent count)

Review of the rebuilt issue loop
--------------------------------

The rebuilt scheduler stage one, stage two in ``qs_issue_loop`` and the decoded timing-engine update went to one reviewer who had no part in them, with the requirements, the plan and the two descriptions. The reviewer worked the cases below cycle by cycle with the performance timing set and built small synthesis models for the timing cases. Cases that showed no fault were same-cycle picks to one bank group (CAS and ACT, CAS and PRE to one bank, an ACT spilling from slot 7), masking in the cycle after an issue, the legality of REFab, PREab, REFsb and RFM during a hit streak, the rank-level maximum of several commands, write-to-read and read-to-write across ranks, PREab after a same-cycle CAS, and REFab with every bank precharged for tRP.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - Age order was index order within a priority tier. Once every entry of one bank was escalated (96 row misses to one bank at 17.5 cycles each, ESC_AGE 1023), entries refilled at high indexes kept winning and indexes 0 to 36 were never served.
     - high
     - Among escalated entries of a bank group, an entry below the group's last served index goes first, so escalated entries are served in turn. Order among other entries of one age tier is still index order.
     - the scheduler unit test's escalated-turn case (an entry waited 8,987 cycles against a bound of 2,560 with the rule removed)
   * - L2
     - A pick cannot see the CASes placed in the two cycles before it, so three RMW reads in three cycles could find two free merge slots, and three WRs could find room for two release records.
     - high
     - The command queue keeps a margin of three merge slots and release records, as its code already did. The description was corrected.
     - the command-queue unit test's merge-slot cases
   * - L3
     - The issue loop as described is about 60 logic levels, about 5 ns against the 2.5 ns budget.
     - high
     - The slot placement was removed (I0 below). Stage two reads only registers, the legal bits are registered, and the picks only decode to one-hot load enables that select between successors prepared before the picks, so no compare, add or placement follows them.
     - ``make synth UNIT=qs_issue_loop``: loop arrival 1808.3 ps against 2.5 ns, WNS +906.0 ps. The serial placement measured 6198 ps.
   * - L4
     - An MRR's data burst was not in the data-bus counters, so a RD to one rank in slot 0 and an MRR to the other in slot 2 returned overlapping bursts.
     - high
     - An MRR follows the read rules of the data bus and updates the read and write counters of both ranks.
     - the timing-engine unit test (the old engine fails it at seed 1, cycle 2240)
   * - L5
     - Maintenance was placed after the highest busy slot, so a stream of CASes to the other rank in slots 6 and 7 kept an urgent REFab out indefinitely and refresh was postponed past its limit.
     - high
     - Maintenance has its own slot (2), which no CAS, ACT or PRE can take, and the registered command issues in every cycle in which its own legal bit is set. Commands to the other rank do not touch that bit. An urgent refresh registers a close mask that keeps CAS and ACT off its banks and offers forced PREs for the open ones, so the traffic of its own rank cannot hold it either.
     - the issue-loop checker (an urgent refresh or init command served within 4096 cycles), the scheduler unit test's urgent REFab in a row-hit streak, the device model's refresh-credit check in every top test, top test max_phy_rdlat
   * - L6
     - Stage one as described is several times its area budget (32 trees over 160 entries and 32 payload muxes).
     - high
     - Payload is muxed once per kind after stage two and the key is five bits. The scheduler is still far over its budget.
     - ``make synth UNIT=qs_scheduler``, 208,722 cells against 80,000
   * - L7
     - A port writing one line per cycle held the write queue above the low watermark, and escalated reads of normal or low class waited without bound.
     - high
     - An escalated read cuts a drain after the minimum batch, as a high-class read does.
     - the scheduler unit test's write-flood case
   * - L8
     - The hit and miss summaries were undefined, and read as any waiting hit a drain of writes to bank b with read hits waiting on its row left the bank with no PRE and no write.
     - high
     - Candidates are taken in the current batch direction, and while a dependency is a row hit, commands in the batch direction are held back.
     - the scheduler unit test's dependency-hold case, top test raw_during_drain
   * - L9
     - With a hit cap of zero, an escalated miss waited without bound behind another port's row hits.
     - medium
     - An escalated miss ends a row-hit streak whatever the hit cap.
     - the scheduler unit test's hit-cap-zero case
   * - L10
     - Power-down entry was checked only against the rank's command counter, so PDE could follow a WR by 16 nCK while its data was still on the bus.
     - medium
     - A per-rank counter holds PDE until CL + 9 after a RD or MRR and CWL + 9 + tWR after a WR.
     - the timing-engine unit test's PDE cases
   * - L11
     - The turnaround bill was a fixed 11 cycles, against about 7.5 lost on one rank.
     - low
     - The bill is the idle data bus before and after the write burst when the next read is to the same rank, an upper bound otherwise.
     - the scheduler unit test's billing case
   * - L12
     - The turnaround bill goes to the read found by line address, so with two writes to one line it can go to the wrong port.
     - low
     - None yet. The waiting read's port is not in the write entry's summary.
     - not covered
   * - L13
     - A registered priority could rank a refilled entry with the previous occupant's class for one cycle.
     - low
     - The key is formed from the current summary.
     - the scheduler unit test's order cases
   * - L14
     - The high-class hint is 64 bits where refresh needs eight (rank and bank index).
     - low
     - Kept per bank and gathered over eight cycles, so it costs little and lags the queue by up to 16 cycles.
     - the scheduler unit test's hint case

Review of the RFM billing and self-refresh credit rules
-------------------------------------------------------

Two rule changes went to one reviewer who had no part in them, with the requirements, the plan and the specification. The first billed each RFM over the banks that asked for it instead of every bank it covers. The second let SRE go only at a refresh credit of zero or less, restarted the credit at zero at SRX and used a margin of one interval for the controller's timer. The reviewer worked the cases with the performance timing set and the reset register values. Cases that showed no fault were a tracker block in the REFsb mode (only the bank at the threshold triggers), RAAMMT in one bank while the tracker asks in another, ACTs around the RFM acknowledge, the hammer bucket charged with billed RFM time, SR_REQ cleared during entry, reset during entry and two ranks entering at once. The rows below give the faults and what was built.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - B1
     - Billing counts never aged, so a port that read a bank now and then for a long time outvoted a later hammer burst on that bank, and every RFM went to the reader.
     - high
     - Every REFab or REFsb covering a bank halves its counts, so old counts fade within a few intervals.
     - the refresh unit test (a copy without the halving at refresh fails it), qos_hammer_isolation
   * - B2
     - An RFM cleared the counts, so a follow-on RFM for a residual RAA count went to a bystander with one ACT.
     - medium
     - An RFM halves the counts of the banks it covers after billing instead of clearing them.
     - the refresh unit test's billing model, rh_billing_bystander
   * - B3
     - Saturating counts turned a clear winner into a tie that went to the lower port.
     - medium
     - Counts are 8 bits, and an ACT that would saturate one halves all five counts of the bank first, which keeps their order.
     - the refresh unit test (a copy that clamps instead fails it)
   * - B4
     - The lowest source won every tie, and billing only blocking banks let one of two equal hammerers pay for both.
     - medium
     - Every covered bank with a need triggers, and ties rotate from the source billed last on the subchannel.
     - the refresh unit test (a copy with a fixed tie order fails it)
   * - B5
     - The rule was stated twice, without the count width, the three-cycle flag delay or the case of no triggering bank.
     - low
     - Stated once under RFM billing in the Refresh section, with those cases. Cost of service refers to it.
     - specification text
   * - B6
     - A worked case in the description had tracker estimates that the tracker cannot reach.
     - low
     - None needed in the design. The case was only in the description.
     - not applicable
   * - S1
     - With PULLIN_MAX of 0 a rank could never reach the entry condition, and the admission hold of its subchannel stayed up.
     - high
     - The entry condition was withdrawn. The credit is frozen from SRE to SRX, becomes max(credit, 0) at SRX, and the REFab after SRX is not subtracted, so postponed refreshes are carried across self-refresh and no refresh is needed before SRE.
     - pwr_sr_postponed, pwr_sr_idle
   * - S2
     - Catch-up refreshes before SRE ran under the subchannel-wide admission hold and could add 1,700 cycles to it.
     - medium
     - No catch-up under the carried-credit rule.
     - pwr_sr_writes_pending
   * - S3
     - The one-interval margin assumed a tREFI longer than the power-up ZQ sequence, which the stress set with tREFI2 of 1000 nCK breaks.
     - low
     - The credit counts intervals from the DFI cycle of the last ZQCAL latch of power-up, which is where the controller's timer starts, for every rank.
     - ref_streak_refsb
   * - S4
     - The timer start was not visible at the DFI, so the device model could not follow it exactly.
     - medium
     - As S3, the start is now a DFI event.
     - every top-level test, through the device model's credit check

Review of the high-class scheduler rules and the admission limit
----------------------------------------------------------------

Four scheduler rules for high-class reads (ending another port's row-hit streak, crossing a write drain with WRs held back, an exact refresh hint, closing a row opened for the other batch direction) and the out-of-profile limit of admission went to a second reviewer with the requirements, the plan and the specification. The scheduler rules lowered the high-class 99th-percentile latency from 102 to 86 cycles in their author's runs, but the review found that they let one tenant take bandwidth beyond its share, so they were not taken into the design. Cases that showed no fault were two high-class ports on one bank, the hit cap and refresh under the first rule, every bank index with high-class work under the refresh hint, reserves and a weight change at run time.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - H1
     - A high-class port with a row hit always queued held every WR of a drain, so the drain never ended and a read waiting on a queued partial write waited without bound.
     - high
     - Rules not adopted.
     - not applicable
   * - H2
     - A non-escalated high-class miss ended an escalated streak after each hit, against the rule that escalated entries go ahead of class.
     - high
     - Rules not adopted.
     - not applicable
   * - H3
     - Turnarounds caused by high-class reads inside a drain were not billed to their port.
     - medium
     - Rules not adopted.
     - not applicable
   * - H4
     - Victims of an ended streak paid for reopening their own rows.
     - medium
     - Rules not adopted.
     - not applicable
   * - H5
     - The rules applied to a high-class port out of profile, so a flooding high-class tenant kept them.
     - high
     - Rules not adopted.
     - not applicable
   * - H6
     - A partial write's own read counted as a write under the fourth rule.
     - low
     - Rules not adopted.
     - not applicable
   * - A1
     - The out-of-profile limit decided eligibility before escalation, so a source without a reserve (or the patrol scrub with RSV_RD of zero) could wait thousands of cycles after escalating.
     - high
     - An escalated request is exempt from the limit.
     - not covered. The admission unit test's model follows the rule, but no case reaches the limit with an escalated request.
   * - A2
     - Out-of-profile writers can hold at most a quarter of the shared write entries, below WQ_HIGH, and an escalated write does not start a drain, so writes can wait long while reads are pending.
     - medium
     - None yet.
     - not covered
   * - A3
     - The relief after a cycle without a burst also fires during a refresh, so out-of-profile ports refill the queue every interval.
     - medium
     - None yet. The share tests include refresh and are the measure of its effect.
     - qos_share_read, qos_share_write
   * - A4
     - The delay of the relief was not specified.
     - low
     - Stated in the timing table of Quality of service.
     - specification text

Review of the fixed-slot issue loop
-----------------------------------

The serial placement of rows 1, 3, L3 and L5 could not meet the clock, so the issue loop was rebuilt on fixed command slots, whole-cycle rules, registered legal bits and a next state formed by selection (Microarchitecture, Timing engine and Stage two). Cases I0 to I5 come from the review of that plan. The description of how the units interact was then given to one reviewer who had no part in it, with the requirements, the plan and the specification, and who worked the cases F1 to F16 through it cycle by cycle with the performance timing set and with boundary sets. Cases that showed no fault were the rounding at 8k - 1, 8k and 8k + 1 nCK, every allowed pair of the same-cycle table, tCCD_L, tCCD_S, tWTR, tRTRS, tRRD and tFAW across adjacent cycles, a bank reopened to another row one cycle before a CAS winner for the old row, the drain dependency chain in either batch direction, and the cost of the one-cycle age of the soon bits on the tRCD and tCCD_L paths with the performance set.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - I0
     - The timing engine placed each cycle's four picks one after another at their earliest legal slot, and the loop measured 6198 ps against 2.5 ns.
     - high
     - Each command kind has a fixed slot (CAS 0, maintenance 2, PRE 5, ACT 6). Every rule is converted to whole cycles in a registered configuration stage, the engine presents registered legal bits per bank and kind, and the next state is selected from successors prepared before the picks.
     - ``make synth UNIT=qs_issue_loop``: loop path 1777.6 ps, WNS +922.1 ps. ``make synth UNIT=qs_timing_engine``: 39,986 cells, WNS +688.3 ps
   * - I1
     - Stage-one winners are a cycle old at bank-group, rank and bus scope. A RD at t and a hit to another bank of its group at t + 1 are 8 nCK apart against tCCD_L 15, a write let out of its batch followed by a read-batch RD breaks tWTR_S, and an ACT chosen before a refresh turned urgent meets the REFab.
     - high
     - Stage two ANDs every winner with the current legal bit of its bank and kind, and the maintenance command issues only while its own legal bit is set. The first top-level runs showed two costs of that AND. A winner of the other rank was never legal while one rank streamed, so row misses of the other rank waited for escalation, and stage two now holds the streaming rank's CAS while the other rank has a better winner. A tCCD_L of three cycles cost a fourth when it ended on the off turn of the CAS tree, and stage one now counts a bank's soon bit of the cycle before in the cycle after a CAS to its group.
     - the timing-engine unit test (every legal bit compared with a model written from the specification, nine timing sets a seed), the issue-loop checker (every pick had its legal bit), the scheduler unit test's cases of row misses beside a hit stream on the other rank and of tCCD_L 17, top tests ccd_l_bank_pair, wtr_dependency_write, refresh_urgent_act and rh_billing_bystander
   * - I2
     - Same-cycle exclusion only at bank scope: a REFsb and an ACT to another bank of its rank in one cycle break tREFSBRD, and a PDE and a RD to its rank in one cycle reach a rank that is powering down.
     - high
     - Each maintenance command excludes the commands at the scope of its widest rule, as the table of Command slots in the specification lists.
     - the timing-engine checker (no forbidden pair), top test maintenance_pairs
   * - I3
     - MRR returns a burst at CL, but only a CAS loaded the data-bus counters, so an MRR and a RD of the other rank could collide.
     - high
     - MRR is placed in the CAS slot as the cycle's one CAS and loads the data-bus and rank rules as a RD does.
     - the timing-engine unit test's MRR cases, top test mrr_read_traffic
   * - I4
     - With the CAS trees on the batch direction only, a drain of writes that wait on older reads of their lines can issue neither the writes nor the reads.
     - high
     - Reads that a queued write waits on join the crossing pick, and such writes leave the drain decision. The specification gives a 2,000-cycle bound for 64 reads of one bank followed by writes to the same lines.
     - the scheduler unit test's dependency cases, top test read_then_write_bank
   * - I5
     - An urgent REFsb first closes up to eight open banks, so a bank index refuses ACTs for tRFCsb plus 9 to 30 cycles, over the latency budget.
     - medium
     - A due REFsb is requested at once, as urgent, when the timing engine reports its index closed and ready, preferring an index without queued high-class work. ACTs to the index are held while the request waits, and the request is withdrawn if an ACT reaches the index first. A due REFsb whose index has no queued work waits for the issue loop to close its idle banks, and any other waits for readiness or urgency (Refresh, Postponement, pull-in and urgency).
     - the refresh unit test (ready, lost-readiness and due cases against a model of the choice) and the refresh checker. The latency target test qos_hi_latency measures the REFsb figure and reports the REFab one beside it.
   * - F1
     - Maintenance commands sit in slot 2, but their readiness was described with the per-bank PRE (slot 5) and ACT (slot 6) rules. PREab 12 cycles after an ACT is 92 nCK (tRAS 93), PREab 17 cycles after a WR breaks write recovery by 3 nCK, and REFab 6 cycles after a PRE is 45 nCK (tRP 47).
     - high
     - Every pair of kinds has its own cycle count. The bank keeps separate readiness for the maintenance slot.
     - the timing-engine unit test's edge sets (t + sA - sB at 8k - 1, 8k and 8k + 1)
   * - F2
     - A WR followed by an RDA to one bank: the internal precharge waits for the WR's recovery, but no rule carried it to the next ACT, so tRP was broken by 30 nCK with the performance set.
     - high
     - Every WR also loads the bank's ACT rule with CWL + 8 + tWR + tRP.
     - the timing-engine unit test (the model keeps the precharge point in nCK)
   * - F3
     - REFsb and RFMsb were ready when their banks were closed, without tRP or the auto-precharge composites, and the specification's tRP row named only REFab and RFMab.
     - high
     - REFsb and RFMsb need their index closed and past tRP, and the specification's tRP row includes them.
     - the timing-engine unit test, and the device model's tRP check before REFsb
   * - F4
     - A waiting MRR to one rank is starved by reads to the other rank, because the MRR needs a cycle without a CAS of the other rank before it.
     - high
     - While an MRR waits, every CAS of the subchannel is held back.
     - top test mrr_read_traffic
   * - F5
     - A requested PDE is starved when reads to its rank keep restarting the RD-to-PDE rule.
     - high
     - A waiting init or power command holds every CAS, ACT and PRE to its rank.
     - top tests pde_after_read and maintenance_pairs
   * - F6
     - The maintenance choice of cycle t - 1 decides the close-out from bank state that does not include that cycle's ACT, so a REFab could be registered without its closing PREab and never become legal.
     - high
     - See the review of the design as built below.
     - top test refresh_urgent_act
   * - F7
     - The entry issued two cycles earlier could win again, because the summary that stage one reads lags more than one cycle.
     - high
     - Stage one drops a held winner whose entry issued, and stage two masks the entry of the previous cycle.
     - the scheduler checker (each entry issues its CAS once), top tests b2b_bank_hits and adaptive_hit_before_rda
   * - F8
     - An urgent REFsb held its whole rank during its close-out, though no rule of its legal bit needs that.
     - low
     - Refresh and RFM are held only by the close mask of their target banks.
     - top test perf_seq_read_refsb
   * - F9
     - With the fixed CAS slot the idle read latency uses the one spare cycle of the budget.
     - low
     - None. The latency is stated in Microarchitecture, Latencies.
     - the read latency figures of qos_hi_latency
   * - F10
     - A negative write-to-read gap between ranks (CL above CWL + 8 + tRTRS) would wrap in unsigned arithmetic and stall 510 cycles.
     - low
     - The gap is clamped to one burst, as before.
     - the timing-engine unit test's random sets
   * - F11
     - An escalated write below the watermark is in no CAS tree while reads keep coming.
     - low
     - An escalated write starts a drain.
     - the scheduler unit test's drain cases
   * - F12
     - After SRX an ACT could become legal one cycle before the REFab that must come first when tXS mod 8 is 1 to 4.
     - high
     - A rank takes only its REFab between SRX and that REFab.
     - the timing-engine unit test's self-refresh cases
   * - F13
     - If stage two gated RDs on a correction-buffer count that sees a RD two cycles late, the last free slot could be given twice.
     - high
     - See the review of the design as built below.
     - not covered by a directed test
   * - F14
     - A registered maintenance command could be registered again from a request whose acknowledge is still in flight, so an MPC ZQCAL start or MRR issued twice.
     - high
     - The choice ignores a requester in the cycle its command issues and while its acknowledge is visible, and issue also requires the live request to match the registered one.
     - top tests pwr_zq_interval and pwr_mr_under_traffic
   * - F15
     - The specification's block of ACTs for four cycles after an ACT to a bank (tracker pipeline) is not a timing-engine rule.
     - low
     - It stays in the refresh unit's ACT block, which stage two reads.
     - top test rh_four_port_hammer_fast
   * - F16
     - Host ACTs could fall between power-up commands.
     - low
     - No queue command is picked while the init unit has not released the subchannel.
     - top test reset_first_cycle

Review of the design as built
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A second reviewer who had no part in the rebuild read the RTL of the timing engine, stage two, the maintenance choice, stage one and the queue summary, checked each of F1 to F16 against it and worked new cases cycle by cycle. F1 to F8 and F10 to F16 were found built as the table above says. The cases below are new.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - B1
     - Stage two admitted a CAS winner by the direction of its command, so during a drain the RMW read of a partial write, a read command from the write queue, was refused. One partial write with no other traffic started a drain that never ended.
     - high
     - Stage two admits a winner by the queue of its entry (the write queue during a drain), so an RMW read goes with the drain.
     - top tests partial_write_then_read and partial_writes, and a scheduler unit-test copy of the lone partial write that failed before the fix and passed after it
   * - B2
     - A mailbox command to rank 1 while one rank is configured was held for ever, and an MRR held every CAS of the subchannel while it waited.
     - high
     - The mailbox completes a command to an absent rank at once with data 0 and sends no DRAM command (Registers, MR_CMD).
     - not covered by a test
   * - B3
     - Clearing CTRL.START does not return the timing engine to its reset state. A rank left powered down or in self-refresh keeps that state, so the MRW of the next power-up is never legal, and banks left open keep their rows in the bank table after the DRAM has been reset.
     - high
     - START may be cleared only while no request has DRAM commands in progress (Register map, CTRL). In the second cycle of a stop the timing engine closes its bank table through the PREab path of every rank and clears every rank's power state, the command queue holds every row hit clear, and ``dfi_reset_n`` falls only after the commands already chosen have left the DFI. Queued requests are kept and start again with an ACT. Rule timers run out on their own.
     - top test pwr_restart_in_states, the stop case of the timing-engine unit test (a copy with the engine before the fix fails it, with the bank table and a power state kept and the MRW never legal), the stop case of the queue unit test
   * - B4
     - The scheduler checker compares only back-to-back CASes of one entry, so a second CAS several cycles later to a freed and refilled entry would pass it.
     - low
     - The scheduler checker records the CAS kinds of each entry from the rise of its valid bit in the summary, which starts an allocation, and fails a second RD of a read entry or a second RMW read or WR of a write entry, however late it comes.
     - a scheduler unit-test copy without stage one's drop of an issued entry, with the testbench's own entry check turned off, fails the checker in seeds 1 to 3 and passes the checker as it was before
   * - B5
     - An interval boundary that raised a rank's credit to POSTPONE_MAX a few cycles before its SRE was placed carried the urgent refresh into self-refresh, because the urgent request reached maintenance selection after the SRE had been chosen. After the SRX that refresh waited for tXS and the uncounted REFab, and a boundary in that time took the credit past POSTPONE_MAX.
     - high
     - The refresh unit blocks SRE to a rank while a credit of the rank is at POSTPONE_MAX, and from four cycles before a boundary that would bring one there. The power unit requests no SRE under the block and withdraws one already requested (Self-refresh entry).
     - the blocked-entry scenario of the init and power unit test, the block check of the refresh unit test, and device model cases that carry a credit at the limit across self-refresh with and without a refresh in time, and top test pwr_sre_credit_limit (passes on seed 1)
   * - B6
     - An SRE requested before SR_REQ was cleared was still sent, as specified, but the rank then stayed in self-refresh until work arrived instead of leaving at once, because it counted as an idle-timer entry.
     - medium
     - A rank whose SRE is acknowledged after its entry was abandoned exits as after SR_REQ.
     - the blocked-entry scenario of the init and power unit test, which found it (seeds 1 and 3 failed before the fix)
   * - B7
     - Under the open-page policy an idle open bank was closed only by a refresh, so STATUS.QUIESCENT could wait up to one tREFI after HOLD.
     - medium
     - While HOLD is set, the scheduler's PRE choice closes an open bank with nothing queued for it, ahead of the misses of its bank group, within the bound given in Registers (CTRL.HOLD).
     - top tests pwr_hold_close_open, pwr_hold_close_closed and pwr_hold_close_adaptive, which pass on seed 1 with a worst close of 56 cycles against the bound of 80
   * - B8
     - The device model skipped the boundaries from the slot of the SRE to the slot of the SRX, while the controller skips those after CK 8E and up to CK 8X. A boundary in slot 1 or 2 of either cycle was counted differently, so the model's credit could differ from the controller's by one.
     - medium
     - The model counts self-refresh by the cycles of the SRE and the SRX (Device model contract).
     - device model cases with a boundary in each slot from 1 to 7 of the SRE cycle and of the SRX cycle (both failed on the old model). Top test pwr_sre_slot_edges passes on seed 1.
   * - B9
     - No test reached the out-of-profile admission limit with an escalated request (A1), so the escalation bound was not measured.
     - low
     - No design change.
     - top test qos_escalated_write, which fails on seed 1 (a wait of 198 cycles against 138) and is listed as a known failure

Review of the shared-row billing rule
-------------------------------------

The share buckets billed ACT_COST to the source whose request opened a row, so when several ports streamed through rows of one bank, the cost of a row fell on whichever port missed first and the burst shares drifted. A proposed rule billed a row only when it served fewer than a programmed number of bursts, to its opener and at the bank's next ACT. It also set every level to zero on a weight change and held an inactive source's level at zero. The proposal went to one reviewer who had no part in it, with the requirements, the plan, the specification and the bucket RTL, who worked the cases below by hand in stated simple models. Cases that showed no fault were a thrasher in rows of its own, several ports streaming through the same rows in step, the settling arithmetic for levels within a few steps, and the state and timing of the table. The rule as built is the one in Quality of service, Cost of service.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - Q1
     - Ports with disjoint data that share banks cut each other's rows. Under the proposal the rows of the busier pair reach the burst count and become free while the lighter pair's stay short and billed, so the shares drift further (in qos_share_mix, port 1 from 15% to 20% below its share).
     - high
     - The share bucket pays ACT_COST when an ACT opens a row new to its source. A table of the last row each source activated in each bank (64 x 5 rows per subchannel) makes a reopen of the source's own row free. The hammer bucket still pays every ACT.
     - the refresh unit test (new-row bills against a model of the table) and its checker, the admission unit test of a port reopening its own row against one opening new rows (burst ratio 3 within 5%), top test qos_share_mix
   * - Q2
     - A hammerer reading four lines per row dodged the threshold, and the rows it cut short were billed to its victims.
     - medium
     - The fix of Q1. Every ACT of a port that alternates rows opens a row new to it, and a victim's reopen is free.
     - top test qos_hammer_isolation
   * - Q3
     - Holding an inactive level at zero let a tenant shed its debt every round. A port that waits for its data before its next request is inactive for a cycle each round, and a high-class one took about twice its share. RFM charges that landed while it was inactive were lost.
     - high
     - A source that returns after 1,023 or more inactive cycles drops a positive level and keeps a negative one, and an inactive source is still charged. Dropping the credit after any gap, as first built, can take a latency-bound port out of profile after each request, because its charges land after it went inactive. This is the likely cause of the higher qos_hi_latency figures and the rh_billing_bystander failure of that build, not yet confirmed by a run of the corrected build.
     - the admission unit test of a port returning with credit and with debt, and the per-cycle comparison of every share level with the testbench's model; top test qos_idle_return
   * - Q4
     - The proposal's deferred bill could wait without bound and exceed the level range, so a window edge could move a weight-1 port's share by about 9.5%.
     - medium
     - The fix of Q1, which bills at the ACT.
     - as Q1
   * - Q5
     - The proposal depended on the open page policy and on HIT_CAP of at least the burst count. Under the adaptive policy a lightly queued streamer paid on every row.
     - medium
     - The fix of Q1, which does not depend on row length.
     - as Q1
   * - Q6
     - Zeroing the levels on a weight change forgives the charges still in the bucket pipeline, up to two RFM charges, and every debt, and a change of W by a source going idle is not covered.
     - low
     - Kept. The forgiveness is stated in Run-time changes, and a change of W alone keeps the levels, whose order stays meaningful.
     - the admission unit test of a weight write over a deep debt; top test qos_runtime_change
   * - Q7
     - The settling argument assumed every queued entry is served at 0.5 bursts per cycle, but writes below the drain watermark can wait until ESC_AGE.
     - low
     - The settling time is stated as ESC_AGE + 576 cycles (Run-time changes).
     - top tests qos_runtime_change and qos_idle_return, which judge later than that
   * - Q8
     - A row closed by a refresh, an RFM close-out or a write drain was billed, when short, to its opener.
     - low
     - Under the rule as built such a row is billed like any other: its reopen by the same source is free.
     - not covered by a test of its own


Review of the max-min sharing, billing and escalation rules
------------------------------------------------------------

Four rule changes went to one reviewer who had no part in them, with the requirements, the specification, the earlier rows of this table and the RTL: weighted max-min sharing of the share buckets with a ceiling on the levels, every ACT billed to the source whose request needed it, a rule for escalated requests and queue space, and turnarounds billed to every source that forces one. The reviewer worked the cases by hand with the register reset values. Cases that showed no fault were two ports taking turns in one bank beside two streaming ports, a port thrashing one row per burst, four ports streaming through shared rows in step, max-min with one port idle, a weight write under the new rule, and the reserves and the write drain under the escalation rule.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - W1
     - Billing every ACT to its requester restores the faults of Q1 and Q2. Ports with their own lines in shared banks cut each other's rows, and the port with fewer hits per row pays ACT_COST more often per burst (port 1 of qos_share_mix 15% below its share under that rule). A port that spreads one-line reads over the banks where the others have rows open makes each victim pay a reopen per ACT, about 9.5% of their share.
     - high
     - Not built. The new-row bill stays. The rule chosen instead bills a reopen to the source whose ACT evicted the row (a field per bank and source beside the last row), and a reopen after a refresh, RFM or page-policy close to nobody. It has not been built yet, so two ports that take turns in one bank, each rereading its own row, still pay no ACT cost in their share buckets (Cost of service).
     - not covered
   * - W2
     - A mask that kept non-escalated requests out of the shared entries while an escalated request was refused was also raised by a throttled escalated request, and by CTRL.HOLD. A hammering port with a long THROTTLE_INTERVAL would keep the other ports' writes to their reserves for most of each interval.
     - high
     - Not built. The last four shared entries of each queue are kept for escalated requests instead, and no state is raised by a refusal.
     - the admission unit test's escalation cases, top test qos_escalated_write
   * - W3
     - The proposal did not say which stage held the escalated write of qos_escalated_write. Its port can hold no more than 12 writes outstanding, which seemed to bound the shared write use.
     - medium
     - B is sent when the last line of a burst is admitted, so outstanding bursts do not bound queued writes, and the ports in profile fill the shared write entries (46 of 50 under the new limit while port 3 waited). An escalated request then waited for an entry to retire and for its turn among other escalated requesters. The four entries kept for escalated requests remove that wait.
     - top test qos_escalated_write (worst wait 128 cycles against 138 on seeds 1 to 3), the admission unit test's full write queue case (85 cycles against 74 with the headroom removed, 64 with it)
   * - W4
     - A satisfied source is priced against all the service, so an RFM bill that drops it below 512 was credited to nobody, and the others paid again while it climbed back. A port hammering with one read outstanding built about 5,900 units of debt on the other ports over 40,000 cycles.
     - high
     - A source billed an RFM in a report is priced with the sources that are not satisfied, which earn from it. An ordinary report can still take a source from the ceiling below 512, and each such pass leaves at most that report's charge, about 2 x (1 + ACT_COST + 15) x W units, with the others.
     - the admission unit test's per-cycle comparison of every level with its model
   * - W5
     - The settling time did not follow from the ceiling (four steps take 1,024 cycles, not 256), and a debt kept across a weight write can take thousands of cycles to repay.
     - medium
     - Run-time changes gives ESC_AGE + 1,600 cycles from levels at or above -1024, and states that a source in deeper debt receives less than its share until the excess is repaid.
     - specification text
   * - W6
     - A turnaround billed to every source in the mask is counted once per source, and two writes let out back to back already billed two turnarounds for one.
     - medium
     - The turnaround is billed once, to the sources of the mask in turn, and writes let out with no RD between them share one bill.
     - the command-queue unit test (mask of two reading sources), the scheduler unit test's billing case, the admission unit test's model of the rotation
   * - W7
     - Billing a drain cut short by a high-class read to that read's source takes the latency port of qos_hi_latency out of profile, because cuts recur every 18 to 27 cycles.
     - high
     - Not built. Cuts are not billed.
     - not applicable
   * - W8
     - Billing a drain started by an escalated write makes a light writer pay the turnaround for about one write per drain.
     - medium
     - Not built. Such drains are not billed.
     - not applicable
   * - W9
     - The satisfied set that selects each source's pair of products must be the one that the second sums were formed with, or the second sums are not conserved.
     - low
     - The satisfied flags are registered in stage one beside C_U and W_U and select the products in stage two.
     - the admission unit test's per-cycle comparison of every level with its model

Review of the per-rank refresh choice and the refused stop
----------------------------------------------------------

The refresh choice that leaves out a rank which cannot take a command, the start-time condition for refresh after a self-refresh exit, the refused clear of ``CTRL.START`` and the start-time check of tRP went to one reviewer who had no part in them, with the requirements, the plan, the specification and the RTL. The reviewer worked the cases by hand. Cases that showed no fault were the order of two exits, REFab in the 1x and 2x modes with two exits in turn, power-down with both ranks urgent, a withdrawal in the cycle of an acknowledgement, and a clear in the cycle that power-up ends.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - V1
     - In the REFsb mode an urgent bank index that is not the loaded request still took ACTs. After one REFsb the next urgent index was loaded only two cycles later, so an ACT to it in between held the index for tRAS and tRP, and the last index of a rank leaving self-refresh passed POSTPONE_MAX under a set that the proposed condition accepted.
     - high
     - ACTs are blocked to every rank (REFab) or bank index (REFsb) whose refresh is urgent, whether or not its request is loaded, as Postponement states.
     - refresh-unit test (rank-ready cases), top tests maintenance_pairs, pwr_srx_refresh_due, ref_streak_refsb
   * - V2
     - HOLD and QUIESCENT did not cover the mailbox. A clear accepted while a mailbox MRR was between its choice and its data left the MRR's read tag in the PHY interface, and after the next power-up every read would take the tag of the one before it.
     - high
     - QUIESCENT requires the mailbox to be idle. The read-tag FIFO of the PHY interface is still cleared by ``rst_n`` only, so no accepted clear may leave a tag behind, which the refused clear now ensures.
     - register unit test (a clear under HOLD with a mailbox read open), top test stop_under_traffic
   * - V3
     - QUIESCENT read 1 for two cycles while a write-back of a corrected scrub read was on its way to admission, so a clear in those cycles was accepted and the write-back ran after the next power-up.
     - medium
     - QUIESCENT rises only after its conditions have held for four cycles in a row.
     - register unit test
   * - V4
     - When one subchannel never finishes power-up (its PHY never raises ``dfi_init_complete``) and the other does, the clear is refused, and QUIESCENT never reads 1 while requests wait in the unfinished subchannel. Only ``rst_n`` stops the controller then.
     - medium
     - Not fixed. The rule is not evaluated per subchannel. Listed under known issues.
     - not covered
   * - V5
     - A per-rank wake signal set at every refresh level kept an idle rank out of power-down while a pull-in that could never load was pending beside the other rank's held RFM.
     - medium
     - A rank is woken only when the choice made as if every rank could take a command would name it.
     - refresh-unit test (the wake signal compared with its model every cycle)
   * - V6
     - The refused clear breaks a stop with rows open on a powered-down rank, which pwr_restart_in_states drove, and the earlier third accepted case of CTRL (every request complete with the scrub off) was dropped.
     - medium
     - Accepted as the rule decided. pwr_restart_in_states now stops through HOLD and QUIESCENT, so its rows-open stop can no longer be produced. Registers states the three accepted cases.
     - top test pwr_restart_in_states
   * - V7
     - refresh_urgent_act kept tXS 870 in its tight-tRC phase, which the new start-time condition refuses.
     - medium
     - tXS 192 in that phase.
     - top test refresh_urgent_act
   * - V8
     - The stress set moved from tRP 8 to 9 with tRAS 8 and tRC 16 breaks the device model's own rule tRAS + tRP at most tRC.
     - medium
     - tRAS 7 with tRP 9, which keeps ACT to ACT at two cycles.
     - device-model unit test
   * - V9
     - The start-time condition is stricter than needed. It applies the two-rank term to one rank, counts REFsb in series with the second rank's tRFC2, and refuses POSTPONE_MAX of zero even where self-refresh is never used.
     - low
     - Kept conservative, with its costs stated in Self-refresh exit.
     - register unit test (refused and accepted sets)
   * - V10
     - Deciding PSLVERR of a clearing write in its access cycle made a combinational path from status across several units to ``pslverr``.
     - low
     - The clear is decided in the setup cycle from that cycle's status and registered with the other PSLVERR causes. An accepted clear drops RUNNING in the edge of the write, and a power-up ending between the setup and the access cycle lets only ACTs through before the stop.
     - register unit test
   * - V11
     - The specification did not say that the refresh order applies among ready ranks, nor describe the wake rule, the refused clear in the error table or the two new cause bits.
     - low
     - Interface and Registers text added.
     - specification text

Review of a changed rank hold in stage two
------------------------------------------

A rank hold that compares the other rank's best live winner with the best live winner of the streaming rank, with a stated bound on a row miss's wait, went to one reviewer who had no part in it. The change was built and measured (two saturated ranks at 0.970 CAS per cycle against 0.875), but max_phy_rdlat fell from 0.901 to 0.891 with it, so it is not in the design. The one finding that applies to the rank hold as built is kept here. The others (a bound that leaves out drains and refresh, a hold spent on a masked winner, crossing winners without a tier, an unbilled rank switch of a high-class trickle, and a figure of the proposal) concern the proposal or its stated bound, which is not part of the specification.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - With TIMING4.tRTRS above 8 nCK (any value from 9 to 255), RD to RD of the other rank takes three cycles, so while one rank issues a CAS at least every second cycle the other rank's soon bits are never set. Stage one then registers no CAS winner for that rank and an escalated read there waits until the streaming rank pauses, which in the REFsb mode nothing bounds.
     - high
     - Not fixed in the design. The change above paused a rank that had streamed for 128 cycles for the rank gap when the other rank had queued work. A start-time check that refuses such tRTRS, tRTW and write-to-read settings is the smaller alternative. Listed under known issues.
     - not covered

Review of the REFsb catch-up hold
---------------------------------

A postponed bank index in the REFsb mode became ready again in the cycle its tRFCsb ended, which is also the first cycle in which the ACT of a read waiting there is legal, so the read could wait behind two to four REFsb of its index in a row. The hold described in Refresh and row hammer (an index with queued work is not ready after a REFsb or RFMsb until an ACT reaches it) went to one reviewer who had no part in it, with the requirements, the plan, the specification and the proposal. The hold was then built with the fixes below and measured on ``make test-top``: the high-class p99 of qos_hi_latency was 95, 96 and 108 cycles on seeds 1 to 3 against 93, no better on seed 1 than without it and worse on seed 3, so it is not in the design. The rows keep the findings and the fixes that were built with it. The reviewer worked the cases with the performance timing set and the register reset values. Cases that showed no fault were an index at its postponement limit with its work blocked by the timing engine, RAAMMT, a tracker or a write drain, the set and the clear of the hold in adjacent cycles with a stress set, self-refresh entry and exit (STATUS cause bit 14), power-down, a refresh due in a row-hit streak, the REFab modes, absent indexes and a stop during power-up.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - Index 2 of rank 0 with credit 3, a high-class read R and a normal read X queued to it, and R's ACT late behind escalated misses elsewhere. After the first REFsb, X's ACT releases the hold, X's row closes after its auto-precharge, the index is ready again and the next REFsb is loaded ahead of R. The proposal's bound (one REFsb before the read's ACT) fails whenever another request of the index is served first.
     - medium
     - The release stayed at the first ACT, with the bound stated as one ready REFsb for each ACT to the index that issues before the request's own. Lapsed with the hold.
     - not covered
   * - C2
     - With queued work to every index, the catch-up at the end of tRFCsb is what keeps an index below POSTPONE_MAX - 1. With the hold, the four indexes of a rank can reach the limit together at one boundary, every bank of the rank stops taking ACTs (row V1), and the last of four urgent REFsb refuses ACTs for 99 to 183 cycles.
     - medium
     - Not built. A phase of urgency per index was proposed. Lapsed with the hold.
     - not covered
   * - C3
     - Index 1 held after its REFsb and index 0 ready with a high-class read whose ACT would issue a cycle later. Without the hold index 1 is chosen, because it has no high-class work. With the hold only index 0 is ready, and the high-class read waits a REFsb and tRFCsb.
     - low
     - Not fixed. Lapsed with the hold.
     - not covered
   * - C4
     - A blocking RFMsb closes an index, and when tRFMsb ends the REFsb of the index and the ACT of its queued read become legal in one cycle, so the REFsb wins as before.
     - low
     - The RFMsb acknowledge set the hold too. Lapsed with the hold.
     - not covered
   * - C5
     - The proposal wrote the ready term with the name of the due state, which requires no queued work, so as written the ready level would never take an index with work.
     - low
     - The ready level took the credit test of the ready state. Lapsed with the hold.
     - not covered
   * - C6
     - A read inserted in the cycle after a ready REFsb for a held index without work was loaded. The proposal did not say whether the loaded request is withdrawn when the held term clears readiness.
     - low
     - The hold gated the choice of a new request only. Lapsed with the hold.
     - not covered
   * - C7
     - The ready state is part of the specification, so the rule changes what is seen at the DFI.
     - low
     - The specification and the design description gave the hold while it was built. Lapsed with the hold.
     - not covered

Review of the reopen bill and the wanting rule
----------------------------------------------

Two rule changes went to one reviewer who had no part in them, with the requirements, the plan, the specification and the proposal: a reopen of a source's own row billed to the source whose ACT evicted it, with a per-bank flag that bills a reopen after a refresh, RFM or page-policy close to nobody, and a want count per host port that keeps a port whose AXI transfers wait without an admission out of the satisfied set. The reviewer worked the cases by hand with the register reset values. Cases that showed no fault were a port thrashing one row per burst in a bank of its own, ports streaming through shared rows in step, a hammerer that cycles eight rows of one bank, a reopen after an RFM or PREab with no earlier eviction, a stop and restart, the field widths, and a weight write under load.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - E1
     - In an alternation every ACT is both a reopen and an eviction, so two sources that take turns in one bank pay one ACT_COST for each ACT of the other, the total of the rule rejected in W1. A port that rereads one row in each bank where the others stream bills its reopens to the streamer that moved on, about 9.5% of the streamers' share at ACT_COST 2 and 11.4% at 4, where the new-row bill charges them nothing.
     - high
     - The evictor bill was built and measured, and is not in the design. The new-row bill stays, so two ports that take turns in one bank still pay no ACT cost in their share buckets. A bill based on the bursts that each open row served was proposed and is not built. Listed under known issues.
     - not covered
   * - E2
     - One short cycle raised the want count from 0 to its threshold, and a W channel waiting for its AW handshake is such a cycle. A light writer at the ceiling would then hand about 0.75 units of debt per cycle to the saturating ports, skew their shares by about 3% and take their levels below -1024.
     - medium
     - The count rises by 8 to at most 63 and the threshold is 16, so one handshake wait is not enough. The count still reads AXI valid and ready, because the host port has no flag for a full reorder or write buffer. Listed under known issues.
     - admission unit test (level model with the want count and random AXI waits)
   * - E3
     - A port limited by its reorder buffer waits in runs of about 6 cycles between runs of 16 admissions, so a count that saturates at 15 left it satisfied for about 8 cycles of every 22.
     - medium
     - The wider count of E2 carries the port through a run of admissions. qos_turnaround rose from 0.498 to 0.535 for port 0 and still misses its band, so it stays listed.
     - top test qos_turnaround (figure only)
   * - E4
     - A reopen after a refresh was billed to a source that evicted the row before the refresh, and an evictor outlived a long idle period.
     - low
     - Applied to the evictor bill, which is not in the design.
     - not covered
   * - E5
     - Under CTRL.HOLD the PRE of a queued miss counted as a policy close, because the bank event does not carry the PRE's origin.
     - low
     - Lapsed with the evictor bill.
     - not covered
   * - E6
     - The proposal understated the compares of its first stage and put the bill behind the victim compares.
     - low
     - Applied to the evictor bill, which is not in the design.
     - not covered

Review of the pull-in wait
--------------------------

The wait that keeps a rank from a pull-in until it has had no queued work for tRFC of the mode went to one reviewer who had no part in it, with the requirements, the plan and the specification and design text of the change, after it was built and measured (perf_seq_read from 85.6% to 92.6%, ``make test-top``). The reviewer worked the cases by hand with the performance timing set and the register reset values. Cases that showed no fault were self-refresh entry and exit with the start-time condition (STATUS cause bit 14), PULLIN_MAX of 15, REF_MODE and tRFC changes while quiescent, and REFsb with one index busy.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - The REFab modes have no due level, so the wait also holds back refreshes that a rank owes (credit 1 or more). A rank whose queue empties only for gaps shorter than tRFC1 (107 cycles) is refreshed only when urgent, from about 5,600 cycles after it starts streaming, and then at every interval boundary, so ACTs of every class to it stop and its open banks are closed each time. The credit never passes POSTPONE_MAX.
     - medium
     - Fixed in part. An owed REFab skips the wait while every bank of the rank is closed and ready and no work is queued to it (P9). A rank with a bank open still waits for urgency, because an owed REFab taken in any gap would cost perf_seq_read its target (P8). Listed under known issues.
     - refresh unit test (owed refreshes in short gaps, with the banks closed and with a bank open); top tests pde_after_read and pde_after_write, which pass again
   * - P2
     - The count of 25 REFab against 17 that motivated the change measures a fall of credit over the window, not a higher refresh rate, so the window figure favours the new rule.
     - medium
     - Not changed. perf_seq_read and perf_seq_read_refsb meet their targets with the wait. REFab per interval and the credits at the window's edges are not reported by the test.
     - top test perf_seq_read (figure only)
   * - P3
     - ``rh_ip_rank_want`` still names an idle rank for a pull-in from its first idle cycle, while the refresh unit takes it only after the wait. A rank whose gaps lie between PD_IDLE + 3 cycles and tRFC is then never powered down while the pattern lasts.
     - medium
     - Fixed. ``rh_ip_rank_want`` is formed from the same rank levels as the refresh choice, so a pull-in is wanted only once the rank has completed the wait.
     - refresh unit test (pull-in want after the wait, and the want checked against the model every cycle); top tests pde_after_read and pde_after_write
   * - P4
     - The Power-down text still says a powered-down rank is woken when the refresh choice would name it and that its request is offered once PDX has been sent, which does not hold during the wait.
     - low
     - Fixed with P3. Postponement, pull-in and urgency now states that a rank is held out of power-down for a pull-in only after the wait, and when a powered-down rank that owes a refresh is woken.
     - top tests pde_after_read and pde_after_write
   * - P5
     - A loaded pull-in is not withdrawn when its rank gets work, so one loaded after a long pause can issue in a later short gap and hold the request register meanwhile.
     - low
     - Fixed in the REFab modes with P10. A pull-in REFsb is still not withdrawn.
     - not covered
   * - P6
     - A non-blocking RFM of a busy rank can hold the single request register while the other rank's pull-in cannot load, so that rank's want stays high and it is not powered down. This predates the wait.
     - low
     - Not fixed.
     - not covered
   * - P7
     - The idle count of the wait is not specified: its behaviour while not running, in power-up and in self-refresh, its width and the cycle of its compare.
     - low
     - Fixed. Postponement, pull-in and urgency gives the count (up to 1023, held at zero until power-up ends and while stopped, counting through power-down and self-refresh) and the first cycle in which a rank has completed the wait.
     - refresh unit test (pull-in want after the wait, with W = 0 and three random values of tRFC1)

Review of the owed refresh and the pull-in want
-----------------------------------------------

A change for P1, P3, P4 and P7 went to one reviewer who had no part in it, with the requirements, the plan, the specification, the design text, the RTL and the change as proposed, before it was built. As proposed, a rank took an owed REFab without the pull-in wait in any cycle without queued work, and the power unit's want was formed with the wait. The reviewer worked the cases by hand with the performance timing set and the register reset values, and ran nothing. Cases that showed no fault were the refresh limit (an urgent refresh displaces a due one), the rank stagger, the cycle in which the want rises, self-refresh entry and exit, reset and stop, the width of the idle count, and the REFsb mode.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P8
     - An owed REFab taken in the first idle cycle of a gap makes the next burst wait up to tRFC1, as the pull-in without the wait did. In the DFI trace of perf_seq_read taken before the wait (25 REFab and 85.6% in the window), a refresh of one rank left the bus idle for about 38% of tRFC1. The 17 owed REFab of the 12,000-cycle window would then give about 88.5%, below the 90% target, while the urgent refreshes of the present rule cost about a third as much for this traffic.
     - high
     - An owed REFab skips the wait only while every bank of its rank is closed and ready (P9). A rank that streams with rows open, as in perf_seq_read with the open page policy, is refreshed when urgent, as before. With the closed or adaptive page policy an owed REFab is still taken in a gap, at the cost worked above, and no utilization test measures that case. The REFab p99 of qos_hi_latency, which is reported without a target, rose from 65 to 77 cycles on seed 1 with the change, and the cause was not traced.
     - top tests perf_seq_read (92.6% on seeds 1 to 3) and max_phy_rdlat (92.0%), the same figures as before the change (``make test-top``)
   * - P9
     - With open rows, an owed REFab loaded in a short gap was replaced by a PREab in the issue loop, was not legal until tRP later, missed the gap and stayed loaded. This repeated in every gap of about 3 to 7 cycles, so each following burst lost its row hits, and it went on after the rank's urgent refresh because the credit stayed at 1 or more.
     - medium
     - A rank is due in the REFab modes only while ``te_rh_refsb_ready`` is set for every present index (every bank closed and ready, rank awake), so a due REFab never needs a PREab. A loaded REFab that is not urgent is withdrawn once its rank falls below its level (P10).
     - refresh unit test (owed refreshes in short gaps with a bank open: no due REFab, urgent ones only)
   * - P10
     - A due REFab left loaded kept the other rank's due REFab, of the same level, out of the request register, because an equal level never displaces a loaded request. That rank then reached POSTPONE_MAX and was refreshed urgently every interval, the P1 case, although its own gaps would have served.
     - medium
     - A REFab that is not urgent is withdrawn when its rank's own level falls below the level it was loaded at, that is, when work is queued to the rank or a due rank's banks are no longer closed and ready. Nothing is loaded in the cycle after, as for every withdrawal.
     - refresh unit test (every withdrawal checked against its cause each cycle, and withdrawals at the end of a gap counted)
   * - P11
     - A non-blocking RFM ranks above a due refresh. Under hammering that keeps one rank's RFM need set and its queue never empty, the RFM holds the request register and the other rank's owed refresh becomes urgent every interval. The request order in the specification did not match the levels of the design either.
     - low
     - Not changed. A due refresh above the RFM would change the REFsb order too, which the hammer and latency tests cover and which was not measured again. The request order in the specification now matches the design. This is the P6 case with a due refresh.
     - not covered
   * - P12
     - A powered-down rank waiting to be pulled in behind a due REFab that could not issue was woken and powered down again in every gap of the other rank.
     - low
     - Fixed with P10, because a due REFab no longer stays loaded while its rank has queued work.
     - refresh unit test (want checked against the model every cycle); not covered at the top level
   * - P13
     - The proposal changed the rule without the specification, and the refresh unit test's model was to follow the proposal.
     - low
     - Postponement, pull-in and urgency, the request order and the REFsb table now give the due REFab, the pull-in wait with its idle count and the withdrawal, and the unit test's model was checked against that text.
     - refresh unit test

Review of the REFsb choice without catch-up and the index stagger
-----------------------------------------------------------------

The REFsb choice was changed so that an index with queued work is not refreshed twice in a row below the urgent level, and the rank stagger of the REFab modes became one position per rank and bank index in the REFsb mode. The first form of the rule held back only the last index refreshed in each rank. It went to one reviewer who had no part in it, with the requirements, the plan and the specification, who worked the cases by hand with the performance timing set. Cases that showed no fault were the postponement limit under every rule (urgency is unchanged and the stagger only raises the counted credit), an index excluded without end, the self-refresh exit condition, stop and restart, exactly one index loaded, 8 Gb devices and two ranks. The rule as built is the round of Postponement, pull-in and urgency in :doc:`interface`, which answers F1.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - With only the last index remembered, two indexes release each other. Every index has queued reads. Index 2 turns urgent at cycle 351 and its REFsb issues at 380. A blocking RFMsb to index 3, caused by another tenant's hammering, issues at about 410 and makes index 3 the last index, so index 2 is taken again as ready at 427, then index 3 at 457, and index 2 a third time at 476. A high-class read queued to index 2 at 352 is refused for about 171 cycles.
     - high
     - Each rank keeps a round of the indexes refreshed since it began, and an index in the round is held back below the urgent level while work is queued to it and an index outside the round can be refreshed. An RFMsb joins the round like a REFsb.
     - qos_hi_latency (REFsb p99 78, 102, 99, 75 and 78 cycles on seeds 1 to 5, missed on seeds 2 and 3), refresh unit test; no top test places an RFMsb inside another index's tRFCsb
   * - S2
     - With POSTPONE_MAX 1 and PULLIN_MAX 0 every index is urgent at each boundary and a REFsb taken early would take its credit to -1, so the stagger either blocks ACTs for most of each interval or has no effect.
     - medium
     - The specification states that a refresh that would take a credit below -PULLIN_MAX is not issued early. Whether the early count still blocks ACTs in that setting was not checked against the design.
     - not covered
   * - S3
     - With catch-up removed under load, nearly every REFsb becomes urgent and has a close-out of 9 to 30 cycles, so the refusal per index and interval is 58 to 79 cycles and the p99 estimate is 78 to 99 cycles against 93.
     - medium
     - Not changed. The figure was measured instead: the tail fell (worst read of seed 2 from 161 to 124 cycles) and the p99 still misses on two of five seeds.
     - qos_hi_latency, listed in the known failures
   * - S4
     - An index held back by the round is no candidate at all, so the preference for an index without queued high-class work no longer applies to it. Index 2 (held, low-class reads only) and index 0 (a high-class read waiting) are both ready, and index 0 is refreshed, so the high-class read waits about 47 cycles.
     - low
     - Not changed. The wait is one tRFCsb, bounded, and is not a chain.
     - not covered
   * - S5
     - The withdrawal of an offer whose index joins the round comes one cycle after the work flag rises, because both are registered, so the REFsb can still issue and a read queued at that moment waits one tRFCsb.
     - low
     - Not changed. The withdrawal is registered like every other withdrawal, and an offer that issues is never taken back.
     - refresh unit test checker assertion; the unit test does not reach the case

Review of the split ACT bill and the requester bill
---------------------------------------------------

Two ports that take turns in one bank, each rereading its own row, paid no ACT cost in their share buckets under the new-row bill, so a rule was sought that bills every ACT to exactly one share bucket. A split rule billed a reopen of a source's own row, after another source's ACT had replaced it, alternately to the requester and to that evictor, with a turn bit per bank and source, and every other ACT to its requester. It went to one reviewer who had no part in it, with the requirements, the plan and the specification, before it was built. The reviewer checked every sequence by hand and with a small model of the rule. Cases that showed no fault were one bill per ACT in every sequence, bills that never cross banks or subchannels, round robins of three and four sources, a hammerer between two rows and closes by RFM, REFab or PREab with no ACT between. The reviewer recommended billing every ACT to its requester. That rule was then built and measured, and row G7 gives why it is not in the design either. The design keeps the new-row bill of Quality of service, Cost of service in :doc:`interface`.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - G1
     - The split does not halve the cost of W1. A port that rereads one row per bank, one line per visit, where port 0 streams row 100, is billed 9 of 18 ACTs and port 0 the other 9, so the victim pays ACT_COST for every forced reopen (about 9.5% of its share at ACT_COST 2), as under the requester rule.
     - high
     - The split is not built.
     - not applicable
   * - G2
     - The turn bit is kept per source, so a colluding source can set it. Ports 2 and 3 take turns in a bank so that port 2's turn bit is back at 1 whenever port 0, which opens new rows there, evicts it. Port 0 is then billed 16 ACTs for 8 of its own, the whole E1 loss.
     - high
     - The split is not built.
     - not applicable
   * - G3
     - The evicted flag outlives closes that the evictor did not cause. Under the adaptive page policy a rereader's ACTs are billed in part to a streamer, a flag survives another sharer's reopen of the same row, and a flag set before a long idle period bills a port on its return, up to 1,024 cycles of debt at ACT_COST 2.
     - medium
     - The split is not built.
     - not applicable
   * - G4
     - qos_row_alternate still misses its cost share wherever ports 0 and 1 activate rows in the alternating banks, because half of the alternating ports' reopens land on them, while the test charges each ACT to the port that owns its row.
     - medium
     - The split is not built.
     - top test qos_row_alternate, a known failure
   * - G5
     - The turn bits live in the RAM word, which a stop or reset does not clear, so the first contested reopen of each source and bank after a restart follows leftover state.
     - low
     - The split is not built.
     - not applicable
   * - G6
     - The patrol scrub rereads one row for a whole sweep of it, so tenants in its banks pay half of its ACTs, under one ACT_COST per 115,000 cycles per subchannel at the longest scrub interval.
     - low
     - Not needed.
     - not applicable
   * - G7
     - The requester bill, built and measured on seed 1, breaks share tests that pass with the new-row bill. In a row that two ports of equal weight share, the port that opens it pays ACT_COST for the bursts of both, so qos_share_read gave 0.507, 0.252, 0.126 and 0.114 (port 3 below its band from 0.1187) and qos_share_write 0.506, 0.241, 0.134 and 0.119 (port 2 above its band). qos_row_alternate still missed its cost share (0.377 and 0.295 against 0.45 and 0.225).
     - high
     - Not in the design. The new-row bill stays, and the ACTs of two ports that take turns in a bank stay unbilled, as the known failure of qos_row_alternate says. A bill that tells a stream from a pair taking turns needs the bursts that each row visit served, or an allowance of ACTs per burst received, and neither is built or reviewed.
     - top tests qos_share_read, qos_share_write and qos_row_alternate

Review of the burst share bill
------------------------------

A port whose queued reads mostly found their row open paid about 1.7 per burst under the new-row bill, against 3 for a port whose reads each needed an ACT, so a port hammering two rows per bank took about 0.4 of the bursts at weight 2 of 8. The share buckets now pay bursts, turnaround cycles and billed RFM time, and ACT_COST prices ACTs in the hammer buckets only. The rule went to one reviewer who had no part in it, with the requirements, the plan, the specification and the rule, after it was built. The reviewer worked the cases by hand with the register reset values and the performance timing set, and ran nothing. Cases that showed no fault were the hammering case that led to the change, a one-bank thrasher beside random readers, a port reading one burst per row across all banks, an RFM storm billed to one port, the patrol scrub, partial writes, turnaround billing, idle and returning ports, weight writes, and rows E1 and G1 to G7, of which only G4 still holds.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - K1
     - The settling time of Run-time changes (ESC_AGE + 1,600 cycles) assumes that a weight-1 source moves one step of 256 units within 160 cycles, at 1.6 bursts per cycle or more. The new-row bill counted ACT_COST in that rate. Uniform random reads deliver about 1.49 bursts per cycle, so eight steps now take 1,378 cycles, and the settling time is ESC_AGE + 320 + 2,048 / C cycles for C bursts per cycle, 1,954 cycles at the reset ESC_AGE.
     - medium
     - The specification gives the bound as ESC_AGE + 320 + 2,048 / C cycles, with both figures.
     - not covered (qos_runtime_change and qos_idle_return stream 1 KB bursts at about 1.8 bursts per cycle)
   * - K2
     - qos_row_alternate judges the streaming ports' share of a cost that counts ACT_COST for each ACT, which no share bucket pays any more. If the alternating ports receive x of the bursts, port 0's share of that cost is (2/3)(1 - x) / (1 + 2x), at least 0.45 only for x up to 0.138, while their weights entitle them to 0.25.
     - medium
     - The check now prices each port's service as the specification bills it to the share bucket (bursts and billed RFM time), with the target of 0.90 of the share unchanged. Ports 0 and 1 receive 0.514 and 0.257 of that cost on seed 1, and 96% to 102% of their rates before the turns on seeds 1 to 3.
     - top test qos_row_alternate, seeds 1 to 3
   * - K3
     - The hammer bucket is now the only price on ACTs and has no margin at reset. A port that takes random reads at 0.8 and random full-line writes at 0.3 lines per cycle is charged 2.2 per cycle against the refill of 2.0, so it is throttled after about 5,000 cycles and held near one line per cycle, although no row comes near an RFM.
     - low
     - Not changed. The hammer charge and the reset HAMMER_REFILL are as before the change.
     - top test qos_rand_rw_one_port, a known failure (throttled in 188 to 238 of 1091 reads of QOS_STATUS on seeds 1 to 3); qos_rand_one_port, with reads alone, is not throttled
   * - K4
     - The specification's Cost of service still gives the new-row bill, and the new-row table of the refresh unit (``qs_rh_row_bill``) is still built although admission no longer reads it. The rule also claimed that the total does not fall while a port hammers, which the figures of the earlier bill did not show.
     - low
     - The specification, the register map and the design description give the new bill. The row table is not removed, so it is built and read by nothing. The total was measured instead: with ACT_COST 0 on the earlier design, which bills the share buckets in the same way, the four ports received 1.665 bursts per cycle before port 1 hammered and 1.663 while it did (seed 1).
     - top tests qos_hammer_share and qos_hammer_share_p3

Review of the row hold and the exact hit cap
--------------------------------------------

With tRCD 27, tRP 28, tRAS 28 and tRC 74 nCK, a PRE became legal one cycle before the RD of the row just opened, and stage one let a miss to another row of the bank close it, so two reads to two rows of one bank took turns opening and closing the bank and neither was served. The row-hit cap was also passed by up to three CASes, because the hit count followed the issue record while stage one had already registered the next winner. A row hold after each ACT and a hit count that includes the CASes in flight went to one reviewer who had no part in them, with the requirements, the plan, the specification, the design description and the rules, before they were finished. The reviewer worked the cases by hand with the fixed command slots, and read no RTL. Cases that showed no fault were an opener that retires before its CAS, the HOLD close and self-refresh entry, a refresh or RFM during a hold, two banks of one group both holding, a drain starting on a row opened for a read, a winner that loses stage two several times in a row, caps of 1 and 0, and a hold that starts just before the 64-cycle tick.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - N1
     - The first form held only rows opened from the batch view. A read batch with two partial writes to rows A and B of one bank, both waited on by reads, opens row A for the first RMW read, and the crossing miss of the second closes it four cycles later, before the RD is legal (tRCD 43, tRAS 28 nCK), so the two writes take turns opening the bank. Escalation does not end it while a high-class reader keeps a drain from starting.
     - high
     - A crossing opener keeps its hold in both batch directions.
     - scheduler unit test, crossing cases at tRCD 27 and 43 nCK
   * - N2
     - An escalated miss waits behind an opener that keeps losing stage two. With a failed device and a high-class port taking every correction-buffer credit, a normal-class read that opened the row stays the group's CAS winner, and the escalated patrol read to another row waits until that read itself escalates (up to ESC_AGE). This predates the hold.
     - medium
     - The escalated streak end applies once the hold has ended, so the escalated miss waits at most 192 cycles and the PRE. Priority inheritance by the opener is not built.
     - not covered by a test of the credit case
   * - N3
     - The rule said the hold is dropped while the opener's table is not the batch direction, while the assertion expected it back after a short drain.
     - low
     - The hold is suspended and resumes when the batch turns back, as the RTL and the assertion do. The text says so.
     - scheduler unit test, the drain case; assertion a_pre_after_opener
   * - N4
     - The specification's hit-cap sentence allowed no CAS after a miss is queued, but the design sees a miss at its group's next miss-tree pass and counts only misses that can issue in the batch direction.
     - low
     - The specification states the cap from the sixth cycle after the request enters the queue, for as long as it can issue in the current direction.
     - top test sched_hit_cap_open; assertion a_hit_cap
   * - N5
     - With ROW_THRESHOLD 1, or RAAIMT 1 with RH_RAA_DEC 0, each ACT makes the blocking RFM urgent, and its close-out takes the row before its first CAS, so the same request repeats the ACT and no CAS reaches the rank. This predates the hold.
     - low
     - An RFM closes softly while no refresh is urgent, so a row that has not served its opener keeps it under the row hold (Review of the overlapped close-outs and the soft RFM close), and since the crossing of a soft-held opener (Review of the soft-held opener crossing) also when full-queue drains leave read batches shorter than the opener's ACT-to-CAS time.
     - not covered
   * - N6
     - A registered cap and registered compares would apply a written HIT_CAP two cycles late, so three CASes could follow the old cap.
     - low
     - The compares load from the written value directly, so at most two CASes follow the old cap, as the specification says.
     - top test sched_hit_cap_write

Review of the REFsb yield to high-class work and the first RD under a close mask
--------------------------------------------------------------------------------

Two rules for the high-class tail in the REFsb mode went to one reviewer who had no part in them, with the requirements, the plan, the specification and the design description. The first let a bank index that is urgent only through its stagger point wait while high-class work is queued to it, and withdrew an offered REFsb of such an index when that work appeared. The second let a bank opened before a maintenance close mask take one RD while its PRE is not yet legal. In their author's runs they gave 119, 95 and 112 cycles for the high-class 99th percentile of qos_hi_latency_p99 on seeds 1 to 3, against 107, 116 and 128 without them, so the target of 93 was still missed. Because of F1 they were not taken into the design. Cases that showed no fault were the postponement limit at the shortest tREFI2 that the start-time checks allow with the performance timing set, self-refresh exit beside a rank that refreshes, withdrawal in and after the cycle of an acknowledge, and the RD under the mask against REFab, RFM, PREab and SRE.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - Y1
     - A high-class port that keeps one request queued at every rank and index (about 32 random reads in flight per subchannel) makes every index yield at its stagger point, so all eight reach POSTPONE_MAX at the same interval boundary. ACTs then stop on every bank of the subchannel for 42 to 58 cycles and more in every interval, which takes bandwidth and latency from every port.
     - high
     - Rules not taken. A yield limited to one stagger slot, or to one index per subchannel, is not built.
     - not covered, the rules are not in the design
   * - Y2
     - A late index whose high-class hint clears is loaded as urgent, its rows are closed by forced PREs, and the next high-class read to it withdraws the request before the REFsb, so the close-out is lost and repeats until the boundary.
     - medium
     - Rules not taken. Deciding the yield at load only is not built.
     - not covered, the rules are not in the design
   * - Y3
     - The start-time checks do not tie tRFCsb or the close-out time to tREFI2. tREFI2 of 2120 nCK with tRFCsb of 4095 nCK passes them, and each index then takes at most one REFsb every 512 cycles while its credit rises every 265, so a credit passes POSTPONE_MAX within about ten intervals with no traffic. This is in the design.
     - medium
     - The start-time checks refuse, with cause bit 14, every setting that breaks the refresh service condition (Registers, Refresh service condition). It bounds one overlapped close-out of all urgent targets, their refreshes at one every four cycles, one blocking RFM, one mode-register, ZQ or power-down command per rank and each target's own tRFC by the interval, in all three refresh modes, because the REFab modes had the same gap with a blocking RFMab. Both cases of this row are refused. Extended-temperature intervals are accepted in every mode, and the bound is not combined with the one after a self-refresh exit.
     - register unit test (seeds 1 to 3), each mode and geometry at the bound and one nCK below it, the tREFI2 800 and tRFCsb 4095 settings refused. No top-level test of the refused settings.
   * - Y4
     - The RD under the mask delays the forced PRE by one cycle even when no RD is taken, because stage one sees the bank outside its mask until the PRE soon bit is set.
     - low
     - Rules not taken.
     - not covered, the rules are not in the design
   * - Y5
     - During a drain, stage one can choose a WR to a bank under the RD rule as its group's CAS winner, which stage two then drops every cycle until the PRE soon bit is set.
     - low
     - Rules not taken.
     - not covered, the rules are not in the design

Review of the proportional RFM bill
-----------------------------------

Every RFM was billed whole to the requester with the largest billing count over its triggering banks, so with weights 4:2:1:1 and three ports reading random lines of one rank (qos_byte_loops), port 0 paid every RFMab that all readers had raised and received 0.529 to 0.540 of the readers' bursts against at least 0.543. A rule that split each RFM in proportion to the counts, kept it whole when a triggering bank's need came from a row tracker, rounded each part to nearest and gave the difference to the largest requester went to one reviewer who had no part in it, with the requirements, the plan, the specification and the proposal. The reviewer worked the cases by hand and enumerated the rounding rule over every T from 1 to 255 with counts of 0 to 8 for five requesters and with random 13-bit counts. Cases that showed no fault were T of 1 and 255, requesters billed nothing, the field widths and the divider depth, RFMs in consecutive cycles and the halving after an RFM, the level update of a report that bills satisfied and unsatisfied sources, the hammer buckets and source 4, inactive sources, reset, and the later report against the allowance of qos_hammer_progress. The rule as built is the one in Refresh, RFM billing.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - Whole mode was not reachable at the reset values. Under load a bank reaches RAAMMT (96) long before any estimate reaches ROW_REQ_LEVEL (768), so every RFM of the hammer tests was split, and three random readers held about 18% of S in a bank hammered on rows R and R+2. No ROW_REQ_LEVEL separates the cases, because random reads raise space-saving estimates as fast as a hammer that cycles four or more rows. A bystander with 1 ACT beside 31 paid 3 cycles.
     - high
     - Whole mode was dropped and every RFM is split. A refresh covering a bank no longer halves its counts but lowers each requester's count by its refresh allowance floor(RH_RAA_DEC * w(s) / W), formed by a small sequential divider, so a requester whose ACTs stay within its weighted part of the refresh drain holds no count.
     - the refresh unit test (the allowance case with hand-worked counts, and the billing model on every RFM), rh_billing_bystander, qos_hammer_isolation, qos_hammer_share, qos_byte_loops
   * - P2
     - A hammerer that inherits estimates pays little. With RAAIMT 64, RAAMMT 192, ROW_REQ_LEVEL 48 and ROW_THRESHOLD 64, readers made 148 ACTs to distinct rows of one bank (port 0 made 74), and a hammerer then reached ROW_THRESHOLD on one row with 27 ACTs. The whole rule billed all 107 cycles to port 0. This is also in the design that preceded the split.
     - high
     - Not built. Recording the source of the last hit in each tracker entry and billing a tracker RFM to it needs a new field in the tracker RAM. Under the split the hammerer pays its part, 27 of the counts.
     - not covered
   * - P3
     - Rounding to nearest made the largest part negative. T of 3 with five equal counts gave c = 1 for each requester, so the difference was -2 and the largest requester was billed 255 cycles in its 8-bit field. T of 2 with four equal counts did the same.
     - medium
     - Each part is floor(T * S(s) / S), and the 0 to 4 cycles left go to the largest requester, so no part is negative.
     - the refresh unit test (five requesters leaving 4 cycles, a one-cycle RFM, a requester below one cycle), the bill checker (parts add up to T)
   * - P4
     - The stage of the tie pointer was not stated. If the pointer moved as the bill left the divider, two RFMs within the divider latency could both send a tie to one requester.
     - low
     - The largest requester is chosen, and the pointer moves, in stage 3, ahead of the divider.
     - the refresh unit test's billing model of the rotation. No directed case places two RFMs within 10 cycles.
   * - P5
     - A clear of CTRL.START a few cycles after an RFM issues drops its bill, and the longer pipeline widens that window. The specification said neither way.
     - low
     - Every stage is gated with the run signal, and Refresh, RFM billing states that an RFM acknowledged less than 10 cycles before a stop is billed to no requester.
     - the bill checker (a bill only after an RFM acknowledged RFM_BILL_LAG cycles before with the subchannel running, and no such RFM with a nonzero sum left unbilled)
   * - P6
     - The top-level billing models and the RFM_BILL sum assumed whole bills. The sum of the four RFM_BILL registers falls short of T when the RAS manager has a count in a triggering bank.
     - low
     - The register table states that the RAS manager's part is in no register. The top-level billing model follows the split with bounds.
     - qos_hammer_isolation, rh_billing_split
   * - P7
     - The predicted 0.576 for port 0 in qos_byte_loops is the top of a range. With one ACT per burst the proportional rule makes the RFM cost neutral, and the prediction is 0.571 to 0.577 over port 0's measured 49% to 58% of the ACTs, which leaves port 2 close to its limit of 0.150.
     - low
     - None in the design. The figure is quoted as a range.
     - qos_byte_loops

Review of the overlapped close-outs and the soft RFM close
----------------------------------------------------------

The refresh unit offered one refresh at a time, and only the banks of the request on offer were closed, so the close-outs of several urgent targets ran in series and the refresh service condition charged each of them a whole close-out. Both 2x modes were therefore refused at the extended-temperature interval (tREFI2 2808 nCK, 351 cycles, against 405 in the 2x REFab mode and 589 in the REFsb mode with the performance set). At the smallest row-hammer levels (ROW_THRESHOLD 1, or RAAIMT 1 with RAAMMT 2 and RH_RAA_DEC 0) the close set of each RFM refused the CAS of the request that had opened the row, so the request opened its row again after every RFM and was never served. A proposal that closes the banks of every urgent target at once (``rh_sch_close`` and ``rh_sch_urgent`` from the refresh unit into the maintenance stage), keeps init commands other than exits out of the urgent period, closes softly for an RFM while no refresh is urgent (the opener's first CAS passes, the forced PRE or PREab waits for the row hold) and rederives the condition went to one reviewer who had no part in it, with the requirements, the plan, the specification, the design description and the built behaviour as the designers wrote it. The reviewer worked the cases by hand with the fixed command slots and read no RTL. Cases that showed no fault were eight REFsb targets urgent together with all 64 banks open (closed by cycle 66, the eighth refresh by cycle 86, as the scheduler unit test measures), both ranks urgent in the REFab modes, a soft close when a refresh falls urgent during the hold, an urgent target whose bank is soft-held, reads in a read batch at the smallest levels, tRCD above tRAS, a read-modify-write read as the opener, an ACT in the cycle the close set is registered, power-down and self-refresh entry racing an urgent refresh, HOLD and quiescence, escalated misses and the hit cap, the RFM bill, and two reads to two rows of one bank. No accepted setting was found under which the new condition is optimistic, apart from C1 and C6.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - With POSTPONE_MAX 1 and PULLIN_MAX 0, two ranks powered down and a write to rank 0 just before an interval boundary, the PDE of rank 0 sat in the init unit's one request register when both ranks fell urgent. The maintenance stage refused it while any refresh was urgent, so the PDX of rank 1 was never loaded and its credit passed POSTPONE_MAX one interval later.
     - high
     - Init commands other than exits wait only while a refresh of an urgent target is offered or issued in the last three cycles. An urgent target on a rank that cannot take a command offers nothing, so the waiting command goes and the exit follows.
     - scheduler unit test (init wait cases)
   * - C2
     - The step from one refresh to the next was taken as 3 cycles, but the refresh unit does not reload its request in the acknowledge cycle, so it is 4, and a reload in that cycle would repeat the acknowledged refresh. With 4 the 2x REFab mode needed 353 of 351 cycles.
     - medium
     - The condition uses T = 4. A second urgent rank is closed by its own PREab (P = 2 + ceil(tRP + 3) with two ranks in the REFab modes), which the C4 change makes exact. The 2x REFab mode needs 342 of 351 cycles.
     - register unit test (every mode, geometry and edge), ref_ext_temp
   * - C3
     - The soft hold ignored the batch direction. A blocking RFMab chosen during a write drain waited up to 192 cycles for a read opener that could not issue, its close set refused the ACTs that the drain needed, and no read issued on the subchannel.
     - medium
     - The soft hold was the row hold of the scheduler, suspended while the opener's table is not the batch direction. It is now a hold without the direction term, and the opener crosses the batch to issue its CAS (Review of the soft-held opener crossing, S3 there for a leaf that kept the crossing pick).
     - scheduler unit test
   * - C4
     - Forced PREs took the lowest open bank of each group, so the target on offer could close last of 64 banks, and in the REFab modes the rank on offer took PRE slots that its PREab made useless.
     - low
     - The chosen request's own banks take the forced PREs first, and a rank closed by a chosen PREab takes none.
     - scheduler unit test (overlapped close-outs)
   * - C5
     - Documents that the change made untrue: RFM closes described as never held back, the condition's figures and the refusal of the extended-temperature interval, the ACT block list, and the priority of init commands.
     - low
     - The specification, the register map, the design description and the README were brought in line.
     - not a test item
   * - C6
     - The first mend of C1 held init commands back behind blocking RFMs as well, so a stream of RFMsbs at the smallest row-hammer levels kept the PDX of a powered-down urgent rank from loading. An MRW, MPC or MRR to the RFM's own rank also waits for that rank's mode-register timer, which RFMs closer than tRFM keep reloading, and it sits ahead of the PDX in the init unit's one register.
     - high
     - The wait follows urgent refreshes only. The second part predates the change and needs an exit to pass an init command that has not been chosen. It is not built and is listed under Known issues.
     - scheduler unit test (an MRW to the urgent rank goes while urgent RFMabs of the other rank are offered). No test of the second part.
   * - C7
     - At ROW_THRESHOLD 1 with the write queue kept full, read batches last two to four cycles. A read opens its row in one batch, its RD is legal only in the next drain, the RFM that its own ACT caused closes the row hard during the drain, and the read is never answered.
     - high
     - A soft-held opener crosses the batch through the crossing pick, and its row is kept for it in either direction (Review of the soft-held opener crossing).
     - scheduler unit test (RFMab and RFMsb of a read opened before a drain, and the cases of S1 to S3 of the review of the soft-held opener crossing), rh_min_levels_drain, and rh_min_levels_short_batch, which keeps read batches shorter than tRCD with MIN_BATCH 1, ESC_AGE 32 and the writes on the other rank
   * - C8
     - The stated reason for the constant of the condition held for the performance set only.
     - low
     - Registers, Refresh service condition gives the cycles that the constant covers.
     - not a test item
   * - C9
     - After the wait of a PREab for a soft-held row was registered, its first cycle is not covered when tRAS is 4 nCK or less, which costs an ACT, not progress.
     - low
     - Not built, listed under Known issues.
     - none

Review of the held rule and the weighted rank
---------------------------------------------

With weights 4:2:1:1 and ports 0 to 2 saturating with random single-line reads and few IDs, port 0 received 0.39 to 0.55 of the readers' bursts against at least 0.543, because its reorder buffer held most of its lines behind older lines of their IDs, and ports 1 and 2 divided what it left between 1.5:1 and 1.8:1. A proposal went to one reviewer who had no part in it, with the requirements, the plan, the specification and the design description. It flagged a port as held when an allocation waits for a reorder slot while no line can leave, kept host ports out of profile from admission while a held port was in profile (except escalated requests and after an idle bus cycle), priced a wanting port as satisfied unless held, and ranked sources out of profile by level per unit of weight. The reviewer worked the cases by hand and in a coarse cycle model of admission, the buckets and the reorder buffers, and read no RTL. Cases that showed no fault were the 4:2:1:1 load with 8-bit IDs, equal weights and weight 0 under the new rank, an idle port with 8-bit IDs, the one-byte write loops, a port hammering two rows, a throttled port, the high-class p99 load, HOLD, reset and write-only ports, and starvation (every wait stays bounded by escalation).

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - Q1
     - A weight-4 port that keeps itself held and below its share (one ID, a third of 400 reads to one bank) kept the admission block on in both subchannels. The other ports could enter only after an idle bus cycle, so the bus settled near half busy and they fell to about 70% of what they received without the block. A tenant can do this alone.
     - high
     - The admission block was dropped, because it lets one tenant cut the others' bandwidth. The held flag, the satisfied rule and the weighted rank were then run at the top level and taken out as well (see below), so a port held by its reorder buffer can still stay below its share, which is listed under Known issues.
     - qos_one_bank_reader, qos_one_bank_reader_p3, listed as known failures
   * - Q2
     - A wanting port at the level ceiling turned its clipped earnings into debt of the other unsatisfied sources, and with the weighted rank port 1 reached the level floor after about 25,000 cycles, after which ports 2 and 3 received 63% of their share.
     - high
     - Pricing a wanting port as satisfied unless held gave 1.996 to 2.002 in the admission testbench, but it was taken out with the weighted rank (see below). The clipped earnings of a wanting port still become debt of the others.
     - none in the tree
   * - Q3
     - The model did not reproduce the claimed shares at ID width 1 (0.514 to 0.537 for port 0 against at least 0.543).
     - medium
     - Not met. The remaining lever is the order of a held port's lines in the scheduler (age order per port within a tier, or the oldest incomplete line first), which is not built.
     - qos_byte_loops_rid, qos_idle_port on both ID widths
   * - Q4
     - While the block was on, reserves of ports out of profile were refused, which the reserve rule did not state.
     - low
     - Gone with the block.
     - not a test item
   * - Q5
     - A port whose RVALID waits for RREADY could count as held with few IDs.
     - low
     - Taken out with the held flag.
     - none in the tree
   * - Q6
     - RAS write-backs waited for escalation while a port was held.
     - low
     - Gone with the block.
     - not a test item
   * - Q7
     - Sources of unequal weight stopped taking turns, because products of equal steps differ.
     - low
     - Taken out with the weighted rank.
     - none in the tree

Without the admission block, the held flag, the satisfied rule and the weighted rank were run once at the top level, on the CI coverage build of seed 1. qos_share_mix (port 2 at 0.115 against at least 0.11875), qos_idle_return (port 2 at 0.157 against at most 0.150) and qos_byte_loops_rid (port 2 at 0.151) missed their bands, and the first two had passed before. The three changes were therefore taken out, and the admission and bucket units are those of the tree before this review.


Review of the read limit
------------------------

A port reading random rows of one bank per subchannel took less than its share and stayed in profile, so it filled the shared read entries up to its reorder buffer and kept the quarter limit raised, and the other ports were left with their reserves. Its AXI transfers waited, so it was wanting and never satisfied, and its clipped earnings became debt of the others, which then shared one out-of-profile tier. On seed 1 of qos_one_bank_reader the admission probe showed the reader in profile in every cycle, wanting in every cycle and at a mean level of 997, with 19.8 and 43.7 reads queued in the two subchannels, while ports 1 to 3 were out of profile in every cycle at mean levels of -4459, -8566 and -7994 and were refused by the quarter limit in 12% to 39% of their cycles. The read limit of Quality of service, Read limit in :doc:`interface` went to one reviewer who had no part in it, with the requirements, the plan, the specification and the proposal. The reviewer worked the cases by hand with the performance timing set and the register reset values, and read no RTL. Cases that showed no fault were the hammering port of qos_hammer_share, the share tests with a full read queue, the returns from idle of qos_idle_return, qos_idle_level and qos_runtime_change, the loop ports of qos_turnaround and qos_byte_loops, the probes of qos_reserves and qos_escalated_write, the hammering port of qos_hammer_isolation and qos_hammer_progress, rh_billing_split, the high-class ports of qos_hi_latency, gaming the quarter trigger or the short and refused flags, ordering, forwarded reads, the field widths, write-backs and the patrol scrub.

As proposed, only a read held at the limit left the refused and short flags and the quarter trigger. The probe showed that the reader's AXI reads wait for its reorder buffer in 92% of the cycles, so it seldom presents a read at all, and the admission unit test with the reader bound by 20 outstanding lines per subchannel confirmed that the others still divided their bursts near 1.1:1:1. Those three rules therefore use the slow level, the limit without the reserve. With that change the admission unit test gives 0.494, 0.253 and 0.253 for ports 1 to 3 on seed 1, each keeping at least 92.9% of its bursts, where the tree before it gave 0.355, 0.324 and 0.321. At the top level, on seeds 1 to 3 with 8-bit IDs, the limit raised the data-bus utilization of qos_one_bank_reader from 0.47 to 0.49 to 0.63 or 0.64, and the other ports now keep 0.65 to 0.81 of their bursts without the reader (0.38 to 0.70 before), which is still short of 0.90 because of U2. qos_one_bank_reader and qos_one_bank_reader_p3 therefore stay listed as known failures. The 1-bit ID build was not run with the limit.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - U1
     - The limit follows a source's retirements over all banks. Port 0 keeps about 55 reads of random rows of one bank outstanding per subchannel beside a sequential stream of its own at 0.17 lines per cycle per subchannel. It retires about 58 reads per window, so its limit is 70, above the 64 it can hold, and in profile it keeps the quarter limit raised for the others as before. A port that reads five or more banks in turn escapes the limit in the same way.
     - high
     - Not fixed. A limit on the reads that wait on one bank needs the bank of each retiring read, which the retire report of the command queue does not carry. The specification states the weakness.
     - not covered
   * - U2
     - A source at its limit holds its entries for more than a window on average, so at the reset ESC_AGE they are escalated in the queue, and other sources' reads to the same bank wait behind them in the scheduler's escalation order (a high-class read of qos_hi_latency_p99 to that bank for 256 cycles or more).
     - medium
     - Not fixed. It comes from the escalation order of the scheduler and was there before the limit, which lowers the number of such entries from up to 64 to about 26 per subchannel. The same delay holds the other ports' reads to that bank, and their reorder buffers then hold later lines of the same ID (port 1 of qos_one_bank_reader found its reorder buffer full in 46% of the cycles of subchannel 0, against 8% without the reader, and in qos_one_bank_reader_p3 port 0 was held by its reorder buffer in 69% of the cycles, which was the main loss of that test).
     - not covered
   * - U3
     - The proposal bounded a held read by one retirement of its source, but the limit can fall at a window boundary, and after two windows without retirements a burst of more than RSV_RD + 8 reads to one subchannel waits at admission and can be inserted without the urgent flag. Escalation bounds of tests that assume insertion within the front-end cycles could then be missed.
     - medium
     - The specification bounds the wait by the retirement of every read that the source held in the subchannel when the wait began, because a source presents one read request per subchannel at a time. The row-conflict tests keep 4 reads outstanding per port, within the reserve, and rh_min_levels counts every line in flight as waiting on one bank.
     - top tests sched_row_conflict, sched_row_conflict_rand, sched_row_conflict_drain and rh_min_levels
   * - U4
     - Under a correction backlog the sum of the limits keeps the shared read use below the size that sched_escalated_miss_wait needs, so its case becomes harder to reach.
     - low
     - Not changed. The test stays a known failure whose case is not reached.
     - top test sched_escalated_miss_wait, a known failure
   * - U5
     - The proposal tied the limit to ESC_AGE, gave the unit-test figure of 78 entries for the top level and did not name the changed short and refused flags.
     - low
     - The specification gives the window of 256 cycles on its own, the design description names the changed flags, and the top-level figure is 64.
     - specification text

Review of the soft-held opener crossing
---------------------------------------

Row C7 of the review of the soft RFM close left a hang at the smallest row-hammer levels. With the write queue kept full, read batches last a few cycles, a read's RD becomes legal only in the drain after its ACT, the row hold of the scheduler is suspended there, and the RFM that the read's own ACT asks for closes the row before the RD, round after round. A proposal to keep the row of a soft close for its opener in either batch direction, and to let the opener cross the batch through the crossing pick with the turnaround holds of a dependency, went to one reviewer who had no part in it, with the requirements, the plan, the specification, the design description and the proposal. The reviewer worked the cases by hand with the fixed command slots and the performance timing set and read no RTL. Cases that showed no fault were the C7 trace itself with RFMab and RFMsb (the RD crossing two to three cycles after the soft close reaches stage one), a read batch that closes a read's row in a drain without an RFM, a hard close or a soft close that turns hard, the RAA and tracker bounds, the lookup of the soft close by rank and bank index, a read opener and a write opener under one RFMab, an RMW read as the opener, the symmetric write case, two openers before one block, self-refresh entry, power-down, HOLD and a stop. The 2x REFab mode and an init command taken ahead of a blocking RFM were not worked separately.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - The C7 trace plus a write to another column of the read's row kept queued. The write is a row hit of the drain at the end of tRCD, a cycle before the read can cross, and its WR ended the hold, so the soft close took the row from the read every round.
     - high
     - The hold of a soft close ends with the CAS of an entry that opened the row (an opener flag per entry), at the hold age, or at HIT_CAP, not with any CAS. Row hits may still issue on the row before the opener.
     - scheduler unit test (RFMsb of a read opened before a drain, with writes to its row)
   * - S2
     - The refresh unit's request register was busy, so the RFM of the read's ACT was chosen more than tRAS after it. A write miss to the read's bank, escalated or not, closed the row in the drain, although it could not open its own row before that RFM, and the read opened the row again in the next batch.
     - high
     - A bank whose ACTs the refresh unit blocks keeps its row against misses in either batch direction until the opener's CAS.
     - scheduler unit test (RFMab of a read opened before a drain, with writes to its bank)
   * - S3
     - Under an RFMab, a crossing read of another bank of the rank whose row was soft but no longer held won the crossing pick on class every cycle and never became ready. The PREab waited for the opener, which could not take the pick, and the bank of the blocking read stayed open because a PREab rank took no single forced PRE. No CAS issued on the subchannel until the hold age.
     - high
     - A soft bank whose row is not held takes single forced PREs even while the chosen PREab waits to close its rank, so the blocking read becomes a miss and leaves the crossing CAS pick.
     - scheduler unit test (RFMab of a read opened before a drain, with an escalated crossing read on another bank)
   * - S4
     - The turnaround that an opener forces on the other direction is billed to no source, so a port whose ACTs keep causing blocking RFMs costs others a turnaround per event without paying.
     - low
     - Not built. A dependency read that crosses a drain is not billed either, and billing the opener's source would change the service report of the specification.
     - none
   * - S5
     - An opener flag outlives the loss of its row. When another entry opens the same row under a later soft close, the stale entry crosses, holds back the batch and takes the row's opener CAS, so the new opener loses one round.
     - low
     - Not built. Each stale flag costs at most one round, and its entry is served in it.
     - none
   * - S6
     - The specification still said that writes issue in drains except for the ordering cases, listed the hold exceptions without the RFM case, and claimed an opener's first CAS that S1 refuted.
     - low
     - The Scheduling section of the specification and the Stage one, Maintenance, Write batching and Issue results sections of the design description were brought in line, and C3 and C7 above name this review.
     - not a test item
   * - S7
     - No area or timing figure was given for a unit already over its cell budget with a WNS of +6 ps on a path from the issue record.
     - low
     - Open. The ACT-entry decode and the soft-close lookup end in registers, but the full size misses the clock by 18.4 ps on a path from the CAS entry of the issue record, and two mends of it did not meet the clock (below).
     - make synth of qs_scheduler

The five cases of the scheduler unit test named above fail on the sources before the change (seed 1) and pass on seeds 1 to 3 after it, with every other case of that test. ``make synth UNIT=qs_scheduler UNIT_PARAMS="READ_DEPTH 8 WRITE_DEPTH 8"`` gave 37,623 cells and a WNS of 561.2 ps, against 36,104 cells and 577.9 ps before. At full size ``make synth UNIT=qs_scheduler`` gave 180,948 cells and a WNS of -18.4 ps (TNS -43.5 ps), against 175,156 cells and 6.0 ps, so the unit now misses its slack budget. The worst path runs from the CAS entry of the issue record (``il_sch_issue`` bit 347) through the miss tree to ``sch_il_pre_win``, the path that had 6.0 ps before, and the change adds two loads to each bit of the decoded CAS entry there (the opener flag clear and the opener CAS test). Taking those two terms from a registered copy of the issue record's CAS, a cycle later, was built and gave 181,386 cells and -20.4 ps (TNS -102.0 ps), and decoding the CAS entry from quarters as well gave 181,341 cells and -31.4 ps (TNS -59.6 ps), as the Synthesis description records. Each bit of the CAS entry also feeds the compare with the held CAS record of every bank group, and those loads remain, so neither mend is in the tree. On the top level, every test of the CI list passed on seed 1 with the change and the read limit of admission together, or failed only on its listed checks, and rh_min_levels_short_batch, written for the C7 trace, does not reach it. qos_hi_latency_p99 rose from 113 to 133 cycles on seed 1 and qos_hi_latency seed 3 from 92 to 98, and which of the two changes moved them was not traced.
