Verification
============

The top-level testbench checks Quickstep-DDRC at its ports against a transaction-level reference model written from :doc:`interface` and :doc:`registers`. It is class-based SystemVerilog, runs in Verilator 5.052 with assertions on and from random initial state, and needs nothing beyond the repository.

Environment
-----------

``tb_top`` instantiates ``qs_ddrc`` with ``ID_W`` = 8, unless the build sets it (Running), and a 360 MHz ``clk``. Around it are the components below. The test is chosen with ``+test=<name>`` and every random choice follows ``+seed=<n>``.

.. list-table::
   :header-rows: 1

   * - Component
     - File
     - Role
   * - AXI master agent (four)
     - ``tb_env_pkg.sv`` (``tb_axi_master``)
     - drives AW, W and AR with several transactions outstanding, applies random RREADY and BREADY back-pressure and random WVALID gaps, and passes every handshake to the scoreboard
   * - Traffic generator
     - ``tb_env_pkg.sv`` (``tb_traffic``)
     - constrained-random INCR, WRAP and FIXED bursts of 1 to 256 beats, narrow and full sizes, aligned and unaligned starts, random strobes, several IDs per port, and lines beyond the capacity
   * - APB driver and firmware
     - ``tb_env_pkg.sv`` (``tb_apb_driver``, ``tb_firmware``)
     - programs DRAM_CFG, PHY_LAT, the address map, the timing registers from one ``qs_timing_cfg_t``, refresh, scheduler, QoS, RAS, INIT and the MR table, sets START and polls STATUS.INIT_DONE
   * - Device and PHY model (two)
     - ``tb_ddr5_subch.sv``
     - stores bursts, checks every programmed timing rule, refresh postponement and row activations, and injects bit flips, stuck bits and device failures
   * - Reference model
     - ``tb_env_pkg.sv`` (``tb_ref_model``)
     - memory image with the serialization windows of the memory-ordering rules
   * - Scoreboard (one per port)
     - ``tb_env_pkg.sv`` (``tb_scoreboard``)
     - checks every R beat and every B response
   * - DFI monitor (two)
     - ``tb_dfi_monitor.sv``
     - command census, data-bus utilization and the refresh credit of each rank
   * - Power checker (two)
     - ``tb_power_checker.sv``
     - power-state commands of each rank and their exit and calibration times, with a record of power events and of the lines of every RD and WR for the tests
   * - Coverage
     - ``tb_coverage.sv``
     - covergroups of the cover points below
   * - RS encoder
     - ``tb_env_pkg.sv`` (``tb_rs_code``)
     - independent RS(80,64) encoder for backdoor preload and for checking written bursts

The firmware hands the same configuration to the device models as ``tb_dram_cfg_t``. Tests that need known memory contents preload lines through the device model's backdoor, with check symbols from ``tb_rs_code``. That encoder reproduces all 256 codewords of ``dv/tests/cases/ecc_codewords.txt``, which galois generated. The device model clears its contents when ``dfi_reset_n`` falls, so preloading happens after STATUS.INIT_DONE.

Unless a test says otherwise, the controller is configured as two ranks of 16 Gb devices, ECC correct mode, 1x refresh, open page policy and the performance timing set. The address map places the subchannel at line-address bit 0, the bank group at bits 1 to 3, the bank at bits 4 and 5, the column at bits 6 to 12, the rank at bit 13 and the row from bit 14.

Reference model
---------------

The model keeps, for every line with an access in flight or a known value, the set of line states that the serialization rules of :doc:`interface` (Memory ordering) still allow. An image is the line's 64 bytes with a known flag per byte and a poison flag. The byte lanes of a line are split into active lanes and settled lanes:

* A state covers the active lanes. It is an image over those lanes, the set of open writes already applied to reach it, and the set of open reads that have already matched it. The set of states is closed under applying any open write that has not been applied, so it holds every order of the open writes at once.
* The settled lanes are kept as a product of factors. A factor is a group of lanes with the images that those lanes may still hold, and any choice of one image per factor is allowed. Two writes that raced on lanes 0 to 3 and were never read, for example, leave one factor of two images over those four lanes, independent of a race on lanes 8 to 11.

Each access opens and closes its window with an event at a half-cycle instant. A write opens at its AW handshake and closes at its B handshake. A read opens at its AR handshake and closes in the first cycle that RVALID shows the first beat of that line, whenever RREADY follows. An injected uncorrectable fault is a write that poisons the line, with a window of one cycle around the cycle of the injection, and a backdoor preload replaces the whole line at its instant. Because every window is open, the closing events of an instant are applied before its opening events. The handshakes of a cycle are collected and applied at the falling edge of the clock, in time order, so the order in which the port agents run within a cycle does not matter.

The events of a line are applied in time order, but the opening of a read, and every later event of its line, is held back until the first beat of that read has arrived. When the read is applied its data is therefore known, and a state needs one bit for it (matched or not) instead of the set of images the read could have seen. Other lines are not held back. Events change the states of a line as follows:

.. list-table::
   :header-rows: 1

   * - Event
     - Effect
   * - write opens
     - every factor that meets the write's strobes is multiplied into the states, the write joins the open writes, and the set is closed again. Each new image sets the bit of every open read that it matches.
   * - write closes
     - only states that have applied the write are kept, and the write is forgotten
   * - read opens
     - lanes that no write touches during the read's window keep one value from its AR handshake to its first beat, so each factor over such lanes keeps only the images that match the beat there. A factor left empty is a data error. The factors that meet the strobes of the window's writes (the open writes and those that open before the first beat, which are known by then) are multiplied into the states. Each state then sets the read's bit if its image matches, and the set is closed again.
   * - read closes
     - only states with the read's bit set are kept, and the read is forgotten. No such state is a data error.

An image matches a beat when RRESP is OKAY, RUSER is 0 and every known byte is equal, or, for a poisoned image, when RRESP is SLVERR with RUSER 1. An image with no known byte (a line never written since reset) matches OKAY or SLVERR with any data. A partial write over a poisoned image leaves it poisoned, and a full write clears the poison. Matching with OKAY and RUSER 0 is decided lane by lane, which is what lets a factor be checked on its own. A read with any other response multiplies every factor into the states, because its outcome depends on the whole image.

A read therefore passes exactly when some total order of the serialization points, inside every window and consistent with every read already checked, gives the data seen, byte by byte and with the joint choice of writes that one order makes. A value that no such order produces fails. The states are kept small in four ways, none of which changes what a later read may see:

* A state whose set of matched reads is contained in that of another state with the same image and applied writes is dropped, because its futures are a subset of the other's.
* A write applied in every state, and a read matched in every state, no longer tell states apart. They are forgotten before their window closes.
* While no read is open, the active lanes that no open write touches are moved into factors when the states are exactly the product of their images on those lanes and their images on the rest. The product is checked by counting distinct images, so the split is never approximate.
* The moved lanes are split further in the same way. Lanes whose bytes divide the images into the same classes always stay together, lanes equal in every image form one factor of one image, and the other groups are joined until each split passes the count.

A line left with nothing in flight and only undefined contents is forgotten.

Size of the state
~~~~~~~~~~~~~~~~~

With w writes and r reads of a line open, a line holds at most F × S(w) × 2^r states, where S(w) = w!/0! + w!/1! + ... + w!/w! is the number of ordered subsets of the open writes (16 for three writes, 65 for four) and F is the product of the image counts of the factors that the open accesses have multiplied in. A factor holds only images that no read has told apart. The last write of a lane is one of a group of writes whose windows all overlap, so a lane of a line with at most m writes open at one time takes at most 2m values, and a factor over k lanes holds at most (2m)^k images. The random tests allow three writes and four reads of one line in flight, so m is 3.

The worst case is reached only by partial writes that keep overlapping one another, each on its own lanes, with no read of the line in between. A read whose window no write touches resolves every factor, and any read resolves every lane that no write of its window touches. Measured on the tests, the largest line held the number of states given under Current results. The model allows 32 writes and 64 reads of one line in flight and 20,000 states per line. Reaching any of these limits stops the test with a reference-model failure, because the outcome could no longer be checked.

Model unit test
~~~~~~~~~~~~~~~

``dv/unit/ref_model`` checks the model against an independent exhaustive search (``make test-unit UNITS=ref_model``). Each of 400 short histories holds 6 to 10 accesses of one line with random windows of 1 to 9 cycles, partial strobes over 4, 16 or all 64 lanes, and bytes drawn mostly from two to four values, so that different orders often give equal bytes. One history in five also holds injected faults, whose reads must answer SLVERR with RUSER until a full write. Reads return the image at points drawn inside their windows, and in 15% of them a byte, the whole image or a random mix of lanes is replaced by a value from another point. The search tries every order that the windows allow, and the model must refuse a history exactly when the search finds no order. Two histories of 6,000 cycles with up to three writes and four reads of the line in flight, one with reads at a tenth of the rate of the other, must then pass with every read from one legal order.

On seeds 1 to 3 about a quarter of the short histories are refused, and the peak is at most 120 states with frequent reads and 2,668 with rare ones. Four faults planted one at a time in a copy of the model were each caught on seeds 1 and 2: a read that keeps every state at its close, a read window blind to the writes that open after its AR handshake, subsumption of states turned round, and lanes moved into factors without the product check.

Ordering tests
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ord_waw_two_ports
     - port 3 floods rank 1 with full-line writes while ports 0 and 1 write each of 24 lines of rank 0 back to back, and port 2 reads the line after each write is offered. Every line is then read from one port and must be stored with the one state left. At least one group must have overlapping windows and at least one must see WR commands issued during it.
   * - ord_waw_four_ports
     - the same with all four ports writing each line, 30% of the writes partial
   * - ord_partial_between_full
     - for each of 24 lines, a full write, a partial write and a full write from three ports at once, with port 3 reading in between
   * - ord_writeback_race
     - a one-symbol error is placed in each of 16 lines, port 0 reads the line, and 10 to 60 cycles later port 1 writes it whole and port 2 writes it in part, while port 3 reads it. The write-back must never restore older data, every line must end clean with the state left, and the WR count must cover every host write and one write-back per line less WB_DROPPED.
   * - ord_turn_bill
     - with the stress turnaround set, ACT_COST 0 and weights 2, 1, 1, 2, port 0 writes part of a line and port 1 reads it, then port 3 writes part of the line and port 2 reads it, while port 0 keeps four reads of other rows of another bank in flight, so a read stays pending and no drain starts. QOS_STATUS.IN_PROFILE must then show ports 1 and 2 both out of profile.
   * - ord_hot_rand
     - random traffic on four ports with half of the bursts on four hot lines

In ord_turn_bill the bill itself is not visible. The bill of each forced write is about 14 cycles with the stress set, charged at a total active weight W of at least 3, which outweighs everything a reader can earn in its window. A reader left without a bill earns the other write's bill while it waits and stays in profile. Both readers out of profile is the only outcome of correct billing with these margins, one reader out means that one port took both bills, and both in profile means that no bill reached either.

Device model rules
------------------

Beyond the timing rules of :doc:`interface`, the device model keeps the refresh, RAA and row-activation state below and flags any breach as a violation.

The refresh credit is kept per rank and bank index. It is the number of interval boundaries passed minus the refreshes that counted for the index. The boundaries fall on CK 8T + k·tREFI (k = 1, 2 and so on) for both ranks, where T is the DFI cycle of the first ZQCAL latch to the last configured rank, and nothing is counted before it. The interval is tREFI1 in the 1x mode and tREFI2 in the 2x modes. A REFab counts for every bank index of its rank and a REFsb for its own index only, so in the REFab modes every index holds the rank's credit. The credit of every index must stay at or below POSTPONE_MAX, which is checked in every cycle with one controller cycle of slack, and at or above -PULLIN_MAX, which is checked at each refresh. The rule sits in one function of the model.

Self-refresh freezes the credit of the rank at its value in the SRE's CK slot. Boundaries up to and including the SRX's slot are skipped for that rank, and at the SRX the credit becomes max(credit, 0), so refreshes postponed before the SRE are still owed afterwards and the POSTPONE_MAX bound keeps applying to the carried credit. An SRE with refreshes owed is legal. The REFab that follows SRX does not count, and any other command to the rank between the SRX and that REFab is flagged (``srx_refresh``). The Power states section of :doc:`interface` still gives the earlier rule (credit held at zero and restarted from zero at the SRX), which the model does not follow.

Each REFab refreshes the next rows/8192 rows of every bank of the rank, in row order and wrapping, and each REFsb does the same for bank ba of every group, advancing that bank's own row pointer. The count is rows/8192 in every mode, as the Refresh section states it without naming a mode.

Each bank has an RAA count. An ACT adds one, a REFab or REFsb covering the bank subtracts RH_RAA_DEC, and an RFMab or RFMsb covering it subtracts RAAIMT, each floored at zero. An ACT that takes the count past RAAMMT is a violation. The model also counts the ACTs of every row since each of its two neighbours was last refreshed, by the sweep or by an RFM covering the bank, and an ACT that takes either count past RH_ROW.ROW_THRESHOLD is a violation.

An MRR places a read burst on the data bus, so the model applies to it the bus rules of a RD: tRTRS against reads and writes of the other rank, and tRTW to every later WR. The model does not apply tCCD or tWTR to an MRR, because :doc:`interface` names them for RD and WR only.

At every PDE the model checks the entry minimums of :doc:`interface` (Power states, Power-down). They are flagged under their own names: CL + 9 after RD, RDA or MRR (``tRDPDEN``), CWL + 8 + tWR + 1 after WR or WRA (``tWRPDEN``), and 9 nCK after ACT (``tACTPDEN``), PRE or PREab (``tPRPDEN``) and REFsb or RFMsb (``tREFPDEN``). The minimums after MRW, the ZQCAL latch, REFab, RFMab, PDX and SRX are the model's tMRD, tZQLAT, tRFC, tRFMab, tXP and tXS rules, which hold for every command to the rank. The model's unit test breaks each minimum by one nCK and requires its flag alone, and places a PDE exactly at the bound of the RD, WR and 9 nCK minimums without a flag.

Tests of row hammer also keep their own RAA count per bank from the DFI commands and compare it with the model's count for every bank covered by every RFM. A mismatch, or an RFM that only one of the two saw, stops the test.

Scoreboard rules
----------------

.. list-table::
   :header-rows: 1

   * - Channel
     - Rule
   * - B
     - BID and BRESP of the oldest open write of the port, in AW order, and only after its last W beat
   * - R
     - RID of an open read, beats of one ID in AR order, RLAST on the last beat only
   * - R
     - every beat of one line access carries the same line and RRESP, and no other beat interleaves with it
   * - R
     - RDATA, RID, RRESP and RUSER stay constant while RVALID waits for RREADY
   * - DFI
     - no device-model violation, which includes the refresh credit of every rank and bank index in every refresh mode, checked again by the DFI monitor in the 1x mode
   * - DFI power
     - per rank, PDE and SRE only to an active rank, PDX only to a powered-down rank and SRX only to a rank in self-refresh, no other command to a powered-down rank or a rank in self-refresh, PDE to PDX at least tPD, PDX to the next command at least tXP, SRX to the next command at least tXS, a REFab or REFsb between SRX and the next ACT, ZQCAL latch only after a start and at least tZQCAL later, and nothing to the rank within tZQLAT of the latch
   * - reset
     - while ``rst_n`` is low, AXI ready and valid outputs, PREADY, irq, DFI command slots, ``dfi_wrdata_en`` and ``dfi_reset_n`` are low

