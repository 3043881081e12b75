Quickstep-DDRC interface specification
======================================

Quickstep-DDRC is a DDR5 RDIMM memory controller for one channel made of two 40-bit subchannels with x4 devices. It has four AXI4 slave ports of 512 bits, an APB4 register port and one DFI-style phase-slot interface per subchannel. This document specifies what is seen at those ports, fully enough to build a testbench from. The register map is given in :doc:`registers`.

Clock and reset
---------------

The block has one clock, ``clk``, at up to 360 MHz, which is one eighth of the DDR5 CK. Every port is synchronous to ``clk``.

``rst_n`` is active low and asynchronous. Its deassertion is synchronized inside the block, so the logic leaves reset two ``clk`` edges after ``rst_n`` rises. While the logic is in reset, every ``ready`` and ``valid`` output of the AXI ports is low, ``PREADY`` is low, ``irq`` is low, every DFI command slot is empty, ``dfi_wrdata_en`` is low and ``dfi_reset_n`` is low. The first transfer may be offered in the first cycle after ``rst_n`` rises and is accepted once the synchronizer has released the logic.

A reset loses the contents of every queue and buffer, every register returns to its reset value, and the DRAM contents are lost because the power-up sequence reruns with ``dfi_reset_n``. Outstanding AXI transactions are abandoned without a response. A master must reset its own side of the AXI ports together with the controller. The PHY is reset together with the controller and returns no read data for a command sent before the reset.

AXI4 host ports
---------------

.. list-table::
   :header-rows: 1

   * - Property
     - Value
   * - Address width
     - 40 bits
   * - Data width
     - 512 bits, 64 strobes
   * - ID width
     - parameter ``ID_W``, default 8
   * - RUSER
     - 1 bit per beat, set for poisoned data
   * - Burst types
     - INCR, WRAP, FIXED; AxBURST = 3 is treated as INCR
   * - Burst length
     - 1 to 256 beats
   * - Beat size
     - 1 to 64 bytes, aligned or unaligned start
   * - AxLOCK
     - exclusive access is performed as a normal access and answered OKAY
   * - AxCACHE, AxPROT, AxQOS
     - ignored

Beat addresses follow the AXI4 rules for the burst type. Consecutive beats of a burst that fall in one 64-byte line are served by one line access. For writes the line access carries the union of their strobes, and a later beat's bytes replace an earlier beat's bytes. For reads every beat of the line access carries the whole 64-byte line on all byte lanes. A FIXED burst is therefore served by one line access.

Write responses of a port leave in AW order, whatever their IDs. Read data of one ID leaves in AR order. Read data of different IDs may be returned in any order, and whole lines of different IDs may interleave. The beats of one line access are never interleaved with other beats.

A write burst's B response is sent after every line of the burst has been placed in a command queue. BRESP is DECERR when any line of the burst lies beyond the configured capacity and OKAY otherwise. Lines within capacity are written in both cases.

.. list-table:: Read responses
   :header-rows: 1

   * - Line outcome
     - RRESP
     - RUSER
   * - clean or corrected
     - OKAY
     - 0
   * - uncorrectable, or the line was written poisoned (in detect and correct modes)
     - SLVERR
     - 1
   * - other error detected in ECC detect mode (data returned uncorrected)
     - SLVERR
     - 0
   * - beyond the configured capacity (data is zero)
     - DECERR
     - 0

WREADY may wait for the burst's AW handshake, as AXI4 allows. A write burst's data is accepted into a write buffer of 64 lines per port and subchannel. A read burst waits at AR until the port's reorder buffer has room for its lines, and R back-pressure fills only that port's reorder buffer.

Address map
-----------

The line address is AXI address bits 39:6. The DRAM coordinates of a line are its subchannel, rank, bank group, bank, row and column, where the column counts 64-byte bursts (C10 to C4), so a row holds 128 lines.

Each field takes a contiguous run of line-address bits starting at its programmed offset (AMAP_OFF0, AMAP_OFF1). The column may be split into a low run of COL_LO_W bits and a high run of 7 - COL_LO_W bits, and its value is the high run above the low run. Field widths follow from DRAM_CFG:

.. list-table::
   :header-rows: 1

   * - Field
     - Width
   * - subchannel
     - 1
   * - rank
     - 1 with RANK2 set, else 0
   * - bank group
     - 3
   * - bank
     - 1 for 8 Gb, else 2
   * - row
     - 16 for 8 Gb and 16 Gb, 17 for 32 Gb, 18 for 64 Gb
   * - column
     - 7, as COL_LO_W low bits and 7 - COL_LO_W high bits

Let N be the sum of the widths. A legal map places the runs so that they do not overlap and cover line-address bits 0 to N-1 exactly. The register block refuses to start with any other map. A line address of 2^N or more lies beyond the configured capacity. Such a line gets DECERR and never reaches DRAM.

After extraction the subchannel, rank, bank-group and bank bits are each XORed with the parity of the row ANDed with their mask (AMAP_XOR_*). Mask bits at or above the row width are ignored, the rank mask is ignored with one rank, and the bank bit 1 mask is ignored for 8 Gb devices. The row is never changed by hashing, so the map stays a bijection between line addresses below 2^N and DRAM coordinates.

Memory ordering
---------------

Each access to a line takes effect at one instant, its serialization point. Every read returns the line as left by all writes to that line serialized before it, each write changing only the bytes whose strobes are set. The serialization points of the accesses to one line are in one total order, which satisfies these bounds:

* a write's point lies after its AW handshake and before its B handshake,
* a read's point lies after its AR handshake and before the first R beat of that line.

Any order within these bounds can occur. Two writes to one line whose windows overlap may therefore take effect in either order, and a read whose window overlaps a write's window may see the line before or after that write. A write whose B handshake completed before a read's AR handshake, on any port, is always visible to that read. Accesses to different lines are not ordered with each other beyond the AXI rules of each port.

The controller serializes the accesses of a subchannel in the order in which they enter its command queues. That order is kept by these rules, which hold wherever two accesses meet on one line:

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - read after full-line write
     - the read returns the write's data, taken from the write buffer without a DRAM access, also before power-up has finished
   * - read after partial write
     - the read waits until the write has been issued to DRAM, then reads the line
   * - write after read
     - the write's data reaches DRAM only after the older read has been issued
   * - write after write
     - each write has its own queue entry, and writes reach DRAM in queue order; they are never merged
   * - partial write
     - read-modify-write: the old line is read, corrected, merged by strobe and written back with new check bits
   * - write over an uncorrectable line
     - a partial write is written poisoned, so later reads of the line answer SLVERR with RUSER set until a full-line write replaces it

A read that waits for a write, and a write that waits for older reads, are both served across the read and write batches of the scheduler (Scheduling). A sequence of reads followed by writes to the same lines therefore always completes. With the performance timing set, refresh on and no other traffic, a port that reads 64 lines of one bank and then writes the same 64 lines receives its last B response and last R beat within 2,000 cycles of the last address handshake.

The contents of a line that has not been written since reset are undefined, and reading one may report an error. Software writes memory before reading it.

DFI-style phase-slot interface
------------------------------

Each subchannel has its own interface. In every ``clk`` cycle it carries eight command slots, eight write-data phases and eight read-data phases. Slot and phase k of cycle T fall on CK cycle 8T + k, which is the time base (in nCK) of every rule below.

.. list-table:: Signals, per subchannel
   :header-rows: 1

   * - Signal
     - Direction
     - Width
     - Meaning
   * - dfi_cmd[k]
     - out
     - qs_dfi_cmd_t
     - command record of slot k
   * - dfi_wrdata[k]
     - out
     - 80
     - beats 2j (bits 39:0) and 2j+1 (bits 79:40) of a write burst in phase k
   * - dfi_wrdata_en[k]
     - out
     - 1
     - phase k carries write data
   * - dfi_rddata[k]
     - in
     - 80
     - two beats of a read burst in phase k, same layout
   * - dfi_rddata_valid[k]
     - in
     - 1
     - phase k carries read data
   * - dfi_reset_n
     - out
     - 1
     - DRAM reset, active low
   * - dfi_init_start
     - out
     - 1
     - asks the PHY to initialize
   * - dfi_init_complete
     - in
     - 1
     - the PHY is ready for commands

A beat is 40 bits. Bits 31:0 are DQ[31:0] and bits 39:32 are CB[7:0].

.. list-table:: Command record (qs_dfi_cmd_t)
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - valid
     - 1
     - the slot holds a command
   * - cmd
     - 5
     - command code, see below
   * - rank
     - 1
     - chip select
   * - bg, ba
     - 3, 2
     - bank group and bank (same-bank commands use ba as the bank index in every group)
   * - row
     - 18
     - ACT row
   * - col
     - 7
     - RD and WR burst column, C10 to C4
   * - ap
     - 1
     - auto-precharge on RD and WR (RDA, WRA)
   * - mr_addr, mr_data
     - 8, 8
     - MRW and MRR mode register and data
   * - mpc_op
     - 8
     - MPC opcode (0x05 ZQCAL start, 0x04 ZQCAL latch)

.. list-table:: Command codes
   :header-rows: 1

   * - Code
     - Command
     - Slots
   * - 1
     - ACT
     - 2
   * - 2
     - RD, RDA
     - 2
   * - 3
     - WR, WRA
     - 2
   * - 4
     - PRE (one bank)
     - 1
   * - 5
     - PREab (every bank of the rank)
     - 1
   * - 6
     - REFab
     - 1
   * - 7
     - REFsb (bank ba of every group)
     - 1
   * - 8, 9
     - RFMab, RFMsb
     - 1
   * - 10
     - MRW
     - 2
   * - 11
     - MRR
     - 2
   * - 12
     - MPC
     - 1
   * - 13, 14
     - PDE, PDX
     - 1
   * - 15, 16
     - SRE, SRX
     - 1

A two-slot command is placed in its first slot, and the following slot is empty. Every timing rule is measured from a command's first slot.

Command slots
~~~~~~~~~~~~~

The controller gives each kind of command a fixed slot in the cycle, so that one cycle carries at most one command of each kind and no command crosses a cycle boundary.

