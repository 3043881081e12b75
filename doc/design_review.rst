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
     - not measured: ``make synth`` of the scheduler and the timing engine did not finish
   * - 4
     - A row-tracker estimate at the threshold only requested an RFM, so with RAAMMT above the threshold the row was activated again before the RFM issued.
     - high
     - A request level below the threshold requests the RFM. At the threshold, ACTs to the covered banks are blocked until the RFM issues, and a bank takes no ACT while its previous ACT's tracker update is in flight.
     - not built yet
   * - 5
     - A younger full-line write replaced an older one in place in the cycle the older entry was selected for WR, so the younger write's data was lost after its B response.
     - high
     - Writes are never merged or replaced. Each write takes its own entry and issues in order.
     - Murphi model cq_pipeline, the command-queue unit test of the same-cycle window, top test waw_two_ports_drain
   * - 6
     - The high-priority 99th-percentile read latency exceeded three times idle even in REFsb mode, because reads meeting a refreshing bank index waited the close-out time plus tRFCsb.
     - high
     - Urgency is raised ahead of the limit, REFsb picks a bank index without queued high-class work, and the PHY latency of the performance configuration is stated.
     - not built yet
   * - 7
     - After a device was marked, every line of that rank needed a second reorder-buffer write, which the one-write-per-cycle return stream could not give.
     - medium
     - While any mark is set on a subchannel, every line passes the erasure stage with the same two added cycles and is written once.
     - not built yet
   * - 8
     - Sixteen correction-buffer credits, each held about 12 cycles plus the PHY read latency, capped RD issue below one per cycle.
     - medium
     - 32 entries, and a credit is released when the syndrome is known to be zero.
     - top tests perf_seq_read and max_phy_rdlat (both below the 90% target), the ECC unit test of credits at 27 to 30 cycles from pick to data
   * - 9
     - A port making one ordinary ACT to a row could inherit a space-saving estimate near the threshold and be billed for the hammerer's RFM.
     - medium
     - Every RFM is billed to the port with the most ACTs to the covered banks since their last RFM.
     - not built yet
   * - 10
     - With a dead device marked, a stuck bit in a second device of the same rank crossed the threshold and took the only mark.
     - medium
     - Once a rank has a mark, later crossings only log and interrupt. Only software moves or clears a mark.
     - not built yet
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
     - Automatic marking will count an error once per distinct line and require errors in a programmed number of distinct rows, with decaying counts. Automatic marking is not built yet, so the rule stands in the specification for that work.
     - not built yet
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
     - Share buckets are not built yet. The rule to be built is that tokens for each unit of service are shared only among ports with requests waiting or queued.
     - not built yet
   * - R5
     - A tenant forces unbilled bus turnarounds with partial writes followed by reads of the same lines.
     - medium
     - Billing is not built yet. The rule to be built is that the turnaround cycles lost to a write issued outside a drain are billed to the port whose read forced it.
     - not built yet
   * - R6
     - Resetting the RAA counter to zero on each RFM lets the DRAM's count run past RAAMMT when RFMs are delayed.
     - high
     - An RFM lowers the RAA count by RAAIMT, floored at zero, and RFMs are requested while the count stays at or above RAAIMT. The device model uses the same rule. RAA counting is not built yet in the controller.
     - device model only
