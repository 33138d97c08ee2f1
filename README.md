# Saalfeld-RAIM

Saalfeld-RAIM is a RAIM DDR5 memory controller for a mainframe-class
processor, written in SystemVerilog. It drives five lockstepped DDR5 RDIMM
channels, four for data and one holding their XOR parity, with 256-byte lines
striped as one BL16 burst per channel. Every subchannel carries eight RS(10,8)
codewords, so any single x4 device per channel is corrected, and a whole dead
channel is rebuilt from the other four on every read. Hosts attach through
four AXI4 ports with 1024-bit data, and firmware configures the block over
APB. The block ends at a DFI-like PHY interface at a 1:8 clock ratio and runs
at 400 MHz on ASAP7 for DDR5-6400.

```
  AXI4 ports 0..3                         APB
        |                                  |
  +-----v-----------------------------+  +-v--------------------------+
  | sf_host  sf_map per port, per-ID  |  | sf_csr  registers, shadow  |
  | order, write and return buffers   |  | timing, init-list RAM      |
  +-----+----------------------+------+  +--------+-------------------+
        |                      |                  | RAS window
  +-----v--------------+ +-----v--------------+ +-v------------------------+
  | group 0            | | group 1            | | sf_ras  buckets, marks,  |
  |  sf_refresh        | |  sf_refresh        |-| channel kill, error log, |
  |  sf_sched          | |  sf_sched          | | interrupt                |
  |  sf_issue          | |  sf_issue          | +--------------------------+
  |  sf_align          | |  sf_align          | +--------------------------+
  |  sf_ecc            | |  sf_ecc            |-| sf_rebuild  init-list    |
  |  sf_raim           | |  sf_raim           | | player, rebuild walk     |
  +-----+--------------+ +-----+--------------+ +--------------------------+
        | subchannel A         | subchannel B
  +-----v----------------------v---------------+
  | PHY channels 0 1 2 3 (data) and 4 (parity) |
  | each with subchannels A and B              |
  +--------------------------------------------+
```

## Features

- Four AXI4 slave ports with 1024-bit data, 128 reads and 64 writes
  outstanding each, whole-line transfers, per-ID read order and AW-order B.
- Programmable address map with bit selects and XOR bank hashing, DECERR
  beyond the populated capacity.
- Two lockstep groups, each moving one line per cycle, with 128-entry read and
  64-entry write queues, read-after-write and write-after-write blockers, a
  two-stage first-ready pick with an age cap, write-drain watermarks and open,
  closed or adaptive page policy.
- All-bank and same-bank refresh with postpone and pull-in, per-bank RAA
  counters that issue RFM, and a per-bank hot-row tracker that forces an
  early RFM.
- Lockstep issue of a row and a column command per cycle to five channels,
  a 64-entry replay buffer and retry on CA-parity and write-CRC alerts.
  Writes retire after the write-CRC window and every other command after the
  shorter CA-parity window (`PHY_CA`), reads in issue order and never before
  an unretired write of their line.
- RS(10,8) over GF(2^8) per x4 device with an address key in the check
  symbols, one unknown device or two marked devices corrected per channel.
- RAIM parity cross-check and reconstruction of a dead, missing or suspect
  channel.
- Leaky buckets per device and channel, two marks per rank and channel,
  automatic marking, channel kill by bucket, stuck alert or firmware, RAS
  counters, a 32-entry error log with the reader of each line, and a level
  interrupt.
- Patrol scrub at a programmed interval or as one full pass on command, and
  demand scrub of lines that needed a correction in a channel in service,
  through a recent-line filter and a rate cap.
- Live rebuild of a replaced DIMM: isolation and init list to the new DIMM
  under traffic, join with a refresh of every rank, a walk per group behind
  a watermark at a programmed share of the data bus, host writes winning
  over walk writes, and return to service.
- APB register block with shadowed timing sets, every DRAM timing and the
  population as run-time registers, and an init-list player for firmware
  command lists.

The Known issues document lists what misses its target or is not yet
measured, among them the data-bus use beside a rebuild at a 50% share and
the layout of the larger units.

## Measured results