.. list-table::
   :header-rows: 1

   * - Kind
     - Commands
     - Slot
   * - CAS
     - RD, RDA, WR, WRA, MRR
     - 0 (and 1)
   * - Maintenance
     - PREab, REFab, REFsb, RFMab, RFMsb, MRW, MPC, PDE, PDX, SRE, SRX
     - 2 (and 3 for MRW)
   * - PRE
     - PRE
     - 5
   * - ACT
     - ACT
     - 6 (and 7)

The slots are a property of the controller, not of the interface. The PHY accepts any command in any slot, and the testbench checks every rule in nCK whatever slots carry the commands.

Because the slots are fixed, the controller applies each rule in whole cycles. A command of kind B may follow a command of kind A that is n cycles earlier only when 8n + slot(B) − slot(A) is at least the rule's length t in nCK, so a rule costs at most seven nCK more than its programmed value and is never met early. A rule whose length is t = 0 is met by the next cycle. For the performance timing set, ACT to RD is 50 nCK (tRCD 47), PRE to ACT 49 (tRP 47), RD to PRE 29 (tRTP 22), WR to PRE 141 (CWL + 8 + tWR), and tCCD_S, tRRD_S and tFAW lose nothing.

Two commands of one cycle never depend on each other through a rule, because the controller only combines kinds in one cycle as this table allows:

.. list-table:: Commands that may share a cycle
   :header-rows: 1

   * - Pair
     - Allowed
   * - CAS and ACT
     - always, because a CAS needs an open bank and an ACT a closed one
   * - CAS and PRE
     - when they are to different banks
   * - ACT and PRE
     - always, because both need the bank in opposite states
   * - REFab, RFMab, REFsb or RFMsb with a CAS or PRE
     - always (the covered banks are closed, so the CAS and PRE are to other banks)
   * - REFab, RFMab, REFsb or RFMsb with an ACT
     - when the ACT is to the other rank
   * - PREab, MRW, MPC, PDE, PDX, SRE or SRX with a CAS, ACT or PRE
     - when the other command is to the other rank
   * - MRR with a CAS
     - never, because the MRR takes the CAS slot
   * - MRR with an ACT or PRE
     - when the other command is to the other rank

A rule between two commands therefore always spans at least one cycle boundary, and the per-pair table of Timing rules holds between commands of different cycles.

Write data of a WR in slot s of cycle T starts at CK 8T + s + CWL + PHY_WRLAT and takes eight consecutive phases, so a burst can straddle two cycles. The PHY model returns read data of a RD in slot s of cycle T starting at CK 8T + s + CL + PHY_RDLAT, in eight consecutive phases with ``dfi_rddata_valid`` set. An MRR returns a burst at the same latency, with the mode-register value in beat 0, DQ[7:0].

At power-up the controller holds ``dfi_reset_n`` low for the time set by INIT_CFG.RESET_CYCLES, raises it, raises ``dfi_init_start`` and waits for ``dfi_init_complete``. After INIT_CKE.CKE_CYCLES cycles it writes the MR table (MRW) in table order, each entry to every configured rank before the next entry, then runs ZQ calibration (MPC ZQCAL start, tZQCAL, MPC ZQCAL latch) on one rank after the other, rank 0 first. Host traffic starts after tZQLAT. The PHY model must keep ``dfi_init_complete`` high once raised until ``dfi_reset_n`` falls.

Timing rules
------------

The controller never issues a command that breaks one of these rules with the programmed values. Times are in nCK between the first slots of the commands named. A burst is 8 nCK on the data bus.

.. list-table::
   :header-rows: 1

   * - Rule
     - Scope
     - Constraint
   * - tRCD
     - bank
     - ACT to RD or WR
   * - tRAS
     - bank
     - ACT to PRE (also the internal precharge of RDA and WRA, and PREab)
   * - tRP
     - bank
     - PRE to ACT, and every bank of the rank precharged for tRP before REFab or RFMab, and every bank of the index before REFsb or RFMsb
   * - tRC
     - bank
     - ACT to ACT
   * - tRTP
     - bank
     - RD to PRE
   * - tWR
     - bank
     - WR + CWL + 8 + tWR to PRE
   * - RDA, WRA
     - bank
     - the bank precharges at the earliest time a PRE would be legal, and tRP runs from there
   * - tRRD_L, tRRD_S
     - rank
     - ACT to ACT, same bank group or different bank groups
   * - tFAW
     - rank
     - at most four ACTs in any window of tFAW
   * - tCCD_L, tCCD_S
     - rank
     - RD to RD and WR to WR, same or different bank group
   * - tCCD_L_WR
     - rank
     - WR to WR in the same bank group
   * - tWTR_L, tWTR_S
     - rank
     - WR + CWL + 8 + tWTR to RD, same or different bank group
   * - tRTW
     - subchannel
     - RD to WR, any ranks
   * - tRTRS
     - subchannel
     - gap on the data bus between bursts of different ranks, so CAS to CAS of different ranks is at least 8 + tRTRS in the same direction, and the data of a WR (from WR + CWL) ends tRTRS before a later RD's data (from RD + CL) starts, both at the DRAM
   * - tRFC1, tRFC2
     - rank
     - REFab to any command to the rank (tRFC2 in the 2x refresh modes)
   * - tRFCsb, tREFSBRD
     - rank
     - REFsb to ACT, REFsb and RFMsb of its bank index and to REFab, RFMab and SRE to the rank (tRFCsb), and to ACT of any other bank (tREFSBRD)
   * - tRFMab, tRFMsb
     - rank
     - RFMab to any command to the rank (tRFMab), and RFMsb to ACT, REFsb and RFMsb of its bank index and to every other maintenance command and MRR to the rank, except a REFsb or RFMsb of another index (tRFMsb)
   * - tMRD, tMRR
     - rank
     - MRW or MRR to the next command to the rank
   * - tZQCAL, tZQLAT
     - rank
     - ZQCAL start to latch, and latch to the next command
   * - bank state
     - bank
     - ACT only to a precharged bank, RD and WR only to a bank open on the addressed row, REFab and RFMab only with every bank of the rank precharged

The rules are applied exactly as listed only for settings with tRTRS of at most 8 nCK and with tRRD_L, tCCD_L and tWTR_L at least tRRD_S, tCCD_S and tWTR_S. The start-time checks refuse other settings (STATUS cause bits 16 and 17). A larger tRTRS would let a rank that issues a CAS every second cycle hold off every CAS of the other rank without bound.

Scheduling
----------

The scheduler of each subchannel chooses among its queued requests by the rules below, within the timing rules and the escalation rule of Quality of service. SCHED0, SCHED1.RANK_SWITCH_LIMIT and DRAM_CFG.PAGE_POLICY set them.

A row that the scheduler opens for a request is not closed for a request to another row of its bank before a CAS to that bank has issued. The exceptions are an ordinary read that opened the row while a write drain runs, an ordinary write that opened it while reads are batched, and any row from 129 cycles after its ACT (192 at the latest). While the bank needs an RFM before its next ACT, the two exceptions of the batch direction do not apply, and the row is kept until the CAS of the request that opened it. Closes for refresh and self-refresh are not held back. A close for an RFM while no refresh is urgent waits, in either batch direction, until the request that opened the row has issued its CAS, the row has served HIT_CAP CASes, or 129 cycles have passed since its ACT (192 at the latest). Such a read then issues its RD during a write drain, and such a write its WR while reads are batched. The close turns immediate when a refresh falls urgent. An escalated request to another row closes a row once it has served a CAS or its hold has ended.

From the sixth cycle after a request to another row of a bank enters the command queue, and for as long as that request can issue in the current batch direction, the open row serves at most SCHED0.HIT_CAP CASes after its ACT (0: no cap). A written HIT_CAP applies from the cycle after it reaches the scheduler, so at most two CASes chosen under the old cap may still follow.

Apart from the cases of Memory ordering and a write that opened a row that an RFM closes (above), writes issue in drains. A drain starts when the write queue is full, when writes are queued and no read is pending, when WQ_HIGH writes are queued, or when an escalated write is queued. It ends when no write is left, or when reads are pending, at most WQ_LOW writes are queued and no escalated write is. A high-class or escalated read ends it once MIN_BATCH WRs have issued in it. While the write queue is full, a drain does not end. After a drain that such a read has ended, WQ_HIGH and escalated writes start no drain until no high-class or escalated read is pending. Writes that wait for an older read are not counted, and reads that wait for a write are not pending.

After RANK_SWITCH_LIMIT consecutive CASes that each change rank, a CAS to the rank of the last CAS is preferred above class (0: switching free).

The open page policy sends RD and WR, the closed policy RDA and WRA, and the adaptive policy auto-precharges a CAS that was the only row hit queued in its bank group. The old-data RD of a read-modify-write and every RD issued during a drain are sent without auto-precharge, and a WR issued outside a drain carries it only under the closed policy.

Refresh
-------

Each rank is refreshed in the mode set by DRAM_CFG.REF_MODE. The refresh interval is tREFI1 in the 1x mode and tREFI2 in both 2x modes.

.. list-table:: Refresh modes
   :header-rows: 1

   * - REF_MODE
     - Command
     - Interval
     - Refresh of a rank
   * - 0
     - REFab
     - tREFI1
     - one REFab
   * - 1
     - REFab
     - tREFI2
     - one REFab
   * - 2
     - REFsb
     - tREFI2
     - one REFsb with each bank index (ba = 0 to 3, or 0 and 1 with 8 Gb devices)

A REFsb with ba = i refreshes bank i of every bank group of the rank.

Refresh credit
~~~~~~~~~~~~~~

The controller keeps a refresh credit per rank and bank index. The credit of rank r and index i is the number of interval boundaries passed since power-up ended, minus the REFab commands that rank r has received, minus the REFsb commands with ba = i that it has received. In the REFab modes every index of a rank therefore has the same credit, which is the rank's credit. In the REFsb mode the credit is counted per bank index against tREFI2, so one REFsb to every index makes one refresh of the rank.

Power-up ends with the ZQCAL latch sent to the last configured rank (rank 1 with two ranks, rank 0 otherwise). If T is the DFI cycle that carries that latch, the interval boundaries fall on CK cycles 8T + k * tREFI for k = 1, 2 and so on, for both ranks. The controller's interval timer starts in cycle T, so its count of boundaries is exactly this one. Refresh debt is not counted before power-up ends, because no data is stored in the DRAM before then. Software must program tREFI1 and tREFI2 above 8 nCK.

