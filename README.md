# Quickstep-DDRC

Quickstep-DDRC is a DDR5 RDIMM memory controller for one channel of two 40-bit subchannels with x4 devices, DDR5-4800 to DDR5-5760. It is written in SystemVerilog and ends at a DFI-style phase-slot interface. One controller clock at 360 MHz carries eight command slots and one 64-byte burst per subchannel.

```
 AXI4 p0..p3 --> qs_host_port x4 --> qs_qos_admit --> qs_subchannel x2 --> DFI sc0, sc1
                 (address map,       (share and      (command queue, scheduler,
                  write buffers,      hammer          issue loop, refresh and
                  B ordering)         buckets,        row hammer, ECC, init and
                                      classes,        power, PHY interface)
                                      reserves)
 AXI4 R  <------ qs_read_return x4 <---------- return stream, one per subchannel
 APB4 ---------> qs_regs --> configuration     qs_ras <--> error events, scrub,
                                                           write-backs, marks
```

The specification is doc/interface.rst, with the register map in doc/registers.rst and the C register header in sw/qs_ddrc_regs.h. doc/design.rst describes the microarchitecture, doc/verification.rst the testbench and test plan, doc/ordering_models.rst the Murphi models of the ordering protocol, doc/synthesis.rst the synthesis flow and doc/design_review.rst the review of the plan.

## Features

| Area | Built |
|---|---|
| Host ports | four AXI4 slaves (512-bit data, 40-bit address, ID width a parameter), INCR, WRAP and FIXED bursts, narrow and unaligned beats merged per line, exclusive access answered OKAY, DECERR beyond the configured capacity, B in AW order, run-time address map with split column and row-parity XOR hashing, write buffers of 64 lines per port and subchannel, request FIFOs of eight lines per port, subchannel and direction |
| QoS and admission | one insert per cycle per subchannel, reserved read and write entries per port and for the RAS manager, share buckets per port and for the patrol scrub shared among active ports only, three classes plus scrub with in-profile ports first, age escalation at admission and in the queues, a read limit per source and subchannel from the source's own read turnover, share buckets billed in bursts, RFM time and forced turnarounds, hammer buckets billed in ACTs and RFM time with throttling, HOLD |
| Command queue | 96 read and 64 write entries per subchannel, address-conflict detection on every insert, forwarding from full-line writes, read-modify-write for partial writes and RAS write-backs through a 16-line merge buffer, writes never merged, row hits kept by bank broadcasts, 16-bit entry ages |
| Scheduler and timing engine | two-stage FR-FCFS pick (stage one registers a CAS, ACT and PRE winner per bank group from the batch direction, with a small pick for commands that cross a batch and a rotating age order, and stage two in ``qs_issue_loop`` picks among the 16 winners of each kind) with a row-hit cap that counts the CASes in flight, a row hold that keeps a miss from closing a row before it has served the request that opened it, a row kept for its opener under an RFM close in either batch direction with the opener crossing the batch, escalated entries first, bank-group rotation, rank-switch limit, read/write batching with watermarks and minimum batch, open, closed and adaptive page policy, one CAS, ACT, PRE and maintenance command per cycle at fixed slots (CAS 0, maintenance 2, PRE 5, ACT 6), and a timing engine that applies every programmed rule of doc/interface.rst in whole cycles through registered legal bits |
| Refresh and row hammer | REFab in the 1x and 2x modes and REFsb in the 2x mode, postponement and pull-in within the programmed limits, a stagger of ranks (REFab) or of ranks and bank indexes (REFsb) over the interval, REFsb rounds that keep an index with queued work from a second REFsb before the others, RAA counters with RFMab or RFMsb, space-saving row trackers (four entries per bank in a RAM), ACT blocking at RAAMMT and at the row threshold, RFM time split among the requesters in proportion to their ACT counts in the banks that asked for the RFM, each count lowered at every refresh by the requester's weighted part of the refresh drain |
| ECC | RS(80,64) over GF(2^8) as galois builds it, one-stage encoder, zero-syndrome fast path, erasure stage for a marked device (two added cycles while a mark is set), iterative decoder (Berlekamp-Massey with erasures, Chien, Forney) correcting up to eight symbols, or a marked device plus four symbols, 32-entry correction buffer with RD credits, poison, modes off, detect and correct |
| RAS | error log (first and last), corrected-symbol counters per subchannel, rank and device, automatic marking over distinct lines and rows with decay and the one-mark rule, software marks, patrol scrub as its own class, demand and scrub write-back with a dropped count, interrupt causes |
| Read return | per-port reorder buffer in two banks, per-ID order, RRESP and RUSER poison per beat |
| Init and power | power-up with dfi_reset_n, dfi_init_start and dfi_init_complete, MR table writes, ZQ calibration at start and at a programmed interval, power-down by idle time, self-refresh by request or idle timer with write drain, MR mailbox, per-rank power state and self-refresh interrupts |
| Registers | APB4 register block with PSLVERR on unmapped addresses and on quiescent-only registers while running, start-time configuration checks (among them a bound that refuses any refresh setting whose urgent refreshes cannot all be served within one interval), billing and admission status, interrupt status and enable |

## Running