Every figure below comes from the top-level and unit runs of the `.ci/run` of
the current tree on an eight-core machine (the same runs as `make test`, built
with coverage on), except where the last column names another target.
Top-level runs use DDR5-6400 with 16 Gb devices unless the test draws a
parameter set. The top-level throughput tests map the group to line address
bit 0, the bank group to bits 1 to 3, the column to bits 4 to 10 and the bank
to bits 11 and 12, followed by the row and rank bits, with no bank hashing.

| Result | Target | Value | Measured by |
|---|---|---|---|
| Sequential single-ID read stream over 2,048 consecutive lines (one row of one bank in every bank group), data-bus use per group | at least 85% | 94.2% and 94.2% | `make test` (test_dr2_same_id) |
| Sequential reads and writes of lines 0 to 4095 (row 0 of banks 0 and 1 in every bank group), and a mix of two ports reading those lines while two write lines 4096 to 8191 (row 0 of banks 2 and 3) | at least 85% | 98.5%, 100.0% and 89.6% | `make test` (test_seq_throughput) |
| Random closed-page reads of 4,096 lines drawn over the whole population, for 1, 2 and 4 ranks, share of the lesser of the activate bound and one line per cycle, over eight refresh intervals | at least 85% on every seed | 86.6% to 87.1%, 87.7% to 89.2% and 87.5% to 89.0% over three seeds each, the lowest group at 85.5% | `make test` (test_random_closed_page) |
| Random closed-page reads, scheduler alone, 1, 2 and 4 ranks, to a random rank, bank group, bank and column in 64 rows per bank | at least 85% | 97.0%, 97.3% and 96.2% | `make test` (sched_unit) |
| All four ports reading and writing at full rate, each port reading every fourth line of lines 0 to 4095 (row 0 of banks 0 and 1 in every bank group) and writing every fourth line of lines 4096 to 8191 (row 0 of banks 2 and 3) | at least 85% of 2.0 lines per cycle (204.8 GB/s) | 1.931 lines per cycle on the data buses (96.5%), and 1.845 (92.2%) with at most 32 reads per port | `make test` (test_full_rate) |
| The same mix on the same lines with at most 32 reads per port beside a rebuild at SHARE 64 | at least 1.70 lines per cycle | 1.878, with the walk at 0.2515 and 0.2515 of its 0.2500 | `make test` (test_rb2_full_rate_rebuild) |
| The same mix with at most 32 reads per port in row 512 of the same banks, rows the walk is not passing, beside a rebuild at SHARE 64 | at least 1.70 lines per cycle | **1.476** (1.837 without the rebuild), with the walk at 0.2475 and 0.2475 and reads waiting up to 1,277 cycles; missed | `make test` (test_rb2_full_rate_rebuild_far) |
| Degraded throughput against healthy, saturated random reads of 512 lines | within 2% | 100.7% (garbage channel killed), 101.7% (stuck alert), 99.8% with demand scrub on | `make test` (test_kill_throughput, test_demand_dead_channel) |
| Degraded unloaded read latency against healthy | at most 2 cycles more | 0 cycles more (36 by median in test_kill_throughput, 32 and 28 in test_read_latency, a mean of 36.0 over 16 reads after a refresh of their rank in test_kill_channel seed 14) | `make test` (test_kill_throughput, test_read_latency, test_kill_channel) |
| Unloaded read latency, AR to first R beat, `rd_lat` 10 and reset `CA_WINDOW` | about 28 cycles on a row hit (architecture budget) | 28 on a row hit, and 32 on a closed bank with its ACT and RCD | `make test` (test_read_latency) |
| Beyond-design trials flagged uncorrectable: two failed devices in one channel while another channel is dead | at least 99.9% of 100,000 | 100.000% of 100,000 through the ports (seed 91) for each behaviour of the dead channel: killed by firmware, returning random bursts, all zeros, all ones, no data, stale data of its own line, and a mix of these with half the trials killed; 100.000% of 1,000,000 with the dead channel in service returning the bursts of other lines (a failed address path); no trial returned wrong data marked OKAY; every trial of the decoder bench (399,997 of 400,000 flagged, the 3 others returned correct data) | `make beyond-design BEYOND_DEAD=mixed`, `killed`, `garbage`, `zeros`, `ones`, `silence`, `stale`, and `other` with `BEYOND_TRIALS=1000000`; `make test` (ecc_unit) |
| DIMM model timing violations, random parameter sets and row hammer | zero | zero in every passing run | `make test` (test_random_params, test_row_hammer) |
| RAA count per bank against `RAA.MMT` | never past it | reached it exactly, never past | `make test` (test_row_hammer) |
| Rebuild progress against programmed share, saturated host traffic to 64 random columns of one random row in every bank | within 5%, data bus at least 80% busy while the walk runs | through the ports within 2% at every share: SHARE 13 with the bus 88.7% and 88.9% busy, SHARE 32 with 83.4% and 83.6%, SHARE 64 at 0.2494 and 0.2498 lines per cycle against 0.2500 with the bus 70.2% and 70.3% busy (0.2513 and 0.2497 with the bus 73.0% and 72.4% when hosts read and write half and half); the bus target is missed at SHARE 64 | `make test` (rebuild_unit, test_rebuild_share, test_rebuild_share_mix) |
| Rebuild progress at SHARE 64 beside random reads of 2,048 lines across rows, and beside reads and writes half and half | within 5%, data bus at least 80% busy while the walk runs | the walk at 0.2491 to 0.2496 lines per cycle with host reads and 0.2451 to 0.2570 with the mix, against 0.2500, over seeds 1 to 4; the bus **68.8% to 74.0%** busy with host reads and **65.1% to 68.2%** with the mix; missed | `make test` (test_rebuild_share_random) |
| Worst setup slack at 400 MHz, slow corner, before placement | no negative slack | **-342.1 ps** inside the scheduler, with 2,554 failing endpoints in each of its two instances and the scheduler at 2,015,153 cells with the pick in two levels; missed; the linked block with the schedulers as timing models at +63.5 ps with no failing endpoint; 6,107,616 cells in the block | `make synth` |
| Routed, DRC clean, setup and hold slack at both corners | no violation | twenty-five pieces routed clean, all with the current config and each passing test_smoke with its routed netlist, and twenty-three of them met setup and hold at both corners; sf_sched_enq misses setup by 7.7 ps on one path and sf_sched_pick (one-level pick) by 625.9 ps on port-to-port paths; stage 2 in one level at full size missed by 832.9 ps on placement parasitics, so the pick now runs in two levels, which are not yet laid out; sf_issue is not routed, because its detailed routing needs more than 22 GB (see the Known issues); sf_sched_maint routed in its fourth run, and sf_raim is laid out as the first of its four codeword slices (see the layout table below). The four pieces that hold the repairs of the rebuild join, the urgent blocks, the quiesce and the address key (sf_rebuild, sf_sched_ctrl, sf_ecc_dec and sf_ecc_encoders) were laid out again on the repaired RTL, each clean, meeting setup and hold at both corners and passing the reset check and test_smoke; the repair of the channel charge is in sf_ras's logic outside its pieces, which no piece holds | `make pnr` |