The controller keeps every credit between -PULLIN_MAX and POSTPONE_MAX (REF_CFG) at every moment, in every mode. The start-time checks tie the timing values to tREFI so that this holds under any traffic, through the refresh service condition (Start-time checks in :doc:`registers`) and the condition under Self-refresh exit. Three cases are not covered by either bound: a self-refresh exit that falls while the other rank closes out urgent refreshes, a powered-down rank with an urgent refresh whose PDX waits behind a mode-register or MPC command to the other rank that cannot issue during that rank's tRFC or tRFM, and a mode-register, MPC or power-down command that issues in the gap after the acknowledge of a blocking RFM while a refresh is urgent. The upper bound is checked one controller cycle after each interval boundary. Software must program POSTPONE_MAX + PULLIN_MAX of at least 1, because with both limits at zero the credit cannot stay in range across an interval boundary.

A rank in self-refresh keeps its credits. An interval boundary that falls between its SRE and its SRX is not counted for it, and at the SRX every negative credit of the rank is raised to zero, so refreshes postponed before the SRE are still owed and pulled-in ones are dropped. The REFab sent after the SRX is not subtracted.

Postponement, pull-in and urgency
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In the REFab modes a rank with queued work postpones its refresh. A rank without queued work is refreshed in one of two ways:

* An owed refresh (credit at least 1, counted with the stagger) is taken at once while every bank of the rank is closed and ready for a REFab, as the timing engine reports it for that cycle. A powered-down rank does not count as ready.
* Any other refresh waits until the rank has completed the pull-in wait below, and is then taken while the credit is above -PULLIN_MAX. An owed refresh of a rank with an open bank waits the same way.

Work that arrives during a refresh waits up to tRFC. The wait keeps a rank whose queue empties only between the bursts of a stream from being refreshed more often than its interval requires, and an owed refresh skips it only with every bank closed, because closing rows in a short gap would cost the next burst its row hits. A refresh becomes urgent when the rank's credit reaches POSTPONE_MAX, a full interval before the limit would be passed.

The pull-in wait uses an idle count per rank: the number of consecutive cycles, up to 1023, in which the rank is idle (Power states). It is held at zero until power-up ends and while the controller is stopped, and it keeps counting through power-down and self-refresh. The wait is W = ceil(tRFC / 8) cycles, with tRFC1 in the 1x mode, tRFC2 in the 2x REFab mode and tRFCsb in the REFsb mode. A rank has completed the wait in a cycle in which it is idle and has been idle for at least W cycles before. A rank with queued work in cycle k and none after has therefore completed it from cycle k + 1 + W, and with W = 0 from cycle k + 1.

The refresh unit offers the scheduler one refresh or RFM at a time, chosen among the ranks that can take a command. A rank that is powered down, in self-refresh, or between its SRX and the REFab that follows it takes no part in the choice at any level, urgent included, and a request already offered for it is withdrawn in the cycle it stops being able to take it. The refresh of the other rank is therefore never held behind such a rank. A powered-down rank is woken (Power-down) when the refresh unit's choice, made as if every rank could take a command, would name it, and its request is offered once the PDX has been sent. This choice follows the rules above, so a rank is held out of power-down for a pull-in only once it has completed the pull-in wait, and a powered-down rank that owes a refresh is woken for it once the wait is complete or the refresh is urgent. A request for a rank that has just left power-down can still wait up to tXP for its PDX rules.

An urgent refresh stops new ACTs to the rank (REFab) or to the banks of the bank index (REFsb), for requests of every class, from the cycle after the credit reaches POSTPONE_MAX and whether or not it is the request offered at the time. The open banks of every urgent rank or index finish the access in progress and are closed at the same time, and the urgent refreshes are then issued one at a time. While urgent refreshes of the subchannel are being issued, the controller sends no MRW, MRR, MPC, PDE or SRE, apart from one command chosen before they fell urgent. PDX, SRX and the REFab after an SRX still go, and an urgent refresh of a rank that cannot take a command does not hold these commands back. A refresh that falls due during a long row-hit streak ends the streak this way.

In the REFsb mode each bank index of a rank is in one of these states, checked in this order:

.. list-table:: Bank indexes in the REFsb mode
   :header-rows: 1

   * - State
     - Condition
     - Handling
   * - urgent
     - credit at POSTPONE_MAX
     - refreshed as an urgent refresh
   * - ready
     - credit at least 1, and every bank of the index closed and ready for a REFsb (its precharge, the index's tRFCsb and the rank's rules met), as the timing engine reports it for that cycle
     - refreshed at once, as an urgent refresh with nothing to close
   * - due
     - credit at least 1, and no queued work targets the index
     - refreshed when no queued work targets the index, after its open banks are closed
   * - pull-in
     - the rank has completed the pull-in wait (Postponement, pull-in and urgency)
     - refreshed when no queued work targets the index
   * - postponed
     - any other case
     - waits

An index is refreshed only while its credit is above -PULLIN_MAX, so that the REFsb leaves it at -PULLIN_MAX or above. When several indexes of a rank are in the same state, an index without queued high-class work is chosen before one with it, and among those the first in cyclic order after the index of the rank's previous REFsb (starting at index 0).

Each rank keeps a round, the set of its bank indexes that have received a REFsb or RFMsb since the round began. A REFsb or RFMsb adds its index to the round, and one that completes the round (every present index of the rank) begins the next round, which then holds only that index. The round is empty after power-up and after a stop. An index in the round is held back from the ready, due and pull-in states while queued work targets it and a present index of the rank outside the round has credit above -PULLIN_MAX. It is still refreshed when urgent. Between two REFsb of an index with queued work below the urgent state, every other index of the rank that can be refreshed therefore receives one. Without this rule an index would be ready again when its tRFCsb or tRFMsb ends, because its banks are closed, in the same cycle in which the ACT of a request waiting on it first becomes legal, and the request would wait a second tRFCsb.

A ready index refuses ACTs only for tRFCsb, because its banks are already closed, so a due refresh waits for readiness rather than closing banks that hold queued work. While the request for a ready index waits to issue, ACTs to the banks of that index are held. If an ACT reaches the index first, so that the index is no longer ready, the request is withdrawn and the index returns to the states above. An index that holds queued work and never becomes ready is refreshed when it becomes urgent, with the close-out of an urgent refresh.

Stagger
~~~~~~~

Each rank and bank index has a stagger position P from 0 to 7. From the point P eighths into each interval of the controller's interval timer (a phase of at least floor(P * tREFI / 8) nCK) to the end of the interval, it counts one interval more for urgency and for the due test. In the REFab modes P is 0 for rank 0 and 4 for rank 1. In the REFsb mode P is 2i + r for index i of rank r, and 4i + 2r with 8 Gb devices. The credit bounds above still hold, and a refresh that would take a credit below -PULLIN_MAX is not issued early.

In the REFab modes, under continuous traffic to both ranks, rank 0 is then refreshed near the start of each interval and rank 1 near its middle, so the two ranks are not refreshed at the same time while traffic waits, provided tRFC and the close-out fit in half an interval. Where POSTPONE_MAX - 1 is above -PULLIN_MAX, rank 1's credit stays at or below POSTPONE_MAX - 1 under load, as counted by the controller's interval timer. In the REFsb mode, indexes that hold queued work and are never ready become urgent at their own points of the interval, so one index of a subchannel is closed out at a time, provided the close-out and tRFCsb fit in an eighth of the interval. Under the same condition on POSTPONE_MAX and PULLIN_MAX every index except index 0 of rank 0 then stays at or below POSTPONE_MAX - 1.

Rolling activation counts
~~~~~~~~~~~~~~~~~~~~~~~~~

Each bank has a rolling accumulated activation (RAA) count from 0 to 1023, cleared at power-up. Commands change it in command order:

* an ACT to the bank adds one, saturating at 1023,
* a REFab or REFsb covering the bank subtracts RH_RAA_DEC, floored at zero,
* an RFM covering the bank subtracts RAAIMT, floored at zero.

The controller requests an RFM for a bank while its count is at or above RAAIMT. It issues no ACT that would take a count past RAAMMT, so a bank whose count is at RAAMMT takes no ACT until a refresh or an RFM has lowered the count. RAAIMT or RAAMMT at zero disables its rule. Software must program RAAIMT no greater than RAAMMT and nonzero whenever RAAMMT is nonzero.

Row trackers
~~~~~~~~~~~~

Each bank has a space-saving tracker of K = 4 entries, numbered 0 to 3. An entry holds a row and an estimate from 0 to 65535, and an entry with estimate 0 is empty. On an ACT to the bank, if an entry holds the ACT's row with a nonzero estimate, that estimate rises by one, saturating at 65535. Otherwise the entry with the smallest estimate takes the row and that estimate plus one, and on a tie the lowest-numbered entry is taken. An estimate is never below the number of ACTs to its row since the tracker was last emptied, and a row without an entry has had no more ACTs than the smallest estimate.

These rules apply to the estimate that an ACT produces (RH_ROW, a field at zero disables its rule):

* at or above ROW_REQ_LEVEL, an RFM is requested for the bank,
* at or above ROW_THRESHOLD, ACTs to every bank that this RFM covers are blocked until the RFM is issued.

An RFM covering a bank empties its tracker. A refresh does not. No row therefore receives more than ROW_THRESHOLD ACTs between two RFMs that cover its bank. A bank receives no ACT in the four controller cycles that follow an ACT to it, so the block is always in place before the next ACT whatever tRC is programmed. ROW_REQ_LEVEL is meant to lie below ROW_THRESHOLD.

RFM
~~~

In the REFab modes the controller issues RFMab, which covers every bank of the rank. In the REFsb mode it issues RFMsb with ba = i, which covers bank i of every bank group of the rank. The banks that one RFM covers form its target, a rank or a rank and bank index.

