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
     - The timing engine places the picks of a cycle in slot order, each applying its constraints before the next is placed. A two-slot command that spills into the next cycle reserves slot 0 there.
     - top test refresh_in_hit_streak (performance set and a small-tRTP, short-tREFI set), the scheduler unit test's urgent REFab in a row-hit streak, the timing-engine unit test over five timing sets, and the timing-engine checker. The picks are placed in request order (CAS, ACT, PRE, maintenance), each checked against the ones already placed.
   * - 2
     - Stage one's per-bank summary lagged one cycle, so an entry could issue its CAS twice, and a CAS could follow a PRE or an auto-precharge to its bank in the next cycle.
     - high
     - The issuing entry and every bank that received a command are masked from stage two until the queue summary reflects them. The timing engine keeps each bank's state and vetoes commands the state forbids.
     - top tests b2b_bank_hits and adaptive_hit_before_rda, the scheduler unit test of back-to-back hits with tCCD_L = 8, the scheduler checker (each CAS once) and the device model's bank-state check
   * - 3
     - The issue loop (counter compare, 64-bank rotating pick, slot placement, counter reload) was about 3.2 ns against 2.78 ns and crossed two unit boundaries.
     - high
     - Stage one picks a winner per bank group with eligibility computed a cycle ahead, stage two picks among 16, and the loop is the one allowed boundary crossing, budgeted at 2.5 ns.
     - ``make synth`` of the timing engine (55,018 cells, WNS -1125.8 ps) and of the scheduler (208,722 cells on an earlier version). ``make synth UNIT=qs_issue_loop`` measures the loop at 6198 ps against 2.5 ns, missed. See L3 and L6 below.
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
     - Automatic marking counts an error once per line among the four most recent lines of its device, requires errors on at least MARK_ROWS (at least two) distinct rows, and halves its counts every DECAY_INTERVAL.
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
     - the scheduler unit test of the turnaround bill. No top-level test yet.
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
     - The timing engine turns every counter into a slot mask before the picks arrive and places on a 9-bit busy vector, and stage two masks from registered data. The loop still misses its budget.
     - ``make synth UNIT=qs_issue_loop``: the loop arrives at 6198 ps, WNS -3591.8 ps, so the budget is missed. ``make synth UNIT=qs_timing_engine``: WNS -1125.8 ps
   * - L4
     - An MRR's data burst was not in the data-bus counters, so a RD to one rank in slot 0 and an MRR to the other in slot 2 returned overlapping bursts.
     - high
     - An MRR follows the read rules of the data bus and updates the read and write counters of both ranks.
     - the timing-engine unit test (the old engine fails it at seed 1, cycle 2240)
   * - L5
     - Maintenance was placed after the highest busy slot, so a stream of CASes to the other rank in slots 6 and 7 kept an urgent REFab out indefinitely and refresh was postponed past its limit.
     - high
     - Maintenance waits only behind picks of its own rank, REFsb and RFMsb may take any free slot, and after two refusals of urgent maintenance stage two offers no CAS, ACT or PRE for one cycle.
     - the timing-engine unit test (about 100 early placements a seed), top test max_phy_rdlat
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