| Target | What it runs |
|---|---|
| `make ci` | the test command: `lint`, `elab`, `formal`, the coverage builds and runs (`coverage-units`, `coverage-top`, `coverage-unit-runs` and `coverage-top-runs`, which make up `make coverage`) and `mutants`, each followed by its wall and CPU time. The 1-bit ID build (`make test-top-id1-ci`) and the waived mutant rows are left out (CI, below) |
| `make lint` | Verilator `-Wall` and slang on the shipped build, with the waivers of rtl/lint/verilator.vlt, each with its reason |
| `make elab` | Yosys (read_slang) elaboration of the whole design, failing on a latch, a combinational loop, an undriven or a multiply driven net |
| `make coverage` | the test run of CI: every unit testbench of dv/unit on its seeds and the lowest seed of each test of dv/tests/cases/top_tests.txt, on builds with line and user coverage. It fails on any failed test as `make test` does, then on lines or branches below 90% over the passing runs, on a cover point never hit, or on an exclusion of dv/coverage/exclusions.txt that matches no point |
| `make formal` | the SymbiYosys proofs and cover tasks of dv/formal, through scripts/run_formal.sh |
| `make mutants` | the planted-fault table of dv/mutants, each fault applied to a copy of the tree and run against its unit test |
| `make test` | the plain run for developers: the unit testbenches on their seeds, then every line of top_tests.txt, and every line of top_tests_id1.txt on a second tb_top build with 1-bit AXI IDs |
| `make regress` | the lines of top_tests.txt and top_tests_id1.txt that CI leaves out, every seed of a test after its lowest, on the plain builds (outside CI) |
| `make model` | the Murphi ordering models (outside CI, needs the Debian package rumur) |
| `make synth UNIT=<module> BUILD=<folder>` | the stock OpenROAD flow's synthesis of one unit on ASAP7 with pre-placement timing, and for `UNIT=qs_ddrc` the bottom-up synthesis and OpenSTA timing of the whole controller from the unit netlists (outside CI) |
| `make pnr BUILD=<folder>` | the stock OpenROAD flow's layout of each unit of PNR_UNITS on ASAP7, with one summary line per unit (outside CI) |
| `make gate BUILD=<folder>` | Icarus simulation of synthesized netlists with cell models generated from the ASAP7 Liberty files: the encoder against the galois codewords, qs_init_power and qs_ddrc from unknown state through reset, and a smoke test of the qs_ddrc netlist (outside CI) |

A test joins CI through its line in top_tests.txt, and its further seeds go to `make regress`. A release runs `make regress` in full. Verilator 5.052 with verilator_coverage, slang, Yosys with read_slang, yosys-abc and yosys-smtbmc, SymbiYosys and the yices solver come with the machine image and must be on PATH. The ECC vectors in dv/tests/cases (ecc_codewords.txt, ecc_decode.txt and the erasure vectors ecc_erase.txt) were generated by scripts/gen_ecc_vectors.py with galois, which the build does not need. The XOR and erasure tables of rtl/ecc/qs_ecc_tables_pkg.sv were generated by scripts/gen_ecc_tables.py.

A top-level test that fails on the design as it stands is listed in dv/tests/known_failures.txt with each check that it fails, the seeds on which it fails it and its short case. It still runs in `make test` and `make coverage`. A run of it is reported as a known failure, and does not fail CI, only when it stops on a check listed for its seed and its log holds no other error. Every other failure fails (Verification, Running). A run fails when its log holds `%Error`, because a failed assertion of a bound checker under the raised error limit does not stop it.

### CI

.ci/run installs make, g++, python3, perl and ccache from Debian's packages and runs `make -k -j<cores> ci`, with the core count from `nproc`, from which the Makefile takes every job count. Verilator's object builds go through ccache, whose cache sits in build/ccache, so CI needs no HOME. doc/verification.rst (Continuous integration) describes the parts, the job counts, the optimization levels of the simulators, the limit of the mutant rows, the CPU time of each part and the test windows.

| Run | Cores | Time | How it was measured |
|---|---|---|---|
| .ci/run on a clean clone with an empty HOME, on the tree before the scheduler, billing, counter and start-check mends, nothing else running | 8 | 35 min 30 s, exit 0 | `/usr/bin/time` around `bash .ci/run` |
| .ci/run on a clean clone of the tree before the changes to the unit builds and the mutant limit | 8 | 2,266 s, exit 2. The coverage part passed in 1,122 s (9,991 s user and 304 s system CPU). The failing part was printed above the visible output. A stopped rehearsal on an older tree with the same build flags timed out mutant rows 55 and 56 on the scheduler unit test at the fixed 600 s limit, and seed 1 of that test took 1,566 s of wall time and 833 s of CPU on its -O0 coverage simulator | the run's own `ci:` lines, and `/usr/bin/time` around the scheduler test |
| .ci/run on a clean clone with an empty HOME, on this tree before mutant rows 74 and 76 left the table, nothing else running | 8 | 2,268 s, exit 2. lint (146 s), elab (221 s), formal (305 s), the unit coverage builds (663 s) and runs (160 s, 46 passed), the tb_top coverage build (1,452 s) and the top-level runs with the coverage report (715 s, lines 99.1%, branches 98.7%, 92 of 92 cover points, every failure a listed known failure) passed. mutants (1,439 s) killed 56 rows and kept row 55 waived, and failed on rows 74 and 76, whose lines the scheduler rewrite had removed. Those rows are now out of the table, and .ci/run was not run again | `/usr/bin/time` around `bash .ci/run`, and the run's own `ci:` lines |
| .ci/run on a clean clone with an empty HOME, on this tree before its last two testbench changes, nothing else running at first | 8 | 2,265 s, exit 2 (14,255 s user and 633 s system CPU). lint (195 s), elab (190 s), formal (302 s), the unit coverage builds (645 s) and runs (178 s), the tb_top coverage build (1,634 s) and mutants (1,326 s, 56 killed, row 55 waived) passed. The top-level runs failed on ref_streak_refsb seed 1, whose stress streak had become shorter than two REFsb intervals at the tREFI2 that the refresh service condition accepts, and the report on 85.7% of the lines of qs_rh_allowance and on the refsb_in_streak cover point. The streak was lengthened and random_mix of the refresh_rh unit test now takes every weight at zero once and an allowance above 255 once. On the same clone, the rebuilt refresh_rh coverage simulator passed seeds 1 to 3, the rebuilt tb_top coverage simulator passed ref_streak_refsb seed 1 (3 REFsb of the streaming index in the stress streak on each subchannel), and the coverage report then gave lines 99.1%, branches 98.7% and 92 of 92 cover points with every file at or above 90%. .ci/run was not run again in full | `/usr/bin/time` around `bash .ci/run`, the run's own `ci:` lines, then `scripts/run_tests.sh` and `scripts/coverage_report.py` by hand |
| .ci/run on a clone of this tree before its last known-failure lines, with an empty HOME and the object cache of an earlier clone copied in, nothing else running | 8 | 45 min 17 s, exit 2. lint (68 s), elab (125 s), formal (125 s), the unit coverage builds (88 s) and runs (156 s, 46 passed), mutants (609 s, 56 killed, row 55 waived), the tb_top coverage build (1,329 s) and its runs with the coverage report (320 s, lines 99.1%, branches 98.8%, 92 of 92 cover points) ran. The top-level runs failed on qos_hi_latency, qos_byte_loops_rid, the two one-bank reader tests and seed 1 of qos_rand_one_port, and the 1-bit ID part (1,384 s) on three tests, none of them listed then. Their checks are now listed, and on the same clone `scripts/run_tests.sh` gave known failures only for both lists' failing runs. .ci/run was not run again in full | `/usr/bin/time` around `bash .ci/run`, the run's own `ci:` lines, then `scripts/run_tests.sh` by hand |
| .ci/run on a clean clone of this tree before its last known-failure lines, with an empty HOME and an empty object cache, beside a plain tb_top build and top-level runs for the first half hour | 8 | 46 min 17 s, exit 2. lint (235 s), elab (417 s), formal (485 s, 8 passed), the unit coverage builds (1,078 s) and runs (215 s, 46 passed), mutants (776 s, 56 killed, row 55 waived and not run), the tb_top coverage build (2,347 s) and its runs with the coverage report (424 s, lines 99.1%, branches 98.8%, 92 of 92 cover points) ran. The top-level runs failed on rh_min_levels_short_batch alone, which was not listed then. Its check is now listed, and on the same clone `scripts/run_tests.sh` gave a known failure for it and passes for qos_hi_latency and sched_escalated_miss_wait on seed 1. .ci/run was not run again in full | `/usr/bin/time` around `bash .ci/run`, the run's own `ci:` lines, then `scripts/run_tests.sh` by hand |
| `make ci` on two cores, this tree | 2 | not measured; about 99 minutes by a model of the Makefile's order and job counts over the CPU times of every part without a top-level build, measured on two cores, and of the plain tb_top build and the top-level runs of this tree (104 minutes with the top-level runs at the figure of the last cold .ci/run) | doc/verification.rst, Continuous integration |