A target needs an RFM when one of its banks has an RAA count at or above RAAIMT or a tracker request. The need is blocking when a bank of the target has an RAA count at RAAMMT or a tracker at ROW_THRESHOLD. A blocking RFM is issued like an urgent refresh. Any other RFM is issued only when no queued work targets the covered banks. Among targets with a need, blocking ones are served first, then targets in cyclic order (rank 0 index 0 to 3, then rank 1 index 0 to 3, ranks alone in the REFab modes) after the target of the previous RFM.

The controller has one refresh or RFM request outstanding per subchannel and chooses it, among the ranks that can take a command (Postponement, pull-in and urgency), in this order:

#. urgent refresh,
#. blocking RFM,
#. ready REFsb,
#. RFM without a block,
#. owed refresh taken without the pull-in wait (a REFab of a rank with every bank closed, or a due REFsb),
#. pulled-in refresh.

Between the ranks at one level, rank 0 goes first. A request of the last three kinds is withdrawn when a request of an earlier kind appears. In the REFab modes a refresh of the last two kinds is also withdrawn when its rank no longer meets the condition it was offered under, such as when work for the rank is queued or an owed refresh finds a bank no longer closed and ready. In the REFsb mode a ready, due or pulled-in REFsb is withdrawn when its index becomes held back by the round (Postponement, pull-in and urgency). Requests of the first three kinds are held until issued, unless their rank stops being able to take a command, or a ready REFsb's index stops being ready or is held back.

RFM billing
~~~~~~~~~~~

Every ACT is billed to the requester whose request caused it (ports 0 to 3, and the RAS manager as source 4). For each bank and requester the controller keeps an 8-bit billing count, which ages as follows:

* an ACT adds one to the count of its requester, but when that count is already 255, all five counts of the bank are first halved (shifted right by one bit), so their order is kept,
* every REFab or REFsb that covers the bank lowers the count of each requester s by its refresh allowance A(s), to no less than zero, except the REFab sent after an SRX,
* every RFM that covers the bank halves its five counts, after the RFM has been billed.

The refresh allowance shares RH_RAA_DEC among the requesters by their share weights, A(s) = floor(RH_RAA_DEC * w(s) / W), where w(s) is QOS_PORTp.WEIGHT of port s, or QOS_RAS.SCRUB_WEIGHT for requester 4, and W is the sum of the five weights. A(s) is zero when W is zero, and an allowance above 255 clears the count. A(s) follows a change of RH_RAA_DEC or of a weight within 100 cycles. A requester whose ACTs to a bank stay within its weighted part of what refresh takes off the RAA count therefore keeps a count near zero there.

An ACT, refresh or RFM takes effect in command order, so an ACT placed before a refresh or RFM is counted before the aging.

Each RFM is billed for its triggering banks. These are the banks it covers that have an RFM need when the RFM is issued: an RAA count at or above RAAIMT, a tracker request, an RAA count at RAAMMT or a tracker at ROW_THRESHOLD. A bank whose ACTs are only blocked by another bank's tracker is not a triggering bank. The need is judged from the ACTs placed at least three controller cycles before the RFM. An ACT to a covered bank placed later, which is possible only when tRAS + tRP is below 24 nCK, is counted in the bill, but may or may not make its bank a triggering bank.

The RFM time T is tRFMab or tRFMsb rounded up to whole controller cycles, at most 255. Let S(s) be the count of requester s summed over the triggering banks, and S the sum of S(s) over the five requesters. The largest requester is the one with the largest S(s). On a tie it is the first of the tied requesters in the order 0, 1, 2, 3, 4, 0 that follows the largest requester of the previous billed RFM on the subchannel, starting after requester 4 when the subchannel starts running.

Every requester pays a part of T in proportion to its ACTs, and the cycles left by rounding down go to the largest requester:

.. code-block:: none

   c(s) = floor(T * S(s) / S)
   part(s) = c(s) for every requester but the largest
   part(largest) = c(largest) + T - (c(0) + c(1) + c(2) + c(3) + c(4))

The parts add up to exactly T, and T minus the sum of c(s) lies between 0 and 4. A requester with S(s) of zero pays nothing, a requester other than the largest whose share is below one cycle pays nothing, and a lone requester pays all of T. An RFM with no triggering bank, or with S of zero, is billed to no requester and leaves the order of the largest requester unchanged. An RFM can be left without a triggering bank when RAAIMT, RAAMMT or the RH_ROW levels are raised between its request and its issue.

For example, with T = 100 and counts of 5, 2 and 1 for requesters 0, 1 and 2 in the one triggering bank, c is 62, 25 and 12, and requester 0 also takes the one cycle left, so the parts are 63, 25 and 12.

Each requester pays for the ACTs that it placed beyond its refresh allowance, whichever counter asked for the RFM. A requester that made a few ACTs to a hammered bank pays the matching few cycles.

The bill of an RFM reaches admission as one service report, RFM_BILL_LAG = 10 controller cycles after the cycle in which the scheduler acknowledges the RFM to the refresh unit. A bill is dropped when the subchannel stops running or is reset in any of the 10 cycles from the acknowledge, so an RFM acknowledged less than 10 cycles before a stop is billed to no requester.

Stop and reset
~~~~~~~~~~~~~~

While a subchannel is in reset or not running (CTRL.START clear, or power-up in progress), its credits, RAA counts, trackers and billing counts are cleared, together with the power-up of the DRAM.

Device model contract
~~~~~~~~~~~~~~~~~~~~~

A device model that checks row activations counts, for each row, the ACTs since each of its two neighbours was last refreshed, and flags the ACT that takes a count to ROW_THRESHOLD + 1. Refresh and RFM act on it as follows.

.. list-table:: Effect of refresh and RFM in the device model
   :header-rows: 1

   * - Command
     - Rows refreshed
     - RAA count
   * - REFab, 1x mode
     - the next rows/8192 rows of every bank of the rank, in row order and wrapping
     - RH_RAA_DEC subtracted in every bank of the rank
   * - REFab, 2x mode
     - the next rows/16384 rows of every bank of the rank, in row order and wrapping
     - RH_RAA_DEC subtracted in every bank of the rank
   * - REFsb, ba = i
     - the next rows/16384 rows of bank i of every bank group of the rank, in row order and wrapping
     - RH_RAA_DEC subtracted in those banks
   * - RFMab
     - the neighbours of every row of every bank of the rank, so every count of those banks is reset
     - RAAIMT subtracted in every bank of the rank
   * - RFMsb, ba = i
     - the neighbours of every row of bank i of every bank group of the rank
     - RAAIMT subtracted in those banks

The model flags an ACT that takes a bank's RAA count past RAAMMT, and a credit outside the bounds above. It skips the interval boundaries of self-refresh by the DFI cycles E and X that carry the SRE and the SRX (Self-refresh exit), whatever slots carry the commands.

ECC
---

The code is RS(80,64) over GF(2^8) with field polynomial x^8+x^4+x^3+x^2+1, primitive element x and generator roots alpha^1 to alpha^16, systematic with the 64 message symbols first. In galois it is ReedSolomon(255, 239) with its defaults, shortened to 64 message symbols. galois refuses ReedSolomon(80, 64) itself, because its default field for n = 80 is GF(2^7) and 80 does not divide 255. Codeword symbol i is element i of galois' shortened codeword.

A burst has ten x4 devices. Device d (0 to 7) drives DQ[4d+3:4d], and devices 8 and 9 drive CB[3:0] and CB[7:4]. Symbol j of device d is its nibble on beat 2j (low half) and beat 2j+1 (high half). Codeword symbol 8d+j is symbol j of device d, so devices 8 and 9 carry the 16 check symbols. Byte 4b+k of a line travels on DQ[8k+7:8k] in beat b.

.. list-table:: ECC modes (DRAM_CFG.ECC_MODE)
   :header-rows: 1

   * - Mode
     - Write
     - Read with a nonzero syndrome
   * - off
     - check symbols written
     - data returned OKAY without checking
   * - detect
     - check symbols written
     - data returned uncorrected with SLVERR, error logged
   * - correct
     - check symbols written
     - up to eight symbol errors corrected, or with a mark on the line's rank the marked device plus up to four further symbol errors, returned OKAY, corrected symbols counted per device (a symbol counts as corrected when decoding changed its value); otherwise SLVERR with RUSER set

Device marks
~~~~~~~~~~~~

Device marks are set per subchannel and rank, one device each, by software through the MARK registers or by the RAS manager (see RAS below). A device that is marked automatically must have shown corrected errors on at least the programmed number of distinct lines, because a single stuck cell read repeatedly would otherwise mark a healthy device. Only software moves or clears a mark.

In correct mode a line read from a rank with a marked device is decoded with that device's eight symbols erased. The line is corrected whatever the marked device returned, provided that the errors in the other nine devices affect at most four symbols. With more than four such symbols the line is uncorrectable, even where the same errors would have been corrected without the mark. In detect mode and with ECC off a mark does not change the result of a read.

While any device of a subchannel is marked, every line read on that subchannel reaches the read return two cycles later than without a mark, whether or not its own rank is marked and in every ECC mode. Lines keep their order and each is written once into the reorder buffer. After the last mark of a subchannel is cleared, the two cycles are still added until a two-cycle interval passes in which no line of that subchannel completes on the DFI, so a continuous stream of reads keeps the added latency until it pauses.

A line is decoded with the marks in force in the cycle after its last read-data phase on the DFI. A write to a MARK register is in force from the second cycle after its APB access phase. A line whose last read-data phase falls in the cycle after the access phase or later is therefore decoded with the new mark, and every earlier line with the old one. No line is decoded with part of a change.

Correction rate
~~~~~~~~~~~~~~~

In correct mode a line whose syndrome is nonzero and is neither poison nor cleared by the erasure stage waits for the decoder of its subchannel in one of 32 places. The decoder corrects one line at a time, in 18 cycles without a mark on the line's rank and 15 with one (measured by ``make test-unit UNITS=ecc``), and the corrected line leaves in the next cycle without read data from the DFI. An RD of any kind (host, patrol scrub or the old-data read of a read-modify-write) is issued only while a place is free. A backlog of corrections therefore delays RDs on its subchannel and never loses a line.

Error reports
~~~~~~~~~~~~~