Layout of the units and pieces, each run alone from one config and SDC by
`make pnr` with `PNR_UNIT` set to the piece and `NUM_CORES=3` (2 for the scheduler pieces but the queue sides and sf_sched_pick), three at a
time on a shared eight-core machine. Every port is timed against a leaf of
the piece's own clock tree at each corner. Every routed piece below has no
open net and no DRC violation. Slack is in
picoseconds at the slow and fast corners, area in square micrometres, and the
clock column gives the earliest and latest leaf arrival at the slow and fast
corners. Pieces routed in more than one run give the figures of the last.

| Piece | Size | Cells | Area | Setup slow / fast | Hold slow / fast | Clock slow / fast | Time, memory | Routed netlist from X | test_smoke with the netlist |
|---|---|---|---|---|---|---|---|---|---|
| sf_ras_mark | full | 3,702 | 420 | +88.7 / +513.0 | +20.6 / +25.9 | 125-142 / 63-73 | 13 min, 2.2 GB | every control output known | passed |
| sf_ras_log | `Depth` 8 | 4,794 | 699 | +956.1 / +1292.0 | +17.3 / +19.0 | 136-158 / 69-81 | 34 min, 2.5 GB | every control output known | passed, block at `ErrorLogEntries` 8 |
| sf_host_rd_table | `Depth` 8 | 6,688 | 881 | +762.8 / +1256.0 | +26.6 / +18.5 | 114-132 / 62-76 | 27 min, 3.9 GB | every control output known | passed, block at `ReadTableDepth` 8 |
| sf_ras_scrub | full | 10,711 | 1,563 | +491.8 / +1126.0 | +21.5 / +18.1 | 153-175 / 84-100 | 27 min, 6.3 GB | every control output known | passed |
| sf_ras_dev | full | 23,734 | 2,965 | +971.3 / +1314.0 | +27.1 / +17.4 | 157-182 / 88-105 | 24 min, 6.7 GB | every control output known | passed |
| sf_host_wr_port | `Depth` 8 | 26,646 | 3,773 | +751.0 / +809.7 | +29.8 / +18.2 | 172-205 / 100-124 | 41 min, 8.4 GB | every control output known | passed, block at `AwFifoDepth` 8 |
| sf_ecc_encoders | the five encoders (`NumDecoders` 0), die 194 um square from its 12,805 pins | 34,005 | 4,644 | +581.4 / +1025.0 | +44.8 / +19.1 | 264-330 / 158-215 | 47 min on 6 cores alone on the machine, 21.4 GB | every control output known | passed |
| sf_ras_bucket | one group's device buckets | 29,954 | 3,871 | +111.2 / +842.9 | +39.4 / +29.3 | 182-209 / 107-127 | 55 min until killed for memory, then 47 min from its global route, 9.9 GB | every control output known | passed |
| sf_csr | full | 10,143 | 1,257 | +1018.0 / +1339.0 | +22.7 / +7.8 | 143-170 / 82-99 | 17 min, 4.1 GB | every control output known | passed |
| sf_rebuild | full | 16,348 | 2,135 | +133.1 / +519.6 | +17.9 / +18.7 | 150-175 / 84-100 | 60 min beside other layouts and testbench builds, 5.4 GB | every control output known | passed |
| sf_refresh | full, pins two tracks apart | 30,851 | 3,780 | +188.1 / +629.4 | +27.6 / +8.0 | 197-248 / 121-171 | 36 min on 4 cores, 9.6 GB | every output known | passed |
| sf_ecc_dec | one channel's decoder (`Channel` 0), with the address key of one hash byte per codeword | 25,289 | 3,493 | +719.1 / +1231.0 | +30.4 / +20.7 | 166-192 / 97-115 | 142 min on 3 cores with 83 of them paused for memory, 8.0 GB | every control output known | passed |
| sf_host_rd_out | R output stage of one port | 43,158 | 5,759 | +496.0 / +686.7 | +34.2 / +19.0 | 206-238 / 122-144 | 102 min with 19 paused for memory, 12.5 GB | every control output known | passed |
| sf_host_rd_group | return buffer of one group, macros in one array with cell sites between them | 22,046 | 2,479 | +63.0 / +449.3 | +33.5 / +19.6 | 199-269 / 122-173 | 42 min, 13.1 GB | every control output known | passed |
| sf_align | `RecordDepth` 16, macros in one array with cell sites between them | 43,265 | 5,695 | +520.6 / +662.8 | +20.7 / +10.5 | 259-354 / 148-218 | 99 min, 15.7 GB | every control output known | passed, block at `AlignRecordDepth` 16 |
| sf_sched_mode | `WriteDepth` 8, `MaintWriteDepth` 4, `StepDepth` 8 | 926 | 105 | +427.2 / +656.0 | +35.6 / +27.4 | 77-86 / 39-44 | 8 min, 1.8 GB | every control output known | passed, block at the scheduler's layout depths |
| sf_sched_ctrl | full | 1,772 | 192 | +568.5 / +719.1 | +20.5 / +21.0 | 110-126 / 52-60 | 4 min on 2 cores, 1.4 GB | every control output known | passed, block at the scheduler's layout depths |
| sf_sched_bank | bank state of rank 0, `Ranks` 1 | 27,876 | 3,151 | +127.6 / +471.2 | +26.0 / +18.9 | 151-188 / 87-109 | 88 min with 32 paused for memory, 7.8 GB | every control output known | passed, block at the scheduler's layout depths with one rank |
| sf_sched_enq | `ReadDepth` 16, `WriteDepth` 8, setup repaired to a margin of 50 ps | 21,079 | 1,965 | **-7.7** / +394.3 | +24.2 / +23.6 | 107-144 / 62-92 | 45 min from its global route, 5.8 GB | every control output known | passed, block at the scheduler's layout depths |
| sf_sched_maint | `Depth` 8, `RdDepth` 4, `WrDepth` 4, macros in one array at 30% utilization, hold-buffer budget of 40% | 17,414 | 1,775 | +175.9 / +517.5 | +35.9 / +15.6 | 188-254 / 115-168 | 20 min from its global route on 6 cores (its fourth run, resumed after the out-of-memory killer stopped it), 11.3 GB | every control output known | passed, block at the scheduler's layout depths |
| sf_host_wr_group | `Depth` 8, die 158 um square from its 10,434 pins, macros in one array with 5 um channels, hold-buffer budget of 40% | 30,578 | 2,650 | +132.5 / +440.3 | +51.9 / +19.5 | 214-250 / 124-154 | 67 min on 4 cores (its fifth run, the config of the fourth), 12.2 GB | every control output known | passed, block at `WriteBufferDepth` 8 |
| sf_issue | `ReplayEntries` 16, die 202 um square from its 13,362 pins, replay tile at the centre, no routability mode in global placement | 36,822 after synthesis | not routed: global routing ends with no overflow and +42.1 ps of setup slack at the slow corner on its parasitics (36 min on 4 cores, 2.1 GB), and detailed routing was stopped by the out-of-memory killer in its first iteration at 22.5 GB with six threads and at 21.9 GB with two | | | | | | |
| sf_sched_queue | read queue, `N` 20 | 40,880 | 4,459 | +173.6 / +535.7 | +48.6 / +24.4 | 179-237 / 108-147 | 99 min with 16 paused for memory, 12.3 GB | every control output known | passed, block at the scheduler's layout depths |
| sf_sched_queue_wr | write queue, `N` 12 | 25,283 | 2,789 | +223.8 / +559.4 | +38.2 / +19.6 | 129-166 / 74-97 | 47 min, 9.5 GB | every control output known | passed, block at the scheduler's layout depths |
| sf_sched_pick | stage 2 with the hazard state, `RdEntries` 20, `WrEntries` 12 | 34,668 | 3,630 | **-625.9** / +134.7 | +46.4 / +19.8 | 132-170 / 76-105 | 77 min, 9.8 GB | every control output known | passed, block at the scheduler's layout depths |
| sf_raim_slice | codewords 0 and 1 of every burst (`FirstCodeword` 0, `Codewords` 2), pins two tracks apart | 12,428 | 1,931 | +771.0 / +1197.0 | +42.5 / +26.8 | 149-170 / 84-99 | 18 min on 2 cores, 4.2 GB | every control output known | passed |