In the last .ci/run, 106 top-level tests of the CI list passed and the others failed only on their listed checks once the line for rh_min_levels_short_batch was added. `make regress` was not run on this tree, and the 1-bit ID list was not run with the read limit and the soft-held opener crossing.

## Measured results

Top-level figures come from `make test-top` and `make regress`, on seed 1 unless seeds are named, with the performance timing set, refresh on and two ranks of 16 Gb devices unless the row says otherwise, and unit figures from `make test-unit`. Figures of tests that this tree changed or added, and perf_seq_read, perf_rand_read, qos_hi_latency and qos_share_read, were measured on this tree or the one before its last scheduler change. The others were measured on earlier trees and not again on this one, although the CI selection above ran every test of top_tests.txt on seed 1. Every test behind them passed except the known failures listed below.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Data-bus utilization, four ports streaming sequential reads | 90% per subchannel | 93.9% (sc0 and sc1) | `make test-top`, perf_seq_read |
| The same in the 2x REFsb mode | 90% per subchannel | 96.4% (sc0) and 96.3% (sc1) | `make test-top`, perf_seq_read_refsb |
| Utilization at the largest supported PHY read latency (16 cycles) | 90% | 93.5% (sc0 and sc1) | `make test-top`, max_phy_rdlat |
| Data-bus utilization, uniform random 64-byte reads over two ranks | 60% per subchannel | 74.1% (sc0), 74.8% (sc1) | `make test-top`, perf_rand_read |
| Delivered bandwidth with weights 4:2:1:1, all ports saturating with 1 KB reads, counted on the DFI | within 5% of each share | 0.496, 0.251, 0.126 and 0.127 over the whole window | `make test-top`, qos_share_read |
| The same with writes | within 5% of each share | 0.499, 0.249, 0.127 and 0.125 over the whole window | `make test-top`, qos_share_write |
| The same with a mix | within 5% of each share | 0.493, 0.253, 0.126 and 0.128 over the whole window | `make test-top`, qos_share_mix |
| The same with random single-line reads and full-line writes half and half over each port's own rows, reset register values | within 5% of each share | 0.496, 0.256, 0.129 and 0.120 on seed 1, 0.488, 0.254, 0.129, 0.129 on seed 2 and 0.481, 0.261, 0.128, 0.131 on seed 3 | `make test-top` and `make regress`, qos_share_mix_own |
| Shares of ports 0 to 2 while port 3 idles, against weighted max-min shares among the ports with requests, then all four after port 3 returns and the settling time | within 5% of each share | 0.567, 0.290, 0.143 against 0.571, 0.286, 0.143 while port 3 idles, then 0.504, 0.249, 0.122 and 0.124 after the settling time | `make test-top`, qos_idle_return |
| Shares of three reading ports at 4:2:1 while a fourth loops on one-byte writes and reads, 16 transactions outstanding per reader | within 5% of each share | 0.553, 0.299, 0.147 on seed 1 (fixed lines), 0.569, 0.291, 0.140 on seed 2 and 0.560, 0.293, 0.147 on seed 3 (lines drawn from the seed), against 0.571, 0.286, 0.143 | `make test-top` and `make regress`, qos_turnaround |
| The same with random single-line reads over each port's own rows, one rank, 256 reads outstanding per reader | within 5% of each share | ports 0 and 2 at 0.567 and 0.145 on seed 1 (port 1 at 0.287), 0.568 and 0.145 on seed 2 and 0.567 and 0.147 on seed 3, against 0.571, 0.286, 0.143 | `make test-top` and `make regress`, qos_byte_loops |
| Shares after the weights are swapped to 1:2:1:4 under load, from the settling time on | within 5% of each share | 0.123, 0.252, 0.123, 0.502 against 0.125, 0.25, 0.125, 0.5 | `make test-top`, qos_runtime_change |
| Time from AWVALID to B of a port's write while another port floods the queues | at most idle + ESC_AGE + 10 (271 cycles) | at most 93 cycles | `make test-top`, qos_reserves |
| Admission wait of an escalated write of an out-of-profile port | at most ESC_AGE + 10 (138 cycles in the test) | at most 128 cycles | `make test-top`, qos_escalated_write |
| Every accepted AXI transaction completes while CTRL.START is cleared at random times under traffic, or the clear is refused with PSLVERR | no watchdog expiry, no lost response | met on seeds 1 to 5 | `make test-top` and `make regress`, stop_under_traffic |
| Other ports' share while one port hammers one bank | at least 90% | 113.9%, 110.1% and 108.9% of their bursts before the hammering | `make test-top`, qos_hammer_isolation |
| Other ports' bandwidth while port 1 hammers rows R and R + 2 of bank 0 in four bank groups, against their bandwidth before, reset register values, weights 4:2:1:1 | at least 90% | at least 94.0% of it on seeds 1 to 3 (102.1%, 95.5% and 95.6% on seed 1), with shares of 0.501, 0.249, 0.126 and 0.125 while port 1 hammers on seed 1 and every share within its band on seeds 1 to 3 | `make test-top` and `make regress`, qos_hammer_share |
| The same while port 3 hammers | at least 90% | at least 95.1% of it on seeds 1 to 3, with shares of 0.499, 0.251, 0.126 and 0.124 on seed 1 and every share within its band on seeds 1 to 3 | `make test-top` and `make regress`, qos_hammer_share_p3 |
| Streaming ports' share of the cost of service (bursts and billed RFM time, as the share buckets bill it) while two ports take turns in 32 banks | at least 90% of each share | 0.5141 and 0.2570 on seed 1, 0.5155 and 0.2570 on seed 2 and 0.5129 and 0.2550 on seed 3 against 0.5 and 0.25, with 101.6% and 100.6% of their rates before the turns on seed 1 | `make test-top` and `make regress`, qos_row_alternate |
| RFM time billed while one port hammers one bank and the others stream | each port within the billing model's bounds, 428 cycles in all | 327 cycles to the hammering port (bounds 202 to 428), 72 and 29 to two streaming ports, 428 in all | `make test-top`, qos_hammer_isolation |
| Idle read latency of a high-class port from ARVALID, median | reported | 31 cycles in the 2x REFsb mode and 32 in the REFab mode | `make test-top`, qos_hi_latency |
| High-priority 99th-percentile read latency from ARVALID, other ports saturating with 1 KB reads, performance timing set, 2x REFsb | at most three times idle (93 cycles) | 91, 83 and 98 cycles on seeds 1 to 3 against an idle median of 31, missed on seed 3 (95, 81 and 92 before the read limit and the soft-held opener crossing) | `make test-top` and `make regress`, qos_hi_latency |
| The same in REFab mode | reported | 62 cycles on seed 1 against an idle median of 32 | `make test-top`, qos_hi_latency |
| High-priority 99th-percentile read latency from the AR handshake, other ports saturating with random single-line reads, reset timing set, 2x REFsb | at most three times idle (93 cycles) | 133 cycles on seed 1 against an idle median of 31, missed (113 before the read limit and the soft-held opener crossing). Seeds 2 and 3 were not run on this tree | `make test-top` and `make regress`, qos_hi_latency_p99 |
| Two reads to two rows of one bank with tRCD 27, tRP 28, tRAS 28 to 31 and tRC 74 nCK, in every page policy | both answered within the escalation bound (332 cycles in the test) | at most 63 cycles, 2 ACTs and 1 PRE per pair | `make test-top`, sched_row_conflict |
| Row hits per ACT while a read to another row of the bank waits, open page policy, HIT_CAP 6, 12 and 5 | at most HIT_CAP | at most 6, 12 and 5 | `make test-top`, sched_hit_cap_open |
| Start and refresh credit at the extended-temperature interval (tREFI1 5616, tREFI2 2808 nCK), performance set, two 16 Gb ranks, 2x REFab and 2x REFsb, random traffic and then rows kept open in every bank | START accepted, every credit between -PULLIN_MAX and POSTPONE_MAX | accepted in both modes, credits from -1 to 4 against -4 and 4, at least 39 refreshes per target in 42 intervals | `make test-top`, ref_ext_temp |
| Reads answered at the smallest row-hammer levels (ROW_THRESHOLD 1, or RAAIMT 1 with RAAMMT 2 and RH_RAA_DEC 0), open and closed page, four ports with 8 and then 16 reads each | every read within the escalation bound (1536 and 2752 cycles in the test) | every read answered, at most 326 cycles, one ACT per read | `make test-top`, rh_min_levels |
| Escalated read miss behind a row held for an opener that loses the CAS pick to reads waiting for the decoder (design review N2) | within the escalation bound, or the hold bound of 192 cycles after the opener's ACT | 3 of 4 trials reach the case on each of seeds 1 to 3, every trial within its bound | `make test-top` and `make regress`, sched_escalated_miss_wait |
| Shares of three readers at 4:2:1 with random IDs (up to eight) and 400 reads outstanding, port 3 idle, two ranks | within 5% of each share | 0.569, 0.285, 0.146 on seed 1 | `make test-top`, qos_idle_port |
| Event counters against the commands on the DFI over self-refresh exits and stops | equal | equal after each of 3 exits and 8 stops on seed 1 | `make test-top`, evt_refab_count |
| Refresh credit at the shortest tREFI2 that the refresh service condition accepts (1408 nCK with tRFCsb and tRFMsb of 64 nCK, 2x REFsb, open page, two ranks, four ports keeping rows of every bank open), where 800 nCK broke the limit before the condition | never past POSTPONE_MAX (4) | at most 4, every refused setting refused with cause bit 14 | `make test-top`, refresh_refsb_short_trefi |
| Rows past the activation threshold, four ports hammering one bank | none | none, at most 32 ACTs to a row against 64 | `make test-top`, rh_four_port_hammer |
| RFM time billed to a bystander making occasional ACTs to the hammered bank | its part by its ACTs beyond its refresh allowance, as the billing model gives it | 21 cycles, against 728 for the hammerer, both equal to the model | `make test-top`, rh_billing_bystander |
| RFM time split among three ports whose ACTs come 3:2:1, every RFM asked for by RAA counts | each part within the rounding bound of its share and equal to the billing model | 1379, 1018 and 920 cycles of 3317 (31 RFMs), each equal to the model | `make test-top` and `make regress`, rh_billing_split |
| Utilization after a device fails mid-burst and is marked | more than half of the healthy figure | 91.9% (sc0) and 96.7% (sc1) of it, all data correct | `make test-top`, ecc_device_fail_midburst |
| Miscorrection on random two-device errors | reported | 0 of 1600 lines at the top level, 0 of 4000 at unit level, 1 to 2 of 4000 with one of the two devices marked | `make test-top`, ecc_two_device_rate, and `make test-unit UNITS=ecc` |
| Decoder throughput | one line per 20 cycles | 18 cycles per line, 15 with a mark | `make test-unit UNITS=ecc` |
| AR handshake to line request at the admission FIFO head, idle | at most 4 cycles | 3 cycles | `make test-unit UNITS=host_port` |
| Completed line to first R beat, idle | at most 4 cycles from DFI read data | 2 cycles in the reorder buffer | `make test-unit UNITS=read_return` |
| Line and branch coverage of the RTL over the CI list (every unit test on its seeds, every top-level test on its lowest seed), passing runs only | 90% each, every cover point hit | lines 99.1%, branches 98.7%, 92 of 92 cover points, every unit at or above 90% of lines and branches, over the 144 passing runs (46 unit, 98 top-level) of the .ci/run of this tree | `make coverage`, in `make ci` |
| Row tracker: stage-one bypass, request and block flags against an in-order reference, row blocked at the threshold | proved | proved (abc pdr), cover task reached | `make formal` |
| Read return: per-ID order, each line once, RLAST, RRESP, progress within three idle cycles | proved or bounded with its depth | bounded, depth 10, cover task reached | `make formal` |
| Write buffer: no slot handed out while held, reads return the stored line | proved or bounded with its depth | bounded, depth 10, cover task reached | `make formal` |
| Command queue, four read and four write entries over three lines: a read never passes an older write to its line and forwards from the youngest, writes to a line reach the CAS in order and wait for older reads, no entry issues twice, each retires once | proved or bounded with its depth | bounded, depth 12, cover task reached | `make formal` |
| Hammering port: throttled at a hammer level of zero or below, released at a quarter of the budget, at most one admission per THROTTLE_INTERVAL while throttled (checked as at most two bursts each), ACT_BILL equal to its ACTs on the DFI | as specified | met on seeds 1 to 3 (140 to 165 ACTs, RFM bill 428 cycles as modelled) | `make test-top`, qos_hammer_progress |
| Debt of a port over a write of its weight | kept | kept, the port stays out of profile through the 2,048 cycles after the write | `make test-top`, qos_weight_write_debt |

