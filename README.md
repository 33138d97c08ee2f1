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

The init-list player rewind after a retry and the power-state alert rules of
the specification are not built yet. The Known issues document lists these
and every other open item.

## Measured results

All figures are from the current tree. Top-level runs use DDR5-6400 with
16 Gb devices.

| Result | Target | Value | Measured by |
|---|---|---|---|
| Sequential single-ID read stream, data-bus use per group | at least 85% | 95.0% | `make test` (test_dr2_same_id) |
| Sequential read and write streams, scheduler alone | at least 85% | 96.6% and 96.2% | `make test` (sched_unit) |
| Four-port write stream, lines per cycle per group | at least 0.85 | 1.00 | `make test` (test_dr3_write_stream) |
| Random closed-page lines for 1, 2 and 4 ranks, share of the lesser of the activate bound and one line per cycle | at least 85% | 95.7%, 97.3% and 95.6% | `make test` (sched_unit) |
| Mixed reads and writes on all ports at full rate | 204.8 GB/s | not yet measured | |
| Degraded throughput against healthy, saturated reads | within 2% | 103.0% (garbage channel killed by firmware), 102.4% (stuck alert) | `make test` (test_kill_throughput) |
| Degraded unloaded read latency against healthy | at most 2 cycles more | 0 cycles more (median 50 in both) | `make test` (test_kill_throughput) |
| Unloaded read latency, AR to first R beat | about 28 cycles (architecture budget) | 50 to 57 cycles, missed | `make test` (test_kill_throughput, test_kill_channel) |
| Beyond-design trials flagged uncorrectable | at least 99.9% of 100,000 | 399,996 of 400,000 (99.999%), misses printed, decoder and RAIM stage only | `make test` (ecc_unit) |
| DIMM model timing violations, top level | zero | zero in every run | `make test` |
| DIMM model timing violations, random parameter sets at top level | zero | not yet measured | |
| Rebuild progress against programmed share | within 5% | not built | |
| Worst setup slack at 400 MHz, slow corner, before placement | no negative slack | missed: sf_align -418 ps, sf_raim -1195 ps, sf_issue -300 ps; sf_csr and sf_rebuild meet; other units not finished | `make synth` |
| Routed, DRC clean, setup and hold slack at both corners | no violation | not yet run | `make pnr` |

The four beyond-design misses each returned correct data. The latency miss
comes from sf_align releasing a stripe only after its read has retired
(with `alert_window` at 24 this adds about 26 cycles), and the Known issues
document carries it.

| Check | Result |
|---|---|
| `make lint` | clean under Verilator `-Wall` and slang |
| `make elab` | pass |
| `make test` | 32 runs of 26 top-level tests pass, and every unit bench passes (ecc_unit 8, sched_unit 20, host_unit 4, issue_unit 11, regs_unit 14, dimm_unit 57 tests) |
| `make model` | replay_msgs (829,120 states, about 40 s) and issue_pipe (6,536 states, about 10 s) pass |
| `make mutants` | 28 of 30 killed, 2 waived with reasons |

The top-level build takes about five minutes.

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
| `make model` | Murphi models of alert replay and the rebuild watermark |
| `make formal` | SymbiYosys check of the channel decoder, and the same properties as SVA in Verilator |
| `make beyond-design` | 100,000 beyond-design trials through the AXI ports |
| `make synth` | every unit synthesized on ASAP7, then linked and timed as one block at the slow corner |
| `make pnr` | place and route with the stock OpenROAD flow, unit by unit from one config and SDC |

`make synth` runs Yosys one unit at a time and OpenROAD on the linked block.
`make pnr` still takes the block one unit at a time, because it is far above
40,000 cells.

CI runs `.ci/run`, which installs what it needs and runs `make ci`, that is
`make lint elab test mutants`. Build output goes to `build/` (`BUILD=` moves
it).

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
