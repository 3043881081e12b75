Quickstep-DDRC interface specification
======================================

Quickstep-DDRC is a DDR5 RDIMM memory controller for one channel made of two 40-bit subchannels with x4 devices. It has four AXI4 slave ports of 512 bits, an APB4 register port and one DFI-style phase-slot interface per subchannel. This document specifies what is seen at those ports, fully enough to build a testbench from. The register map is given in :doc:`registers`.

Clock and reset
---------------

The block has one clock, ``clk``, at up to 360 MHz, which is one eighth of the DDR5 CK. Every port is synchronous to ``clk``.

``rst_n`` is active low and asynchronous. Its deassertion is synchronized inside the block, so the logic leaves reset two ``clk`` edges after ``rst_n`` rises. While the logic is in reset, every ``ready`` and ``valid`` output of the AXI ports is low, ``PREADY`` is low, ``irq`` is low, every DFI command slot is empty, ``dfi_wrdata_en`` is low and ``dfi_reset_n`` is low. The first transfer may be offered in the first cycle after ``rst_n`` rises and is accepted once the synchronizer has released the logic.

A reset loses the contents of every queue and buffer, every register returns to its reset value, and the DRAM contents are lost because the power-up sequence reruns with ``dfi_reset_n``. Outstanding AXI transactions are abandoned without a response. A master must reset its own side of the AXI ports together with the controller.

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
   * - error detected in ECC detect mode (data returned uncorrected)
     - SLVERR
     - 0
   * - uncorrectable, or the line was written poisoned
     - SLVERR
     - 1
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
     - the read returns the write's data, taken from the write buffer without a DRAM access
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

A two-slot command is placed in its first slot, and the following slot is empty. A two-slot command in slot 7 takes slot 0 of the next cycle, which is then empty. Every timing rule is measured from a command's first slot.

Write data of a WR in slot s of cycle T starts at CK 8T + s + CWL + PHY_WRLAT and takes eight consecutive phases, so a burst can straddle two cycles. The PHY model returns read data of a RD in slot s of cycle T starting at CK 8T + s + CL + PHY_RDLAT, in eight consecutive phases with ``dfi_rddata_valid`` set. An MRR returns a burst at the same latency, with the mode-register value in beat 0, DQ[7:0].

At power-up the controller holds ``dfi_reset_n`` low for INIT_CFG.RESET_CYCLES cycles, raises it, raises ``dfi_init_start`` and waits for ``dfi_init_complete``. After INIT_CKE.CKE_CYCLES cycles it writes the MR table (MRW) to every configured rank in table order, then runs ZQ calibration on each rank (MPC ZQCAL start, tZQCAL, MPC ZQCAL latch). Host traffic starts after tZQLAT. The PHY model must keep ``dfi_init_complete`` high once raised until ``dfi_reset_n`` falls.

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
     - PRE to ACT, and every bank of the rank precharged for tRP before REFab or RFMab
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
     - gap on the data bus between bursts of different ranks, so CAS to CAS of different ranks is at least 8 + tRTRS in the same direction, and the data of a WR ends tRTRS before a later RD's data starts
   * - tRFC1, tRFC2
     - rank
     - REFab to any command to the rank (tRFC2 in the 2x refresh modes)
   * - tRFCsb, tREFSBRD
     - rank
     - REFsb to ACT of the refreshed bank index, and to ACT of any other bank
   * - tRFMab, tRFMsb
     - rank
     - RFM to any command to the covered banks
   * - tMRD, tMRR
     - rank
     - MRW or MRR to the next command to the rank
   * - tZQCAL, tZQLAT
     - rank
     - ZQCAL start to latch, and latch to the next command
   * - bank state
     - bank
     - ACT only to a precharged bank, RD and WR only to a bank open on the addressed row, REFab and RFMab only with every bank of the rank precharged

Refresh
-------

In the 1x mode every rank receives REFab. Per rank, the refresh credit is the number of tREFI1 intervals elapsed since the rank's power-up sequence ended (its ZQCAL latch) minus the number of REFab commands it received. The controller keeps the credit between -PULLIN_MAX and POSTPONE_MAX at every moment. It postpones refresh while the rank has queued work and pulls refresh in while it is idle. A refresh that becomes urgent stops new ACTs to the rank, lets open banks finish their current access, closes them and refreshes, which can end a row-hit streak.

Each bank has a rolling accumulated activation (RAA) count. An ACT adds one, a REFab covering the bank subtracts RH_RAA_DEC and an RFM covering the bank subtracts RAAIMT, each floored at zero. The controller requests an RFM while the count is at or above RAAIMT and issues no ACT that would take the count past RAAMMT.