Synthesis before placement at the slow corner (2778 ps), `make synth UNIT=<unit>`. doc/synthesis.rst gives macros, worst paths and the conditions of each run.

| Unit | Cells | WNS (ps) |
|---|---|---|
| qs_host_port (PORT_ID 0, request FIFOs of eight lines) | 25423 | +1389.3 |
| qs_qos_admit, with the read limit | 24626 | +309.4 |
| qs_cmd_queue | 152966 | +660.5 |
| qs_scheduler, with the soft-held opener crossing | 180948 (budget 100,000, missed) | -18.4 (TNS -43.5), missed |
| qs_scheduler at READ_DEPTH 8 and WRITE_DEPTH 8, the layout size (`make synth UNIT=qs_scheduler UNIT_PARAMS="READ_DEPTH 8 WRITE_DEPTH 8"`) | 37623 | +561.2 |
| qs_timing_engine | 39782 (budget 40,000) | +714.5 |
| qs_issue_loop (flat), with the row of the CAS winner selected after the scheduler's flops | 53511, loop path 1794.6 ps against 2.5 ns | +901.1 |
| qs_issue_loop at BUILT_BG 4, the layout size, on the sources before the close set of urgent targets | 28542, loop path 1638.2 ps | +1081.0 |
| qs_refresh_rh | 86844 | +658.0 |
| qs_refresh_rh at HAMMER_BANKS 16 (`UNIT_PARAMS="HAMMER_BANKS 16"`), the layout size, 321 cells past the 40,000 of a layout size | 40321 | +614.5 |
| qs_init_power | 2920 | +1134.8 |
| qs_ecc | 111319 | +1309.0 |
| qs_ecc_rd | 93497 | +1266.3 |
| qs_ecc_dec | 33806 | +1647.6 |
| qs_read_return | 44700 | +703.1 |
| qs_read_return at BANK_ENTRIES 32, the layout size | 29321 | +730.6 |
| qs_phy_if | 65879 | +1376.9 |
| qs_phy_if at WR_DEPTH 16, TAG_DEPTH 16 and DATA_DEVS 5, the layout size | 29883 | +1388.7 |
| qs_ras | 74635 | +380.5 |
| qs_ras at RECORD_DEVS 3 (`UNIT_PARAMS="RECORD_DEVS 3"`), the layout size | 27799 | +1236.8 |
| qs_regs | 18268 | +930.6 (from rst_n to pready) |