Every read with a nonzero syndrome, including patrol-scrub reads and the reads of read-modify-writes, is reported to the RAS manager with the kind of error, the requester, the DRAM address and, for a corrected line, the number of corrected symbols in each device. The report also says whether any corrected symbol lies outside the marked device of the line's rank (beyond the mark). Without a mark on the rank this is set for every corrected line. With a mark it is clear when only the marked device was corrected, because rewriting the line cannot repair a failed device. Scrub reads are decoded and reported like host reads but return no data.

Poison
~~~~~~

A poisoned line carries a fixed pattern added to its check symbols. Its syndrome is recognised exactly, in correct mode also when the marked device of its rank returns errors, and a read answers SLVERR with RUSER set. A read whose line is uncorrectable answers the same way.

A host write with any strobe clear, and a corrected-error write-back from the RAS manager (a write with every strobe clear), first read the old line. If the old line is uncorrectable or poisoned, or in detect mode has a nonzero syndrome, the merged line is written poisoned, so every later read of it answers SLVERR with RUSER set until a full-line write replaces it. A write-back therefore never turns an uncorrectable line into a clean one. A full-line write always writes a clean line.

RAS
~~~

The RAS manager receives an error event for every read whose syndrome is nonzero in the detect and correct modes. Demand reads, patrol scrub reads and the old-data reads of read-modify-writes all produce events. An event carries its kind (corrected, uncorrectable, poisoned or detected), the line, the source (port 0 to 3, or 4 for the RAS manager) and the number of corrected symbols per device. From these events the RAS manager logs errors, counts them, marks failing devices and writes corrected lines back. The patrol scrub reads every line in the background so that errors are found before a host read meets them.

Errors are logged in ERR_FIRST (kept until software writes ERR_CLEAR) and ERR_LAST. The DEVICE field of a corrected record is the lowest-numbered device with a corrected symbol. In records of other kinds DEVICE is free. When both subchannels report in one cycle, subchannel 0 is taken as the earlier. Every corrected event adds its corrected symbols to the DEV_CNT counter of each device, which saturates at 65535.

.. list-table:: Interrupt causes raised by the RAS manager
   :header-rows: 1

   * - Cause
     - Raised by
   * - 0
     - a corrected event
   * - 1
     - an uncorrectable or detected event
   * - 2
     - a device marked automatically
   * - 3
     - a device that reaches the marking condition but cannot take its rank's mark
   * - 4
     - a write-back request dropped
   * - 7
     - a poisoned line read

Automatic marking
^^^^^^^^^^^^^^^^^

Automatic marking runs while RAS_CFG.AUTO_MARK is set. While it is clear nothing is counted and every marking count and record below is cleared.

Each device of each subchannel and rank has an error count E (0 to 65535), a row count R (0 to 8), a record of the four lines most recently counted for it, and a record of the first seven rows counted for it. A line is identified by its bank group, bank, row and column, and a row by its bank group, bank and row, within the rank. A corrected event on line L is an error of every device that has at least one corrected symbol in it, whatever the kind of read. Each such error is applied to the device as follows:

#. If L is in the device's line record, nothing changes.
#. Otherwise E is incremented (it stays at 65535 once there), and L enters the line record, replacing the oldest of the four lines when the record is full.
#. If the row of L is not in the device's row record and R is below 8, R is incremented, and the row enters the row record if it holds fewer than seven rows.

R is therefore the number of distinct rows among the errors counted since the records were last emptied, up to 8.

When RAS_MARK.DECAY_INTERVAL is nonzero, the counts decay once every DECAY_INTERVAL cycles. E of every device is decremented by one unless it is zero, and a device whose E is then zero empties both its records and sets R to zero. An error counted in the cycle of a decay is applied after the decrement. A DECAY_INTERVAL of zero stops the decay. E therefore grows only while a device shows more than one error on a new line per DECAY_INTERVAL, and a device that keeps up such a rate reaches any threshold. A failed device errs on every read of its rank, so with the reset DECAY_INTERVAL of 2^20 cycles (2.9 ms at 360 MHz) it is marked under any traffic above one read of the rank per interval, patrol-scrub reads included, while scattered errors of a healthy device decay away.

A device is over its limit while AUTO_MARK is set, E is at least RAS_CFG.MARK_THRESHOLD and R is at least N, where N is RAS_MARK.MARK_ROWS limited to the range 2 to 8 (0 and 1 act as 2, and 9 to 15 act as 8). The device crosses when it goes from under to over its limit, whether through an error or through a change of the settings. A device that stays over its limit does not cross again until decay or a change of the settings has taken it under.

When a device crosses and its rank has no mark, the device is marked and cause 2 is raised. When the rank already has a mark, the mark is kept and cause 3 is raised, because replacing the mark of a dead device would leave that device uncorrectable. A crossing by the device that holds the mark raises nothing. When several devices of one rank cross in the same cycle, the lowest-numbered device is treated first, so it takes a free mark and the others raise cause 3. A software write to the rank's MARK register in the cycle of a crossing takes precedence, and the crossing raises cause 3. Clearing a mark does not mark a device that is still over its limit.

A single failing line can never mark its device, because its errors lie in one row and N is at least 2. Repeated errors on one line count once while the line is among the four most recent lines of its device. A mark set automatically is visible in the MARK register and is applied by ECC within four cycles of the error event.

Patrol scrub
^^^^^^^^^^^^

While SCRUB_CFG.SCRUB_EN is set the scrub reads every configured line, one line at a time, the same line on both subchannels. Lines are taken in DRAM coordinates with the column fastest, then the bank group, the bank, the row and the rank. The column runs over 0 to 127, the bank group over 0 to 7, the bank over 0 and 1 for 8 Gb devices and 0 to 3 otherwise, the row over the configured row width (16, 16, 17 or 18 bits) and the rank over 0, or 0 and 1 with DRAM_CFG.RANK2 set. A sweep is one pass over these lines, and the next sweep starts again at column 0 of row 0 of rank 0.

A scrub read falls due every SCRUB_INTERVAL cycles (a value of 0 acts as 1), counted from the cycle in which SCRUB_EN is set. When a read falls due and the previous line has been accepted by admission on both subchannels, the next line is offered on both. Otherwise the read is kept due and the line is offered as soon as the previous line has been accepted on both. At most one read is kept due, so time lost to back-pressure is not made up, and the sweep then takes longer than its period.

Without back-pressure a sweep therefore takes SCRUB_INTERVAL cycles per line. Two ranks of 16 Gb devices hold 2^29 lines per subchannel, so a 24-hour sweep at 360 MHz needs a SCRUB_INTERVAL of about 57900.

SCRUB_STATUS.BEHIND is set when a read falls due while the previous line still waits for admission on either subchannel. It is cleared when a read falls due on time again, that is with the previous line accepted on both subchannels and no read kept due, and when SCRUB_EN is cleared. While BEHIND is set every scrub read is offered urgent, and a read that is already waiting becomes urgent too, so admission and the scheduler serve it ahead of class and row-hit order.

SCRUB_STATUS.SWEEPS counts completed sweeps, wrapping at 65536. A sweep completes when its last line has been accepted on both subchannels. Clearing SCRUB_EN stops new scrub reads (a read already offered is still admitted), and setting it again starts a new sweep at the first line. While CTRL.HOLD is set the scrub behaves as if SCRUB_EN were clear, so a held controller can become quiescent.

Scrub reads belong to the scrub class with its own reserved entries, have source 4 and take no reorder-buffer slot. Their data is checked by ECC and then discarded. Their errors are logged, counted and written back like those of demand reads.

Write-back
^^^^^^^^^^

While RAS_CFG.WRITEBACK_EN is set, a corrected event of a demand read or a scrub read requests a write-back of its line. No write-back is requested for an uncorrectable, poisoned or detected event, nor for the old-data read of a read-modify-write, because that write re-encodes the line anyway. When the line's rank has a mark, a write-back is requested only if ECC corrected symbols outside the marked device, since the marked device's symbols are recovered on every read.

A write-back is a write of the line with every strobe clear, issued by the RAS manager. The controller performs it as a read-modify-write in write order with the host writes to the line, so the line is read again, corrected and written with new check symbols, and a host write that reaches the line first is never overwritten with older data. If the line has become uncorrectable by then, it is written poisoned.

Requests wait in a buffer of four lines per subchannel and are offered to admission in request order. A request for a line that is already in the buffer is absorbed into that entry. A request that finds the buffer full is dropped, which increments WB_DROPPED (saturating at 65535) and raises cause 4. An entry that is accepted by admission in the cycle of a request does not make room for it. A dropped request never delays read data.

A request that admission has taken is always carried out, however long it waits. Its old-data read is decoded again, so a line written back after a correction costs the decoder two lines. When such lines arrive on a subchannel faster than one per 36 cycles without a mark, the decoder falls behind, RDs are throttled as described under Correction rate, and the write-backs finish after the backlog. In the meantime they wait in the write queue and are neither dropped nor counted in WB_DROPPED.

Quality of service
------------------

Admission decides which request enters a command queue. In every cycle it inserts at most one request into each subchannel, chosen among ten requesters per subchannel: the read and the write request of each host port, the patrol-scrub read and the write-back of the RAS manager. It keeps one share bucket for each host port and one for the RAS manager, and one hammer bucket for each host port. The share buckets divide the service that the DRAM delivers in proportion to the programmed weights, the hammer buckets limit the row activations and refresh management that a port causes, and age-based escalation bounds the time that any request waits.

Sources and classes
~~~~~~~~~~~~~~~~~~~

Service reports and queue entries name their source by number.

.. list-table::
   :header-rows: 1

   * - Source
     - Requests
     - Class
     - Weight
   * - 0 to 3
     - host port p, reads and writes
     - QOS_PORTp.CLASS: 1 low, 2 normal, 3 high (0 is served as low)
     - QOS_PORTp.WEIGHT
   * - 4
     - RAS manager, scrub reads and write-backs
     - scrub, below low
     - QOS_RAS.SCRUB_WEIGHT

A request inserted into a queue carries its source, the class of its source (scrub for source 4) and an urgent flag.

Cost of service
~~~~~~~~~~~~~~~

Service is counted in data-bus cycles. Each subchannel reports the service of a cycle on ``sc_qa_service``, and every valid field of a report is billed to the source it names.