Pieces that carry whole lines are bound by
their pins, and their dies are sized from them with the pins two tracks
apart. The scheduler is split by its submodules into eight pieces, with the
read and write queues apart and the bank state holding one rank of four
(`Ranks` 1). Its glue logic outside the submodules is in no piece. sf_raim
is laid out as the first of its four slices of two codewords, and its
control outside the slices (decoder summary, cross-check, event and valids)
is in no piece and is timed in `make synth`. The reduced
sf_top is no longer synthesized for a gate-level test. Its Verilator build
had passed 14.7 GB and its Icarus build was killed at 13.0 GB on a 24 GB
machine, so test_smoke runs with one routed piece in place of its RTL and
the rest of the block in RTL instead (`syn/gate_smoke.py`), the block built
at the piece's reduced depths. Each such build and run took 4 to 24 minutes
and at most 3.4 GB.

| Check | Result |
|---|---|
| `make lint` | clean under Verilator `-Wall` and slang |
| `make elab` | pass |
| `make test` | from the last `.ci/run` (1,884 s on six cores of an eight-core machine, beside `make synth`): every unit bench passes (158 runs); 168 of 176 top-level runs pass, and the 8 that fail are listed known issues (test_rebuild_share, test_rebuild_share_mix, test_rebuild_share_random seeds 1 to 4 and test_rb2_full_rate_rebuild_far on data-bus use beside a rebuild, test_row_hammer seed 6) |
| `make mutants` | same run: 43 rows, 39 killed, rows 23 and 36 proved equivalent by eqy, rows 8 and 14 survive under their two waivers |
| coverage (in `make ci`) | same run: 98.6% of lines and 97.9% of branches over the whole RTL, and by unit only the common library's lines are under 90% (77.8%); 122 of 123 cover points, ColFreshHitDropped (a listed known issue) missed |
| `make model` | replay_msgs (851,868 states) and issue_pipe (4,147 states) pass, 64 s in all |
| `make beyond-design` | passes for every dead-channel behaviour, 100.000% of 100,000 trials flagged with the default mix (145 s of one core for the trials), and 100.000% of 1,000,000 with the dead channel returning other lines' bursts (1,889 s of one core) |
| `make test-long` | all seven runs pass, 2 h 23 min of wall time in all on six cores of an eight-core machine: test_rebuild_full 1 (whole walk of 2^21 lines per group and patrol pass, 14.2 million cycles, 2 h 16 min), test_row_hammer 31 (14.6 million cycles, 1 h 48 min) and 32 (17.5 min), test_pt3_walk_tail 3 and 4 (whole walks, 1 h 55 min and 1 h 54 min) and the refresh bench's long_hot_sb and long_raa_ab (4 min each) (test plan, Long runs) |
| `make formal` | maintenance write-back dirty check proved without a bound, also while a write-back waits in the step table for its batch (4 table entries, 2 maintenance read and 2 write entries); replay buffer proved without a bound to neither drop nor duplicate a command (depth 4); the decoder and address-key checks at depth 6 give no answer within the CPU limit and are listed known issues; the SVA forms pass in Verilator |