Any failed check of the testbench or device-model violation stops the test with ``$fatal``. The first lines of the log then give the seed, the test, the cycle, the expected value and the value seen. The runs use ``+verilator+error+limit+100000``, under which a failed assertion of a bound checker prints ``%Error`` and the run goes on, so ``scripts/run_tests.sh`` fails every run whose log holds ``%Error``, whatever it prints at the end.

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - smoke
     - one full-line write and one read on port 0
   * - rand_rw
     - random traffic on four ports over both subchannels and ranks, with back-pressure, a random legal address map with column split and row hashing, and a few lines beyond the capacity
   * - rand_rw_hot
     - rand_rw with 35% of the bursts on four hot lines that all four ports read and write, 80% of the hot writes with random partial strobes. At least one write of a line must overlap another.
   * - narrow_wrap_fixed
     - mostly narrow, WRAP and FIXED bursts with unaligned starts and 256-beat narrow INCR bursts
   * - partial_writes
     - read-modify-write on a small set of hot lines with random strobes, mixed with reads of the same lines
   * - decerr
     - one rank, so N is 29, with bursts beyond the capacity. The DFI commands are counted from a point where HOLD has brought the controller to STATUS.QUIESCENT, because earlier writes are answered at admission and may still be queued. No RD or WR command may appear up to the next quiescent point, at least one read line and one write of that phase must be answered with DECERR, and the lines that dropped writes alias onto keep their data.
   * - ecc_correct
     - one symbol, one whole device and eight devices in error on all four subchannel and rank combinations. Data returns corrected with OKAY, DEV_CNT counts each corrected symbol, ERR_FIRST and ERR_LAST log the first and latest event, and INT_STATUS bit 0 raises ``irq``.
   * - ecc_uncorr
     - ten devices in error give SLVERR with RUSER. A partial write over the line leaves it poisoned, and a full write repairs it.
   * - reset_idle
     - reset while idle, reset values of CTRL, STATUS, DRAM_CFG and INT_STATUS, then a full restart with traffic
   * - reset_mid_traffic
     - reset at a random point of random traffic, twice, then a restart with traffic
   * - reset_first_cycle
     - a write, a read beyond the capacity and an APB read of ID offered in the first cycle after ``rst_n`` rises, with the reset configuration
   * - apb_regs
     - reset values of every register, PSLVERR on unmapped, unaligned and read-only addresses, field masks, PSTRB, W1C, start refused on overlapping map runs, PSLVERR on quiescent-only writes while running, and HOLD holding new writes until it clears
   * - cfg_start_timing
     - the start-time timing checks of Registers. For each of tRTRS of 9 nCK (cause bit 16), and tRRD_L, tCCD_L and tWTR_L one below tRRD_S, tCCD_S and tWTR_S (cause bit 17), START is set and STATUS must show CFG_ERR with exactly that cause bit in CFG_ERR_CAUSE and RUNNING clear, INT_STATUS bit 5 must be set, a TIMING4 write must answer PSLVERR, and for 200 cycles no DFI command may issue and ``dfi_reset_n`` must stay low. The cause must be kept when START is cleared. The same register set at the boundary (tRTRS of 8 nCK, each long timing equal to its short one) must then start with CFG_ERR and every cause bit clear, reach INIT_DONE, and stop through HOLD. Both causes together are checked last, and the performance set then starts and carries 16 writes and reads.
   * - cfg_start_reserved
     - cause bit 11 of Registers for PAGE_POLICY 3, ECC_MODE 3 and both, with every other setting legal. Each start is judged as in cfg_start_timing, except that every check is noted so that each case is reported, and a start that is taken instead is ended by a reset. PAGE_POLICY 2 must then start and stop through HOLD, and the open policy carries a write and a read.
   * - cfg_start_refresh_zero
     - cause bit 12 for tRFC2 of zero in the 2x REFab and REFsb modes, tRFCsb of zero in the REFsb mode, and tREFI2 of zero in both 2x modes, where bit 14 is set as well because the self-refresh exit condition cannot hold with a zero interval. The 1x mode with tRFC2, tREFI2 and tRFCsb at zero, and the 2x REFab mode with tRFCsb at zero, must start, because those values are not used there.
   * - raw_during_drain
     - 60 writes to different rows fill the write queue. Each line is read from another port as soon as its B arrives, while WR commands are still being issued.
   * - refresh_in_hit_streak
     - two ports stream row hits to one bank of each subchannel while refresh falls due, first with the performance set, then with small tRCD and tRTP, a short tREFI, and tRFMab and tRFMsb equal to tRFC1 and tRFCsb. POSTPONE_MAX is 1.
   * - b2b_bank_hits
     - four ports read one row of one bank back to back with tCCD_L of 8 nCK
   * - adaptive_hit_before_rda
     - adaptive page policy with row hits arriving just as the queue empties and conflicting reads to a second row of the bank
   * - waw_two_ports_drain
     - during a write flood, port 0 and then port 1 write one line, the second AW after the first B, and port 2 reads it. Every read must see port 1's data.
   * - max_phy_rdlat
     - perf_seq_read traffic with PHY_RDLAT of 128 nCK, the largest read latency that the correction buffer supports at one RD per cycle
   * - partial_write_then_read
     - one partial write followed by a read of the same line with no other traffic and ESC_AGE of 4000. The read must return within 200 cycles.
   * - perf_seq_read
     - four ports stream sequential 1 KB reads, two ports per rank sharing rows. The target is 90% data-bus utilization per subchannel.
   * - perf_rand_read
     - four ports issue uniform random 64-byte reads over both ranks, all banks and 1024 rows. The target is 60% utilization per subchannel.
   * - perf_seq_read_refsb
     - perf_seq_read in the 2x REFsb mode, with the same 90% target
   * - qos_share_read, qos_share_write, qos_share_mix
     - weights 4:2:1:1, four ports saturating with 1 KB bursts of reads, of writes, or of both at random, each port over its own lines. Every port's share is judged over the window, and the shares of each quarter are reported.
   * - qos_idle_return
     - weights 4:2:1:1, port 3 idle for 40,000 cycles while the others saturate with reads, then saturating as well. The shares of ports 0 to 2 are judged over the last 12,000 idle cycles against their max-min shares below. After port 3 returns, the settling time of Interface specification, Quality of service (ESC_AGE + 576 cycles) is reported, and all four shares are then judged against 4:2:1:1 over 12,000 cycles.
   * - qos_idle_level
     - weights 4:2:1:1 and four ports saturating with reads for 3,000 cycles, then port 3 idle for 8,000 cycles while the others go on, then reading again. Port 3 must present no request while it idles, ports 0 to 2 must receive at least 4,000 bursts, and the share level of port 3 in ``qs_qos_bucket`` must never rise above its value 16 cycles after the port's last read returned. Port 3 must receive bursts within 3,000 cycles of its return.
   * - qos_hammer_isolation
     - weights 4:2:1:1 and mixed 1 KB bursts on every port. Port 3 then reads one line of each of eight rows of one bank in turn, so every read is a row miss. Ports 0 to 2 must keep at least 90% of the bursts they received in the same run while port 3 streamed, and RFMs must issue. RH_RAA_DEC is 16. RFM_BILL and ACT_BILL are reported from the start of the hammering until the ranks are idle, and RFM_BILL_3 and the sum of the RFM_BILL registers must match the billing model below. While it hammers, port 3 also writes part of one of 16 lines of its own in sc1 and reads the line back, one line at a time, 20 to 60 cycles apart, so the write is its only request in sc1 and stays within its reserve. Each probe write's AWVALID-to-B time must stay within the largest of eight probes with the controller idle plus the admission bound of a throttled port (Interface specification, Hammer throttling), and at least 8 probes must complete. The reset refill of 128 per 64 cycles outruns port 3's ACT and RFM bills, so port 3 is not throttled in the isolation window, and a second phase of 8,000 cycles, after the bills are read, sets HAMMER_BUDGET to 64 with no refill and THROTTLE_INTERVAL to 64 while all four ports run again. Every port with ACTs is then throttled, the probes are judged against the bound with the new interval, and at least 5 of them must find port 3 throttled in QOS_STATUS at their AW handshake.
   * - qos_hammer_progress
     - weights 4:2:1:1, mixed 1 KB bursts on ports 0 to 2, and port 3 reading one line of each of eight rows of one sc0 bank in turn, with ACT_COST 4, HAMMER_BUDGET 128, HAMMER_REFILL 4 and THROTTLE_INTERVAL 256, for 12,000 cycles. Port 3 then idles for 6,000 cycles while the others go on. QOS_STATUS is read back to back and judged against the hammer-level reference below, the ACT_BILL_3 growth must equal the ACTs to rows of port 3 on the DFI, and RFM_BILL_3 must match the billing model of qos_hammer_isolation. Port 3 sends the probe writes of qos_hammer_isolation throughout the hammering, and each must reach its B within the largest of eight idle probes plus the admission bound of a throttled port. At least 5 probes must find port 3 throttled, at least one read must be judged against each side of the reference, and port 3 must be judged released after it stops.
   * - qos_weight_write_debt
     - weights 1:1:1:0 with four ports saturating with reads for 3,000 cycles, so port 3 is charged for the service that its reserve gives it and earns nothing. Port 3 then idles, and QOS_PORT3.WEIGHT is written to 8 while ports 0 to 2 go on. Port 3 must be out of profile in QOS_STATUS before the write, in every read over 256 idle cycles before it, and in every read over 2,048 cycles after it. The cycles until port 3 is in profile again after it returns are reported.
   * - qos_hi_latency
     - port 0 in the high class makes random single-line reads, at most four outstanding, while ports 1 to 3 idle and then saturate with mixed bursts. In the 2x REFsb mode the 99th percentile under load must be at most three times the idle median. The same run in the 1x REFab mode is reported only.
   * - qos_turnaround
     - weights 4:2:1:1. Port 3 loops on eight lines at once, two in each rank of each subchannel, each a one-byte write followed by a read of the same line, while ports 0 to 2 saturate with reads. On seed 1 line i lies in bank group 2i + 1 (modulo 8), bank i modulo 4, row 2000 + i and column 9i, and all loops start together. On other seeds the bank group, bank, column and first row of the lines and the start of each loop (within 31 cycles) are drawn. The shares of ports 0 to 2 among themselves (4:2:1) are judged, and port 3 must complete at least one loop and cause at least one write-to-read switch of the data bus per 1,000 cycles.
   * - qos_row_alternate
     - weights 4:2:1:1. Ports 2 and 3 take turns in 32 banks (two bank indexes of every group of one rank of both subchannels, on seed 1 banks 2 and 3 of rank 0 with rows 4002 and 4003, and on other seeds with the rank, the indexes, the rows, the columns and the start of each bank's turns drawn), each rereading its own row of every bank, one read at a time per bank, so every read of either needs an ACT, while ports 0 and 1 saturate with reads. The cost of service of each port is counted as the share buckets bill it (Interface specification, Quality of service, Cost of service): its bursts on the DFI plus the growth of its RFM_BILL register over the window. ACTs are billed to the hammer buckets only and are not counted, and the traffic is reads only, so no turnaround is billed and a WR in the window fails the test. Over 12,000 cycles ports 0 and 1 must each keep at least 90% of their configured share (0.5 and 0.25) of the cost of all four ports, and at least 90% of the 1,000 or more reads of the alternating rows must follow an ACT of their row. A first phase of the same run, with all four ports streaming reads at the same weights, gives the baseline. Ports 0 and 1 must each receive at least 90% of their baseline bursts per cycle while ports 2 and 3 take turns, and both figures are printed.
   * - qos_hammer_share
     - weights 4:2:1:1, the reset page policy and address map, two ranks and the 1x mode. Every port makes random single-line reads over 4,096 rows of its own, up to 256 outstanding. After 2,500 cycles the four shares are judged over 8,000 cycles as the baseline. Port 1 then reads two rows in turn in bank 0 of bank groups 0 to 3 of rank 0 on both subchannels, up to 64 reads outstanding, so nearly every read needs an ACT, and after 3,000 cycles the shares are judged again over 8,000 cycles. ACTs are billed to the hammer buckets only (Interface specification, Quality of service, Cost of service), so every share must stay within 5% of 4:2:1:1, and each other port must keep at least 90% of its baseline bursts per cycle, the requirement's figure for a port that hammers rows. A hammering port held at its own outstanding limit below its band does not saturate, and the other three are then judged among themselves at 4:2:1. A hammering port above its band always fails. On seed 1 of both tests the other ports kept 0.95 to 1.02 of their baseline rates, and every share of the hammering window was within 1% of its configured share.
   * - qos_hammer_share_p3
     - qos_hammer_share with port 3, of weight 1, hammering, so the others are judged among themselves at 4:2:1 when port 3 is held at its limit
   * - qos_share_mix_own
     - weights 4:2:1:1, the reset page policy and address map and two ranks. Every port makes random single-line accesses over its own rows, half reads and half full-line writes, up to 256 outstanding. After 2,500 cycles every share must be within 5% of 4:2:1:1 over 8,000 cycles (Interface specification, Quality of service, Share buckets), and every port must saturate. The fraction of cycles in which each port's AXI transfers wait is reported. On seed 1 the shares were 0.496, 0.256, 0.129 and 0.120.
   * - qos_byte_loops
     - weights 4:2:1:1, the reset page policy and address map and one rank. Ports 0 to 2 make random single-line reads over their own rows, up to 256 outstanding, with IDs drawn from all 2^ID_W. Port 3 loops on four lines of one row of one bank, 32 columns apart and drawn from the seed, each a one-byte write followed by a read of the same line, so its reads wait for writes that issue outside the drains and port 3 is billed the turnarounds (Interface specification, Quality of service, Cost of service). The shares of ports 0 to 2 among themselves must be within 5% of 4:2:1 over 8,000 cycles, and port 3 must complete at least 8 loops. With the RFM time split by ACT counts, ports 0 and 2 received 0.567 and 0.145 on seed 1, 0.568 and 0.145 on seed 2 and 0.567 and 0.147 on seed 3, within their bands.
   * - qos_byte_loops_rid
     - qos_byte_loops with the IDs of ports 0 to 2 drawn from the lowest 2^ID_W of them, at most 8, and up to 400 reads outstanding per port, on both builds (Running). The bands are 0.543 to 0.600, 0.271 to 0.300 and 0.136 to 0.150. The check names carry the ID width (``byte_loops_rid id_w8 p0``), and the shares are printed on every run.
   * - qos_idle_port
     - weights 4:2:1:1, the reset page policy and address map and two ranks of 16 Gb. Ports 0 to 2 read as in qos_byte_loops_rid and port 3 idles. After 2,500 cycles the shares of ports 0 to 2 among themselves must be within 5% of 4:2:1 over 6,000 cycles, and port 3 must receive no burst. Both builds run it, and the check names carry the ID width (``idle_port id_w1 p2``).
   * - qos_one_bank_reader
     - weights 4:2:1:1, the reset page policy and address map and two ranks of 16 Gb. Ports 1 to 3 read as in qos_byte_loops_rid while port 0 idles, and after 2,500 cycles their shares among themselves (2:1:1) are judged over 8,000 cycles as the baseline. Port 0 then reads random rows of its own in bank 0 of bank group 0 of rank 0 of both subchannels, up to 400 reads outstanding, so it receives far less than its share. After 3,000 cycles ports 1 to 3 must again divide their bursts within 5% of 2:1:1 over 8,000 cycles, the weighted max-min shares of what port 0 leaves, and each must keep at least 90% of its baseline bursts per cycle. Port 0 must receive bursts. Both builds run it.
   * - qos_one_bank_reader_p3
     - qos_one_bank_reader with port 3, of weight 1, reading one bank, and ports 0 to 2 judged at 4:2:1
   * - qos_hi_latency_p99
     - the reset page policy and address map, two ranks, the 2x REFsb mode and port 0 in the high class. Port 0 reads one random line of its own at a time, 10 to 40 cycles after the previous read returned. 200 reads with the other ports idle give the idle median. Ports 1 to 3 then saturate with random single-line reads, and after 2,000 cycles the 99th percentile of port 0's reads over 12,000 cycles, from the AR handshake, must be at most three times the idle median, the requirement's latency target. Ports 1 to 3 must saturate and REFsb commands must be seen. Every read above the bound is printed with whether a REFsb, REFab or RFM of its subchannel fell between 60 cycles before its AR handshake and its first beat. On seed 1 the idle median was 31 cycles and the 99th percentile 107 against a bound of 93, a listed known failure, and 8 of the 9 reads above the bound met a refresh or RFM.
   * - sched_hit_cap_write
     - ports 0 and 1 read their own rows of one bank, 128 lines each in a shuffled order with 32 reads outstanding, so a miss of the other port waits through every streak of row hits. HIT_CAP is 16 and is written to a new cap while the reads run. On seed 1 the bank is bank 0 of group 0 of rank 0 of sc0, the columns are read in order and the cap is written to 2 after 5,000 cycles. On other seeds the bank, the rows, the order, the new cap (1 to 4) and the time of the write (5,000 to 6,000 cycles) are drawn. No ACT of the bank may be followed by more CASes than the cap before the write, nor by more than the new cap if the ACT comes 16 or more cycles after the write completes, because the specification does not give the register block's delay. Before the write some streak must exceed the new cap by at least 2 CASes, and at least 50 streaks must be judged after it. The device model checks every timing rule and the scoreboard every read.
   * - sched_row_conflict
     - one rank with tRCD 27, tRP 28, tRC 74 nCK and each tRAS of 28 to 31 nCK in turn, so that a PRE of a bank is legal a cycle before the RD of its new row. After each power-up port 0 reads a line of row 100 and in the next cycle a line of row 101 of one bank, and three more such pairs follow. Both reads of a pair must be answered within the escalation bound below. The page policy is open on seed 1, closed on seed 2 and adaptive on seed 3.
   * - sched_row_conflict_rand
     - the timing of sched_row_conflict with a random tRAS of 28 to 31 nCK, and four ports sending random bursts of up to four lines, 40% writes, over eight rows of every bank. Every transaction must be answered within the escalation bound, with every line that can be in flight counted as waiting on one bank and a partial write counted twice.
   * - sched_row_conflict_drain
     - the timing of sched_row_conflict, WQ_HIGH 12, WQ_LOW 4 and MIN_BATCH 4, and four ports reading and writing whole lines of their own two rows of one bank, so that drains keep meeting rows opened for reads. Every transaction must be answered within the escalation bound, with every line in flight counted as waiting on the bank.
   * - sched_hit_cap_open
     - the open page policy, with ports 0 and 1 reading their own rows of one bank of sc0, 32 reads outstanding each, so a miss always waits. For HIT_CAP 6, 12 and 5, written while the ports are idle, no ACT of the bank may be followed by more CASes than the cap over 4,000 cycles, at least 50 streaks must be judged, and some streak must reach the cap.
   * - evt_refab_count
     - event counters against the DFI census from the release of reset, counted by the rule of Registers (RD with RDA, WR with WRA, RFMab with RFMsb). Random traffic with RAAIMT 4 and tREFI1 1600 nCK, then three self-refresh exits by CTRL.SR_REQ, each followed by a REFab to every rank, after which REFAB_CNT must match the REFabs placed before the read, each of which the counter includes from the cycle after it. Then eight stops through HOLD, QUIESCENT and a clear of START written around an interval boundary, six in the 1x mode and two in the 2x REFsb mode, each followed by power-up and traffic. After each stop every counter of both subchannels must equal its census, and at least one REFab must be placed after an accepted clear.
   * - qos_reserves
     - port 0, class high at weight 4, floods both queues of both subchannels with 1 KB reads and writes that miss the row. Ports 1 to 3, class normal at weight 1, each write a line and then read one, with short gaps, for 16,000 cycles. Every probe write must reach its B within the bound below.
   * - qos_runtime_change
     - weights 4:2:1:1 with four ports saturating with reads, swapped to 1:2:1:4 by two APB writes without a quiesce. After the settling time below, every share is judged against the new weights over 12,000 cycles.
   * - rh_four_port_hammer
     - four ports read two rows each, all in one bank, with ROW_THRESHOLD 64, ROW_REQ_LEVEL 48, RAAIMT 900 and RAAMMT 1000, for 30,000 cycles. The device model's row and RAA checks must hold, the bank must take at least eight times ROW_THRESHOLD + 1 ACTs, and RFMs must issue.
   * - rh_four_port_hammer_fast
     - rh_four_port_hammer for 15,000 cycles with the stress set whose tRC is two controller cycles (tRCD 4, tRAS 8, tRP 8, tRC 16, tRTP 2, tWR 4)
   * - rh_rfm_under_load
     - with RAAIMT 32 and RAAMMT 96, port 3 cycles eight rows of one bank while ports 0 to 2 stream row hits to bank index 0 of six other groups of the rank, so an RFM of that index has to close busy banks. No ACT may take a bank past RAAMMT, RFMs must issue, at least one must find a count above RAAIMT, and the model's count after every RFM is compared as described above.
   * - rh_billing_bystander
     - port 3 cycles eight rows of one bank of rank 0, port 2 streams in rank 1 and reads a new row of that bank every 64th read, and ports 0 and 1 stream in rank 1. Every port's RFM_BILL must match the billing model below, and the ACT_BILL of the four ports must add up to the ACTs seen on the DFI.
   * - rh_billing_split
     - weights 4:2:1:1 and the closed page policy. Ports 0 to 2 read new rows of the same rank's banks on fixed schedules of one read per 8, 12 and 24 cycles, so their ACTs come 3:2:1. In the first phase the row-tracker levels are at their largest and RAAIMT is 16, so every RFM is asked for by an RAA count. In the second, port 0 hammers one row with ROW_REQ_LEVEL 40 and ROW_THRESHOLD 48 while ports 1 and 2 read that bank. Each port's RFM_BILL must equal the model's parts and lie within the rounding bound of the summed shares, the four must add up to the RFMs on the DFI times the billed time, and the second phase must see at least 8 RFMs.
   * - ref_streak_refsb
     - refresh_in_hit_streak in the 2x REFsb mode, with the performance set and then with the stress set of refresh_in_hit_streak (tREFSBRD 16, and tREFI2 of 1456 nCK, the shortest that the refresh service condition of Registers accepts for that set). Each streak lasts three intervals of the longer of tREFI1 and tREFI2. At least two refreshes must cover the streaming bank in each phase, and REFsb commands must be seen.
   * - ref_never_late_refsb
     - 60,000 cycles of random traffic in the 2x REFsb mode with POSTPONE_MAX 1 and PULLIN_MAX 2, alternating saturated stretches of 3,000 to 9,000 cycles with idle gaps of 300 to 3,000 cycles. REFsb commands must be seen.
   * - ref_never_late_refab
     - the same traffic for 30,000 cycles in the 1x mode, then, after a reset, for 30,000 cycles in the 2x REFab mode
   * - refresh_refsb_short_trefi
     - the 2x REFsb mode with the open page policy, two ranks, the performance set with tRFC2 96, tXS 192, tRFMsb 64, tRFCsb 64 and tREFSBRD 16 nCK, and the reset REF_CFG. Settings that the refresh service condition of Registers refuses must be refused at START with STATUS.CFG_ERR, cause bit 14 alone and interrupt cause 5: tREFI2 of 800 nCK with tRFCsb 64, the same with tRFCsb and tREFSBRD of 1, and tREFI2 one below the shortest accepted value. The shortest accepted tREFI2 (1408 nCK) then runs for 16,000 cycles while four ports send runs of four 1 KB bursts, 30% of them writes, to consecutive columns of random rows out of 256 of a random bank index and rank, so rows of every bank stay open. The scoreboard checks every read and the device model every command and credit, no credit may pass POSTPONE_MAX, every bank index of both ranks of both subchannels must receive at least eight REFsb, at least 2,000 reads must be checked and the worst credit must reach POSTPONE_MAX - 1, or the case is not reached. After a reset, the tight_rc set with one rank, tRFMsb 64 and tREFI2 of 2120 nCK must be refused with tRFCsb of 4095 nCK and with one more than the longest accepted tRFCsb, and the longest accepted tRFCsb runs for 30 intervals with no traffic, in which no credit may pass POSTPONE_MAX and every bank index must receive at least 28 REFsb.
   * - ref_ext_temp
     - the performance timing set with tREFI1 5616 and tREFI2 2808 nCK (JEDEC's intervals above 85 C), two ranks of 16 Gb devices, the open page policy and the reset REF_CFG, first in the 2x REFab mode and then, after a reset, in the 2x REFsb mode. START must set STATUS.RUNNING with CFG_ERR clear. Each mode then runs 6,000 cycles of random reads and writes and 8,000 cycles of the open-row traffic of refresh_refsb_short_trefi, which keeps rows open in every bank of both ranks and both subchannels. The device model checks every credit against -PULLIN_MAX and POSTPONE_MAX and the scoreboard every read. Every rank in the REFab mode, and every rank and bank index in the REFsb mode, must receive at least as many refreshes as the window holds intervals less POSTPONE_MAX + PULLIN_MAX + 2, the worst credit must reach POSTPONE_MAX - 1, and at least 2,000 reads must be checked, or the case is not reached.
   * - rh_min_levels
     - one rank, the timing of sched_row_conflict with tRAS 40 nCK, HAMMER_BUDGET 0, and two row-hammer settings, each under the open and then the closed page policy after its own power-up: ROW_THRESHOLD 1 with ROW_REQ_LEVEL 0, and RAAIMT 1, RAAMMT 2 and RH_RAA_DEC 0 with ROW_THRESHOLD 0. Every ACT then makes its rank need a blocking RFM. Each port reads 8 random lines at once and, once all are answered, 16 more. START must be accepted, every read must be answered within the bound below, and each setting must see at least 8 RFMs.
   * - rh_min_levels_drain
     - one rank, the performance set with tRFMab 64 nCK, ROW_THRESHOLD 1 with ROW_REQ_LEVEL 0, HAMMER_BUDGET 0, port 1 in the high class and QOS_RAS with no reserved entries, so that the host ports can fill the write queue. Four ports write full lines to random lines without pause. After 2,000 cycles port 1 reads a random line eight times, one at a time and 50 to 200 cycles apart. The high-class read cuts each drain short, the full queue starts the next one within a few cycles, and the RFM that the read's own ACT asks for is chosen while that drain runs. Each read must be answered within the bound below, and WRs must issue while the reads wait.
   * - rh_min_levels_short_batch
     - two ranks, the performance set with tRFMab 64 nCK, ROW_THRESHOLD 1 with ROW_REQ_LEVEL 0, HAMMER_BUDGET 0, MIN_BATCH 1 and ESC_AGE 32. Port 0 is in the high class with no reserved write entries and QOS_RAS has none, so ports 1 to 3 can fill all 64 write entries. They write full lines to random rows of rank 1 of sc0 without pause. Every write ACT makes rank 1 need a blocking RFM, so a WR issues only every few tens of cycles, and a writer that waits at admission escalates after 32 cycles and takes the entry that the next WR frees. The drain that a high-class read ends after its one WR is therefore followed by a read batch of a few cycles, shorter than the 7 cycles from ACT to RD. After 2,000 cycles port 0 reads a random row in each bank group of rank 0, in three rounds of eight. Every read must be answered within the bound below, and the scoreboard checks its data. An opening of a read's row is counted when it ends in a drain: the bank closes before its RD while the write queue stays full from the first cycle in which the RD is legal, or the RD issues while the queue has been full for three cycles. At least four such openings must be seen, or the case is not reached. The occupancy is the writes with a B response less the WRs on the DFI, which never runs ahead of the queue because B follows admission. The level counted as full, ESC_AGE, MIN_BATCH and tRCD can be changed with ``+short_batch_full=<n>``, ``+short_batch_esc_age=<n>``, ``+short_batch_min_batch=<n>`` and ``+short_batch_rcd=<nCK>``. On seeds 1 to 3 every read was answered and correct, within 79, 112 and 76 cycles, but no read row was opened before a drain that came within tRCD, so the case is not reached and the test is a known failure.
   * - qos_rand_one_port
     - the reset register values. Port 0 alone sends uniform random single-line reads over both ranks, all banks and 1024 rows, with up to 256 outstanding at its master, for 2,000 cycles of warm-up and a window of 12,000. The utilization of each subchannel is reported and not judged, because one port takes at most one line per cycle, half of what the two subchannels deliver, so the 60% target for uniform random reads over two ranks is judged with four ports in perf_rand_read. QOS_STATUS is read every eight cycles or so through the window, and THROTTLED must stay clear for port 0, because the reset HAMMER_REFILL and ACT_COST allow one ACT per cycle (Interface specification, Hammer throttling). ACT_BILL_0 gives the ACTs per cycle. At least 500 reads of QOS_STATUS must be made, and no RFM may issue, or the run has not reached its case.
   * - qos_rand_rw_one_port
     - qos_rand_one_port with 35% of the lines full-line writes, so that AR and AW carry lines in the same cycles and the port can take more than one line per cycle. THROTTLED must stay clear for port 0, and the utilization is reported only.
   * - sched_escalated_miss_wait
     - ports 0 and 1 in the high class at weight 4 stream single-line reads through one row of seven banks each, in the bank groups of sc0 rank 0 other than that of a random bank B. Every stream line carries one flipped symbol, and automatic marking and write-back are off, so each stream read waits for the decoder and the stream keeps the 32 correction places full, as in design review N2. RDs then issue at the decoder's rate, and ESC_AGE is 3000 cycles, so that no stream entry escalates in the queue. Port 2 and the RAS manager reserve 31 read entries each, which they hardly use, so the shared size is 26 and the stream holds the shared read entries once ports 0 and 1 have 30 reads of sc0 queued between them. Port 2 (normal, weight 0) and port 3 (normal, weight 0, no read reserve) come from a first phase in which ports 0 and 1 keep one read each in flight while port 3 takes service. Four times, port 3 reads a row of B, which waits at admission until it escalates, and ESC_AGE - 40 cycles after its ARVALID port 2 reads another row of B, which opens before the miss is inserted and whose RD loses every free correction place to the stream. The miss must be answered within the hold bound below, and within the escalation bound where the opener's row was not held at the miss's escalation. At least two of the four trials must show the opener's ACT before the miss's and its RD at least 16 cycles after tRCD, or not before the miss's ACT. With the reset reserves no trial reached the case on seeds 1 to 3. The shared read entries stayed below the shared size less four, so port 3's miss was admitted at once and opened its row before port 2's read (11 to 18 cycles after its ARVALID on seed 1), and only escalated in the queue. The reserves of port 2 and the RAS manager were raised for that reason. With them 3 of the 4 trials reach the case on each of seeds 1 to 3, and every trial meets its bound.

The performance tests use the performance timing set, refresh on and two ranks of 16 Gb, and measure over 12,000 cycles after 2,000 cycles of warm-up. Utilization is the number of DFI data phases with write enable or read valid over all phases of the window. A test that misses its target fails. They also print delivered bandwidth per port and the 50th and 99th percentile read latency per port, from AR handshake to the first R beat.

Results are printed as lines that a Makefile can filter:

.. code-block:: text

   METRIC util_seq_read sc0 0.930 target 0.90
   METRIC bw_util_seq_read p0 5.42 GB/s
   METRIC lat_util_seq_read p0 p50 31 p99 58 max 77 cycles

Quality of service measurements
-------------------------------

The QoS, row-hammer and refresh tests run with refresh on, two ranks of 16 Gb and the performance timing set unless the table above says otherwise.

A port's delivered bandwidth is the number of data bursts that the DRAM transfers for it in the window. The testbench counts them on the DFI: each RD and WR is mapped to its line through the row of the last ACT to its bank and the address map, and each line belongs to one port. Every burst of a window must map to a line of a port. The lines answered at the AXI ports (a read at its first R beat, a write at the B of its burst) are reported beside the count. They are not judged, because B is sent once a line is queued, so the write queue occupancy at the two edges of a window would enter the share.

A port's measured share is its count divided by the sum of the counts of the ports measured together, and its configured share is its weight divided by the sum of their weights. A share passes when the measured share m and the configured share s satisfy \|m - s\| <= 0.05 s, so a configured share of 0.125 must measure between 0.11875 and 0.13125. The windows are 12,000 cycles after 3,000 cycles of warm-up, which at full load is about 20,000 bursts, so the smallest share is judged on about 2,500 bursts. Each window is also reported in four parts of 3,000 cycles. A port whose share is measured must saturate: its master holds ARVALID, AWVALID or WVALID high in at least 98% of the cycles of the window, so that no share is set by the testbench running out of requests. The masters allow 16 bursts of each direction outstanding, more than the reorder buffer and the write buffer of a port can hold. Each master also counts the cycles in which it holds a queued AR or AW back because its own outstanding limit is reached, and in at most 2% of the cycles of the window (of each quarter, for the tests reported in quarters) may a measured port be held so. Both fractions are printed for every measured port. In qos_share_read, qos_share_write, qos_share_mix, qos_turnaround, qos_idle_return, qos_runtime_change and both phases of qos_row_alternate on seed 1 (``make test-top``), no measured port was held at its master's limit in any window or quarter. In qos_turnaround port 0 holds ARVALID in every cycle and waits for ARREADY in 95% of them, so its rate is set by the controller and not by the master. The fraction of cycles in which a port takes an R beat (r_busy) and in which its ARVALID waits for ARREADY (ar_wait) are reported as well. An ar_wait near 1 means that the port's reads are held by its own reorder buffer.

An idle port that wrongly earned tokens would reach the upper level bound of 32767 within 32767 / (w C) cycles, about 18,000 cycles for weight 1 at two bursts per cycle. qos_idle_return therefore idles port 3 for 40,000 cycles, which shows the largest hoard that the levels can hold. qos_idle_level reads the level itself, which no register shows, so any earning of the idle port fails it in the cycle it happens and a shorter idle stretch suffices. The 16 cycles before the level is taken let the port's last retirement and charges reach the level, which follows a report by four cycles. A later RFM billed to port 3 can only lower the level.

Interface specification, Quality of service, does not say how bandwidth that the DRAM loses to a hammering port's RFMs is shared among the other ports. qos_hammer_isolation therefore judges each other port against the bursts it received in an 8,000-cycle window of the same run, before the hammering began, in which port 3 streamed at the same weight. The hammering window is also 8,000 cycles, after 3,000 cycles of warm-up.

The billing model of qos_hammer_isolation, qos_hammer_progress, rh_billing_bystander and rh_billing_split follows the DFI and the RFM billing rule of Interface specification, Refresh. It keeps the RAA count and the row trackers of every bank exactly, and for every bank and port a lower and an upper bound of the billing count. An ACT raises both bounds of a port when its row holds lines of that port only, and the upper bound of each port with lines in the row otherwise. A saturating count halves the bank's bounds, every refresh covering a bank lowers each port's bounds by its refresh allowance (taking both the old and the new allowance for 128 cycles after a change of a weight or of RH_RAA_DEC), and every RFM halves the bounds of the banks it covers after it is billed. At each RFM the triggering banks are the covered banks with an RAA or tracker need three cycles before it, and the model forms a bound on each port's part of the billed time from the bounds on the summed counts, exact when every count is known, with the tie pointer of the largest requester. The register totals must lie within the sums of these bounds, with an RFM within 64 cycles of a register read counted on either side of it, and the four RFM_BILL registers must grow by the billed time of every RFM that bills a port. The model assumes that the patrol scrub is off and that QOS_RAS.SCRUB_WEIGHT keeps its reset value.

The reference of qos_hammer_progress follows the hammer bucket of Interface specification, Hammer throttling, from the DFI. It starts full at HAMMER_BUDGET once the settings are written, takes ACT_COST for every ACT to a row of port 3, takes the billed RFM time for every RFM that the billing model gives to port 3, gains HAMMER_REFILL every 64 cycles and is clamped to plus and minus HAMMER_BUDGET. An RFM that the model cannot decide is taken from the lower bound only. The refill phase and the few cycles from a service report to its DFI command are not modelled, so a QOS_STATUS read is judged only when the bound has held for the 32 cycles before the read, with a margin of one refill. Port 3 must be throttled while the upper bound is at or below -4, and it must be released while the lower bound is at or above a quarter of the budget plus one refill and two ACT costs (44). At the reset ACT_COST of 2 the hammer's ACTs, about 1.6 per 64 cycles on seed 1, cost less than a refill that a throttled port still outruns, so ACT_COST is raised to 4 and the throttle does not depend on the RFM bills alone. A throttle that never releases, or that releases late, therefore fails once port 3 stops, because the bucket then only refills. The wrong reads of each side are reported in one failure line, which gives the cycle of the first wrong read and how many of the reads judged on that side were wrong, and the side whose first wrong read came earlier is the test's failure.

While the upper bound stays at or below -4, port 3 is throttled throughout, so in every such stretch of at least two intervals its bursts on the DFI must not exceed twice the admissions it may have, one per THROTTLE_INTERVAL plus one, plus 8 entries that can be queued at the stretch's start (four reads and a probe write and read). The factor of two allows for the old-data read of a partial probe write. The specification gives a throttled port a bound on admission, not on service, so the probes are judged at B and port 3's own read latency is not judged.

A weight write keeps a negative share level (Interface specification, Quality of service, Run-time changes), and an idle source earns nothing, so a port in debt stays out of profile for as long as it idles after the write. qos_weight_write_debt reads the IN_PROFILE bit of port 3 to see this, because no register shows the level. A positive level set to zero by the write stays in profile, so the dropped credit is not seen at the top level.

While a port idles, the other ports share what the DRAM delivers by weight, but a port cannot take more than one line per cycle through its AXI port. The expected shares of qos_idle_return are therefore weighted max-min shares of the delivered rate R, the bursts of ports 0 to 2 on the DFI per cycle of the window. Each port is given R times its weight over the weights of the ports not yet capped. A port whose part is above one line per cycle is capped at one, and the rest of R is shared again among the others. The expected share of a port is its part over R. With R of about 1.9, port 0 is capped at one line per cycle and ports 1 and 2 share the rest 2:1.

In qos_turnaround the cost of a forced turnaround is billed to the share bucket of port 3, but no register shows a share level or the turnaround cycles billed, so the billing itself is not checked at the top level.

The bound of qos_reserves follows from Interface specification, Quality of service. A probe port holds none of its reserved entries, and the flooding port can take no reserved entry of another source, so the queue of a probe request is never at its depth and the probe is eligible in every cycle. The flood can hold a higher tier, but a probe that waits SCHED1.ESC_AGE cycles is escalated into the top tier, where the requesters take turns and an eligible one is admitted within ten cycles. B is sent once the line is queued, so under the flood a probe write's time from AWVALID to B may exceed the largest time measured with the controller idle (eight writes per probe port) by at most ESC_AGE + 10 cycles, 266 cycles more at the reset ESC_AGE. The specification bounds admission but not the order in which the scheduler serves urgent entries, so a probe read's time to its first R beat is reported and not judged. A port holds at most 64 read entries per subchannel, the size of its reorder buffer, so the flood fills the write queue up to what the reserves of the other sources leave, but it cannot fill the read queue.

The escalation bound of the row conflict tests follows from Interface specification, Quality of service, where age-based escalation bounds the time that any request waits and the scheduler serves urgent entries ahead of class and row hits. The specification gives no order among urgent entries, so the bound lets an urgent request wait for one service of every other line that can be in flight to its bank. A request is inserted within the four front-end cycles of the design description's budget and is urgent SCHED1.ESC_AGE cycles later. One service is the close of the open row (tRC after its ACT for a read, or CWL + 8 + tWR and then tRP for a write), tRCD to the CAS and three cycles for the fixed slots, all rounded up to whole cycles. One refresh with the close of a row (tRFC1 and tRAS) is added, and the return of the data (CL, PHY_RDLAT and the burst, four cycles to R and one spare). For a pair of reads after power-up with the timing of sched_row_conflict and the reset ESC_AGE of 256, the bound is 332 cycles.

rh_min_levels applies the escalation bound from each read's ARVALID with every read of its round counted as waiting on one bank. The ACT of each service makes the rank need a blocking RFM before the next ACT, so each service adds the RFM term of the refresh service condition of Registers (tRFMab + 2 nCK, rounded up to whole cycles), and one more RFM is counted for a request without a block that issues as the round begins. With tRFMab of 160 nCK and the reset ESC_AGE the bound is 1,536 cycles for the first round of 32 reads and 2,752 cycles for the second of 64. rh_min_levels_drain counts the 64 writes that the write queue holds and the read itself as waiting on the read's bank, each served as a write with its RFM (tRFMab of 64 nCK, 9 cycles), which gives 3,132 cycles. A read that is not answered within the bound is noted as a failure of its setting and round, with the reads answered and the ACT, RD and RFM commands of the round. The next setting then starts after a reset, and the test fails at its end.

rh_min_levels_short_batch counts the 64 writes of the queue and the eight reads of its round as waiting on the read's bank, each served as a write with its RFM, as rh_min_levels_drain does. Both ranks are refreshed, so in place of one refresh it counts one of each rank for every tREFI1 that the wait can span, six in all. With ESC_AGE 32 the bound is 3,797 cycles. A round with a read past the bound is noted as a failure with the openings of its rows, the flood stops, and every read must then be answered before the test ends.

sched_escalated_miss_wait applies the escalation bound from the miss's ARVALID with one line ahead of it, the opener's, and adds ten cycles for the turn of an escalated request at admission, because the miss waits there for ESC_AGE before it enters. The refresh term is counted once for each REFab, RFMab, PREab, or REFsb or RFMsb of the bank's index, seen on rank 0 during the wait, and left out otherwise. While the decoder holds a backlog a correction place frees once per decode, so both bounds add one decode of 18 cycles and the cycle in which the line leaves (Interface specification, Correction rate). With the performance set, ESC_AGE of 3000 and the correction term, the escalation bound is 3101 cycles without a refresh. Interface specification, Scheduling, lets an escalated request close a held row only once the row has served a CAS or its hold has ended, 192 cycles after its ACT at the latest. The hold bound therefore takes the later of the escalation point (ARVALID plus ESC_AGE plus 14 cycles) and the opener's ACT plus 192 cycles, and adds tRP, tRCD, three cycles of slots, the return, the correction term and the same refresh term. The escalation bound counts only tRC for the close of the opener's row, so a trial in which the opener's row was opened before the miss's ACT and had no RD by the escalation point is judged by the hold bound alone. The reads that each stream port keeps outstanding (64), the opener's lead before the miss escalates (40 cycles), ESC_AGE, the stream banks, the flipped symbols and the read reserve of port 2 and the RAS manager (31) can be changed with ``+miss_flood_out=<n>``, ``+miss_lead=<n>``, ``+miss_esc_age=<n>``, ``+miss_stream=<0|1|2>``, ``+miss_flip=<0|1>`` and ``+miss_reserve=<n>``.

qos_runtime_change waits longer than the settling time that the specification gives (Interface specification, Quality of service, Run-time changes), by a bound that does not rely on the levels being cleared at a weight change. The swap keeps W at 8, so a stored level keeps its scale. Right after the change, ports 0 and 3 still receive their old rates, so the level of port 0 falls and that of port 3 rises by 3R per cycle, where R is the service cost per cycle, which is at least the number of bursts per cycle measured over 6,000 cycles before the change. A level lies between -32768 and 32767, so after 32768 / (3R) cycles both levels have crossed every value at which the old order held. The test waits that time, rounded up to whole thousands (6,000 cycles at the 1.97 bursts per cycle measured with seed 1) and reported in four parts, then judges the new shares over 12,000 cycles.

Read latency runs from the first cycle in which the master holds ARVALID to the first R beat, so a wait at AR counts. The latency from the AR handshake is reported beside it. In qos_hi_latency the idle median comes from 300 reads and the 99th percentile under load from 800 reads, after 2,000 cycles of warm-up, and ports 1 to 3 must saturate while the loaded reads are sampled. The idle reads are the same random single-line reads as the loaded ones, with ports 1 to 3 presenting no request. The REFab figures come from 200 and 400 reads, and a last line prints the REFsb 99th percentile, judged, beside the REFab one, reported.

.. code-block:: text

   METRIC share_<test> p<port> <measured share> share <configured share> bursts <count> axi <share at the port> offered <fraction> r_busy <fraction> ar_wait <fraction>
   METRIC hammer_isolation p<port> kept <ratio> bursts <count> reference <count> target 0.90
   METRIC lat_hi_refsb p99 <cycles> idle <cycles> ratio <ratio> target 3.00

ECC, RAS and power tests
------------------------

The ECC and RAS tests live in ``tb_tests_ras.svh`` and the power tests in ``tb_tests_pwr.svh``. Faults are placed with the device model's ``inject_flip``, ``inject_stuck`` and ``fail_device``. ``fail_device_mid_burst`` makes a device return random nibbles from the fifth phase of the next read burst of its rank that the model has yet to return, so the first bad beat falls in the middle of a burst. Unless a test says otherwise, they use the default configuration above.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ecc_device_fail_midburst
     - Reads and full-line writes (one in five) from four ports over 3000 lines of both subchannels and ranks. One device of a random subchannel and rank fails mid-burst, and software marks it 3000 cycles later. Every read before, during and after the switch must return the data written, checked by the scoreboard. Utilization is measured over 6000 cycles before the failure, 3000 cycles after it without a mark, and 6000 cycles with the mark. With the mark it must stay above half of the healthy figure on both subchannels.
   * - ecc_device_fail_automark
     - as ecc_device_fail_midburst, with AUTO_MARK set, MARK_THRESHOLD 16 and MARK_ROWS 2. The failed device must be marked within 40,000 cycles, with interrupt cause 2 and ``irq``.
   * - ecc_erasure_plus4
     - One device of a rank is marked. Lines with all eight symbols of the marked device in error and zero to five further symbol errors, spread over the other devices or in one of them, six lines per count. Up to four further errors return OKAY and the data. Five give SLVERR with RUSER, interrupt cause 1 and an uncorrectable entry in ERR_LAST_INFO. The other rank, unmarked, still corrects a whole bad device.
   * - ecc_two_device_rate
     - 1600 lines, outside the reference model, each with every symbol of two random devices in error and no mark. Reads are counted as detected (SLVERR), intact (OKAY, data equal) and miscorrected (OKAY, data wrong). The lines are kept out of the reference model, so that a miscorrection is counted instead of stopping the test, and every SLVERR beat on the ports must carry RUSER. None may be intact, and the miscorrected fraction must not exceed the bound below.
   * - ras_stuck_cell_no_mark
     - AUTO_MARK with MARK_THRESHOLD 8 and MARK_ROWS 2, write-back off. One stuck bit in one line is read 2000 times. No MARK register becomes valid, cause 2 stays clear, and DEV_CNT of the device reaches at least 2000. Then a second device of the rank fails, 256 lines over 32 rows are read, and that device must be marked. Every line, the stuck one included, reads back correctly afterwards.
   * - ras_patrol_scrub
     - One rank of 8 Gb devices, the smallest configuration. A one-bit error is placed in every line of rows 0 and 1 of every bank. With no host traffic and SCRUB_INTERVAL 32, the number of distinct lines read on each subchannel in 8000 cycles must be 250 within 10%, because each scrub read covers the same line on both subchannels, no R beat may appear on any port, every line with an error that was read must be written and stored clean or counted in WB_DROPPED, no clean line may be written, and at least one seeded line must be read. Each such line costs the decoder two lines (36 cycles without a mark) against a scrub read every 32 cycles, so the write-backs finish after a growing backlog. After SCRUB_EN is cleared the test waits until every seeded line that was read is written or counted, for at most 36 cycles for each seeded line read on the busier subchannel (plus four), twice ESC_AGE and 600 cycles, and compares then. SCRUB_STATUS.SWEEPS must read 0. Then host traffic runs beside the scrub for 6000 cycles.
   * - ras_writeback_poison
     - With WRITEBACK_EN clear a corrected read leaves the device untouched. With it set the line is rewritten clean, also for eight lines with one to four bad symbols over both subchannels and ranks. An uncorrectable line answers SLVERR with RUSER across two partial writes and four reads after each, until a full-line write repairs it.
   * - ras_dead_plus_stuck
     - AUTO_MARK with MARK_THRESHOLD 16 and MARK_ROWS 2, write-back on. One device of a random subchannel and rank fails, and 256 lines over 32 rows of that rank are read until the device is marked, with cause 2. A stuck bit of a second device of the rank is then placed in 32 of those lines over eight rows, each of them is read four times and every line once more. The second device must reach the marking condition (cause 3) with DEV_CNT of at least 32, the mark must stay on the dead device, no other rank may be marked, and every read must return the data written.
   * - ras_poison_writeback
     - WRITEBACK_EN set. A line with one bad symbol is read, and once its RD has been issued ten more symbols fail, so the write-back's own read finds the line uncorrectable. The demand read must answer OKAY, a WR to the line must follow within 5000 cycles with WB_DROPPED at zero, and a later read must answer SLVERR with RUSER, raise cause 7 and not cause 1, and log a poisoned line in ERR_LAST_INFO.
   * - ras_scrub_load
     - SCRUB_INTERVAL 64 beside saturating reads of four ports over 2048 lines outside row 0 of rank 0. The distinct lines of row 0 read in 12,000 cycles, which are the scrub reads, must be 187 within 10% on each subchannel. Then each of the 2048 lines gets one bad symbol and is read once, eight requests queued per port, with write-back on. Only those lines may be written, each line written must be stored clean, and 3000 cycles after the last read the lines neither written back nor counted may not exceed WB_DROPPED. The specification does not promise that a flood drops requests, but without a drop the count is not exercised, so WB_DROPPED must be above zero, with cause 4, or the test fails as not having reached its case.
   * - pwr_sr_writes_pending
     - 64 full-line writes over both subchannels and ranks. SR_REQ is set once half of them are answered, and the test requires that some answered writes have not yet been issued. STATUS.SR_ACTIVE must rise within 20,000 cycles with PWR_STATUS 0xAA, cause 8 and ``irq``, and every write answered before its rank's SRE must be in the device. After 2000 cycles in self-refresh SR_REQ is cleared, SR_ACTIVE must fall within 5000 cycles with cause 9, every rank must have had SRX, and every line reads back.
   * - pwr_sr_idle
     - SR_IDLE of 1500 cycles. Five reads of closed banks of subchannel 0 rank 0, 300 cycles apart, give the idle latency and must not let that rank enter self-refresh. After 2500 idle cycles every rank must be in self-refresh, entered no sooner than SR_IDLE after its last CAS, with cause 8. A read to one rank then wakes only that rank, with cause 9, and its latency is bounded as below.
   * - pwr_pd_bursty
     - PD_IDLE of 40 cycles. Ten bursts of 200 to 600 cycles of traffic, each followed by an idle gap of 200 to 700 cycles, and two of 1800 cycles so that refresh falls due in a gap. Every rank must get a PDE in each gap, no sooner than PD_IDLE after its last CAS, and PWR_STATUS must report power-down for every rank at least once.
   * - pwr_zq_interval
     - ZQ_INTERVAL of 3000 cycles with traffic on both ranks for 13,500 cycles. Consecutive ZQCAL starts to a rank must be 2999 to 3300 cycles apart, each start is followed by one latch before the next start, and every rank gets at least four periodic starts.
   * - pwr_reset_in_states
     - Reset while subchannel 0 rank 0 is in power-down, while every rank is in self-refresh, and two cycles after SR_REQ with 32 writes still draining. Each time a full-line write is offered in the first cycle after reset, and it must complete and read back after power-up. CTRL must read START only afterwards.
   * - pwr_restart_in_states
     - PD_IDLE of 300 cycles and PULLIN_MAX 0, so that no refresh is pulled in on idle rank 0. Writes and reads of 24 lines of rank 0 on both subchannels run until rank 1 of both subchannels is powered down and a bank is open both in the timing engines and in the device models, within 20,000 cycles. CTRL.START is then cleared, ``dfi_reset_n`` must be low on both subchannels within eight cycles of the write, and four cycles later every bank table must be closed, no rank powered down or in self-refresh in either timing engine, and PWR_STATUS 0. START is set again, power-up must finish, and the 24 lines are written and read back. The same stop follows with every rank in self-refresh after SR_REQ, with a write offered while START is clear that must complete and read back after the next power-up.
   * - pwr_sr_postponed
     - tREFI1 of 3128 nCK (the shortest that the refresh service condition accepts with the performance set), POSTPONE_MAX 8 and PULLIN_MAX 1. Saturating traffic over both subchannels and ranks runs until the device model shows a credit of at least 3 on subchannel 0 rank 0, and SR_REQ is then set. Every rank must reach self-refresh within 30,000 cycles, and at least one must enter with a credit of 1 or more, or the test fails as not having reached its case. Traffic restarts 1000 cycles later, SR_REQ is cleared 200 cycles after that, so every rank leaves with queued work, and traffic runs for POSTPONE_MAX + 2 intervals. The device model flags the carried refreshes if they are not sent within the postponement limit.
   * - pwr_mr_under_traffic
     - Saturating traffic on subchannel 0 rank 0 and both ranks of subchannel 1. The power-up MR table is read back from subchannel 0 rank 1, then 24 mailbox commands (one MRW to two MRR) go to mode registers 32 to 39 of that rank, whose values in the device models differ by subchannel and rank. Each command must raise cause 6 with MR_STATUS.BUSY clear, each MRW must set the device model's register, and each MRR must return its value in MR_STATUS.DATA. Every MRW and MRR on the DFI must go to subchannel 0 rank 1, and none may raise an ECC event (causes 0 and 1, ERR_FIRST_INFO). Traffic keeps flowing: over the command sequence, subchannel 0 rank 0 keeps at least half of its CAS rate and subchannel 1 at least 0.8 of its utilization, each against 3000 cycles before the commands. The device model checks tMRD, tMRR and the read-data phases of the MRR bursts.
   * - pwr_sre_credit_limit
     - Short refresh timing with tREFI1 of 2003 nCK, POSTPONE_MAX 1 and PULLIN_MAX 0, so that every interval boundary raises each credit to POSTPONE_MAX. The latencies from the APB write of SR_REQ to the SRE and from its clearing to the SRX are measured once in the middle of an interval. SR_REQ is then written 25 times, aimed so that the SRE of subchannel 0 rank 0 falls from 12 cycles before to 12 cycles after the cycle of a boundary, and cleared so that the SRX falls 10 to 30 cycles before the next boundary, where a credit carried at the limit has no time to be refreshed. Every rank of both subchannels must enter with a credit below POSTPONE_MAX, the device model's credits must equal the refresh unit's before each entry, in self-refresh and after each exit, and the device model must flag nothing.
   * - pwr_sre_slot_edges
     - As pwr_sre_credit_limit with POSTPONE_MAX 2, so that entry is not held back. Sixteen entries are aimed at the cycle of a boundary and eight at the cycles next to it, three intervals apart, so that the boundary falls in each slot of the SRE cycle. The SRX is aimed at the cycle of the next boundary. The credits are compared as in pwr_sre_credit_limit, and an SRE must have been placed in the cycle of a boundary in each slot from 1 to 7.
   * - pwr_hold_close_open, pwr_hold_close_closed, pwr_hold_close_adaptive
     - One page policy each. Single reads to 32 banks of each subchannel are sent just after an interval boundary, when the pull-in refreshes are done, and HOLD is set 100 cycles after the last answer. Every bank open at HOLD must be precharged within the bound of Registers (CTRL.HOLD), counted from the later of the HOLD write and the bank's earliest legal PRE, and STATUS.QUIESCENT must read 1 within 200 cycles after the last close. Under the open policy some bank must be open at HOLD. Then three times, random traffic from four ports (30% writes) runs for 1500 cycles and HOLD is set with requests queued. Every close after HOLD must meet the bound, counted also from the last cycle with a request for the bank in the queue, until every bank is closed. HOLD is then cleared and the waiting requests complete.
   * - stop_under_traffic
     - CTRL writes that clear START, with the rule of Registers (CTRL). A clear before START is accepted. Under random traffic, six writes at random times with START clear and HOLD, SR_REQ or neither set must answer PSLVERR and leave CTRL at 0x1, and so must two such writes once the traffic has stopped and HOLD was set while a write waits at admission. After HOLD, STATUS.QUIESCENT and a clear, which must be accepted with ``dfi_reset_n`` low within eight cycles, eight writes are offered while stopped, START is set with HOLD, HOLD is cleared after power-up, the writes are read back and random traffic continues. Then START is cleared during power-up with twelve writes queued or waiting, power-up reruns, and every line is read back. Every response is checked by the scoreboard.
   * - pwr_srx_refresh_due
     - tREFI1 2400 nCK, tREFI2 3776 nCK, tRFC1 160, tXS 200, POSTPONE_MAX 2 and PULLIN_MAX 1, SR_IDLE of 150 cycles, traffic to one rank at a time. The idle rank enters self-refresh and is woken by traffic once the busy rank owes a refresh, six times with the ranks taking turns, in the 1x REFab and the 2x REFsb modes. The device model's refresh-postponement check must stay silent, and the busy rank must owe a refresh at the SRX in at least half of the exits. In a copy, the device model's refresh-postponement check fails when the controller is programmed with POSTPONE_MAX 3 and the model keeps 2 and the exit count fails when an exit is counted only at a credit of 3.
   * - qos_escalated_write
     - Four ports write 1 KB bursts over their own regions with weights 4, 2, 1 and 0, port 3 with no write reserve, ESC_AGE 128 and at most 12 writes outstanding per port, so the write queues never fill. Over 20,000 cycles the wait of port 3's write requester at the admission of each subchannel, counted as the specification counts it, must stay within ESC_AGE + 10 cycles. Port 3 must be out of profile in at least half of 40 samples of QOS_STATUS.IN_PROFILE, and some of its writes must be admitted only after escalating, or the test fails as not having reached its case.

Tests that drive saturating random rows (ecc_device_fail_midburst, ecc_device_fail_automark, ras_patrol_scrub, pwr_pd_bursty, pwr_zq_interval) program RAAIMT 80 and RAAMMT 480, the largest values JEDEC allows, so that their results do not depend on RFM. The device model checks RAA against those values as usual. The self-refresh tests turn the DFI monitor's refresh-credit check off, because it counts time in self-refresh as owed refresh. The device model's own refresh check, which follows the self-refresh rule above, stays on.

The bounds used by these tests follow from the code, not from the design:

* With eight erasures the code keeps eight check symbols, so up to four further errors (2e ≤ 8) are corrected. Five further errors are beyond that radius, and a bounded-distance decoder answers uncorrectable unless the word happens to lie within four symbols of another codeword. For random errors that chance is about C(72,4)·255^4/256^8, or 2.4e-4 per line.
* Without a mark a bounded-distance decoder of eight symbols miscorrects only when the received word falls within eight symbols of another codeword. Those words make up sum(i = 0 to 8) C(80,i)·255^i/256^16 of all words, 1.5e-9. Sixteen symbol errors leave the syndrome close to uniform, so this is the bound on the miscorrected fraction, and in 1600 lines no miscorrection at all is allowed.
* The first read after self-refresh exit may take tXS plus tRFC1, each rounded up to cycles, plus the median idle latency of a closed-bank read measured in the same test, plus 24 cycles for the exit decision and command placement. With the performance set that is 240 cycles plus the idle latency.
* A periodic ZQCAL start may come up to 300 cycles late, which covers a REFab in progress (tRFC1 is 107 cycles) and the closing of open banks after their last access.
* A corrected line's write-back is a write queue entry, which becomes urgent at ESC_AGE (256 cycles by default) and is then served ahead of class and row hits. Scrub and flood tests therefore allow at least twice that, plus the read that found the error, before they call a write-back missing.

:doc:`interface` gives no figure for the traffic that mailbox commands may take from other ranks, so the margins of pwr_mr_under_traffic (half the CAS rate, 0.8 of the utilization) only show that traffic is not stalled.

Some properties are not checked. Completion of a patrol-scrub sweep (SCRUB_STATUS.SWEEPS advancing) needs 2^28 scrub reads in the smallest configuration, which is far beyond the time of a test, so only its value before a sweep can finish is checked. A scrub read covers the same line on both subchannels, as :doc:`interface` (RAS) states, so ras_patrol_scrub counts the lines of each subchannel against the rate. The self-refresh tests expect every configured rank of both subchannels in self-refresh after CTRL.SR_REQ and poll PWR_STATUS for it, because STATUS.SR_ACTIVE reports any rank.

Command placement tests
-----------------------

These tests live in ``tb_tests_loop.svh``. They drive the AXI ports so that commands which depend on each other through a timing rule fall in neighbouring cycles, and they leave the judgement to the device model, which checks every rule in nCK whatever slots carry the commands. Each test also traces the DFI commands and counts the command pairs it was written to produce. A run with fewer than the stated number fails as not having reached its case.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ccd_l_bank_pair
     - four ports read, and in the second half of the run also write one line in five, 48 lines in two banks of one bank group of rank 0 on each subchannel, all row hits, so a CAS to one bank is followed at once by a row hit to the other. Runs with the performance set (tCCD_L 15 nCK) and with tCCD_L of 9 and 17 nCK (tCCD_L_WR 17 and 25), just above a whole cycle. Each run must show at least 20 RD pairs to the two banks at most tCCD_L + 8 nCK apart.
   * - wtr_dependency_write
     - ports 1 to 3 stream row-hit reads over all bank groups of rank 0 while port 0 writes a partial line in bank 1 of one of the groups and reads it as soon as the B arrives, 40 times. The write queue stays below its watermark and reads are pending, so the write is served outside a drain and the read batch resumes at once. Runs with the performance set and with the turnaround stress set (tWTR_S 32, tWTR_L 64). Each run must show at least 20 WRs followed by a RD of the same rank within CWL + 8 + tWTR_L + 64 nCK. Three more runs read only the three other banks of the written bank group, so the next RD of the group waits for tWTR_L alone. With tWTR_L 34, CWL + 8 + tWTR_L is 88 nCK, and at least five RDs must lie exactly 88 nCK after the last WR of their group. About one write in ten is followed by a RD at that boundary, so the two runs at tWTR_L 34 take 120 writes instead of 40. The same run is repeated with the device model told tWTR_L 35, and the model must flag tWTR_L once for every RD within 89 nCK of its group's WR and for nothing else. With tWTR_L 35 at least five RDs must lie at 96 nCK, the next whole cycle.
   * - b2b_streams_ccd_l8, b2b_streams_ccd_equal
     - 32 lines of one row in each of four banks per subchannel, two of them in one bank group, so every access after the first ACT is a row hit. Four ports read all four banks for 2,000 cycles, then also write one line in five for 2,000 cycles, then read only the two banks of the one bank group for 2,000 cycles. The scheduler rotates over the bank groups that have work, so RD pairs of one bank group at tCCD_L come mostly from the last part. tREFI1 1600 and tREFI2 3776 nCK (the shortest tREFI2 that the refresh service condition accepts) with POSTPONE_MAX 1, so each refresh turns urgent at its boundary inside the streams, in the 1x REFab mode and in the 2x REFsb mode. b2b_streams_ccd_l8 runs with tCCD_S and tCCD_L of 8 nCK and b2b_streams_ccd_equal with both at 12. The scoreboard checks every read and the device model every command. Each run must show at least 200 RDs that follow a RD to the same bank group within tCCD_L rounded up to whole cycles, and at least eight refreshes covering a bank that took a CAS in the 128 nCK before them. In a copy, the RD-pair count of b2b_streams_ccd_equal fails when the controller is programmed with tCCD_L of 17 nCK while the pairs are counted within 16 nCK and its refresh count fails when tREFI1 and tREFI2 are longer than the run.
   * - refresh_urgent_act
     - POSTPONE_MAX 1 and PULLIN_MAX 1, so a refresh turns urgent at each interval boundary, under random reads of four ports over 1024 rows of both ranks. Runs of 4,000 cycles with the short refresh set at tREFI1 1064 nCK (tRFC1 160) and with the tRC of two cycles at tREFI1 896 nCK, each the shortest that the refresh service condition accepts, and a run of 6,000 cycles with the performance set. Each run must show at least four REFabs that follow an ACT to their rank by at most tRC + 64 nCK.
   * - ref_owed_at_idle
     - tREFI1 4000 nCK, POSTPONE_MAX 6, PULLIN_MAX 0, the closed page policy, and RAAIMT, RAAMMT and the RH_ROW levels at zero, so no RFM competes with the refresh. Four ports stream reads and writes (one in five) to rank 0 of both subchannels across one, two and then three interval boundaries, so its refresh is postponed, and stop 62 to 187 cycles after the last of them, with every bank closing by auto-precharge. Every REFab to rank 0 after the last bank command of a stop with a refresh owed must come with the credit below POSTPONE_MAX and at most 8 cycles after the first cycle that starts at or after both the CK from which it is owed and the CK at which the rank is ready by the DFI trace. It is owed from the last bank command, or from the previous REFab while that leaves a credit of 1 or more, and otherwise from the interval boundary that raises the credit to 1. The rank is ready when every bank is precharged for tRP, with the internal precharge of an RDA or WRA counted at its earliest legal PRE, and tRFC1 and tRFMab of its previous REFab and RFMab have passed. The 8 cycles are the allowance K of the REFab modes in Interface specification, Self-refresh exit, which covers the pipeline from the refresh unit to the DFI, and they are far below the pull-in wait of 107 cycles and the interval of 500 cycles. Each stop must be followed by at least as many REFabs as the credit at its last bank command, counted from the device model's interval boundaries and the traced REFabs, and at least three of the six stops must end with a refresh owed.
   * - maintenance_pairs
     - traffic to both ranks, to rank 1 alone, mailbox commands to all four subchannel and rank combinations beside traffic to both, one MRW and one MRR of the same register to each combination while only the other rank carries traffic, traffic to rank 0 alone, and CTRL.SR_REQ set for 500 cycles under traffic, with tREFI1 3072 and tREFI2 3776 nCK (tXS 192), tZQCAL 512 nCK, ZQ_INTERVAL 500, PD_IDLE 24, RAAIMT 8, RAAMMT 24 and RH_RAA_DEC 4. Runs in the 1x REFab mode and in the 2x REFsb mode. REFab or REFsb, RFMab or RFMsb, MRW, MRR, MPC, PDE and PDX must each be seen within 64 nCK of an ACT, RD, WR or PRE to the other rank, and PREab, SRE and SRX must be seen. The counts, and how many fell in the same DFI cycle as such a command, are reported.
   * - mrr_read_traffic
     - reads of four ports over both ranks of both subchannels, with 32 mailbox commands (one MRW to three MRRs) to all four subchannel and rank combinations. Every MRR must return the device model's register through MR_STATUS.DATA, every read is checked by the scoreboard, no ECC event may be raised, and at least eight MRRs must fall within 64 nCK of a RD.
   * - read_then_write_bank
     - port 0 reads 64 lines of one bank of subchannel 0 rank 0 and, once the last AR handshake is done, writes the same lines, with no other traffic. Runs on one row and on eight rows (each line in turn in the next row), each with full-line and with partial writes. The last B and the last R must arrive within 2,000 cycles of the last address handshake, as :doc:`interface` (Memory ordering) states.
   * - pde_after_read
     - PD_IDLE 1 and CL 120, so CL + 9 is more than three quiet cycles. Single reads 40 to 70 cycles apart over both subchannels and ranks, and eight mailbox MRRs, then the same reads with closed page policy. At least eight PDEs must directly follow a RD, four an MRR and eight a RDA.
   * - pde_after_write
     - PD_IDLE 1 and tWR 200. Single full-line writes 60 to 90 cycles apart, with open and with closed page policy. At least eight PDEs must directly follow a WR and eight a WRA.
   * - pde_after_mrw
     - PD_IDLE 1 and tMRD 200. Twelve mailbox MRWs over both subchannels and ranks, each checked in the device model. At least six PDEs must directly follow an MRW.
   * - pde_after_zq_latch
     - PD_IDLE 1, tZQLAT 200, tZQCAL 400 and ZQ_INTERVAL 150, idle apart from eight reads. At least eight PDEs must directly follow a ZQCAL latch.

A PDE directly follows a command when no other command to its rank lies between them. Every test resets the controller between its runs.

Timing-engine unit test
-----------------------

``tb_timing_engine`` drives ``qs_timing_engine`` alone, playing the second stage of the issue loop, and checks every output in every cycle against a reference model written from the Command slots, Timing rules, Refresh and Power-down sections of :doc:`interface`. The model (``tb_te_model`` in ``tb_te_ref.sv``) keeps the nCK of the first slot of every issued command per bank, bank group and rank, together with the bank state and the power state of each rank. It decides each verdict from the rule lengths in nCK. A command of kind B in cycle T is legal when 8T plus its slot is at least the nCK of every earlier command it depends on plus the length of the rule between them. The precharge point of RDA and WRA is the earliest nCK at which a PRE to the bank would be legal, and tRP runs from there.

Each cycle the testbench reads the registered outputs and compares them with the model:

.. list-table::
   :header-rows: 1

   * - Output
     - Expected value
   * - ``te_il_{act,rd,wr,pre}_legal``
     - the model's verdict for the coming cycle, in both directions
   * - ``te_sch_{act,rd,wr,pre}_rdy``
     - the verdict for the cycle after, with nothing issued in the coming cycle
   * - ``te_il_maint_legal``
     - the verdict of every maintenance kind of each rank, and of REFsb and RFMsb per bank index (an RFMsb holds every rank-wide command of its rank for tRFMsb, as Timing rules states)
   * - ``te_cq_bank_open``, ``te_cq_open_row``
     - the model's bank table, and the row of every open bank
   * - ``te_all_idle``
     - every bank closed and no rule of the history still running for any kind at its own slot

The driver then issues a random subset of the commands that both the model and the engine allow, within the pairs that the Command slots table lets share a cycle. It prefers commands that became legal in this very cycle, so that the next rule is measured from a command placed on the boundary of the previous one. Maintenance commands are chosen one at a time, as the maintenance choice would: REFab, REFsb, RFMab, RFMsb, PREab, MRW, MRR, MPC ZQCAL start and latch (at least tZQCAL apart), PDE, PDX, SRE and SRX, with a REFab after every SRX. A command that needs closed banks stops the ACTs to those banks and closes them with PRE, auto-precharge or PREab first.

Each seed runs the timing sets below for 3000 cycles each. Between two sets the engine is either reset or brought to quiescence (every bank closed, every rank awake and 4800 nCK with no command) before the timing registers change. One set of every seed, and other sets at random, take a reset of one to four cycles in mid-traffic. In the cycle in which ``rst_n`` rises a set bit must be legal in the model, and every check is exact from the next cycle, in which commands are issued again.

.. list-table::
   :header-rows: 1

   * - Set
     - Values
   * - perf_1x
     - the reset values of the timing registers, REF_MODE 0
   * - edge_minus, edge_zero, edge_plus
     - every value chosen so that its rule, less the slot distance of its commands, is 8k − 1, 8k or 8k + 1 nCK, with tRC above tRAS + tRP and a random REF_MODE
   * - low
     - values at or below the slot distance of their commands (tRP of 0 or 1, tRTP up to 5, tMRD, tXP and tZQLAT up to 4), one or two ranks
   * - long_2x
     - tRFC1 4095, tRFC2 3001, tRFMab and tXS 4095, tRFCsb and tRFMsb 2047, REF_MODE 1
   * - perf_sb
     - the reset values, REF_MODE 2
   * - random_a, random_b
     - random values with every _L value at least its _S value and tREFSBRD at most tRFCsb

After the last set, a stop is checked twice, once with a bank open and a rank powered down and once with a bank open and a rank in self-refresh, each found in random traffic within 40,000 cycles. ``cfg.start`` is held low for five cycles with no picks, after which the bank table must be closed and no rank powered down or in self-refresh, and the MRW of both ranks must become legal within 2000 cycles of ``cfg.start`` rising. The reference model does not follow a stop, so a reset follows each one.

Every set keeps tRFC1 and tRFC2 apart, so a REFab timed with the value of the wrong mode is seen. A seed fails on any mismatch, on a kind of command that it never issued, or when a set does not quiesce within 20,000 cycles, and a watchdog ends it after 200,000 cycles. A mismatch is printed with its seed, set, cycle, bank or rank, kind, expected and seen values, and the rule that binds in the model. ``dv/unit/timing_engine/seeds`` lists the seeds that ``make test-unit`` runs.

The run takes these options besides ``+seed``:

.. list-table::
   :header-rows: 1

   * - Option
     - Effect
   * - ``+trace``
     - prints every issued command with its cycle
   * - ``+dump_from=<cycle>``, ``+dump_to=<cycle>``
     - prints every mismatch in the window, not only the first three of each kind
   * - ``+mpc_gates_zqcal``
     - clears the MPC bit of a rank from its ZQCAL start until tZQCAL has passed
   * - ``+lengthen_rule=<n>``
     - lengthens one rule of the model by 1 nCK, so a run that still passes shows that the seed never reached that rule's boundary

Scheduler unit test
-------------------

``tb_scheduler`` drives ``qs_scheduler`` and ``qs_issue_loop`` together. A model of the two command queues registers the entry summaries each cycle and applies every CAS that the loop issues, the testbench plays the refresh unit, the init unit and the ECC credit, and the device model checks every command on the slots. The cases cover row-hit streams, tCCD_L at odd cycle counts, refresh in a streak, write batching and its watermarks, the hit cap, the high-class cut of a drain, the adaptive page policy, the turnaround bill, the refresh hint and random traffic with a reset in mid-traffic.

Stage-one pick order
~~~~~~~~~~~~~~~~~~~~

The pick cases run first in every seed. They compare the CAS and ACT winners of all 16 bank groups (``sch_il_cas_win``, ``sch_il_act_win``) with an order model in the testbench, written from the stage-one rules of :doc:`design`. A leaf's key is its escalation, class HIGH, age tier and a rotation bit, in that order. The rotation bit is set when the leaf index is below the entry that last received a CAS in the group (for the CAS winner) or an ACT (for the ACT winner). The highest key wins, and a tie goes to the higher index. The model takes the last CAS and ACT entry of each group from ``il_sch_issue``.

Each case fills the read table anew while ``ip_run`` is low, so nothing issues and every winner is formed from a table that holds still. The queue frees an entry only after its CAS, and a held record can name its entry for three more cycles, so the entries of the previous case first clear ``cas_ok`` until no group shows a winner and are then freed for a cycle before the new ones are placed. Bank 0 of every group is open and RD-ready and banks 1 to 3 are closed and ACT-ready, so a hit to bank 0 is a CAS leaf, an entry of banks 1 to 3 is a miss leaf, and the bank conditions leave every leaf eligible. Eight cycles after the banks are ready and the drain flag is clear, both winners of every group are compared with the model in four consecutive cycles, one turn of the miss trees. A group without a leaf of a kind must show no winner of that kind. The pointers are placed first: one read per group at the chosen index is served with ``ip_run`` high, and the run stops unless the issue record then shows that entry as the group's last CAS and last ACT.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Cases
     - Leaves
   * - key pairs
     - every pair of the 32 key levels (16 of escalation, class and tier, times the rotation bit), equal levels included, which is 528 pairs for each tree in 33 cases of one pair per group. Group g holds entries 6g to 6g + 5 with its pointer at 6g + 3. The better leaf sits at the lower index wherever the rotation bits allow, and the other entries of the block hold leaves of a lower priority than both.
   * - rotation ties
     - pointers at 0, 3, 8, 16, 23, 30, 40, 44, 47, 52, 60, 70, 76, 84, 87 and 95, given to the groups in a seeded order. Two or three leaves of one priority at and beside each pointer (the same index sets on every seed), then 12 cases of two to four leaves from within two of the pointer, both ends of its segment of eight, the entries beside the segment and both ends of the table, mostly of one priority and otherwise one level apart.
   * - single leaf
     - entry 0 alone, then entry 95 alone, in the groups with the pointer at 0, at 95 and at 44
   * - all 96 leaves
     - all 96 entries in one of those three groups, with one priority and then with random priorities, and all 96 over random groups and both kinds

The last three rows run on two pointer placements, each with a new row open in bank 0.

A mismatch prints a line with the case, seed, cycle, group, winner kind, the expected entry and the entry seen (the first 30 lines). At the end of the pick cases the number of mismatches of each case is printed, and the seed fails on any mismatch, or when fewer than 4,000 checks expected a winner. The run prints the number of checks as ``METRIC pick_full``.

On seeds 1 to 3 of ``make test-unit UNITS=scheduler`` all 18,688 checks of each seed matched the model, of which about 6,700 expected a winner. Three one-line faults of the order rules were planted one at a time in copies of the tree, and each failed all three seeds:

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Fault
     - Mismatches per seed
     - Cases that caught it on seed 1
   * - a tie goes to the lowest index of the highest segment of eight (``qs_sch_prio_pick``)
     - 692 to 728
     - key pairs, rotation ties, rotation near the pointer, 96 leaves of one priority and of random priorities, for both trees
   * - the rotation bit inverted, so entries at and above the pointer go first (``qs_sch_group_pick``)
     - 1,104 to 1,220
     - every case except the single leaves, for both trees
   * - the rotation compare of the low three index bits made inclusive, so the pointer's own entry counts as below it (``qs_sch_group_pick``)
     - 940 to 992
     - key pairs, rotation ties, rotation near the pointer and 96 leaves of one priority, for both trees

The cases cover the read table in a read batch. The write table in a drain, the crossing view and the held and replaced records of :doc:`design` are not covered, and :doc:`design` does not say whether the rotation pointer of a drain holds the write-table index or the entry index (write entries follow the 96 reads).

Row hold and hit cap
~~~~~~~~~~~~~~~~~~~~

A slot monitor keeps, for every bank, whether its row has served an RD or WR since its ACT, and counts a PRE to a row that has not as early. It also records the streak lengths of one chosen bank, the CASes between two of its ACTs.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Case
     - Input and expected result
   * - PRE before the CAS
     - tRCD 27, tRP 28, tRC 74 and tRAS 28 to 31 nCK, where the PRE of a bank is legal a cycle before the RD of the row just opened. One read of row 100 and, a cycle later, one of row 101 of the same bank. Both must be served within 600 cycles with two ACTs and no early PRE. The case runs with tRAS 28 to 31 under the open page policy, and with tRAS 28 under the closed and adaptive policies, with the second read escalated, with two writes instead of reads, and with the ECC credit held for 60 cycles after the first ACT.
   * - PRE before a crossing CAS
     - tRP 28, tRAS 28, tRC 74 and tRCD 27 or 43 nCK. Reads to another bank group keep a read batch going, and two partial writes with ``wr_dep`` to rows 120 and 121 of one bank cross it, each with its RMW read and then its WR. No drain may start, both writes must complete within 600 cycles, and no PRE may close a row before its RMW read.
   * - drain on a read row
     - the same timing. A read opens its row, then 50 writes to another row of the bank start a drain. The first WR must issue within 150 cycles and before the read, because the read cannot issue in the drain, and everything must complete.
   * - opener across a drain
     - the performance set with tRFMab and tRFMsb of 64 nCK, a refresh-unit model that blocks the bank and asks for a blocking RFM after every ACT to rank 0, and a write flood on open rows of rank 1 that refills the write queue as soon as entries free, so a high-class read to a closed bank of rank 0 gets read batches of a few cycles between forced drains. The read must be answered within 3,000 cycles with its RD in a drain, no PRE or PREab may close a row before its opener's CAS, and at least one cycle of a soft close on the read's row must be seen, or the case is not reached. It runs with RFMab and with RFMsb, then with RFMab and a write to another row of the read's bank queued after each ACT of the read, with the RFM asked for 16 cycles after the ACT, and then with RFMsb and a write to another column of the read's row queued after each ACT of the read.
   * - cap in flight
     - reads to two rows of one bank are kept at 16 each, so a miss always waits. Every streak must be at most HIT_CAP long and at least half of the streaks must reach it, at caps 6, 12 and 16 (the last with tCCD_L of 8 nCK). After 1,500 cycles the cap is rewritten to 2, 5 and 1, and the streaks that open four or more cycles after the write are judged against the new cap.

Against the sources before the row hold, on seed 1, the PRE-before-CAS cases with tRAS 28 fail with 50 ACTs and 50 early PREs in 600 cycles (56 and 55 with the credit held), the crossing cases fail with 60 ACTs and 60 early PREs, and the cap cases find streaks of 9 at a cap of 6, 15 at 12, 7 at 5, 19 at 16 and 3 at 1. The cases with tRAS 29 to 31 were not run alone on those sources. The drain case passes on them too, and it guards the exception of the hold for an opener in the other table.

The five opener-across-a-drain cases fail against the sources before the crossing of a soft-held opener, on seed 1 of a build that runs them alone: the first read is not served within 3,000 cycles, with 80 ACTs and 79 RFMs to rank 0 in the RFMab and RFMsb cases, 103 ACTs with the writes to the read's bank or row, and 149 ACTs with the escalated crossing read. On seeds 1 to 3 of ``make test-unit UNITS=scheduler`` every case of the scheduler unit test passes. The worst read took 16 or 17 cycles in the RFMab and RFMsb cases, 82 to 143 cycles with the writes to the read's bank (all served in read batches, after 40 to 46 drain cycles in which a read row was exposed to a write's PRE), 56 to 95 cycles with the writes to its row and 37 to 55 cycles with the escalated crossing read.

In every RFM case of the scheduler unit test a monitor follows the issue record from each ACT to the first CAS of the entry that the ACT was for. The row hold (``sch_il_row_held``) must be off two cycles after that CAS record. When the CAS came under a soft close on a held row, at most one more CAS may reach the bank and the bank must close within 48 cycles, and each case must see at least one such CAS. On seeds 1 to 3 the banks closed at most 17 cycles after the opener's CAS.

Cover points
------------

.. list-table::
   :header-rows: 1

   * - Covergroup
     - Points
   * - cg_aw, cg_ar
     - burst type, length (1, 2 to 4, 5 to 16, 17 to 256), narrow or full size, aligned or unaligned start, burst type crossed with size
   * - cg_wstrb
     - W beats with no, some or all strobes set
   * - cg_resp
     - OKAY, SLVERR and DECERR on R and B, RUSER clear and set
   * - cg_dfi
     - ACT, RD, WR, PRE, PREab, REFab, REFsb, RFM, MRW, MRR, MPC, PDE, PDX, SRE and SRX seen on the DFI
   * - cg_apb
     - APB transfers with and without PSLVERR
   * - cg_scenario
     - read behind a queued write during a drain, refresh in a row-hit streak in the 1x and REFsb modes, two-port write pair during a drain, read behind a partial write, corrected, uncorrectable, poisoned and repaired lines, each reset case, quiescent and refused quiescent-only writes, DECERR, an RFM finding a count above RAAIMT and at RAAMMT, a row mitigated under hammering, a port returning from idle, a hammer under load
   * - cover properties of ``g_corner``, per subchannel
     - the corner cases of the requirements, observed on the DFI and at unit boundaries rather than reported by a test: a read answered from a queued full-line write (``cq_ecc_fwd``) within eight cycles of a WR on the DFI (``c_raw_in_drain``), a REFab or REFsb covering a bank after at least 16 CAS commands to its open row, followed by an ACT of the same row (``c_ref_in_streak``), the erasure stage switched on (``any_mark`` rising) after a corrected error and within eight cycles of read data (``c_fail_to_erasure``), an RFM covering a bank in which each of the four ports made at least two ACTs, each to its own row, since the bank's last RFM (``c_four_port_hammer``), and an SRE after a WR that followed CTRL.SR_REQ (``c_sr_with_writes``)

Verilator returns 0 from ``get_coverage()``, so the hits are read from the coverage data files, as described under Coverage below. A cover point that no run hits fails ``make coverage``.

Coverage
--------

``make coverage`` is the test run of ``make ci``. It builds every unit testbench and ``tb_top`` with ``--coverage-line`` and ``--coverage-user`` into ``$(BUILD)/cov`` and runs the CI list through the runner of ``make test``, so every check fails the target as it fails ``make test`` and ``known_failures.txt`` applies in the same way. The CI list holds every unit testbench on its seeds (1 to 3, or the unit's ``seeds`` file) and, from ``dv/tests/cases/top_tests.txt``, the line with the lowest seed of each test, so a test joins CI with its first line. The other lines run in ``make regress`` on the plain build. The top-level coverage simulator is compiled at the optimization levels of the plain one, given under Continuous integration. Each simulator is built as ``<name>.bin`` behind ``scripts/coverage_exec.sh``, which gives every run its own data file under ``coverage/`` beside the simulator. A run that passes without writing its file fails. ``tb_fail`` writes the data file of a top-level run before its ``$fatal`` (``dv/tb/tb_coverage_flush.cpp``), so a failing test keeps its coverage up to the failed check. A run stopped by its time-out writes none.

``scripts/coverage_report.py`` merges the files of the passing runs with ``verilator_coverage --write`` into ``$(BUILD)/cov/merged.dat`` and sums each point over instances. The target is judged on that merge alone, so a known failure cannot meet it. When some runs failed, all files are also merged into ``merged_all.dat``, its design figures are printed as not judged, and a cover point that only failing runs hit is named as such. Each run's verdict is read from the ``.verdict`` file that ``scripts/run_tests.sh`` leaves beside its log. A line is one of Verilator's ``line`` points (a statement block, or an arm of an ``if`` chain or ``case``), and a branch is one of its ``branch`` points (each side of an ``if`` without ``else`` and of a ``?:``). Only the files of ``rtl/qs.f`` are counted. The bound checkers and the testbench are not instrumented (``dv/coverage/coverage.vlt``), except ``tb_coverage.sv``, whose covergroup bins and cover properties are the cover points. Toggle coverage is not collected.

The target fails when lines or branches over the design are below 90%, when a cover point was never hit, when a shipped module has no points at all, when an exclusion matches no point, or when a data file is missing or has a line that cannot be parsed. The report gives the figures of every file and of every unit, whose files it finds by module name. A file or unit below 90% is listed with its figures but does not fail the target. The points that were missed are written to ``$(BUILD)/cov/missed.txt``.

Every exclusion is a line of ``dv/coverage/exclusions.txt`` (``FILE:LINE`` or ``FILE:FIRST-LAST``, then the reason). Only logic that cannot be reached is excluded.

.. list-table::
   :header-rows: 1

   * - Exclusion
     - Reason
   * - ``rtl/ret/qs_read_return.sv`` line 399
     - default arm of a case that lists all four values of the two-bit ``qs_line_status_e``
   * - ``rtl/ecc/qs_ecc_bm.sv`` line 137, ``rtl/ecc/qs_ecc_chien.sv`` line 146, ``rtl/subch/qs_init_power.sv`` line 343, ``rtl/subch/qs_ip_rank.sv`` line 161
     - default arm of a state machine whose register resets to a listed state and is only assigned listed states
   * - ``rtl/subch/qs_cmd_queue.sv`` line 320
     - empty default arm of the bank-event kind, which has three values, each listed, and which ``qs_issue_loop`` drives with a fixed kind per event slot

Verilator counts line points in procedural code only, so continuous assignments carry no points and a file's figures count its ``always`` blocks and functions. Verilator 5.052 also never counts an arm whose body ends in ``return``: a ``case`` arm or ``if`` branch of a function that returns a value directly keeps a count of zero however often it runs, as a twenty-line example shows, while the same function written with a result variable is counted. Such arms are live, so they are not excluded and count as missed. They remain in ``class_tier`` of ``qs_qos_bucket.sv`` and ``age_tier`` of ``qs_cmd_queue.sv``.

Results of one run of the CI list on this tree. The coverage simulators were built beforehand through the build locks of the shared machine, and the 46 unit runs and 87 top-level runs then ran two at a time beside other jobs, before the top-level runs' share of ``make ci`` was timed. Every unit run passed. 84 top-level runs passed, qos_hi_latency among them (a known failure on seeds 2 and 3 only), and the known failures qos_turnaround, qos_row_alternate and b2b_streams_ccd_l8 failed as listed, so no run failed the target. The report passed.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Passing runs of the CI list (judged)
   * - Lines over the design
     - 90%
     - 971 of 982 (98.9%)
   * - Branches over the design
     - 90%
     - 1200 of 1218 (98.5%)
   * - Cover points hit
     - all 92
     - 92 of 92

Every unit is at or above 95% of lines and branches, the lowest being the scheduler's branches (116 of 122, 95.1%), the QoS and admission lines (108 of 113, 95.6%) and the command queue's branches (92 of 96, 95.8%). One file is below 90%, ``qs_sch_prio_pick.sv`` with 5 of 6 branches, as in the earlier run below. Every exclusion matched a point.

Results of an earlier run of ``make coverage BUILD=build COV_BUILD=build/cov`` with TEST_JOBS=4, on an earlier tree and over every line of ``top_tests.txt``, before the CI list and before coverage joined ``make ci``. The coverage simulators were built first through the build locks of the shared machine, so the target itself only ran the tests and the report. The machine has 8 cores and 24 GB, and a layout, synthesis runs and other builds and simulations ran beside it at load averages of 11 to 33. The run did not finish. It was stopped after 82 of the 131 lines of ``top_tests.txt`` had finished, at 60 minutes into the top-level tests, and the report was taken on the runs that had finished. The unfinished lines are those from line 83 (wtr_dependency_write on seed 2) on. They hold the maintenance, power-down and self-refresh tests from refresh_urgent_act on, the ordering tests, qos_escalated_write, the back-to-back stream tests and stop_under_traffic, and pde_after_read and pde_after_write, which were known failures then.

.. list-table::
   :header-rows: 1

   * - Step
     - Runs
     - Wall time
     - Load average
   * - coverage simulator of ``tb_top`` (5.5 GB at its peak)
     - 1
     - 19 min 31 s
     - 2 at the start, 11 to 20 while it ran
   * - coverage simulators of the 14 unit testbenches, two at a time
     - 14
     - 14 min 56 s, waits for a build lane included
     - 7 to 20
   * - unit tests
     - 46
     - 12 min 7 s
     - 13 to 33
   * - top-level tests
     - 82 of 131 lines
     - 60 min, not finished
     - 15 to 19
   * - ``scripts/coverage_report.py``
     - 1
     - 7 s
     -

The load stretched every run. Each simulator reports its CPU time beside its wall time: the 46 unit runs used 797 s of CPU against 2,719 s of wall time, and the 74 passing top-level runs used 4,905 s against 11,304 s (a run that fails at a check prints neither). The three seeds of the scheduler testbench, built at -O0, took 452 to 463 s each (about 121 s of CPU), so the unit tests spent their last nine minutes on the scheduler and timing-engine seeds. qos_idle_return took 732 s of its 900-second limit on seed 1, with 287 s of CPU. ``make test`` was not timed beside this run, because its top-level simulator would have been a second top-level build from this tree on the machine at the same time.

That run was too slow to replace ``make test`` in ``make ci``: the coverage simulators took about 20 minutes with the unit builds beside the top-level build, the unit tests 12 minutes and the first 82 top-level lines 60 minutes, with 49 lines left. ``make ci`` therefore runs the shorter CI list, as described under Continuous integration below.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Passing runs of the earlier partial run (judged)
   * - Lines over the design
     - 90%
     - 964 of 975 (98.9%)
   * - Branches over the design
     - 90%
     - 1201 of 1216 (98.8%)
   * - Cover points hit
     - all 92
     - 92 of 92

Every cover point was hit by passing runs, and every exclusion matched a point. The eight failed top-level runs are the known failures qos_hi_latency (seeds 2 and 3), qos_turnaround (seeds 1 to 3) and qos_row_alternate (seeds 1 to 3), which did not fail the target. Every unit run passed, seeds 2 and 3 of the ref_model unit test among them. wtr_dependency_write on seeds 2 and 3 wrote their data files as the run was stopped but no verdict, so those files were set aside and not judged.

Figures per unit over the same runs, as ``scripts/coverage_report.py`` groups the files:

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - host port
     - 38 of 38 (100.0%)
     - 56 of 56 (100.0%)
   * - read return
     - 26 of 26 (100.0%)
     - 54 of 54 (100.0%)
   * - qos and admission
     - 108 of 113 (95.6%)
     - 97 of 98 (99.0%)
   * - ras manager
     - 77 of 77 (100.0%)
     - 99 of 100 (99.0%)
   * - registers
     - 162 of 162 (100.0%)
     - 70 of 70 (100.0%)
   * - command queue
     - 59 of 59 (100.0%)
     - 92 of 96 (95.8%)
   * - scheduler
     - 58 of 59 (98.3%)
     - 113 of 116 (97.4%)
   * - issue loop
     - 59 of 61 (96.7%)
     - 87 of 88 (98.9%)
   * - timing engine
     - 44 of 44 (100.0%)
     - 44 of 44 (100.0%)
   * - refresh and row hammer
     - 119 of 120 (99.2%)
     - 144 of 148 (97.3%)
   * - init and power
     - 68 of 70 (97.1%)
     - 85 of 86 (98.8%)
   * - phy interface
     - 24 of 24 (100.0%)
     - 62 of 62 (100.0%)
   * - ecc
     - 106 of 106 (100.0%)
     - 156 of 156 (100.0%)
   * - common
     - 9 of 9 (100.0%)
     - 28 of 28 (100.0%)
   * - top and subchannel
     - 7 of 7 (100.0%)
     - 14 of 14 (100.0%)

No unit is below 90% of lines or branches in this partial run. One file is:

.. list-table::
   :header-rows: 1

   * - File
     - Lines
     - Branches
     - Missed points
   * - ``qs_sch_prio_pick.sv``
     - 11 of 11 (100.0%)
     - 5 of 6 (83.3%)
     - line 49, a candidate index at or above the number of candidates in the last segment

The other missed points are listed in ``$(BUILD)/cov/missed.txt``. Among them are the ``return`` arms of ``class_tier`` in ``qs_qos_bucket.sv`` and of ``age_tier`` in ``qs_cmd_queue.sv``, the saturation of a 16-bit tracker estimate (``qs_rh_tracker.sv`` line 126), which the formal harness of the tracker reaches with 3-bit estimates, and an unknown source in ``qs_rh_bill.sv`` (line 80).

The coverage builds of the scheduler and timing-engine unit testbenches did not finish at -O1: one generated initialization file of each was still compiling after 28 and 32 minutes, and both builds were stopped. They were then compiled at -O0 with split functions, like the test tasks of ``tb_top``, and built in 74 and 41 seconds. Unit builds now compile only their initialization files at -O0 (Continuous integration).

A failing test fails ``make coverage``. In a copy of the tree, one codeword of ``ecc_codewords.txt`` was changed, and ``make coverage UNITS=ecc`` with an empty top-level list was run on the simulators already built. The three seeds of the ecc unit test failed on the encoder check, and the target exited with an error. The report failed as well, because a unit run that fails writes no data file.

Formal proofs
-------------

``make formal`` runs every SymbiYosys task of ``dv/formal`` through ``scripts/run_formal.sh``. A task reads one unit and its harness with read_slang. The harness drives the unit's inputs freely under the assumptions below, keeps its own reference of what the unit must do, and states each property as an immediate assertion, the form that Yosys proves. Only a PASS counts. A failed, undecided or timed-out task (``FORMAL_TIMEOUT``, 1800 s by default) or a crash fails the target. Each task has a cover task on the same harness, which must reach every cover statement, so that the assumptions cannot hide the cases the assertions are about. The same properties are written as concurrent SVA in the unit's bound checker and run in every simulation.

The sizes come from ``qs_pkg``. The tracker and the command queue also take them as parameters, with the package values as defaults, and their harnesses reduce them. The other harnesses keep the models small by tying off inputs instead.

.. list-table::
   :header-rows: 1

   * - Task
     - Unit and size
     - Properties (bound checker assertion)
     - Assumptions
   * - ``cmd_queue``
     - ``qs_cmd_queue`` with four read and four write entries (``READ_DEPTH`` and ``WRITE_DEPTH`` of 4). Requests go to three lines, of which two differ in the column and the third in rank, bank and row. A read carries its table index as reorder-buffer slot and a host write the next write-buffer slot in turn, so every tag names one entry.
     - The harness keeps each entry at the index that the queue must give it (the lowest free one), with its line, source, state and insertion order. An RD issues only for a queued read with no older write to its line queued, and never for a read that forwards (``a_rd_order``). A read shows ``cas_ok`` exactly when no older write to its line is queued, and a host read whose youngest older write to the line is a full write forwards (``a_rd_state``). A forward takes the slot of that youngest older write while the slot is held (``a_fwd_source``, ``a_fwd_held``). The RMW RD and the WR of a write issue only with no older write to the line queued, and the WR only with no older read to the line queued (``a_wr_order``, ``a_rmw_order``). Every CAS names a queued entry in the matching state, so no entry issues twice (``a_cas_read``, ``a_cas_rmw``, ``a_cas_wr``, ``a_fwd_read``). Every queued entry shows in the summary with its line and source until it retires, nothing else shows, and ``cq_qa_retire`` reports each retirement once against its source (``a_rd_held``, ``a_wr_held``, ``a_retire_report``). A write-buffer slot is released once, after its WR and after the last forward from it (``a_rel_once``, ``a_rel_after_wr``).
     - reset in the first cycle. Admission inserts only into a table with a free entry, from sources 0 to 4 with class SCRUB exactly for the RAS manager, never a full-line write from the RAS manager, and with a write-buffer slot that is not held. A CAS names an entry whose summary showed ``cas_ok`` (with ``need_rd`` for the RMW RD of a write and without it for its WR) in one of the three previous cycles, with no CAS to that entry since, which covers the two or three cycles that stage one and stage two take. A merge completion names a write that waits for its old line. Bank events, the bank table, the configuration and the forward grant and ready are free.
   * - ``rh_tracker``
     - ``qs_rh_tracker`` with two entries per bank and 3-bit estimates. Two banks and four rows are driven, and the other bank and row bits are tied to zero.
     - stage one reads the word left by every earlier ACT of its bank (``a_trk_bypass``), the request and block flags of the watched bank equal those of an in-order reference of the space-saving update (``a_trk_req``, ``a_trk_block``), and the watched row is blocked once its ACTs since the bank's last RFM reach the threshold (``a_trk_row_block``)
     - reset in the first cycle, watched bank, watched row and thresholds constant. ACTs, clears and ``run`` are free, so ACTs to one bank may follow each other in every cycle.
   * - ``read_return``
     - ``qs_read_return`` for port 0 with a one-bit ID, both banks of 64 slots. Each line carries its entry number plus one as data.
     - an allocation takes a free entry (``a_rr_alloc_free``), every R beat belongs to a held and completed line (``a_rr_beat_held``) with its RID (``a_rr_beat_id``), the beats of a line come together (``a_rr_line_together``), lines of one ID leave in allocation order (``a_rr_id_order``), each line leaves once, RLAST marks the last beat of the burst (``a_rr_last``), RRESP and RUSER follow the line status (``a_rr_resp``), and a completed line next in its ID order waits at most three cycles with R idle (``a_rr_progress``)
     - reset in the first cycle, a waiting allocation holds, one or two beats a line and no DECERR line, completions only for held lines that are not complete, a status only after the line's data, and no data and status for one slot in one cycle
   * - ``host_wbuf``
     - ``qs_host_wbuf`` for port 0 with both subchannels and 64 slots each. W data and strobes are driven on the first and last byte lanes, and the lanes between are tied to zero.
     - a request never hands out a slot that is still held (``a_slot_not_held``), and a read of the watched slot two cycles later returns the strobes and the strobed bytes of the line gathered from W for it (``a_slot_read_data``)
     - reset in the first cycle, watched slot constant, one or two beats a line, and the subchannels read and release only slots that a request handed out and that were not released since

The correction-buffer credits of ``qs_ecc_rd`` have no proof. Their count is tied to the 32 slots and 640-bit lines of ``qs_pkg`` and to the iterative decoder, which no harness keeps small, so they are checked by the credit assertions of ``qs_ecc_chk`` in simulation only.

Results of one ``make formal`` run on this tree, with the wall time of each task on a shared machine. The eight tasks run one after another, 19 minutes 9 seconds in all, beside ``make test`` in ``make ci``.

.. list-table::
   :header-rows: 1

   * - Task
     - Mode
     - Result
     - Time
   * - ``cmd_queue``
     - bmc, ``abc bmc3``, depth 12
     - PASS
     - 335 s
   * - ``cmd_queue_cover``
     - cover, depth 12
     - PASS, every cover statement reached by step 10
     - 7 s
   * - ``rh_tracker``
     - prove, ``abc pdr`` (unbounded)
     - PASS
     - 221 s
   * - ``rh_tracker_cover``
     - cover, depth 20
     - PASS, every cover statement reached by step 11
     - 4 s
   * - ``read_return``
     - bmc, depth 10
     - PASS
     - 273 s
   * - ``read_return_cover``
     - cover, depth 10
     - PASS, every cover statement reached by step 9
     - 59 s
   * - ``host_wbuf``
     - bmc, depth 10
     - PASS
     - 240 s
   * - ``host_wbuf_cover``
     - cover, depth 12
     - PASS, every cover statement reached by step 9
     - 11 s

The read-return and write-buffer harnesses are bounded because their buffers (two banks of 64 lines, two buffers of 64 slots) hold far more state than k-induction or PDR closes without invariants over every entry. A run of ``host_wbuf`` at depth 12 was stopped after step 10 had waited five minutes for the solver. A depth of 10 covers two allocations of one ID, both completions, the pick, the RAM read and the output queue of a two-beat line, and the reuse of a released slot, as the cover tasks show. The command-queue task is bounded too, because runs of ``abc pdr`` on it were stopped unfinished after three to seven minutes. Its solver time rises steeply with depth (the last step alone took 147 s of the run above), so the depth is 12, which stays within about ten minutes on a loaded machine. Twelve steps fill both tables and reach a forward after its write has left the queue, a blocked read issuing after the WR it waited for, two writes to one line, a WR behind an older read, a RAS write-back through its RMW, the release of a slot that a read was forwarded from and the reuse of a retired index, as the cover task shows. Three faults were planted in scratch copies to confirm that the harnesses fire: without the stage-three bypass of the tracker, ``rh_tracker`` in bmc mode fails at step 5 on the bypass assertion, and with every line of ``qs_read_return`` made a head at once instead of waiting for the older line of its ID, ``read_return`` fails at step 8 on the order assertion, and with a stored line's slot left in the free list, ``host_wbuf`` fails at step 4 when the slot is handed out a second time.

Planted faults
--------------

``make mutants`` applies each row of ``dv/mutants/mutants.tsv`` to a copy of the tree and runs the row's unit test on its seeds (``dv/mutants/README.md``). A copy builds the coverage simulator of its unit test with the flags of ``make coverage``, and every build compiles through ccache. The unchanged coverage builds of ``$(BUILD)/cov`` (``MUTANT_BASE``), which ``make coverage`` has made earlier in ``make ci`` or ``make mutants`` makes first, fill the cache, so a mutant recompiles only the generated files that its change touches. Unit builds keep each generated file as its own compile (``--output-groups 0``) for this reason. The rows run ``MUTANT_JOBS`` at a time, each compiling with one job. The table holds 57 rows, 30 on control lines. Rows 61 to 75 were drawn with ``--since`` from the lines changed since the previous draw in ``qs_regs.sv``, ``qs_cmd_queue.sv`` and ``qs_init_power.sv`` (rows 61 to 70), then in ``qs_qos_bucket.sv``, ``qs_qos_admit.sv``, ``qs_refresh_rh.sv`` and ``qs_scheduler.sv`` (rows 71 to 75), and row 76 from the rebuilt pick of ``qs_scheduler.sv``. The table was committed before each draw ran. Rows 74 and 76 (``qs_scheduler.sv``, the PRE winner's hold condition and the batch level of a leaf) left the table when the logarithmic-depth rewrite of stage one removed their lines, which the runner reports as gone. Every other row still finds its line by its text. Row 55 keeps its waiver, the only one in use.

In the ``mutants`` part of ``.ci/run`` on a clean clone of this tree before rows 74 and 76 left the table, every row of the present table but row 55 was killed, each on seed 1 of its unit test, and row 55 survived its three seeds.

Continuous integration
----------------------

``.ci/run`` installs make, g++, python3, perl and ccache from Debian's packages, checks the tools of the machine image, and runs ``make -k -j<cores> ci`` with the core count from ``nproc``. The parts of ``make ci`` overlap as follows, because the top-level coverage build spends long stretches on one thread, in Verilator and in the largest test task file.

.. list-table::
   :header-rows: 1

   * - Stream
     - Parts, in order
   * - checks
     - ``lint``, ``elab``, ``formal``
   * - top-level build
     - ``coverage-top``, the coverage simulator of ``tb_top``
   * - unit builds, then tests
     - ``coverage-units``, the coverage simulators of the unit testbenches, then ``coverage-unit-runs``, every unit test on its seeds, then ``coverage-top-runs``, the top-level part of the CI list and the report, once the top-level build is done
   * - planted faults
     - ``mutants``, from the end of ``coverage-unit-runs``

The 1-bit ID build is not part of ``make ci``. It is a second top-level build of about 2,700 s of CPU for the five runs of the CI selection of ``top_tests_id1.txt``, four of which fail on listed checks, and with it the model below puts ``make ci`` on two cores at 123 minutes against the 120 allowed. ``make test`` and ``make regress`` still build it and run its list, and ``make test-top-id1-ci`` runs the CI selection of that list.

``make coverage`` is ``coverage-unit-runs`` followed by ``coverage-top-runs``. The report of ``coverage-top-runs`` merges the data files of both, so it is judged on the whole CI list only when the unit runs came first. Each part's output is printed when it ends and is followed by a line ``ci: <part> took <wall> s wall, <user> s user and <system> s system CPU``, in which the CPU time covers every process the part started. A failed part fails ``make ci`` but stops no other part.

Verilator's object builds go through ccache (``OBJCACHE``). The cache is ``$(BUILD)/ccache`` unless ``CCACHE_DIR`` is set, so a run needs no HOME.

The top-level builds, plain and coverage, set the optimization of each generated file through ``dv/tb/tb_top_opt.mk``, which Verilator's generated makefile reads after its own (``-MAKEFLAGS``). The files that define the processes of the ``tb_top`` initial block hold every test task, and gcc took over an hour on them at -O1, so they are compiled at -O0 with the precompiled header of the slow files. The rest of the fast files, the controller among them, is compiled at -O1 and the slow files at -O0. The test task files are found by their content, so these builds compile each generated file on its own (``--output-groups 0``), and the build stops if it finds none. With the test task files at -O0 and the rest of the model at -O1, five tests on seed 1 (smoke, perf_seq_read, qos_share_read, qos_idle_return and rand_rw) took 52.6 s of CPU on the plain build against 302.9 s with all of the C++ at -O0, and every TEST and METRIC line was the same on both builds.

The unit builds, plain and coverage, take their levels file by file from ``dv/unit/unit_opt.mk`` in the same way. The evaluation code and the run-time library are compiled at -O1 and the constructors and initialization at -O0. The initial block of a unit testbench holds its whole stimulus, with every task call expanded in place, and Verilator writes it into files of its own. These files hold most of the fast C++ of several testbenches, 84 of 93 MB for the ecc testbench, 52 of 54 MB for the RAS manager's and 29 of 35 MB for the command queue's. A generated file that defines only processes of that initial block and the evaluation dispatchers is compiled at -O0 with the precompiled header of the slow files, as the test task files of ``tb_top`` are. A file that also holds evaluation code of the design stays at -O1. Where the stimulus computes expected values, it runs several times slower at -O0, so only the testbenches in ``UNIT_SLOW_STIMULUS`` of the Makefile compile it at -O0: the command queue, the DDR5 device model, the host port, the RAS manager and the register block. The coverage simulators of these five were built and run on seeds 1 to 3 at both levels. Every run passed at both levels, its log was the same apart from the time and memory lines, and its coverage data file was the same.

.. list-table::
   :header-rows: 1

   * - Testbench
     - Coverage build, stimulus at -O1 (s of CPU)
     - Stimulus at -O0 (s of CPU)
     - One seed, stimulus at -O1 (s of CPU)
     - Stimulus at -O0 (s of CPU)
   * - ``cmd_queue``
     - 308
     - 175
     - 34 to 36
     - 30 to 34
   * - ``ddr5_model``
     - 129
     - 65
     - 0.3
     - 0.6
   * - ``host_port``
     - 110
     - 50
     - 2.6 to 2.8
     - 6.9 to 7.2
   * - ``ras``
     - 615
     - 286
     - 1.2 to 1.5
     - 6.5 to 7.0
   * - ``regs``
     - 353
     - 140
     - 0.2
     - 0.5 to 0.6
   * - ``ecc``, kept at -O1
     - 684
     - 482
     - 33 to 34
     - 135 (seed 1)
   * - ``qos_admit``, kept at -O1
     - 74
     - 71
     - 28 to 31
     - 244 and 247 (seeds 1 and 2)

The stimulus of the scheduler, timing-engine and refresh testbenches was not run at -O0 and stays at -O1. The reference-model, read-return, init-and-power and PHY-interface testbenches have no file that holds only stimulus.

The scheduler and timing-engine testbenches are also built with ``--output-split-cfuncs 3000``. One generated initialization file of each did not finish in half an hour at -O1, so their coverage simulators were compiled at -O0. With the initialization files at -O0, no evaluation file of the scheduler's coverage build took more than 25 s at -O1. On seed 1 of the scheduler unit test the coverage simulator used 197 s of CPU at -O1 against 833 s at -O0, and the five seeds of the timing-engine unit test used 11 to 13 s each against 50 to 65 s. The scheduler run printed the same lines and wrote the same coverage data file at both levels.

Every job count follows the core count:

.. list-table::
   :header-rows: 1

   * - Setting
     - Rule
     - 2 cores
     - 8 cores
   * - ``make -j``
     - cores
     - 2
     - 8
   * - ``JOBS``, compile jobs of the top-level build
     - cores
     - 2
     - 8
   * - ``UNIT_JOBS``, compile jobs of each unit build
     - 2
     - 2
     - 2
   * - ``TEST_JOBS``, simulations at once
     - cores
     - 2
     - 8
   * - ``FORMAL_JOBS``, SymbiYosys tasks at once
     - cores
     - 2
     - 8
   * - ``MUTANT_JOBS``, mutant rows at once, one compile job each
     - half the cores, at least 2
     - 2
     - 4

A mutant copy is built with the flags of the coverage build of its unit test, so it finds the unchanged objects in the cache and recompiles only the generated files that its change touches. The plain unit build of row 24 (``qs_cmd_queue.sv``) took 22.6 s of CPU with the cache filled by the unchanged build, against 129 s without the cache and with Verilator's grouping of generated files by job count, which unit builds used before. The wall-clock limit of a mutant's seed is five times the wall time of the unchanged test on that seed in ``coverage-unit-runs``, and at least 600 s. The limit only guards against a hang, because each unit testbench stops itself on its cycle watchdog. With the former fixed limit of 600 s, rows 55 and 56 (``qs_il_maint.sv``) timed out on seed 1 of the scheduler unit test on its -O0 coverage simulator, which takes longer than that on a loaded machine, so ``mutants`` failed on row 56. With the new limit and the -O1 simulator, row 56 was killed on seed 1 by the issue loop's checker (``a_urgent_refresh_served``), row 58 was killed on seed 1, and row 55 passed all three seeds, the first in 598 s of wall time, and keeps its waiver. A mutant's seed runs with ``+verilator+error+limit+1``, so the simulator stops at its first ``%Error``, which kills the row whatever follows. Before, a run went on to the end of its test after a checker had fired, and a run that then passed the wall-clock limit would have counted as a time-out. No row of the last ``.ci/run`` did so. The unit and top-level tests of ``make coverage`` keep the raised error limit, because their verdicts and the known-failure list read the whole log.

A waived row is not run by default (``MUTANT_WAIVED=skip``), because its outcome cannot change the verdict of the target. It is reported as ``NOTRUN`` with the reason of its waiver, and ``make mutants MUTANT_WAIVED=run`` runs it as before. Row 55, the only waived row, took 571 s of CPU in the measured run on two cores, 82 s for its build and 489 s for the three seeds of the scheduler unit test that it survives, a sixth of the whole part. The runner prints the CPU time of every row it runs after the row's result.

The windows of six tests were shortened where the measurement or check needed less. Each was run on the plain build on the seeds given, with all of the top-level C++ at -O0 at the time.

.. list-table::
   :header-rows: 1

   * - Test
     - Window
     - Result
   * - perf_seq_read
     - 12,000 to 7,020 cycles, five tREFI1
     - 93.5% (sc0) and 93.6% (sc1) on each of seeds 1 to 3, against 92.6% with the old window
   * - perf_seq_read_refsb
     - 12,000 to 7,020 cycles
     - 94.0% and 94.1% on each of seeds 1 to 3
   * - max_phy_rdlat
     - 12,000 to 7,020 cycles
     - 91.9% on each of seeds 1 to 3
   * - perf_rand_read
     - kept at 12,000 cycles
     - with 7,020 cycles, 74.5% to 76.8% (sc0) and 75.2% to 76.2% (sc1) on seeds 1 to 3, more than a point apart
   * - ref_never_late_refsb
     - 60,000 to 30,000 cycles
     - seed 1 passed, 192 REFsb per subchannel, credit from -2 to 1 against limits of -2 and 1
   * - ref_never_late_refab
     - 30,000 to 15,000 cycles in each mode
     - seed 1 passed, 19 REFab per rank in the 1x mode and 29 in the 2x mode, credit from -2 to 1
   * - rh_four_port_hammer
     - 30,000 to 20,000 cycles
     - seed 1 passed, 783 ACTs to the bank against the 520 the test needs, 3 RFMs, at most 32 ACTs to a row against 64

CPU time
~~~~~~~~

The time of ``make ci`` on two cores is modelled, not measured, because no top-level build was made on two cores. The parts that need no top-level build were measured on this tree, one after another, with ``taskset -c 0,1``, ``CORES=2`` and an empty object cache, on a machine that ran other work, so their CPU times hold and their wall times are longer than on an idle machine. The other figures come from the runs that the table names.

.. list-table::
   :header-rows: 1

   * - Part
     - Before (s of CPU)
     - After (s of CPU)
     - Source
   * - ``lint``
     - 74
     - 74
     - measured on two cores
   * - ``elab``
     - 133
     - 133
     - measured on two cores
   * - ``formal``
     - 478
     - 478
     - measured on two cores
   * - ``coverage-units``
     - 2,049
     - 2,049
     - measured on two cores, 316 s of it in Verilator
   * - ``coverage-unit-runs``
     - 697
     - 697
     - measured on two cores
   * - ``mutants``
     - 3,391
     - 2,820
     - measured on two cores. After, the same run without row 55
   * - ``coverage-top``
     - 2,701
     - 2,701
     - the plain ``tb_top`` build of this tree, timed with ``/usr/bin/time`` (``JOBS=3``), of which 715 s in Verilator. The coverage build is taken to cost the same.
   * - ``coverage-top-runs``
     - 2,888
     - 2,888
     - the CI selection of ``top_tests.txt``, 113 runs, on the plain simulator of that build, run two at a time on two cores with ``scripts/run_tests.sh top`` and its ``ci`` selection, as ``coverage-top-runs`` runs them. The runs took 2,888 s, 2,482 s of it in the 104 runs that reported their own CPU time. The 9 known failures stop before the report and share the rest. The coverage runs are taken to cost the same.
   * - ``test-top-id1-ci``
     - 2,906
     - 0
     - the build as ``coverage-top``, and its five QoS runs at the mean CPU time of the QoS runs of ``coverage-top-runs`` that reported theirs (46 s)
   * - total
     - 15,327
     - 11,850
     -
   * - two cores, model
     - 128 min
     - 99 min
     -

The model runs the parts in the Makefile's order and with its job counts on two cores. Every thread shares the cores equally with the other threads that can run at that moment and takes at most one core. A unit build is its Verilator time on one thread, then its compile as two equal jobs, with the part's measured compile time divided among the builds by their wall times. The top-level build is its Verilator time on one thread, then the largest test task file (about 580 s, from the CPU time of its compiler process, sampled during the plain build) and the other 479 generated files (1,405 s) on two jobs. A mutant row is its build and then its runs on one thread, at the times measured for that row. A top-level run takes the CPU time that the plain simulator reported for that test, in the order of the list. The coverage build and runs of ``tb_top`` and the 1-bit ID build are therefore modelled, while every other part is measured. Run with eight cores, the same model gives 48 minutes for the tree before, against 45 min 17 s for the last ``.ci/run`` on eight cores, which had a filled object cache.

Taking row 55 out of the default run saves 571 s, and taking the 1-bit ID build out of ``make ci`` saves 2,906 s. With both, the model ends at 99 minutes, against 128 before and 123 with row 55 alone taken out. The top-level runs end last, at 99 minutes, and the mutants end at 88. Both cores stay busy to the end in every case, so the run is bound by its CPU time, and a different order of the parts gains nothing. Running the checks and the mutants at nice 10 was modelled as well and gave 99 minutes. It was not adopted, also because the mutant rows and the formal tasks have wall-clock limits (the limit of a row under Planted faults and ``FORMAL_TIMEOUT``), which a process held back by its priority could pass. The largest test task file of ``tb_top`` is already the fifth compile of its build, so starting it first would gain about a minute, and the build order was left alone.

The coverage counters make a top-level run slower than on the plain simulator, which the model leaves out. With the top-level runs at the 3,559 s that the last cold ``.ci/run`` implies (its 6,260 s for ``coverage-top`` and ``coverage-top-runs`` less the build above), the model gives 104 minutes after and 133 before.

The largest items left are the top-level coverage build and the Verilator runs of the mutant rows. The build spends 715 s in Verilator and compiles 294 MB of test task C++ in 76 files at -O0. The mutant row builds took 2,500 s, about 1,500 s of it in Verilator (521 s for the five ecc rows, 303 s for the four scheduler rows and 285 s for the seven register-block rows). Both come from the testbench stimulus, whose task calls Verilator expands in place, and keeping the tasks whole would take the ``no_inline_task`` metacomment in the testbench sources. The formal tasks took 478 s and the unit runs 697 s, so no proof depth, engine or seed was changed. An earlier run of ``host_wbuf`` with ``abc bmc3`` took 118 s of CPU against 158 s with ``smtbmc yices``, which would save less than a minute on two cores.

Running
-------

``make test-top`` builds ``tb_top`` and runs every line of ``dv/tests/cases/top_tests.txt`` (``<test> <seed>``), printing one result per line with its METRIC lines. ``make coverage`` runs only the line with the lowest seed of each test, and ``make regress`` runs the other lines on the plain build, outside CI. Every run uses ``+verilator+rand+reset+2`` on a build with ``--x-initial unique`` and ``--x-assign unique``, so state that the design does not reset starts random.

A test that fails on the design as it stands is listed in ``dv/tests/known_failures.txt``, one line per check as ``<test> | <seeds> | <check> | <reason>``. The seeds are a comma list, and the check is the name that ``tb_fail`` prints after ``check=`` or that a collected check prints after ``CHECK FAILED``. A failing run of a listed test is reported as XFAIL, and does not fail the target, only when all of the following hold:

- the simulator exited with status 1, as ``tb_fail`` exits
- the log holds the test's start line and one FAIL line of that test and seed, whose check is listed for that seed
- every ``CHECK FAILED`` line names a check listed for that seed
- the only ``%Error`` line is the ``Verilog $stop`` that follows the ``%Fatal`` line of ``tb_fail`` for that check

Any other failure of a listed test fails, such as another check, an unlisted seed, a device-model violation, a failed assertion of a bound checker or the time-out of 900 s. The watchdog and the device-model checks cannot be listed, and a line of the list that cannot be parsed fails the target before any test runs. A listed test that passes on a listed seed is reported as XPASS and does not fail the target.

One test can be built with the testbench lint on and run alone with the Makefile in ``dv/tb``, which builds into ``build/tb`` unless ``BUILD`` is given. ``COVERAGE=1`` adds ``--coverage-user``, and a passing run then writes ``coverage.dat``.

.. code-block:: sh

   make -C dv/tb run TEST=rand_rw SEED=3

The ID width of the host ports is a parameter of ``tb_top`` (``ID_W``), which passes it to ``qs_ddrc``. ``make test-top`` also builds ``tb_top`` with 1-bit IDs (``$(BUILD)/top_id1/Vtb_top``, the plain build with ``-GID_W=1``) and runs every line of ``dv/tests/cases/top_tests_id1.txt`` on it, with the same known-failure list. ``make test-top-id1`` builds and runs that list alone, ``make regress`` runs its further seeds, and ``make test-top-id1-ci`` runs its lowest seed of each test, which ``make ci`` leaves out (Continuous integration).

With one ID bit a port has only two IDs, so its read data returns in AR order within two long chains, and the reorder buffer holds many lines of one ID. Only tests that draw their IDs below 2^ID_W are listed for this build: qos_byte_loops_rid, qos_idle_port, qos_one_bank_reader, qos_one_bank_reader_p3 and qos_hi_latency_p99. ``write_line`` and ``read_line`` give a port its number modulo 2^ID_W as the ID. The other tests use IDs of up to 8 bits, which the 1-bit build truncates, so their scoreboards would see IDs they did not send. qos_byte_loops and qos_share_mix_own also draw their IDs below 2^ID_W and can be run on this build by hand.

The QoS tests of both builds were run on seeds 1 to 3 on the integration tree of one ``make ci``: seed 1 in that run's ``coverage-top-runs`` (8-bit IDs) and ``test-top-id1-ci`` (1-bit IDs), and seeds 2 and 3 with ``scripts/run_tests.sh`` on the same two simulators. The 8-bit simulator is therefore the coverage build. Shares are those of the ports judged together, and the one-bank reader figures are the bursts per cycle that each other port kept against its run without the reader.

.. list-table::
   :header-rows: 1

   * - Test
     - ID_W 8, seeds 1, 2 and 3
     - ID_W 1, seeds 1, 2 and 3
   * - qos_byte_loops_rid
     - fails on seeds 1 and 2 (0.529, 0.305 and 0.166, and 0.531, 0.302 and 0.167), passes on seed 3 (0.563, 0.288 and 0.148)
     - fails on all three, port 0 at 0.441, 0.401 and 0.434
   * - qos_idle_port
     - passes, port 0 at 0.569, 0.571 and 0.571, port 2 at most 0.146
     - passes, port 0 at 0.565 to 0.570, port 2 at most 0.1494
   * - qos_one_bank_reader
     - fails on all three, ports 1 to 3 keep 0.38 to 0.45, 0.62 to 0.70 and 0.65 to 0.67, utilization 0.83 to 0.47 to 0.49
     - fails on all three, 0.28 to 0.39, 0.54 to 0.57 and 0.58 to 0.60, utilization 0.81 to 0.38 to 0.43
   * - qos_one_bank_reader_p3
     - fails on all three, ports 0 and 1 keep 0.33 to 0.39 and 0.64 to 0.68, utilization 0.80 to 0.45 to 0.52
     - fails on all three, 0.26 to 0.33 and 0.43 to 0.48, utilization 0.79 to 0.33 to 0.40. On seed 2 the baseline also misses, port 2 at 0.15003.
   * - qos_hi_latency_p99
     - fails, 99th percentiles of 113, 103 and 101 cycles against 93 (idle median 31 on every seed)
     - fails, 112, 131 and 121 cycles against 93 (idle median 31 on every seed)

Current results
---------------

The whole of ``top_tests.txt`` was run once on the first build of the rebuilt issue loop, with the binary and flags of ``make test-top`` on seed 1, from random initial state with assertions on, and with a run failing on any ``%Error`` in its log. 68 tests passed and qos_share_mix, then a known failure, passed as well. qos_hi_latency, qos_idle_return, qos_runtime_change and qos_turnaround failed as listed. Six tests that had passed on the earlier issue loop failed.

.. list-table::
   :header-rows: 1

   * - Test
     - Failure on the first build
     - Resolution
   * - apb_regs
     - a quiescent-only write refused right after STATUS.QUIESCENT read 1, because a pulled-in refresh's tRFC cleared it
     - the timing engine's idle flag leaves out the rules of refresh, mode-register, ZQ and power commands
   * - ccd_l_bank_pair
     - at tCCD_L of 17 nCK only 7 read pairs of one bank group at the legal three cycles
     - stage one keeps a bank's ready bit from the cycle after a CAS to its group
   * - rh_billing_bystander
     - row misses on one rank served about once per ESC_AGE while the other rank streamed row hits, so no RFM was needed
     - stage two holds the streaming rank's CAS while the other rank has a better winner
   * - qos_share_read
     - port 1 at 0.2260 against 0.25 and port 2 at 0.1343 against 0.125
     - the new-row ACT rule and the rank hold
   * - maintenance_pairs
     - a refresh credit past POSTPONE_MAX after self-refresh exit (1x) and after power-up (2x REFsb)
     - the test's timing set meets the start-time check of the refresh after a self-refresh exit (tXS 192, tREFI1 3072 and tREFI2 1536 nCK), and mailbox writes are also sent while only the other rank carries traffic. It passes on seeds 1 to 6.
   * - b2b_bank_hits
     - the last read to a bank before a refresh's PREab returns another stored line's data
     - the reference model, not the controller. The read is the last of the test's first phase, whose R beat falls in the cycle of the second phase's preload, and the preload applied only the events of earlier cycles, so the read was judged against the new image (the refresh follows because the rank has just gone idle). A preload now takes effect after the handshakes of its own cycle, and the model's time-order check fails a read whose close would be applied after a later preload of its line.

After the loop fixes, the QoS and refresh changes, the power and stop fixes and the new tests were merged, the whole of ``top_tests.txt`` was run once more on seed 1 with the top-level C++ compiled without optimization, as ``make test-top`` now builds it. The failures of that run were b2b_bank_hits, since traced to the reference model and fixed, and the lines of ``known_failures.txt``: maintenance_pairs, perf_seq_read (0.876 against 0.90), qos_turnaround, qos_escalated_write, partial_writes on seed 2 (the reference model's image limit) and the QoS tests listed there. apb_regs, ccd_l_bank_pair, rh_billing_bystander, qos_share_read, the HOLD close tests, the self-refresh entry tests, pwr_restart_in_states, qos_idle_level and qos_runtime_change pass. Of 86 lines, 78 passed.

After the refresh-choice and stop changes, the admission changes, the factored reference model and the new tests were merged, the whole of ``top_tests.txt`` (125 lines) was run on the binary of ``make test-top``. 109 lines passed and 14 failed as listed in ``known_failures.txt``. The two other failures, ecc_erasure_plus4 and ras_writeback_poison, came from the testbench: they preload a line and inject an uncorrectable fault in one cycle, and the preload, which now takes effect after the handshakes of its cycle, cleared the fault. An injected fault's window now opens after a preload of the same cycle, and both tests then passed on seed 1, with b2b_bank_hits, partial_writes on seed 2, stop_under_traffic, ecc_uncorr, ras_dead_plus_stuck and ras_poison_writeback. stop_under_traffic passed on seeds 1 to 5, qos_idle_return on seed 1 and qos_hi_latency on seed 3, and maintenance_pairs passed on seeds 1, 2, 4 and 5. The unit tests of ``make test-unit`` passed (44 runs).

The reference model with factored lanes was run on seeds 1 to 5 of partial_writes, which had stopped at the model's former limit of 256 images on seed 2, and all five pass. rand_rw_hot passes on seeds 1 to 3 with 242 to 268 of its 800 bursts on the hot lines, 87 to 163 writes that opened while another write of their line was open, and at most 44 states of one line. These runs used a simulator built from a copy of the tree whose scoreboard also held the two faults below, each enabled only by its own plusarg. With the first, byte 5 of the 41st read line of partial_writes seed 1 is changed, and the run stops with an R data failure in the same cycle. With the second, a read returns the data of the line's previous read although a write of the line opened after that read and received its B before the new AR handshake, and the run stops with an R data failure naming the one allowed image. rand_rw on seeds 1 to 3, smoke, narrow_wrap_fixed and raw_during_drain on seed 1 pass with the same simulator.

qos_hammer_isolation passes on seeds 1 to 3 with the probe writes. With the reset hammer settings none of the 15 to 17 probes of a run found port 3 throttled, and the longest took 6 cycles from AWVALID to B. In the throttled phase every probe found port 3 throttled (18, 19 and 18 probes), and the longest took 84 cycles against the bound of 612. Port 3's own reads took at most 544 cycles from AR to the first R beat in the isolation window and 498 in the throttled phase, which the test reports and does not judge.

qos_hammer_progress passes on seeds 1 to 3. Port 3 made 165, 159 and 140 ACTs, all of them in ACT_BILL_3, and RFM_BILL_3 grew by 428 cycles (four RFMs, each decided for port 3 by the billing model). Of about 9,000 QOS_STATUS reads per run, 1,833 to 2,212 were judged against the throttled side of the reference and 4,796 to 5,579 against the released side, over 4,500 of them after port 3 stopped. The throttled stretches of two intervals or more took 4 to 30 bursts of port 3 against limits of 22 to 62, and the longest probe took 468 cycles from AWVALID to B against the bound of 804, with 7 or 8 of 17 or 18 probes sent while port 3 was throttled. With the wrong reads of each side reported in one line, qos_hammer_progress passes on seeds 1 to 3 with 136, 155 and 152 ACTs of port 3, all in ACT_BILL_3, RFM_BILL_3 grown by 428 cycles, and 2,335, 2,284 and 2,206 reads judged on the throttled side and 5,000, 4,739 and 4,880 on the released side. In a copy with the throttled-side compare inverted, seed 1 failed with one CHECK FAILED line, giving the read in cycle 3182 and 2,335 of 2,335 reads wrong. qos_weight_write_debt passes on seeds 1 to 3 with the same figures, because the streams do not depend on the seed. Port 3 received 122 bursts at weight 0, stayed out of profile in 86 reads before the weight write and 683 reads after it, and was in profile again 69 cycles after it returned. qos_hammer_isolation and qos_share_mix pass on seeds 1 to 3 with the per-port ACT and burst counters that the new tests use.

The limits of the checks that pass or are reached on this design were tightened once in a scratch copy to confirm that they fire: POSTPONE_MAX and PULLIN_MAX of the device model (ref_never_late_refab), the 90% isolation floor (qos_hammer_isolation), the refresh count in the streak (ref_streak_refsb), the ACT_BILL sum (rh_billing_bystander), the miscorrection bound, the RUSER watch, DEV_CNT, the no-mark check and the write-back-disabled check, and every illegal command sequence of the power checker. The self-refresh rules of an earlier form of the device model (credit restarted at zero at SRX) were driven once by a scratch command sequence outside the testbench, which showed ``srx_refresh``, ``refresh_pullin`` and ``refresh_postpone`` firing. The device model's own unit test now sends an ACT between SRX and its REFab and requires ``srx_refresh``. The device model's unit test now places interval boundaries in each slot from 1 to 7 of an SRE cycle and of an SRX cycle and requires the frozen and the resumed credit to skip and to count them as the specification says, carries a credit at POSTPONE_MAX into self-refresh and requires ``refresh_postpone`` after the exit, and refreshes it in time without a flag. The first two cases failed on the earlier model, which counted a boundary in slot 1 or 2 by the command's own slot. pwr_sr_postponed showed ``refresh_postpone`` raised by a carried credit after an exit on a controller that did not yet carry the credit.


With the one-bank-group part of the stream tests, the 120 write-read pairs of the tWTR_L boundary runs and the mailbox writes beside traffic to the other rank only, the tests were run on the binary of ``make test-top``. wtr_dependency_write passes on seeds 1 to 3, with 9, 12 and 7 RDs exactly 88 nCK after their group's WR, and 5, 8 and 13 in the run with the device model told tWTR_L 35, which flagged exactly those. maintenance_pairs passes on seeds 1 to 6, with 4 to 7 of the 7 mailbox writes of each run within 64 nCK of a bank command to the other rank. b2b_streams_ccd_equal passes on seeds 1 to 5 with 2,288 to 3,400 RD pairs of one bank group within 16 nCK per run. b2b_streams_ccd_l8 still fails on seeds 1 to 5 with 27 to 118 pairs within 8 nCK against 200. Its one-bank-group part adds almost none, so one bank group seldom takes RDs in two cycles in a row, although tCCD_L of 8 nCK allows it and :doc:`interface` sets no such limit. pwr_srx_refresh_due passes on seed 1 with the active rank owing a refresh at 23 of the 24 exits. qos_row_alternate passes on seed 1 with ports 0 and 1 at 0.583 and 0.408 of the bursts against floors of 0.45 and 0.225, while ports 2 and 3 take 0.0044 each. With one read at a time each, ports 2 and 3 cannot take the 10% of the bursts that would break the floor, so the floor fails only if port 0's part of the bursts of ports 0 and 1 falls below about 0.45, or port 1's below about 0.23. It was not tightened in a copy.

ref_owed_at_idle passes on seeds 1 to 3. Each of the six stops per run ended with a refresh owed (credits of 1, 2 and 3 at the last bank command), and 18 REFabs per run were judged. The first REFab after each stop came 1 or 2 cycles after its rank was ready, and the following ones of the same stop came in the cycle in which tRFC1 ended. A REFab owed from an interval boundary of the idle rank came 8 cycles after the boundary's cycle, three or four times per run, which is the whole allowance.