.. list-table::
   :header-rows: 1

   * - Report field
     - Cost
     - Share bucket
     - Hammer bucket
   * - cas_valid, cas_src
     - 1 per burst
     - yes
     - no
   * - act_valid, act_src
     - QOS_COST.ACT_COST
     - no
     - yes
   * - turn_valid, turn_srcs, turn_cycles
     - turn_cycles
     - yes
     - no
   * - rfm_valid, rfm_cycles[s]
     - rfm_cycles[s]
     - yes
     - yes

An ACT is reported on act_valid with the source of the request that caused it, and every ACT is charged to that source's hammer bucket only. The share buckets pay bursts, turnaround cycles and billed RFM time, so saturating ports divide the delivered bursts by weight whatever their row-hit rate. The new_row_valid and new_row_src fields of a report are not billed.

An RFM report carries one part per source (rfm_cycles[s], eight bits each, for sources 0 to 4), set by the rule given under RFM billing in the Refresh section, and rfm_valid is asserted when at least one part is nonzero. Each source pays its own part, and the parts are ignored while rfm_valid is low. The data-bus turnaround lost when a write issues outside a write drain, because reads of the same line wait for it, is billed once. turn_srcs has a bit for the source of each of those reads, counted from the first read that waits while no other does, and the turnaround is billed to the first source of turn_srcs after the source billed last for a turnaround in that subchannel (in the order 0, 1, 2, 3, 4, 0, starting after 4 at reset). Writes that issue outside a drain with no RD between them share one turnaround, which the first of them reports. Source numbers 5 to 7 in the other fields are ignored. Source 4 has no hammer bucket, so its ACTs are billed to no bucket and its RFM cost reaches only its share bucket.

Let cost(s) be the sum over both subchannels of the costs billed to source s in one cycle, and C the sum of cost(s) over the five sources.

Share buckets
~~~~~~~~~~~~~

A source is active in cycle t when it presents a request at either subchannel in cycle t, or when it holds an entry in either queue at the start of cycle t. Admission counts held entries as the requests it inserted before cycle t minus the retirements reported on ``sc_qa_retire`` before cycle t.

A source is refused in cycle t when one of its requests is presented in cycle t and not admitted, other than a read request of a slow reader (Read limit). Each source has a refusal count from 0 to 15, which rises by one in a cycle in which the source is refused and falls by one in any other cycle. A source is backlogged while its refusal count is 8 or more.

A host port is short in cycle t when ARVALID, AWVALID or WVALID of its AXI port is asserted without the matching ready in cycle t, none of its requests is admitted in either subchannel in cycle t, and the port is not a slow reader in either subchannel in cycle t. Each host port has a want count from 0 to 63, which rises by 8 (to at most 63) in a cycle in which the port is short and falls by one in any other cycle. A port is wanting while its want count is 16 or more, so a port that is short in more than one cycle in nine over a long run is wanting, and the single short cycle of an AXI handshake is not enough. A port whose reorder buffer or write buffer is full takes less than its intake limit while its AXI transfers wait, and is wanting. Source 4 is never wanting.

Service is shared by weighted max-min fairness among the active sources. A host port takes at most one line per cycle, and a source may take less because it has fewer requests. Such a source receives what it takes, and the service it leaves is divided among the other active sources by their weights, again capped by what each takes. The levels track the division among the sources that want more than they receive, so service that a source takes because no other active source wanted it leaves no debt.

The share level L(s) of a source lies between -32768 and 1024 (LEVEL_CEIL). A source is satisfied for the report of cycle t when its level in cycle t + 1 is at least 512, it is neither backlogged nor wanting, and the report bills it no RFM time (its rfm_cycles[s] is zero or rfm_valid is low). A source that pays a part of an RFM is therefore always priced with the sources that lost its time. Let A be the set of sources active in cycle t, w(s) the weight of source s and W the sum of w(s) over A. Let W_U be the sum of w(s) over the sources of A that are not satisfied, and C_U the sum of cost(s) over the sources that are not satisfied. The report of cycle t changes the level of every share bucket by

.. code-block:: none

   satisfied s:       L(s) = clamp(L(s) + a(s) * w(s) * C   - cost(s) * W,   -32768, 1024)
   other sources s:   L(s) = clamp(L(s) + a(s) * w(s) * C_U - cost(s) * W_U, -32768, 1024)

where a(s) is 1 when s is in A and 0 otherwise. The sources that are not satisfied therefore divide their own service among themselves by weight, and the sum of their levels does not change except by clamping and by charges to inactive sources. A satisfied source is priced against all the service, so its level stays at the ceiling while it takes less than w(s) / W of C, and falls once it takes more. The level is counted in units of 1/W or 1/W_U of a data-bus cycle, which avoids a divider.

An inactive source earns nothing and is still charged for service reported for it. When a source is active in cycle t after being inactive in each of the 1,023 cycles before it, a positive level is set to zero before the report of cycle t is added, and a negative level is kept, so a port that returns from idle holds no credit and keeps its debt. A shorter gap keeps the level, so a port that waits for its data between requests keeps the credit that holds it in profile and in its class tier. When the weight sum that applies to a source is zero, its level changes only by its own charges, which are then zero too. A source of weight zero never earns, so once it has been charged while other sources want service it is served only out of profile. A source is in profile while its level is at or above zero, and every level is zero after reset.

For example, with weights 4:2:1:1, port 3 idle and 1.9 bursts per cycle delivered, the weighted share of port 0 is 1.09 lines per cycle, more than it can take. Port 0 receives about one line per cycle and rises to the ceiling, and ports 1 and 2 divide the other 0.9 bursts per cycle by 2:1 and keep levels near zero. When port 3 returns, the shares are 4:2:1:1 of the delivered service (port 0 then wants less than its limit) within the settling time given in Run-time changes.

Admission order
~~~~~~~~~~~~~~~

A request is eligible when all of these hold:

* the subchannel is not held (``sc_qa_hold``), and for a host port CTRL.HOLD is clear,
* the target queue holds fewer entries than its depth (96 reads, 64 writes),
* for a read, its source holds fewer read entries of that subchannel than its read limit (Read limit),
* its source holds fewer entries of that queue than its reserve (QOS_PORTp.RSV_RD and RSV_WR, QOS_RAS.RSV_RD and RSV_WR), or the request is escalated and the entries that all sources hold above their reserves (the shared use) are fewer than the queue depth minus the sum of the reserves (the shared size), or the shared use is fewer than the shared size minus 4 and, for a source out of profile, also fewer than a quarter of the shared size rounded down. This quarter limit applies only while some source in profile holds more entries of that queue in that subchannel than its reserve (for the read queue, a source that is not a slow reader), and not in a cycle that follows a report of the subchannel without a burst (``cas_valid`` clear),
* its port is not throttled, or the throttle rule below admits it.

Whenever a request of a subchannel is eligible, exactly one request is admitted into that subchannel in that cycle, so admission never idles while an eligible request waits. It is taken from the highest tier that holds an eligible request:

.. list-table::
   :header-rows: 1

   * - Tier
     - Requests
   * - 1
     - escalated requests, of any source and profile
   * - 2
     - in profile, class high
   * - 3
     - in profile, class normal
   * - 4
     - in profile, class low
   * - 5
     - in profile, scrub (source 4)
   * - 6 to 10
     - out of profile, by level: a source whose step is lower than that of k other sources (of all five) is in tier 6 + k

The step of a source is its level divided by 256 and rounded down (an arithmetic shift right by 8). Out of profile the class has no effect, so a high-class port that exceeds its share competes like any other port. Sources with equal steps share a tier, so sources whose levels are close take turns. Within a tier the requesters take turns in the order host reads 0 to 3, scrub read, host writes 0 to 3, write-back. The first eligible requester after the one admitted last in that subchannel (in any tier) wins, so a requester that stays eligible in the winning tier is admitted within ten cycles.

A reserve guarantees entries, not bandwidth. A source below its reserve is always eligible unless the subchannel or the host ports are held or the port is throttled, so no port can fill a queue.

The quarter limit keeps sources that are out of profile from filling the queue. A host port keeps a bounded number of lines outstanding (its reorder buffer and write buffer), so its bandwidth is roughly its queued lines divided by the time they wait, and a queue filled by other ports would cap it below its share even while it is in profile. With the weights 4:2:1:1, read queues of 96 entries and the reset reserves (shared size 78), ports 1 to 3 out of profile stop taking shared read entries once 19 are in use, and port 0 in profile may take the rest. A source in profile may fill the whole shared size, with its reads up to its read limit. When the sources in profile hold no shared entries, or the data bus of the subchannel was idle in the previous cycle, the sources in profile are not using the bus fully (for example a port whose few reads all miss in one bank), so the others may then take every shared entry. An escalated request is exempt from the limit, and the last four entries of the shared size are kept for escalated requests, so escalation still bounds the wait of a source without a reserve, such as the patrol scrub with RSV_RD of zero, while sources in profile keep the shared entries full.

Read limit
~~~~~~~~~~

Admission counts, per subchannel and source, the read retirements reported on ``sc_qa_retire`` in windows of 256 cycles, counted from the first cycle after reset (cycles 0 to 255, 256 to 511 and so on). The count of a window saturates at 127. In each cycle t, with the counts and the window position as of cycle t - 1 (so including the retirements reported up to cycle t - 1), a source's slow level in a subchannel is 8 plus the larger of the count of the current window and the count of the last completed window, and its read limit is its RSV_RD of cycle t - 1 plus the slow level. A source is a slow reader in the subchannel while it holds at least its slow level in read entries there, and it is at its read limit while it holds at least its read limit. In the first cycle after reset no source is slow or at its limit. A source below its reserve is never at its limit, and a source that retires at least 88 reads of a subchannel per window is never limited there.

A source whose reads retire within about one window holds fewer reads than its slow level, so only a source whose reads wait longer is slow, such as a port whose reads all miss in one bank. Such a port receives far less than its share and stays in profile. Without the limit it would fill the shared read entries up to its reorder buffer, and the other ports, left with their reserves, could not keep the banks busy. The limit holds escalated requests too. A source presents one read request per subchannel at a time, so while its read is held no other read of the source enters that subchannel, and the held read is eligible at the latest once every read that its source held in the subchannel at the start of the wait has retired. Those reads are queued and are served within the queue's escalation bounds, so the wait is bounded, but it can exceed ESC_AGE and the ten cycles of the round robin, and a read held for fewer than ESC_AGE cycles is inserted without the urgent flag.