Layout at 2778 ps, `make pnr`, each unit from the same config and SDC. After clock tree synthesis every port delay is taken from the unit's own earliest clock sink at each corner, with a skew budget of 80 ps between units, and rst_n carries the synchronizer's launch and a budget of 1000 ps for the top-level reset tree (Synthesis, Constraints). Setup, hold, recovery, removal and skew are judged at both corners (WC and BC). Cells and area exclude tap, filler and decap cells.

| Unit | Size | Cells | Area (um²) | WNS at WC and BC (ps) | Hold at WC and BC (ps) | Router violations | Skew at WC and BC (ps) | Result |
|---|---|---|---|---|---|---|---|---|
| qs_init_power | whole | 4153 | 439.8 | +904.1, +1447.5 | +67.3, +14.8 | 0 | 15.5, 10.4 | pass |
| qs_regs | whole | 23009 | 2790.3 | +621.9, +803.8 | +82.8, +11.5 | 0 | 24.7, 16.2 | pass |
| qs_ecc_dec | whole | 33960 | 4393.8 | +1226.7, +1514.3 | +79.8, +12.4 | 0 | 34.3, 24.9 | pass |
| qs_cmd_queue | READ_DEPTH 8, WRITE_DEPTH 8 | 18567 | 2254.7 | +541.0, +979.9 | +79.7, +9.2 | 0 | 33.5, 21.9 | pass |
| qs_phy_if | WR_DEPTH 16, TAG_DEPTH 16, DATA_DEVS 5 | 29883 before placement | not reached | not reached | not reached | not reached | not reached | fail, global routing overflow of 45 after 15,292 hold buffers (first attempt) |
| qs_timing_engine, after global routing | whole | 52234 | 6561.5 | +481.2, +1200.3 | +88.5, +19.5 | not reached | 35.8, 28.5 | not finished, detailed routing passed 13 GB |
| qs_issue_loop, after global routing | BUILT_BG 4 | 38521 | 4523.9 | +307.5, +1163.9 | +83.7, +19.6 | not reached | 71.8, 56.8 | not finished, detailed routing passed 13 GB |