## Running

Prerequisites:

- Verilator 5.052
- slang
- Yosys with `read_slang`, and SymbiYosys with bitwuzla for `make formal`
- Python 3 with `galois` and `reedsolo`
- rumur and a C compiler, for `make model`
- OpenROAD flow scripts with the ASAP7 platform (`FLOW_HOME`), for `make synth`
  and `make pnr`

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build, register description check |
| `make test` | unit benches, RS vectors from galois and reedsolo, top-level tests |
| `make elab` | Yosys elaboration, no latch, loop, undriven or multiply driven net |
| `make mutants` | planted one-line RTL faults, each run against its test |
| `make coverage` | line, branch and cover-point coverage of the unit benches and the top-level suite |
| `make model` | Murphi models of alert replay and the rebuild watermark |
| `make formal` | SymbiYosys proof of the maintenance dirty check and bounded check of the channel decoder, with the same properties as SVA in Verilator |
| `make test-long` | the runs of `dv/tests/long.txt`, each sized to end within three hours of one core: the whole rebuild walk and patrol pass of 2^21 lines per group (one rank, 32 banks, 512 rows), row hammer over one window of 8191 refreshes at the reset REFI and two at REFI 128, the whole walks of test_pt3_walk_tail, and the refresh bench over two windows of 8191 refreshes |
| `make beyond-design` | 100,000 beyond-design trials through the AXI ports |
| `make synth` | every unit synthesized on ASAP7, then linked and timed as one block at the slow corner |
| `make pnr` | place and route with the stock OpenROAD flow, unit by unit from one config and SDC (`PNR_UNIT` selects the units, `PNR_GATE` those whose routed netlist gets the reset check in Icarus) |

