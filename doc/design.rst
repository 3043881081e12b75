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
     - Per-source queue occupancy, reserved and shared entries, one arbiter per subchannel
   * - Command queue
     - ``qs_cmd_queue``
     - cq
     - 2
     - 96 read and 64 write entries, address dependencies, forwarding, merge-slot and release bookkeeping
   * - Scheduler
     - ``qs_scheduler``
     - sch
     - 2
     - Per-bank-group winners, final pick, write batching, maintenance selection
   * - Timing engine
     - ``qs_timing_engine``
     - te
     - 2
     - Bank, bank-group and rank constraint counters, bank state, slot placement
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
     - Error log, per-device counters, device marks

``qs_subchannel`` instantiates the seven per-subchannel units. The unit tags form the source and destination part of signal names (``cq_phy_rd_tag``), and the suffix ``_q`` marks a flop output. Data outputs are registered at their source. The exceptions are the issue loop between the scheduler and the timing engine, the per-bank hints of the timing engine, the readies and slot numbers of the host-port handshakes, the write-buffer read mux in ``qs_subchannel``, and the tags that the command queue derives from its registered CAS input.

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
     - CAS and ACT issued and the source charged. Not used by admission yet.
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
     - Scrub read and write-back requests. Tied off.
   * - ``reg_sc_mr_req``, ``sc_reg_mr_rsp``
     - reg
     - ip
     - Mode-register mailbox request pulse and completion pulse.
   * - ``sc_reg_status``
     - sc
     - reg
     - Init done, quiescent, self-refresh state and per-cycle event pulses.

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
   * - ``sch_te_req``, ``te_sch_placed``
     - sch
     - te
     - Up to four picks per cycle and their placement result, combinational both ways.
   * - ``te_sch_act_rdy``, ``_rd_rdy``, ``_wr_rdy``, ``_pre_rdy``
     - te
     - sch
     - Per bank, the command would be legal at some slot of the next cycle.
   * - ``te_cq_bank_open``, ``te_cq_open_row``
     - te
     - cq, sch
     - Bank table after the previous cycle's placements.
   * - ``sch_cq_cas``, ``sch_cq_bank_evt``
     - sch
     - cq
     - CAS issued (queue, index, RD or WR, auto-precharge) and up to four bank events (ACT, PRE, auto-precharge, PREab).
   * - ``te_phy_slots``
     - te
     - phy
     - Eight command records of the cycle after placement.
   * - ``cq_phy_rd_tag*``
     - cq
     - phy
     - ``qs_rd_tag_t`` of the RD in ``te_phy_slots``, in the same cycle.
   * - ``cq_ecc_wr_tag*``
     - cq
     - ecc
     - ``qs_wr_tag_t`` of the WR in ``te_phy_slots``, in the same cycle.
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
     - sch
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
     - sch
     - Refresh or RFM request and its registered acknowledge. Urgent requests are held until acknowledged, others may be withdrawn.
   * - ``rh_sch_act_block``, ``sch_rh_act``
     - rh, sch
     - sch, rh
     - Per-bank ACT block and every ACT issued, with its row and source.
   * - ``sch_rh_hi_work``
     - sch
     - rh
     - Banks with queued high-class work, for the REFsb index choice (tied low until the scheduler drives it).
   * - ``rh_qa_service``
     - rh
     - qa
     - RFM billing, merged into the subchannel's service record.
   * - ``ip_sch_maint``, ``sch_ip_maint_ack``, ``ip_run``
     - ip
     - sch
     - Init, power, ZQ and mailbox commands, and permission to serve the queues.
   * - ``ip_sch_act_block``
     - ip
     - sch
     - Banks of ranks in self-refresh or waiting for the refresh after SRX, ORed into the refresh unit's ACT block.
   * - ``ip_rh_rank_asleep``
     - ip
     - rh
     - Ranks in self-refresh. Their interval counting and requests stop and their credits are held at zero.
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

A host port holds, per direction, a burst splitter and a small mapped-line FIFO, and per subchannel a four-entry request FIFO. The write side adds a four-entry write descriptor FIFO, a one-line staging register, one write buffer per subchannel (``qs_ram_1r1w``, 64 x 576 bits, line and strobes) with a 64-bit free map, and the B tracker of 32 outstanding bursts.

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

Admission keeps, per subchannel, the number of read and write entries held by each of its five sources (four ports and the RAS manager) and the total per queue. A shared capacity per queue, the queue depth minus the sum of the reserves, is registered from the configuration.