A slow reader does not raise the quarter limit of the read queue. A read request of a slow reader is not a refusal, and a host port that is a slow reader in either subchannel is not short (Share buckets). Its own banks slow such a port, not the other sources, and its AXI transfers wait mostly because its reorder buffer is full of its own lines. At the ceiling it is therefore satisfied and priced against all the service, and the other sources divide their service among themselves by weight.

The counts cover a source's retirements over all banks. The limit therefore does not hold a source that keeps many reads waiting on one bank beside a fast stream of its own, or that reads five or more banks in turn, and such a source can still fill the shared read entries while it is in profile.

Escalation
~~~~~~~~~~

A requester's wait is the number of consecutive cycles in which its current request was presented and not admitted. It is zero in the cycle after an admission or a cycle without a request, and it saturates at 65535. A request is escalated in cycle t when its wait in cycle t is at least SCHED1.ESC_AGE (as programmed in cycle t - 1), or when the request arrives with its urgent flag set. An escalated request is inserted with its urgent flag set.

In the command queue every entry counts its age from zero in the cycle after its insert, and the age saturates at 65535. An entry is urgent when it was inserted urgent, or when its age is at least ESC_AGE. The scheduler serves urgent entries ahead of class and row hits. An ESC_AGE of zero makes every request and entry escalated, which leaves round-robin and the scheduler's own order as the only preference.

Hammer throttling
~~~~~~~~~~~~~~~~~

Each host port has a hammer bucket with a level H between -HAMMER0.HAMMER_BUDGET and +HAMMER_BUDGET. It is full after reset. In every 64th cycle (cycles 63, 127 and so on, counted from zero in the first cycle after reset) it gains HAMMER0.HAMMER_REFILL, and every report charges it the ACT and RFM costs billed to the port. The level is clamped to its range after each cycle, and a negative level carries the cost of work already admitted.

A port becomes throttled when its level is at or below zero, and it stays throttled until the level reaches a quarter of the budget, rounded up. A HAMMER_BUDGET of zero turns throttling off. While a port is throttled, it is admitted at most once in any HAMMER1.THROTTLE_INTERVAL consecutive cycles over both subchannels, reads and writes together. In detail, a throttled port is eligible only when at least the interval that was in force at its previous admission has passed since that admission. When both subchannels hold an eligible request of a throttled port, only the subchannel that did not admit the port last may take it. An interval of 0 or 1 leaves a throttled port unlimited. Throttling also applies to escalated requests.

A throttled port still progresses. Consider a request that is the port's only request in its subchannel, while the port holds fewer entries of the target queue than its reserve and neither the subchannel nor the host ports are held. It is admitted within max(ESC_AGE + 1, THROTTLE_INTERVAL) + ESC_AGE + THROTTLE_INTERVAL + 30 cycles of the first cycle in which it is presented, because it is escalated after ESC_AGE cycles, the port is eligible again one interval after its previous admission, at most one admission of the port in the other subchannel can come first, and an escalated request that stays eligible is admitted within ten cycles. With the reset values (ESC_AGE 256, THROTTLE_INTERVAL 16) the bound is 559 cycles.

The hammer bucket counts every ACT, whatever its address pattern, so a port whose ACT and RFM cost stays above HAMMER_REFILL per 64 cycles is throttled once its budget is spent. HAMMER_REFILL must therefore be set above the ACT cost of ordinary traffic. The reset values (128 per 64 cycles with an ACT_COST of 2) allow one ACT per cycle on average, which random reads at full rate stay below.

Status
~~~~~~

QOS_STATUS.THROTTLED shows the throttled ports and QOS_STATUS.IN_PROFILE the ports whose share level is at or above zero, both as admission uses them in that cycle. After reset every port is in profile and none is throttled.

Timing of the rules
~~~~~~~~~~~~~~~~~~~

Admission registers its settings, its service input and its decision state, so every rule above applies with a fixed delay. In this table t and c are cycles at the inputs of ``qs_qos_admit``. The register block adds its own delay between an APB write and the unit input.

.. list-table::
   :header-rows: 1

   * - Event
     - Takes effect
   * - report of cycle t
     - priced with the weights of cycle t + 1 (and the ACT_COST of cycle t + 1 in the hammer buckets), shared among the sources active in cycle t, with the satisfied set formed from the levels of cycle t + 1 and the refusal and want counts of cycle t + 1, and included in the levels of cycle t + 4. Its ``cas_valid`` decides whether the quarter limit can apply in cycle t + 1
   * - refusal of a source in cycle t
     - its refusal count of cycle t + 2
   * - AXI valid and ready bits and admissions of cycle t
     - the want count of cycle t + 2
   * - share level of cycle c
     - in-profile flag (for the tier and the quarter limit), tier and QOS_STATUS.IN_PROFILE of cycle c + 1, with the class of cycle c
   * - hammer level of cycle c + 1
     - H(c) + refill of cycle c - charge of the report of cycle c - 3, clamped with the budget of cycle c
   * - hammer level of cycle c
     - throttled state of cycle c + 1, with the budget of cycle c
   * - weights of cycle c that differ from those of cycle c - 1
     - every positive share level is set to zero, and every negative one kept, before the report of cycle c - 1, the first priced with the new weights, is added, giving the levels of cycle c + 3
   * - ESC_AGE, reserves and CTRL.HOLD of cycle c
     - admission of cycle c + 1, including the shared size, its quarter and the read limits
   * - read retirements reported on ``sc_qa_retire`` in cycle c
     - the slow level and read limit of cycle c + 1. The count of the window that ends in cycle c (c = 255 modulo 256) is the last completed window's count from cycle c + 1
   * - THROTTLE_INTERVAL of cycle c
     - the gap that follows an admission in cycle c

Run-time changes
~~~~~~~~~~~~~~~~

Weights, classes, ACT_COST, the hammer settings, ESC_AGE and the reserves can be written while traffic runs, without a quiesce. Nothing is reset by such a write, except the credit in the share levels on a weight change.

* A weight change applies to later reports, sets every positive share level to zero and keeps every negative one, as given in the table above. Stored credit was earned in the old proportions and is dropped, while a debt is service already received beyond the share and stays owed, so rewriting the weights gives no source service it has not paid for. A change of the active weight sum W without a weight write (a source becoming active or inactive) keeps the levels.
* A class change moves the port to its new tier in the next cycle.
* The shares settle after a weight change, or after a port returns from idle, within ESC_AGE + 320 + 2,048 / C cycles, where C is the cost delivered per cycle over both subchannels, provided that no share level is below -1024 at the event. Entries admitted before the event are served first. A subchannel holds at most 96 reads and 64 writes, which take at most 320 cycles at the 0.5 bursts per cycle per subchannel that saturating ports keep, and writes below the drain watermark can wait ESC_AGE cycles until they escalate. The sources that want more than they receive then hold levels between -1024 and 1024, which differ by at most eight steps of 256 units, and a source of weight 1 moves one step against the others within 256 / C cycles, so their tiers are in order after 2,048 / C cycles more. With the reset ESC_AGE of 256 that is 1,856 cycles at 1.6 bursts per cycle and 1,954 cycles at the 1.49 bursts per cycle of uniform random reads over two ranks. After that, the cost delivered to a source over any window differs from its max-min share by the change of its level across the window divided by W_U. A source that owes more than 1024 units receives less than its share until it has repaid the excess, which is the purpose of keeping debt.
* A lower HAMMER_BUDGET clamps the levels into the new range at the next update, and a higher one is reached by refill only. A budget written to zero releases every throttled port.
* A new THROTTLE_INTERVAL applies from the next admission of each port, so a running gap is not shortened.
* A new ESC_AGE compares with the waits and ages that are already counted, so requests older than the new value escalate at once.
* While reserves are reprogrammed, a queue is never filled past its depth, but a source can find its new reserve taken by entries admitted under the old setting until they retire.

Errors
------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - line beyond the configured capacity
     - DECERR, no DRAM access, write data dropped
   * - correctable error
     - corrected data returned OKAY, logged, counted and written back
   * - uncorrectable or poisoned read
     - SLVERR with RUSER set, logged, interrupt cause
   * - partial write or write-back over uncorrectable or poisoned data
     - line written poisoned, logged
   * - APB access to an unmapped address, or to a quiescent-only register while running
     - PSLVERR, no effect
   * - write that clears CTRL.START while requests may have DRAM commands in progress
     - PSLVERR, no effect (CTRL in :doc:`registers`)
   * - illegal configuration at start
     - start refused, STATUS.CFG_ERR set
   * - refresh credit at POSTPONE_MAX
     - urgent refresh
   * - correction backlog
     - RD issue throttled
   * - reset
     - queues, buffers and DRAM contents lost, power-up reruns

Start-up
--------

Software programs the DRAM configuration, timing, address map and MR table while CTRL.START is clear, then sets START. When the start-time checks pass, STATUS.RUNNING is set and power-up runs on both subchannels. STATUS.INIT_DONE reports its end. Power-up ends with the ZQCAL latch to the last configured rank, and the refresh interval timer starts in the DFI cycle that carries it (Refresh credit). AXI requests may be issued at any time after reset and are served once power-up has finished, apart from a read answered from the write buffer (Memory ordering). Clearing START stops the controller and returns both subchannels to their reset state, under the conditions given for CTRL in :doc:`registers`.

A port applies DRAM_CFG and the address map when it splits a burst into line requests, right after the address handshake, and the line keeps that mapping until it is served. A request accepted before software has programmed these registers, such as one offered in the first cycle after a reset, is therefore mapped with the values they held then (after a reset, their reset values), even though it waits for power-up to be served. Software that needs other values must program them before it issues requests.

Power states
~~~~~~~~~~~~

Each rank of each subchannel is active, powered down or in self-refresh. Every rank is active when power-up ends. Power-state and ZQ calibration commands are maintenance commands, sent one at a time per subchannel, and a rank in power-down or self-refresh receives no command but the exit of its state (PDX or SRX). tPD, tXP, tXS and tZQLAT are applied as timing rules.