`make synth` runs Yosys and OpenROAD one unit at a time and OpenSTA on the
linked block, with the schedulers entering it as timing models (see
Synthesis and timing).
`make pnr` still takes the block one unit at a time, because it is far above
40,000 cells.

CI runs `.ci/run`, which installs what it needs and runs `make ci` on `JOBS`
cores (all of them by default). `make ci` has six stages: lint, elab, test,
formal, coverage and mutants. The test stage builds the unit benches and the
top-level testbench once, with coverage on, and runs them, and the coverage
stage reports over those runs. The top-level build and its runs are the
longest path, so they run at normal priority while the unit benches, and after
them the planted faults, run beside them at a lower one. Each stage prints its
wall and CPU time, and the run closes with one `N passed, N failed` line over
all six stages. A stage that cannot run counts as failed. Build output goes to
`build/` (`BUILD=` moves it).

| CI run, clean clone, empty HOME | Target | Wall time | CPU time |
|---|---|---|---|
| eight idle cores: `HOME=$(mktemp -d) .ci/run` | at most 30 minutes | 11.1 minutes (665 s) on an earlier tree, not measured since | 74 minutes |
| two cores: `HOME=$(mktemp -d) JOBS=2 taskset -c 0,1 .ci/run` | at most 80 minutes | **129.5 minutes (7767 s)**, missed, and past the hard limit of 120 minutes | 259 minutes |
| six cores of eight, beside `make synth`: `HOME=$(mktemp -d) JOBS=6 taskset -c 2-7 .ci/run` | at most 30 minutes on eight idle cores | 31.4 minutes (1884 s) | 175 minutes |