The layouts under the earlier checks, with rst_n as a false path, setup judged at WC only and hold and skew at BC only, are kept in the Synthesis document (Layout results). qs_host_port failed hold by 9.9 ps after detailed routing, before hold was repaired to a margin of 20 ps.

Whole design, `make synth UNIT=qs_ddrc SYNTH_JOBS=3` on the sources of commit 4818e25 (bottom-up: each unit and parameter set synthesized once, three at a time with the full-size qs_scheduler alone, the glue with the units as black boxes, then the linked netlists timed in OpenSTA at WC): 1,705,767 cells, WNS +392.9 ps and TNS 0 on data paths, reset recovery slack +1659.0 ps over 68,160 reset pins, every unit netlist at TNS 0 and the worst unit qs_scheduler at +6.0 ps. The worst path runs from a rank state flop of qs_init_power, leaves that unit within its budget and ends at `sch_il_pre_win` of qs_scheduler. The run took 3175 s of wall time, 49 minutes of it in the unit syntheses, with a peak of 5.4 GB in OpenSTA. Not run: the hold check at BC on the whole design and a flat synthesis. Since that commit qs_qos_admit (read limit) and qs_scheduler (soft-held opener crossing) have changed, so the whole-design figures do not cover them.

Gate level, `make gate` on the netlists of that run, with the combinational cells as UDPs, the flops as cell modules and Icarus's `nodangle` functor dropped: the qs_ecc_enc netlist matches galois on all 256 codewords, the qs_init_power netlist keeps every output known from unknown state through a 16-cycle reset and 400 cycles after it, and the whole controller (1,059,661 cell instances once flattened) passes the reset check (every control output known through reset from unknown state and after it) and the smoke test (INIT_DONE 817 cycles after START, then a write and a read-back on every port, all correct, over in 1088 cycles), each compiled in 96 s or less and 6.0 GB and run in at most 320 s and 2.6 GB. No gate simulation with timing annotation was run.

## Known issues

Failing top-level tests (dv/tests/known_failures.txt names the check and the seeds of each):

- qos_hi_latency_p99: with the reset timing set, the 2x REFsb mode and three ports saturating with random single-line reads of their own rows, the high-class p99 from the AR handshake is 133 cycles on seed 1 against 93 (three times the idle median of 31). Before the read limit and the soft-held opener crossing it was 113, 103 and 101 on seeds 1 to 3 with 8-bit IDs and 112, 131 and 121 with 1-bit IDs, and a DFI trace of those three seeds split the 18 reads above 93 cycles into two causes. In 11 (100 to 149 cycles) the read misses on a bank whose row a lower-class read opened a few cycles before, and that read's RD follows its ACT by 56 to 110 cycles because its bank group serves other open rows first, so the row hold keeps the bank from the high-class read. In 7 (94 to 107 cycles) the read waits for a REFsb of its own bank index that turned urgent at its stagger point. Which change raised seed 1 to 133 was not traced. The target has had more than two attempts and is listed as a miss.
- qos_hi_latency: with 1 KB reads on the other ports and the performance set, the REFsb p99 is 91, 83 and 98 cycles on seeds 1 to 3 against 93, so seed 3 misses (95, 81 and 92 before the read limit and the soft-held opener crossing). Seed 3 passed before this tree.
- Shares when a port is held by its reorder buffer: with at most eight random IDs per reader and 400 reads outstanding, qos_byte_loops_rid gave 0.529, 0.305 and 0.166 on seed 1 and 0.531, 0.302 and 0.167 on seed 2 with 8-bit IDs before the read limit (seed 3 within its bands), and 0.559, 0.290 and 0.151 on seed 1 with it, and port 0 at 0.441, 0.401 and 0.434 on seeds 1 to 3 with 1-bit IDs before the read limit (not run with it), against at least 0.543, at most 0.300 and at most 0.150. A mend (a held flag, pricing a wanting port as satisfied unless held, and ranking by level per unit of weight) moved qos_share_mix and qos_idle_return out of their bands and was taken out (doc/design_review.rst, Review of the held rule and the weighted rank). qos_idle_port, three readers and no loops, meets its bands on seeds 1 to 3 of both builds.
- qos_one_bank_reader and qos_one_bank_reader_p3: a port reading random rows of one bank per subchannel with 400 reads outstanding cuts the data-bus utilization from about 0.8 to 0.63 to 0.66, and the other ports keep 0.55 to 0.93 of their bandwidth without it against at least 0.90, on seeds 1 to 3 with 8-bit IDs. Before the read limit the reader stayed in profile, filled the shared read entries and kept the quarter limit raised, and its clipped earnings became debt of the others, which gave 0.33 to 0.49 and 0.26 to 0.70. The rest of the loss comes from the other ports' reads to the reader's bank, which wait behind the reader's escalated entries and fill their reorder buffers with later lines of the same ID (doc/design_review.rst, Review of the read limit, U2). The 1-bit ID build was not run with the read limit, and its figures are those of the tree before it (0.26 to 0.91 kept).
- Seed 1 of these runs comes from `make ci`, and seeds 2 and 3 from scripts/run_tests.sh on the same simulators, not from `make regress`.
- qos_share_mix_own with 1-bit IDs, run by hand on a tree before the proportional RFM bill and not run again: port 2 at 0.1323 and port 3 at 0.1319 against at most 0.13125 on seed 3, within the bands on seeds 1 and 2.
- b2b_streams_ccd_l8: no data or timing error, but the test's own threshold of 200 same-group read pairs at tCCD_L of 8 nCK is not reached on seeds 1 to 5, because one bank group seldom takes RDs in two cycles in a row, which the rule allows.

- The banks of every urgent refresh target close at once, so the refresh service condition (Registers, STATUS cause bit 14) pays one close-out per interval and accepts every refresh mode at the extended-temperature interval (tREFI2 of 2808 nCK: 342 of 351 cycles in the 2x REFab mode and 293 in the REFsb mode with the performance set and two 16 Gb ranks). Three cases lie outside the condition's derivation and have no test: a self-refresh exit while the other rank closes out urgent refreshes, a mode-register, MPC or MRR command to one rank that waits for that rank's tRFC or tRFM in the init unit's one request register ahead of the other rank's PDX (RFMs closer than tRFM keep it waiting, doc/design_review.rst, C6), and the first cycle of a PREab's wait for a soft-held row when tRAS is 4 nCK or less, which costs an ACT (C9).
- rh_min_levels_short_batch: every read is answered and correct, but the test does not reach the trace of design review C7 (no read row opened before a drain that came within tRCD, 0 of at least 4 on seeds 1 to 3), so the soft-held opener crossing is checked for that trace by the scheduler unit test only.
- qos_rand_rw_one_port: one port with random single-line reads and full-line writes over both ranks, at the reset register values, is throttled by its hammer bucket (THROTTLED in 238 of 1091 reads of QOS_STATUS on seed 1) although it hammers no row, because it takes more than one ACT per cycle while HAMMER_REFILL pays for one (doc/design_review.rst, K3). qos_rand_one_port, with reads only, is not throttled.