For the row-activation check of a device model, each REFab refreshes the next rows/8192 rows of every bank of the rank, in row order and wrapping, and an RFM refreshes the neighbours of every row of the banks it covers.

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
     - up to eight symbol errors corrected, or with a mark on the line's rank the marked device plus up to four further symbol errors, returned OKAY, corrected symbols counted per device; otherwise SLVERR with RUSER set

Device marks
~~~~~~~~~~~~

Device marks are set per subchannel and rank, one device each, by software through the MARK registers or by the RAS manager. A device that is marked automatically must have shown corrected errors on at least the programmed number of distinct lines, because a single stuck cell read repeatedly would otherwise mark a healthy device. Only software moves or clears a mark.

In correct mode a line read from a rank with a marked device is decoded with that device's eight symbols erased. The line is corrected whatever the marked device returned, provided that the errors in the other nine devices affect at most four symbols. With more than four such symbols the line is uncorrectable, even where the same errors would have been corrected without the mark. In detect mode and with ECC off a mark does not change the result of a read.

While any device of a subchannel is marked, every line read on that subchannel reaches the read return two cycles later than without a mark, whether or not its own rank is marked and in every ECC mode. Lines keep their order and each is written once into the reorder buffer. After the last mark of a subchannel is cleared, the two cycles are still added until a two-cycle interval passes in which no line of that subchannel completes on the DFI, so a continuous stream of reads keeps the added latency until it pauses.

A line is decoded with the marks in force in the cycle after its last read-data phase on the DFI. A write to a MARK register is in force from the second cycle after its APB access phase. A line whose last read-data phase falls in the cycle after the access phase or later is therefore decoded with the new mark, and every earlier line with the old one. No line is decoded with part of a change.

Error reports
~~~~~~~~~~~~~

Every read with a nonzero syndrome, including patrol-scrub reads and the reads of read-modify-writes, is reported to the RAS manager with the kind of error, the requester, the DRAM address and, for a corrected line, the number of corrected symbols in each device. The report also says whether any corrected symbol lies outside the marked device of the line's rank (beyond the mark). Without a mark on the rank this is set for every corrected line. With a mark it is clear when only the marked device was corrected, because rewriting the line cannot repair a failed device. Scrub reads are decoded and reported like host reads but return no data.

Poison
~~~~~~

A poisoned line carries a fixed pattern added to its check symbols. Its syndrome is recognised exactly, in correct mode also when the marked device of its rank returns errors, and a read answers SLVERR with RUSER set. A read whose line is uncorrectable answers the same way.

A host write with any strobe clear, and a corrected-error write-back from the RAS manager (a write with every strobe clear), first read the old line. If the old line is uncorrectable or poisoned, or in detect mode has a nonzero syndrome, the merged line is written poisoned, so every later read of it answers SLVERR with RUSER set until a full-line write replaces it. A write-back therefore never turns an uncorrectable line into a clean one. A full-line write always writes a clean line.

Quality of service
------------------

Each port has a class (QOS_PORTp.CLASS) and a weight. Admission inserts at most one request per cycle into each subchannel, and a port always finds its reserved read and write entries (QOS_PORTp.RSV_RD, RSV_WR) free for its own requests, so no port can fill a queue. The following rules bind the share regulation, which is not built yet. Delivered service is counted in data-bus cycles, one per burst plus QOS_COST.ACT_COST per ACT plus the RFM time billed to a port. Tokens earned for each unit of service are shared only among ports that have requests waiting at admission or queued, in proportion to their weights, so a port returning from idle does not carry credit that lets it exceed its share. The data-bus turnaround lost to a write issued outside a write drain, because a read of the same line depends on it, is billed to the port of that read.

Errors
------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - line beyond the configured capacity
     - DECERR, no DRAM access, write data dropped
   * - correctable error
     - corrected data returned OKAY, logged and counted
   * - uncorrectable or poisoned read
     - SLVERR with RUSER set, logged, interrupt cause
   * - partial write or write-back over uncorrectable or poisoned data
     - line written poisoned, logged
   * - APB access to an unmapped address, or to a quiescent-only register while running
     - PSLVERR, no effect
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

Software programs the DRAM configuration, timing, address map and MR table while CTRL.START is clear, then sets START. When the start-time checks pass, STATUS.RUNNING is set and power-up runs on both subchannels. STATUS.INIT_DONE reports its end. AXI requests may be issued at any time after reset and are served once power-up has finished.