The six-core run is of this tree. The two-core run is of the tree before
the rank controller's parallel choice of its command, one commit of the
scheduler bench earlier still (without collide_drain_24), and was made side
by side with a six-core run of that tree, which took 47.7 minutes and 255
minutes of CPU time. The runs passed every check, 381 and 380: lint, elab, 9
formal checks with the four decoder checks as listed known issues, 176
top-level runs with the 8 listed known failures, every bench run, coverage
and the 43 planted-fault rows. Of the 175 minutes of CPU time of the run in
the table, the top-level suite took 70, the planted faults 44, the unit
benches 37 and the formal stage 18, of which 16 go to the four decoder checks
that run to their CPU limit; beside the two-core run the same stages took
121, 65, 43 and 19. On two cores the top-level suite alone ran for 129
minutes, so the two-core target is missed (see the known issues). The eight-core time is from an earlier tree with
321 checks and has not been measured again on idle cores.

`make test-long` and `make beyond-design` are not part of CI and are run by
hand. `make test-long` runs its top-level tests side by side from one build
without coverage, one core each, so it needs six free cores, and it ended in
2 h 23 min. The whole rebuild walk of the smallest specified population, one
rank of 16 Gb devices with 2^28 lines per group, fits no simulation here. The
top-level testbench walks about 3.1 million lines an hour over both groups
(test_rebuild_full in `make test-long` ran 1,746 cycles a second, and the
walk makes 0.25 lines per cycle per group), so the walk alone would take
about 170 hours. `make test-long` walks 2^21 lines per group with the same 32
banks and 512 rows per bank instead, and test_rebuild_boundaries in `make
test` covers the walk's carries across every row, bank, bank-group, rank and
DIMM boundary, and its end. The 100,000 trials through the ports take five
times as long as the 20,000 of test_beyond_design that the suite runs.

## Layout

| Path | Contents |
|---|---|
| `rtl/` | RTL by unit (`host`, `sched`, `issue`, `datapath`, `ras`, `rebuild`, `csr`, `common`, `pkg`, `top`) with a `.f` file list per unit, `rtl/sf_top.f` for the whole block and lint waivers in `rtl/lint` |
| `dv/` | top-level testbench (`tb/top`), PHY and DIMM models (`tb/phy`), unit benches (`unit/`), test lists (`tests/`), mutant table and waivers (`mutants/`) |
| `doc/` | specification and design notes in reStructuredText, starting with the interface specification and the architecture |
| `model/` | Murphi models |
| `formal/` | SymbiYosys harnesses and their simulation benches |
| `sw/` | register description, its generator and the C register header `sf_regs.h` |
| `syn/` | synthesis script and SDC |
| `scripts/` | table generators, test and mutant runners, elaboration and model scripts |