Missed budgets and targets, after two attempts each:

- CI on two cores: the model above gives about 99 minutes against the 120 that .ci/run has, which is inside the limit but not well inside it, and it is a model, not a run on two cores. To get there CI leaves out the 1-bit ID build (`make test-top-id1-ci`) and the waived mutant row (`make mutants MUTANT_WAIVED=run`). The 1-bit ID build is a second top-level build of about 2,700 s of CPU for five runs, four of which fail on listed checks, and with it CI on two cores would take about 123 minutes by the same model. `make test` and `make regress` still build it and run its list, so a regression of a 1-bit ID test (qos_idle_port passes) is no longer caught by CI.
- qs_scheduler: 180,948 cells against 100,000 and a WNS before placement of -18.4 ps (TNS -43.5 ps) against 0 (`make synth UNIT=qs_scheduler`), so it misses both its cell and its slack budget. It met the clock by 6.0 ps at 175,156 cells before the soft-held opener crossing, which adds two loads to each decoded bit of the CAS entry of the issue record. The worst path runs from that entry (`il_sch_issue` bit 347, after its quarter-period input delay) through the miss trees to `sch_il_pre_win`. Taking the opener terms from a registered copy of the issue record gave -20.4 ps, and decoding the entry from quarters as well -31.4 ps, because each entry bit also drives the compare with the held CAS record of all 16 bank groups (doc/synthesis.rst). Stage one is written in logarithmic depth (thermometer levels, a two-digit match, one select per level of the index tree, balanced ORs from one shared function, each miss candidate's bank looked up before the choice, and the CAS winner's row selected after the flops). The cell budget needs an architectural change. The layout size is READ_DEPTH and WRITE_DEPTH 8 (37,623 cells, +561.2 ps), and no layout of it has run.
- The share buckets pay bursts, turnaround cycles and RFM time, and ACT_COST reaches only the hammer buckets, so the DRAM time that a port's ACTs cost lowers the total that all ports divide by weight. While one port hammers two rows per bank group the others keep at least 94% of their bandwidth (qos_hammer_share), but a port whose requests each need an ACT pays the same share price per burst as a port that streams row hits. The new-row table of the refresh unit (`qs_rh_row_bill`), which the earlier bill read, is still built and is read by nothing. The hammer bucket has no margin at the reset HAMMER_REFILL for a port that takes more than one line per cycle of random traffic (doc/design_review.rst, K3), which qos_rand_rw_one_port shows (see the failing tests above). The read limit bounds the entries of a source whose reads all wait on a few banks, but it follows the source's retirements over all banks, so a port that keeps many reads on one bank beside a fast stream of its own, or reads five or more banks in turn, escapes it (doc/design_review.rst, U1).
- The idle read overhead counted from the RTL is 13 cycles against the planned 12 (doc/design.rst, Latencies).

Layout and gate-level sign-off is incomplete:

- qs_init_power, qs_regs, qs_ecc_dec and qs_cmd_queue (at READ_DEPTH and WRITE_DEPTH 8) have passed layout under the checks at both corners on the present sources. qs_phy_if (at WR_DEPTH and TAG_DEPTH 16, DATA_DEVS 5) failed its first attempt in global routing with an overflow of 45 after 15,292 hold buffers. qs_timing_engine and qs_issue_loop (at BUILT_BG 4, on its sources before the close set of urgent targets) met every check after global routing, but their detailed routes need more than the 13 GB that they could take on the machine. Layouts of qs_ras (at RECORD_DEVS 3) were stopped twice and one of qs_read_return (at BANK_ENTRIES 32, 14,215 violations after the initial detailed route, 14.2 GB) once to free the machine, none an attempt. qs_qos_admit, qs_host_port, qs_ras, qs_read_return, qs_scheduler (at READ_DEPTH and WRITE_DEPTH 8), qs_refresh_rh (at HAMMER_BANKS 16, now 40,321 cells) and qs_phy_if have no passing layout under them. qs_scheduler, qs_issue_loop and qs_refresh_rh changed in the trees before this one. One layout at a time takes 13 to 102 minutes and 1.4 to more than 13 GB.
- The whole netlist was synthesized, timed and simulated at gate level on the sources of commit 4818e25 (above). Not run: the hold check at BC on the whole design, a flat synthesis and a gate simulation with timing annotation.

Weaknesses found and left:

- A requester that finds row-tracker estimates raised by others' ACTs can make a bank's tracker ask for an RFM with few ACTs of its own and pay only its part of the counts, so a hammer that inherits estimates is billed little (doc/design_review.rst, Review of the proportional RFM bill, P2). The rule of the earlier whole bill had the same fault. A per-entry source in the tracker RAM would close it and is not built.
- The RFM bill split and the refresh allowances added about 27,000 cells to qs_refresh_rh (86,958 against 59,714), most of them in the 320 per-bank, per-source aging subtractors. In qos_byte_loops port 2 receives 0.145 to 0.147 against at most 0.150.
- At the shortest accepted tREFI2 of refresh_refsb_short_trefi the worst refresh credit reached POSTPONE_MAX exactly on seeds 2 and 3, so the condition leaves no margin there. The tests whose stress sets the condition refused (refresh_urgent_act, maintenance_pairs, b2b_streams_ccd_equal, b2b_streams_ccd_l8, pwr_sr_postponed, pwr_srx_refresh_due, evt_refab_count and ref_streak_refsb) now run at the shortest accepted intervals of their sets and see fewer refreshes than before.