A rank is idle in a cycle when no request for it is in the subchannel's command queue or being inserted into it. The idle count of a rank is the number of consecutive idle cycles. It restarts at zero in a cycle with queued work, keeps counting while the rank is powered down, and is held at zero from the start of self-refresh entry until the refresh that follows SRX.

.. list-table:: Power settings
   :header-rows: 1

   * - Field
     - Meaning
     - 0
   * - PWR_ZQ.ZQ_INTERVAL
     - cycles between periodic ZQ calibrations of each rank
     - no periodic calibration
   * - PWR_PD.PD_IDLE
     - idle count at which a rank enters power-down
     - no power-down
   * - PWR_SR.SR_IDLE
     - idle count at which a rank enters self-refresh
     - no idle self-refresh
   * - CTRL.SR_REQ
     - every configured rank of both subchannels enters self-refresh and stays there while the bit is set
     - no requested self-refresh

Periodic ZQ calibration
^^^^^^^^^^^^^^^^^^^^^^^

Each rank has a ZQ timer that is held at zero while ZQ_INTERVAL is 0. Otherwise it counts controller cycles from the end of power-up, from the cycle in which ZQ_INTERVAL became nonzero, or from the acknowledge of the rank's last periodic ZQCAL start, whichever is latest. When it reaches ZQ_INTERVAL the rank owes one calibration, so two periodic starts to a rank are always at least ZQ_INTERVAL cycles apart. A rank never owes more than one. An owed calibration is sent as MPC ZQCAL start and, at least tZQCAL later, MPC ZQCAL latch, both to that rank only. Requests to every rank, this one included, continue between the two commands. A powered-down rank that owes a calibration is woken with PDX first. A rank in self-refresh keeps the calibration owed and receives it after its exit. Clearing ZQ_INTERVAL cancels an owed calibration whose start has not been requested, and a started calibration always ends with its latch. No PDE or SRE is sent to a rank between its ZQCAL start and latch.

Power-down
^^^^^^^^^^

PDE is sent to an active rank whose idle count has reached PD_IDLE, when none of the following holds for it: a ZQ calibration owed or in progress, a refresh or RFM for which the refresh unit's choice, made as if every rank could take a command, names the rank or which it has offered for the rank, a mailbox command waiting for it, or a self-refresh cause. Banks are not closed first, so the rank may enter power-down with rows open.

PDX is sent to a powered-down rank as soon as any of those conditions holds or a request for it is queued. A request for a powered-down rank is admitted normally and waits in the queue until PDX and tXP have passed. The refresh or RFM itself is offered only after the PDX (Postponement, pull-in and urgency). A PDE that has been requested is sent even if work for the rank arrives before it is placed, and PDX then follows, no earlier than tPD after the PDE. Because the idle count keeps running through power-down, a rank woken only for a refresh or a ZQ calibration returns to power-down once that command has been sent.

PDE is requested only after the conditions for it have held for three consecutive cycles, and it is placed no earlier than these times after earlier commands to the rank (nCK from the first slot of the earlier command):

.. list-table:: Power-down entry after other commands
   :header-rows: 1

   * - Earlier command
     - Earliest PDE
   * - RD, RDA, MRR
     - CL + 9
   * - WR, WRA
     - CWL + 8 + tWR + 1
   * - MRW
     - tMRD
   * - MPC ZQCAL latch
     - tZQLAT
   * - REFab, RFMab
     - tRFC1 or tRFC2, tRFMab
   * - PDX, SRX
     - tXP, tXS
   * - RFMsb
     - tRFMsb (and at least the 9 nCK of the last row)
   * - ACT, PRE, PREab, REFsb, RFMsb
     - 9

The 9 nCK of the last row are fixed, because the timing registers hold no entry minimum of their own for these commands. Every row of the table is applied as a timing rule, independently of the three quiet cycles.

Self-refresh entry
^^^^^^^^^^^^^^^^^^

A rank enters self-refresh when CTRL.SR_REQ is set or when its idle count reaches SR_IDLE. A powered-down rank is woken with PDX first. Entry takes these steps:

#. Admission hold. From the second cycle after the entry decision, admission accepts no new request of any port or of the patrol scrub for the subchannel, whatever its rank. Requests wait at admission, and AXI flow control applies as for any full admission path.
#. Drain. After at least four held cycles, the controller waits until no request for the rank is in the queue. Queued reads and writes to the rank, including writes waiting for a drain batch, are served in the usual way, and requests to the other rank continue.
#. Close. SRE needs closed banks, so the scheduler sends PREab to the rank if any bank is open.
#. Refresh. SRE waits while any refresh credit of the rank is at POSTPONE_MAX, and from four cycles before an interval boundary that would raise one to POSTPONE_MAX. An SRE already requested is withdrawn in that case. The urgent refresh is sent first, so no rank enters self-refresh with a credit at POSTPONE_MAX. With tREFI of 40 nCK or less and POSTPONE_MAX + PULLIN_MAX of 1 this step never ends, because a boundary is always that close.
#. SRE is sent, and the rank is in self-refresh from then on.

The admission hold ends at most two cycles after the SRE has been acknowledged, unless another rank of the subchannel is still in entry. If CTRL.SR_REQ is cleared during entry before SRE has been requested, entry is abandoned and the rank stays active. A requested SRE is sent unless the refresh step withdraws it, and the rank then exits at once if it has no cause to stay. A withdrawn SRE can still be placed in the cycle of its withdrawal, because the scheduler takes it one cycle ahead, and the rank then enters normally.

While a rank is in self-refresh, new requests for it are admitted and wait in the queue. A mailbox command for it waits until the rank has exited and its refresh has been sent.

Self-refresh exit
^^^^^^^^^^^^^^^^^

A rank entered by CTRL.SR_REQ stays in self-refresh until SR_REQ is cleared, whatever work arrives. A rank entered by its idle timer leaves self-refresh when a request for it is queued or a mailbox command targets it, provided SR_REQ is clear. Setting SR_REQ while a rank is in idle self-refresh makes it stay until SR_REQ is cleared.

Exit is SRX, then a REFab to the rank after tXS, sent before any other command to that rank. No ACT, refresh or RFM reaches the rank between its SRE and that REFab, even one that is urgent. The queued requests are served after it.

The DRAM refreshes itself in self-refresh, so no refresh or RFM is requested for the rank from the SRE until the SRX. Self-refresh changes the refresh credit of the rank (Refresh credit) in three ways:

* Interval boundaries that fall after CK 8E and no later than CK 8X are not counted for the rank, where E and X are the DFI cycles that carry the SRE and the SRX. The interval timer keeps running, so the boundaries after the SRX fall on the same points as if the rank had stayed active.
* At the SRX each credit of the rank becomes the larger of its value at the SRE and zero. Refreshes postponed before the SRE are therefore still owed after the SRX, and refreshes pulled in before the SRE are forfeited.
* The REFab sent after the SRX is not subtracted from the credit.

A rank enters self-refresh with a credit below POSTPONE_MAX (Self-refresh entry), and no refresh is sent to it as part of entry otherwise.

The controller keeps the refresh limit across an exit only with timing values that leave room for it, and the start-time checks refuse any other setting (STATUS cause bit 14). A rank can leave self-refresh with a credit of POSTPONE_MAX - 1 just before an interval boundary, so its credit reaches POSTPONE_MAX in the cycle after SRX and the next boundary can follow one interval later. Before that boundary the rank needs tXS, the REFab after SRX, its tRFC, and a counted refresh. When both ranks leave together, the REFab after SRX of the second rank can wait for the urgent refresh of the first, which waits for its own tRFC, so up to two tRFC fall in the window. The controller guarantees the limit after every exit when POSTPONE_MAX is at least 1 and

   ceil(tXS / 8) + 2 * ceil(tRFC / 8) + K <= floor(tREFI / 8)

with the values of the refresh mode in this table (all values in nCK, the result in controller cycles):

.. list-table:: Refresh after a self-refresh exit
   :header-rows: 1

   * - REF_MODE
     - tRFC
     - tREFI
     - K
   * - 1x REFab
     - tRFC1
     - tREFI1
     - 8
   * - 2x REFab
     - tRFC2
     - tREFI2
     - 8
   * - 2x REFsb
     - tRFC2
     - tREFI2
     - 40

K covers the pipeline between the refresh unit and the scheduler and one refresh command every four cycles for each rank, or for each rank and bank index in the REFsb mode. Urgent indexes take no ACT, so no close-out falls between them. The same K and the factor 2 apply with one rank, which makes the check stricter than that case needs. With POSTPONE_MAX at zero the credit is at the limit at SRX, so a boundary that follows before any refresh passes it, and the check refuses POSTPONE_MAX of zero even where self-refresh is never used. The condition does not cover the close-out of open banks of the other rank when an urgent refresh or RFM of that rank is offered first. The refresh service condition bounds those close-outs without an exit, and no bound covers the two together.

Status and interrupts
^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - PWR_STATUS, per subchannel and rank
     - 1 from the PDE to the PDX, 2 from the SRE to the SRX, 0 otherwise (including between SRX and its REFab)
   * - STATUS.SR_ACTIVE
     - 1 while any rank of either subchannel is in self-refresh
   * - interrupt cause 8
     - set when a rank of either subchannel enters self-refresh
   * - interrupt cause 9
     - set when a rank of either subchannel leaves self-refresh

PWR_STATUS, SR_ACTIVE and the interrupt causes follow the DFI command within four controller cycles.

Priority and reset
^^^^^^^^^^^^^^^^^^

Within a subchannel the power logic sends exits (PDX, SRX and the REFab after SRX) first, then ZQCAL latches, then SRE and ZQCAL starts, then the mailbox command, then PDE, and the lower rank first among equals. In the scheduler its request wins over a refresh or RFM that is not urgent and waits behind an urgent one, which can delay an SRX or PDX by the time that refresh takes.

Reset, or CTRL.START cleared, in any power state or during self-refresh entry returns every rank to active in PWR_STATUS, ends the admission hold, clears SR_ACTIVE and every idle count, ZQ timer and owed calibration, and power-up reruns when START is set again.