Each cycle, per subchannel, a round-robin arbiter (``qs_rr_arb``) grants one of ten requesters: the four host read FIFOs, the scrub read, the four host write FIFOs and the write-back. A requester is eligible when all of the following hold:

* the subchannel is not held (``sc_qa_hold``), and for a host port ``cfg.hold`` is clear,
* the queue total is below its depth,
* the source holds fewer entries than its reserve, or the queue's shared use is below the shared capacity.

The grant is the ready of the requester, and the insert is registered, so ``qa_sc_insert`` follows the grant by one cycle. Admission sets the source, the class (the port's programmed class, or SCRUB for the RAS manager) and clears ``urgent``. Retirements arrive one cycle after the command queue retires the entries, so occupancy can read one entry high for a cycle, never low.

Share buckets, hammer buckets and throttling, class preference at admission, escalation at admission and service billing are not built. ``sc_qa_service`` and the request fields other than the address, slot and ``full`` are not read. Age escalation is done in the command queue.

Command queue
-------------

The command queue holds a 96-entry read table and a 64-entry write table in flops. Each entry keeps its request (source, class, slot, DRAM address), a state, a row-hit flag, a 10-bit saturating age and its dependency links. The queue also holds a 16-bit merge-slot free map, an eight-entry release FIFO and one forward request register.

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
* A read whose youngest older write is partial, or a scrub read behind any write, enters BLOCKED on that write.
* Any other read enters NEED_RD.
* A write links every older read to the line that has no link yet, and it cannot issue its WR while any read links to it.
* A write records the youngest older write to the line and cannot issue its RD or WR until that write's WR has issued. The older entry is marked as having a younger write, so later inserts find the youngest one.

The row-hit flag starts from the timing engine's bank table, corrected by the bank events of the same cycle. Every entry then updates its flag from the four bank events each cycle: an ACT to its bank sets it when the row matches and clears it otherwise, a PRE or auto-precharge to its bank clears it, and a PREab clears it for the rank.

Scheduler summary
~~~~~~~~~~~~~~~~~

The summary of each entry is registered. It is the state of the entry after this cycle's insert, issue and merge events, so a read inserted in cycle t reaches stage one of the scheduler in cycle t + 1. A write sets ``cas_ok`` one cycle later, because the links from its older reads are only written in its insert cycle.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Field
     - Meaning
   * - ``valid``
     - Entry held. A read in FWD is not shown.
   * - ``cas_ok``
     - Read in NEED_RD. For a write, no older write to the line is pending, the write was not inserted this cycle, and either it is in NEED_RD with two free merge slots, or in NEED_WR with no linked read and room for two records in the release FIFO.
   * - ``need_rd``
     - Write in NEED_RD. Driven low for read entries.
   * - ``row_hit``
     - The bank is open on the entry's row.
   * - ``wr_dep``
     - Write that a BLOCKED read waits for.
   * - ``rd_dep``
     - Read that a younger write waits for.
   * - ``rd_blocked``
     - Read in BLOCKED, or write waiting for linked reads.
   * - ``urgent``
     - Age at or above ``esc_age``. Because the age saturates at 1023, an ``esc_age`` above 1023 does not escalate.
   * - ``cls``, ``src``, ``age``, ``addr``
     - Copied from the request.

A read-table entry shows ``need_rd`` set while it waits for its RD, so the scheduler's eligibility and pending-read count treat it as a read.

Issue
~~~~~

``sch_cq_cas`` arrives registered, one cycle after the timing engine placed the CAS, and the queue acts on it in that cycle.

* An RD from the read table retires the entry and sends its tag (destination ROB, or SCRUB for the RAS manager) to the PHY interface.
* An RD from the write table allocates the lowest free merge slot, sends a tag with destination MERGE and moves the write to WAIT_MERGE. ``ecc_cq_merge_done`` later moves it to NEED_WR.
* A WR retires the entry, sends its tag to the ECC write path and pushes a release record. Reads BLOCKED on that write move to NEED_RD in the same cycle.

Retire counts, the per-rank busy flags for refresh and the empty flag are registered.

Forwarding and release
~~~~~~~~~~~~~~~~~~~~~~

One forward is in flight at a time, taken from the lowest-index read in FWD. The request reads the write buffer only when the ECC forward FIFO has room, and ``qs_subchannel`` grants the shared write-buffer read port to it only in cycles that the ECC write path leaves free. On the grant the read retires, and the line reaches the ECC read path two cycles later.

The release FIFO pops its head once no read in FWD names the same write-buffer slot, so a slot that a forward still needs is held. The release is registered, so the host port frees a write-buffer slot two or more cycles after the WR tag, after the ECC write path has read it. The merge slot of a partial write is freed at the same pop. The merge-ok and release-ok conditions keep a margin of one because one CAS may be picked before its allocation shows in the summary.

Ordering rules
~~~~~~~~~~~~~~

* A read returns the data of the youngest write to its line that was inserted before it, by forwarding for a full write and by waiting for the WR of a partial one.
* A write issues its WR only after every older read to its line has issued its RD.
* Writes to one line issue in insertion order and are not merged. A younger write's RMW RD also waits for the older write's WR.
* A write that a BLOCKED read waits for may issue outside a drain batch (``wr_dep``), and the BLOCKED read does not count as pending for the drain decision.

Not built: write-back and scrub requests do not arrive, because the RAS manager does not generate them. The queue handles a RAS write as a partial write without a write-buffer slot.

Scheduler
---------

The scheduler picks, each cycle, at most one CAS (RD or WR, with or without auto-precharge), one ACT, one PRE and one maintenance command, in two stages.

Stage one
~~~~~~~~~

Stage one reads the registered queue summary and is registered at its output. An entry is eligible for a CAS or an ACT when it is valid, has ``cas_ok``, matches the current batch direction, and is not masked. Read-table entries follow the batch unless a write waits on them, RMW reads go at any time, and writes go during a drain or when a read waits on them. An entry is masked when it issued its CAS in the previous cycle, when its bank received a command in the previous cycle, or when its bank is being closed for maintenance.

* A CAS candidate is a row hit on an open bank whose timing engine hint for RD or WR is set. A bank at its hit cap stops taking hits while a miss waits for it.
* An ACT candidate is a miss on a closed bank whose ACT hint is set.
* A PRE candidate is an open bank whose PRE hint is set and that has a waiting miss and either no waiting hit or a capped hit streak, or that is being closed for maintenance.

For each of the 16 bank groups (two ranks of eight), a binary-tree max pick (``qs_sch_pick``) over all 160 entries chooses the CAS winner and the ACT winner by the key urgent, class, under the hit cap, age. The PRE winner of a group is chosen among its four banks, forced closes first, then banks with an urgent miss. The page policy sets auto-precharge on the CAS winner: always when closed, never when open, and when adaptive only if no other queued entry hits the same bank and row. An RMW RD never carries auto-precharge.

Stage two
~~~~~~~~~

Stage two picks among the 16 registered group winners of each kind in the same cycle as placement. No queue command is picked while ``ip_run`` is low, except a PRE that closes a bank for maintenance.

* A CAS winner is dropped when its bank changed or is being closed, when it is the entry or the bank group of the previous cycle's CAS, when it is an RD and the ECC credit is not available, or when it does not match the batch direction. The key is urgent, then same rank or rank switch allowed, then the entry key, then a round-robin bit for groups above the last CAS group.
* An ACT winner is dropped when its bank changed or is blocked, or when it is in the bank group of the previous cycle's ACT. The key is the entry key, then round robin.
* A PRE winner is dropped when its bank changed. A forced PRE is only issued while its close is still requested. The key is forced, then urgent.

The rank switch counter counts consecutive CASes that change rank. At the programmed limit the CAS key prefers the current rank. A limit of zero leaves switching free, and a hit cap of zero leaves streaks unlimited.

Maintenance
~~~~~~~~~~~

The init unit's request wins unless an urgent refresh waits. A refresh request is taken when it is urgent, or when no queued entry targets its banks. A request is ignored in the cycle its acknowledge is visible, because the requester still shows it then. While an all-bank or same-bank refresh, RFM or SRE is selected, its target banks are closed to CAS and ACT. If any target bank is open, an all-bank command is replaced by a PREab from the scheduler, and same-bank commands wait for the forced PREs. The maintenance command is sent when its banks are closed, and the acknowledge is registered.

Write batching
~~~~~~~~~~~~~~

The write occupancy counts write entries that do not wait for older reads, less the WRs of the last two cycles that the summary does not show yet.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Transition
     - Condition
   * - Start a drain
     - The write queue is full, or writes are queued and no read is pending, or occupancy reaches ``wq_high``. The last one is held off while a high-class read is pending after a cut.
   * - End a drain
     - Occupancy reaches zero, or reads are pending and occupancy is at or below ``wq_low``.
   * - Cut a drain
     - A high-class read is pending, the queue is not full and at least ``min_batch`` WRs were issued in the drain.

Issue results
~~~~~~~~~~~~~

The timing engine returns ``te_sch_placed`` combinationally. The scheduler registers the CAS issue and bank events for the queue, the RD issue for the ECC credit, the ACT event for the refresh unit, the maintenance acknowledges and the service record. Hit counters per bank count CASes since the bank's last ACT.

Not built: the RFM fields of the scheduler's service record are zero (the subchannel takes them from the refresh unit), and high-class ACTs are not exempt from a pending refresh.

Timing engine
-------------

The timing engine keeps, in flops, the state of each bank (open, row, earliest ACT, CAS and PRE), each bank group (earliest ACT, RD, WR) and each rank (power-down and self-refresh flags, earliest ACT, RD, WR, any command, same-bank refresh and exit, and the last four tFAW windows), plus a spill flag. Each counter holds the earliest legal CK slot counted from slot 0 of the current cycle. Counters are 13 bits wide, programmed values are in nCK, and every counter falls by eight each cycle, saturating at zero.

Placement
~~~~~~~~~

The picks of a cycle are placed in request order: CAS, ACT, PRE, then maintenance. Each pick takes the earliest free slot at or after its constraint, and a two-slot command (ACT, RD, WR, MRW, MRR) also needs the following slot. A two-slot command placed in slot 7 reserves slot 0 of the next cycle. Maintenance is placed after the last slot already taken in the cycle. Only the slot occupancy chains from one pick to the next, because the picks of one cycle never share a bank. The pairwise rules that remain are checked directly:

* a second pick to a bank that already has one in the cycle is not placed,
* a PREab after an ACT, RD or WR to its rank in the same cycle waits tRAS, tRTP or write recovery from that command,
* a refresh, RFM or SRE after an ACT, PRE or auto-precharge CAS to its rank in the same cycle is not placed.

A pick is also refused when its rank is absent or asleep, or when the bank state forbids it: an ACT to an open bank, a CAS to a bank that is not open on the pick's row, a PRE to a closed bank, or a refresh, RFM or SRE to a rank or bank index that has an open bank. A refused pick costs the slot, never a violation.

Constraint updates
~~~~~~~~~~~~~~~~~~

Write data ends CWL + 8 nCK after a WR, and the write-related constraints count from that point.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Command
     - Updates
   * - ACT
     - Bank open on the row. CAS after tRCD, PRE after tRAS, next ACT after tRC. Group ACT after tRRD_L, rank ACT after tRRD_S, tFAW window shifted.
   * - RD
     - Bank PRE after tRTP. Group RD after tCCD_L. Same rank RD after tCCD_S and WR after tRTW. Other rank RD after 8 + tRTRS and WR after tRTW + tRTRS.
   * - WR
     - Bank PRE after CWL + 8 + tWR. Group RD after CWL + 8 + tWTR_L and WR after tCCD_L_WR. Same rank RD after CWL + 8 + tWTR_S and WR after tCCD_S. Other rank WR after 8 + tRTRS, and RD after CWL + 8 + tRTRS − CL, but not less than 8.
   * - CAS with AP
     - Bank closed, ACT after the PRE point plus tRP.
   * - PRE, PREab
     - Bank (or every open bank of the rank) closed, ACT after tRP.
   * - REFab, RFMab
     - Rank blocked for tRFC (tRFC1 in 1x mode, tRFC2 in the 2x modes) or tRFMab.
   * - REFsb, RFMsb
     - Banks of the index blocked for tRFCsb or tRFMsb, rank ACT and next same-bank refresh after tREFSBRD.
   * - MRW, MRR, MPC
     - Rank blocked for tMRD, tMRR, or tZQLAT after a ZQ latch (one slot otherwise).
   * - PDE, SRE, PDX, SRX
     - Rank asleep with exit after tPD, then any command after tXP or tXS.

Outputs
~~~~~~~

The per-bank hints ``te_sch_*_rdy`` are set when the command is legal at some slot of the next cycle and the rank is awake, because stage one of the scheduler uses them one cycle ahead. The placed records go out registered as ``te_phy_slots``. The bank table and ``te_all_idle`` (every bank closed and no rank or bank timer running) are registered with the state.

The PHY read latency setting is not used here, because read data is matched by its valid phases.

Refresh and row hammer
----------------------

``qs_refresh_rh`` holds the refresh credits and the request to the scheduler. Three parts sit beside it: ``qs_rh_raa`` (RAA counts), ``qs_rh_tracker`` (row trackers) and ``qs_rh_bill`` (RFM billing). Every output is registered.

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
   * - ``sch_rh_act``
     - in
     - ACT placed in the previous cycle, with bank, row and source.
   * - ``rh_sch_maint``, ``sch_rh_maint_ack``
     - out, in
     - Refresh or RFM request and its registered acknowledge.
   * - ``rh_sch_act_block``
     - out
     - Per-bank ACT block.
   * - ``rh_qa_service``
     - out
     - RFM billing, only the RFM fields set.
   * - ``rh_refab_pulse``, ``rh_refsb_pulse``, ``rh_rfm_pulse``
     - out
     - One cycle per acknowledged command, for the statistics counters.

Credits and refresh choice
~~~~~~~~~~~~~~~~~~~~~~~~~~

An interval timer advances eight nCK per cycle and ticks once per tREFI (tREFI1 in 1x mode, tREFI2 in both 2x modes). A tREFI of eight nCK or less ticks every cycle. The timer also reports when it is in the second half of the interval.

The credit is a six-bit signed count per rank and bank index, eight in all. A tick adds one to every present index, and an acknowledged REFab subtracts one from every index of its rank, a REFsb from its own index. Indexes absent with 8 Gb devices and the absent rank stay at zero. Rank 1 adds one to its credit for the urgency and due tests in the second half of the interval, which staggers the ranks by half an interval.

Each rank computes a request kind and a bank index from its credits, ``cq_rank_busy`` and the OR of ``sch_rh_hi_work`` over the eight bank groups of each index. The kinds rank as in the specification: urgent refresh, blocking RFM, due REFsb, RFM, pull-in. In REFsb mode the index is found by a rotating find-first over four bits, starting after the rank's last REFsb, on the candidates without high-class work if there are any.

RFM choice
~~~~~~~~~~

Per-bank needs from the RAA counts and the trackers are ORed over the bank groups of each rank and index. In REFsb mode the eight rank and index pairs are the RFM targets, and in the REFab modes each rank is one target, kept in the index 0 position. A rotating find-first over the eight positions picks among the blocking targets, or among all targets with a need, starting after the previous RFM.

Request and acknowledge
~~~~~~~~~~~~~~~~~~~~~~~

The best of the rank choices and the RFM choice is loaded into the request register when it is empty. The scheduler acknowledges, one cycle later, the request that it saw in the cycle it placed the command, so the acknowledge always refers to the request register's contents, which are kept after the valid bit falls. A request that is not urgent is withdrawn when a better kind appears. Nothing is loaded in the cycle after a withdrawal, because the withdrawn request may still be acknowledged then, nor in the cycle of an acknowledge, because the credits and counts have not yet seen it. Urgent requests stay until acknowledged.

An acknowledge produces a mask of the covered banks (a rank, or a rank and index), which drives the credit update, the RAA decrement, the tracker clear, the billing and the rotation pointers.

RAA counts
~~~~~~~~~~

``qs_rh_raa`` keeps a 10-bit count per bank in flops. An ACT adds one, saturating, and an acknowledge subtracts RH_RAA_DEC or RAAIMT from every covered bank, floored at zero. The increment is applied before the decrement when both arrive in one cycle, which matches command order because an ACT and a refresh of the same bank are never placed in one cycle. Request and block flags are compares on the registered counts.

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

``qs_rh_bill`` counts ACTs per rank, bank index and source in 12-bit saturating counters, which are the per-bank counts of the specification summed over the eight bank groups. The sums are kept instead of the per-bank counts because every RFM covers whole bank indexes, so the per-bank counts of one index are always cleared together and only their sum is ever read. On an RFM acknowledge the covered counts (with an ACT of the same cycle) are summed per source and registered, and the counts are cleared. In the next cycle the source with the largest sum, the lowest on a tie, is found, and ``rh_qa_service`` carries it with tRFM rounded up to cycles, two cycles after the acknowledge. A zero sum leaves ``rfm_valid`` low. The subchannel merges the RFM fields into the scheduler's service record field by field.

ACT block
~~~~~~~~~

``rh_sch_act_block`` is registered from three sources: a bank whose RAA count is at RAAMMT, every bank of a target whose tracker has reached ROW_THRESHOLD, and the banks in the tracker pipeline. For an ACT placed in cycle P the scheduler masks the bank in P + 1, the pipeline covers P + 2 to P + 4, and a threshold flag set by that ACT blocks from P + 5.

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

A burst from the PHY interface arrives with its tag in cycle A. The syndrome is computed from the raw burst in A and registered with it.

* A+1: a line for the reorder buffer is written there unchecked (``done`` low, or high when ECC is off). A line for the merge buffer is written there. The syndrome is judged zero, poison or other.
* A+2: the status of a line that needs no decoding goes to the reorder buffer (OK, or POISON, or ERR for a nonzero syndrome in detect mode), ``ecc_cq_merge_done`` goes to the queue, and an event for a nonzero syndrome goes to the RAS manager.

MRR bursts go to the init unit and bypass ECC. Scrub lines produce an event only.

Decoder and correction buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In correct mode a line with a nonzero syndrome other than the poison syndrome is written into the correction buffer at its lowest free slot. The burst goes into a 32 x 640 RAM, the syndrome and tag into a 32 x 176 RAM, and the slot number into a decode-order FIFO. The decoder takes one line at a time.

* ``qs_ecc_bm`` runs inversionless Berlekamp-Massey, one of 16 rounds per cycle.
* ``qs_ecc_chien`` computes the evaluator, then tests eight positions per cycle over ten groups and applies Forney at each root. It overlaps with the next Berlekamp-Massey run.
* The line fails when the locator degree differs from the BM length or from the number of roots found, when the length exceeds eight, when the locator is degenerate, or when a repeated root is found.

The result stage reads the buffered burst, XORs the error pattern and counts corrected symbols per device. The corrected line leaves in a cycle with no line in the arrival or syndrome stage, so DRAM data does not wait. A corrected line overwrites its raw copy in the reorder buffer with ``done`` set, a failed line gets POISON status, and a merge line is written corrected into the merge buffer with its poison flag. The decoder completes one line about every 18 cycles, and a corrected line leaves about 35 cycles after its arrival. Both figures are estimated from the state machines, not measured.

Credits
~~~~~~~

The read path holds one credit per correction-buffer slot. A credit is taken for every RD (host, scrub or RMW) when the scheduler reports the issue, and returned when the line's syndrome is judged without decoding, or when its decoded result leaves. ``ecc_sch_rd_credit_ok`` is registered and requires two credits, because one RD may be picked before its issue is counted.

Poison and modes
~~~~~~~~~~~~~~~~

Poison is the check pattern ``ECC_POISON_CHECK`` added to the check symbols. A poisoned line has the constant syndrome ``ECC_POISON_SYN``, which the read path compares against.

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - Mode
     - Nonzero syndrome
     - Poison syndrome
     - Old line of an RMW
   * - Off
     - Data returned OK, no event
     - Data returned OK, no event
     - Never poisoned
   * - Detect
     - ERR status, event DETECTED
     - POISON status, event POISON
     - Poisoned when the syndrome is nonzero
   * - Correct
     - Decoded. Corrected data, event CORRECTED, or POISON status and event UNCORR
     - POISON status, event POISON
     - Poisoned when the syndrome is poison or decoding fails

Forwarded lines
~~~~~~~~~~~~~~~

A forwarded line arrives from the write buffer two cycles after its grant and waits in a four-entry FIFO. It is written into the reorder buffer, complete and OK, in a cycle in which no DRAM line for the reorder or merge buffer arrives and no decoded line leaves.

Not built: the erasure stage, so device marks are not used by ECC, and the decoder corrects up to eight symbol errors only. ``ecc_mode`` is the only configuration field read.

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

``dfi_cmd`` is ``te_phy_slots`` registered, so a command placed in cycle t is on the DFI in cycle t + 2.

Write data
~~~~~~~~~~

Each WR seen in ``te_phy_slots`` pushes its data start into a 64-entry target FIFO: the DFI cycle and phase given by the WR slot plus CWL plus the PHY write latency. Encoded bursts arrive from ECC four cycles after the WR tag. A burst that is due in the cycle it arrives bypasses the queue. Otherwise it goes into a four-entry prefetch FIFO while that has room and nothing waits in the RAM, and into a 64 x 640 burst RAM after that. The RAM refills the prefetch FIFO. At the due cycle the burst is rotated to its start phase, and the phases past phase 7 are sent in the next cycle. ``dfi_wrdata`` and ``dfi_wrdata_en`` are registered.

The path from the WR pick to the due cycle must cover the four ECC stages, so CWL plus the PHY write latency must be at least 32 nCK. The register block refuses to start with a smaller setting.

Read data
~~~~~~~~~

RD tags from the queue and MRR tags from the slots enter a 64-entry tag FIFO in slot order. Valid read phases are gathered in order, and every eighth phase completes a burst. Phases past the eighth in one cycle start the next burst. A completed burst is registered with the tag at the head of the FIFO and goes to ECC, or to the init unit for an MRR (phase 0, bits 7:0). DDR5 returns reads in command order on a subchannel, so no other matching is needed.

Init and power
--------------

The init unit starts when ``cfg.start`` rises and returns to idle when it falls.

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
     - Raises the admission hold and loads a settle counter of six cycles. SRE once the counter is zero, the rank has no queued work and no ZQ is in progress.
   * - PD
     - PDX when work, a refresh request, a mailbox command, an owed ZQ or a self-refresh cause appears.
   * - SR
     - SRX when the exit rule holds. Asserts ``ip_rh_rank_asleep`` and the rank's ACT block.
   * - SR_REFRESH
     - REFab, with the ACT block still set. Its acknowledge returns the rank to ACTIVE.

The refresh unit treats a rank in self-refresh as absent (no intervals, refresh or RFM requests) and clears its credits, and it withdraws a loaded request for a rank that falls asleep, even an urgent one. The subchannel hides a refresh request for a powered-down rank from the scheduler, because an urgent refresh wins maintenance selection and the timing engine would veto it for as long as the rank stays down. The power logic still sees the ungated request and sends PDX, after which the refresh goes through.

The hold uses one settle counter instead of a handshake with admission. Six cycles cover the path from ``ip_qa_hold`` through admission to ``cq_rank_busy`` with margin, and a request that slips through is drained like any other before SRE.


Registers
---------

The register block is an APB4 slave with two-cycle transfers, described in :doc:`registers`. Address decode, error and read data are registered in the setup phase, and writes take effect in the access phase. Storage registers form one indexed file with a reset value and writable mask per register. The configuration bundle is decoded from that file without further registers, except ``cfg.start``.

Setting the start bit runs a three-cycle configuration check. When it passes, ``cfg.start`` rises. When it fails, the cause bits and the configuration-error interrupt are set. The check refuses:

* overlapping address-map runs, or runs that do not cover the configured line bits,
* CWL plus PHY write latency below 32 nCK,
* reserved ECC or refresh mode encodings,
* a zero value of tRCD, tRP, tRAS, tRC, tCCD_S, tCCD_L, tRFC1 or tREFI1,
* read or write reserves that sum to more than the queue depth less four.

A write to a quiescent-only register during the check restarts it. The block reports quiescent when the hold bit is set, admission and all ports are idle, and both subchannels have an empty queue, all banks closed and idle timers, and an idle PHY interface and ECC. Note that admission stops at hold but nothing precharges open banks, so with the open page policy quiescence waits for the next refresh to close them. Interrupt causes are sticky, cleared by writing ones, and gated by the enable register.

RAS manager
-----------

The RAS manager receives one error event per subchannel per cycle. It counts corrected symbols per subchannel, rank and device in saturating 16-bit counters, and it keeps the first error (until software clears the log) and the most recent one. The device of a log record is the lowest-numbered device with a corrected symbol. When both subchannels report in one cycle, subchannel 0 is logged first. Corrected, uncorrected (including detected) and poison events raise their interrupt causes. Device marks per subchannel and rank are set only by software, and a device number past the last device clears the mark.

Not built: automatic marking, the mark-logging cause, patrol scrub, write-back requests and the dropped-write-back count.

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
   * - Correction buffer, syndromes and tags
     - ``qs_ecc_rd``
     - 2
     - 32 x 176
     - 3
   * - Write burst queue
     - ``qs_phy_if``
     - 2
     - 64 x 640
     - 10

The row tracker RAM is not built.

Latencies
---------

The figures below are counted from the register stages in the RTL with an idle controller, ECC in correct mode and a clean line. They assume a read-table entry that the scheduler can issue (see Command queue). DRAM timing uses CL 48, tRCD 47 and a PHY read latency of 16 nCK, and the read data is taken to start CL plus the PHY read latency after the RD slot, as the testbench device model does. Cycle 0 is the AR handshake.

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
     - Entry summary valid, stage one picks the ACT.
   * - 6
     - sch, te
     - Stage two and placement of the ACT in slot 0.
   * - 7
     - te, cq
     - ACT in ``te_phy_slots``, bank open, ACT event into the queue.
   * - 8
     - phy
     - ACT on the DFI. Row hit visible in the summary.
   * - 10
     - sch
     - RD hint set (within one cycle of tRCD), stage one picks the RD.
   * - 11
     - sch, te
     - RD placed in slot 7, tRCD after the ACT.
   * - 12
     - cq, phy
     - RD tag pushed into the tag FIFO.
   * - 13
     - phy
     - RD on the DFI, slot 7.
   * - 21 to 22
     - phy
     - Data phases, CL + 16 nCK after the RD. The burst is complete in cycle 22.
   * - 23
     - ecc
     - Burst and tag arrive, syndrome computed.
   * - 24
     - ecc, rr
     - Raw line written into the reorder buffer.
   * - 25
     - ecc, rr
     - OK status, line picked and read from the RAM.
   * - 26
     - rr
     - Line in the output FIFO.
   * - 27
     - rr
     - First R beat valid.

An idle read to an open row skips the ACT and the tRCD wait. Its RD is placed in cycle 6 and is on the DFI in cycle 8, and the first R beat is valid in cycle 21 for an RD in slot 0. The controller adds 13 cycles to the DRAM time: four from AR to insert, four from insert to the first command on the DFI, and five from the last read data phase to the first R beat. With ECC off the read return completes a cycle earlier, so the last figure is four.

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

B does not wait for the write to reach DRAM. The write is inserted in cycle 4 and becomes eligible in cycle 6, and the drain rules decide when its WR issues. A WR placed in cycle t is on the DFI in cycle t + 2, its burst leaves ECC in cycle t + 5, and its data phases follow the WR slot by CWL plus the PHY write latency.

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
     - One grant per subchannel and only to a valid requester, insert follows every grant, retirements do not exceed held entries, no insert overfills a queue.
   * - ``qs_cmd_queue_chk``
     - Each CAS, RMW RD, WR, forward and merge done targets an entry in the right state, write order and RMW order per line, write-buffer slots released once and forwarded only while held, fresh slots at insert, no insert into a full table.
   * - ``qs_scheduler_chk``
     - Each request position carries its own command kind, no queue work while the init unit holds the run, an urgent refresh blocks ACT and CAS to its rank, no CAS twice in a row from one entry, issue outputs consistent with each other, acknowledge pulses single and exclusive.
   * - ``qs_timing_engine_chk``
     - Placed picks were requested, placed commands appear in the slots the next cycle, one command per kind and no overlapping CA slots, slot 0 free after a spill.
   * - ``qs_refresh_rh_chk``
     - Refresh credits within the postpone and pull-in limits, command kind matching the refresh mode, requests only to a present rank, urgent requests held until acknowledged and every request dropped after, nothing loaded in the cycle after a withdrawal, no ACT to a blocked bank, banks at RAAMMT blocked, billing only in the RFM fields and only after an RFM.
   * - ``qs_ecc_chk``
     - Control outputs known, credit bounds and RD issue only with credit, correction-buffer and forward FIFO room, decoded lines only in cycles free of DRAM data, write pipeline timing (fetch one cycle and burst four cycles after the tag), no merge fill and read on one slot in one cycle.
   * - ``qs_read_return_chk``
     - Allocation and R payloads held, nonzero beat counts, completions address held incomplete lines, output FIFO room, no R while idle, round-robin bound on an eligible line.
   * - ``qs_phy_if_chk``
     - One WR, RD and MRR per cycle with its second slot empty, RD tag in the cycle of its RD, room in the target FIFO, burst RAM, prefetch FIFO and tag FIFO, each write burst on time and ahead of its target, no overlap between head and tail phases, a tag for every completed burst.
   * - ``qs_init_power_chk``
     - Init handshake out of reset, no command in reset, maintenance request held until acknowledged, run only after start and only with init done, single response pulses, hold only while running, self-refresh status consistent with the refresh hold and the ACT block, only PDX or SRX requested for a sleeping rank, every rank active after a stop, single entry and exit pulses.
   * - ``qs_regs_chk``
     - APB protocol from the master, ready in each access and error only in the access phase, start and running consistent with the check, quiescent-only writes refused while running, mailbox and mark pulses.
   * - ``qs_ras_chk``
     - Outputs known, no scrub or write-back requests, only the logging interrupt causes, first error held until cleared, marks name a valid device, device counters do not decrease.