- TIMING4.tRTRS above 8 nCK is refused at start (STATUS cause bit 16). With such a value a rank that issues a CAS at least every second cycle would keep the other rank's soon bits clear, so an escalated read of the other rank would wait until the stream paused, which nothing bounds in the REFsb mode (doc/design_review.rst, T1). The wait is not bounded in the design.
- When one subchannel never finishes power-up and the other does, a clear of CTRL.START is refused and QUIESCENT never reads 1, so only rst_n stops the controller (doc/design_review.rst, V4).
- The start-time condition for refresh after a self-refresh exit is conservative. It applies the two-rank term to one rank and refuses POSTPONE_MAX of zero even where self-refresh is never used.
- In the REFab modes an owed refresh skips the pull-in wait of tRFC only while every bank of its rank is closed. A rank that streams with rows open and whose queue empties only for gaps shorter than tRFC is still refreshed only when urgent, at every interval once its credit reaches POSTPONE_MAX, which stops its ACTs and closes its banks each time. Taking such a refresh in the first gap would, by hand calculation, bring perf_seq_read below its target (doc/design_review.rst, P1 and P8). With the closed or adaptive page policy the owed refresh is taken in a gap and the next burst waits up to tRFC, which no test measures.
- A port counts as wanting more than it receives when its AXI transfers wait without an admission in more than one cycle in nine, which the AXI valid and ready bits measure. A host-port flag for a full reorder or write buffer would tell these waits from handshake latency exactly, and it does not exist.
- A stop of a running controller now needs HOLD and QUIESCENT, so a stop with rows open on a powered-down rank can no longer be made, and pwr_restart_in_states no longer covers it.
- The reference model holds at most 20,000 states of one line. Partial writes that keep overlapping one another with no read between them can approach that limit (2,668 states were seen with rare reads), although the random tests stay below 130.
- The two-core time of .ci/run is a model over CPU times measured on a loaded machine, not a measurement (see CI above).
- The C++ files of the top-level testbench's test tasks take over an hour to compile at -O1 on this machine, so the top-level builds compile those files at -O0 and the rest of the model at -O1.
- qos_hammer_isolation judges the hammering port's progress through its probe writes, whose B marks admission. Its reads are reported and not judged, because the specification bounds admission and not the time the scheduler takes to serve an admitted request.
- Age order within one priority tier of stage one is a descending rotation from the entry last served in the bank group, not exact age. Escalated entries go first, which bounds every wait.
- Stage one refreshes the CAS winner of a bank group every second cycle and its miss winner every fourth, because one pick tree serves two or four groups in turn. This costs up to three cycles of idle read latency (doc/design.rst, Latencies).
- In self-refresh entry the admission hold stops every rank of the subchannel.
- qs_cmd_queue, qs_scheduler, qs_issue_loop, qs_ecc, qs_ecc_rd, qs_phy_if, qs_ras, qs_read_return and qs_refresh_rh are past the 40,000-cell layout size at their full size. Each has a module parameter for a reduced layout size except qs_ecc and qs_ecc_rd, of which qs_ecc_dec is laid out whole. The reduced sizes are linted and synthesized, and no simulation runs them.
- A written SCHED0.HIT_CAP applies from the next cycle, and up to two CASes chosen under the old cap can still follow. A streak sometimes ends one CAS short of the cap, when its last hit loses stage two in the cycle that its group's tree turns.
- The row hold keeps a miss from closing a row until the row has served a CAS, for at most 192 cycles. An escalated miss therefore waits up to 192 cycles and its PRE behind an opener that keeps losing stage two, for example to a high-class port's reads for the correction-buffer credit, where priority inheritance would serve it sooner (doc/design_review.rst, N2). sched_escalated_miss_wait reaches that case in 3 of its 4 trials and each wait stays within the hold bound.
- At the smallest row-hammer levels (RH_ROW.ROW_THRESHOLD of 1, or RAAIMT of 1 with RH_RAA_DEC of 0) every ACT makes its bank need a blocking RFM. The RFM's close keeps a row for the request that opened it in either batch direction, and that request crosses the batch to issue its CAS, so reads are answered even when a full write queue leaves read batches of a few cycles (scheduler unit test, doc/design_review.rst, S1 to S3). No top-level test reaches that trace (rh_min_levels_short_batch above). An opener still loses its row when the row reaches HIT_CAP first, a crossing opener's turnaround is billed to nobody (S4), and a stale opener flag can cost a later opener one round (S5). No start-time check refuses these settings, because RH_ROW and RH_RAA may be written while running.
- The refresh unit still drives the REFab, REFsb and RFM pulses that the event counters used before they counted from the DFI slots. Nothing but the refresh unit's checker reads them, and the Verilator waiver in qs_subchannel says so.
- The top-level reset tree from the synchronizer to the units is budgeted at 1000 ps in the unit constraints, an estimate, because the top level has not been laid out.
- In ref_owed_at_idle a REFab that becomes owed at an interval boundary on the idle rank issues exactly 8 cycles after the boundary, the whole allowance, three or four times per run. The cause has not been traced.
- The full-size pick of stage one is checked against the order model of the scheduler unit test for the read table in a read batch only. The write table during a drain and the crossing view are not, and doc/design.rst does not say which index the rotation pointer holds for a write. No assertion checks that the phase copies of stage one equal their master counters.
- The legal bits of the timing engine are exact only while tRRD_L, tCCD_L and tWTR_L are at least tRRD_S, tCCD_S and tWTR_S, as every DDR5 device has them, so other settings are refused at start (STATUS cause bit 17).
- An RFMsb holds ACTs, REFsb and RFMsb of its bank index and every other maintenance command and MRR to its rank for tRFMsb, but not a REFsb or RFMsb of another index, and a REFsb holds only ACTs, REFsb and RFMsb of its index and REFab, RFMab and SRE (doc/interface.rst, Timing rules), as the device model checks them. Whether a DDR5 device allows a REFsb to another index within tRFMsb was not checked.
- Scheduler rules that served high-class reads ahead of other ports' streaks and drains lowered the high-class latency to 86 cycles, but a review showed that they let one tenant take bandwidth beyond its share, so they are not in the design (doc/design_review.rst, H1 to H6).
- qs_cmd_queue drives its read and write tags combinationally from the registered CAS record.
- Simulation applies an asynchronous reset held from time zero only at the first clock edge, so the reset checks skip that edge.
- The Murphi pipeline model's deadlock check relies on rumur's stuttering detection because the liveness check did not finish in five minutes.
