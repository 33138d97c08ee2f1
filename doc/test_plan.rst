=========
Test plan
=========

The block is verified at the top level by a class-based testbench under
Verilator, written from the interface specification alone. Two units get
benches of their own because their corner cases are hard to reach from the
ports: the decoder and RAIM path (``ecc_unit``) and the scheduler
(``sched_unit``). The ordering and replay rules are model-checked before the
RTL, and every counterexample the models found became a test.

Testbench
=========

The top-level testbench contains:

* four AXI master agents with random IDs, random ready and valid delays and
  the option to hold back W beats;
* an APB driver with the firmware sequences of the specification (reset
  programming, init list, rebuild, timing commit, log reads);
* a PHY model per channel and a DIMM model per subchannel, with bank state,
  a timing checker in DRAM clocks, refresh, RAA and per-row activation
  counters, sparse memory and fault injection (device patterns, dead channel
  as garbage, silence or a stuck alert, CA-parity and write-CRC alerts);
* the transaction-level reference model of the stripe layout, the code, the
  address key and the RAS policy;
* a scoreboard that checks every R beat against a sparse reference memory,
  using the outcomes that the specification allows where requests meet on one
  line.

Expected codewords and syndromes come from galois, cross-checked with
reedsolo, as vectors generated during ``make test``. Every test runs on fixed
seeds with assertions on, starts from a random initial state of the DIMMs,
and ends with a check that nothing is outstanding and the DIMM model saw no
violation. A test passes only if every check ran.

Unless a test says otherwise, the parameter set is DDR5-6400 with 16 Gb x4
devices, one rank, same-bank refresh and the reset address map.

Tests by use case
=================

Use case 1: no wrong data marked clean
--------------------------------------

============================ ==========================================================================
Test                         What it does and what must hold
============================ ==========================================================================
test_smoke                   one write and one read of one line on every port. Data equal, OKAY.
test_device_errors           every single-device pattern (random, stuck at 0, stuck at 1, one lane)
                             in every device of every channel. Every read correct, CE logged with
                             the right channel and device.
test_two_marks               firmware marks on two devices of one channel, both failing with a fixed
                             pattern, then the same in a second channel as well. Every read correct,
                             no SLVERR, no log entry, LINE_CE and LINE_UE unchanged and DEV_CE of the
                             marked devices zero.
test_dead_channel            each channel in turn dead as garbage, stuck at 0, stuck at 1 (all ones)
                             and another address's data.
                             Every read correct, the channel killed by its bucket.
test_dead_plus_device        each channel dead with one failed device in another channel. Every read
                             correct, only the dead channel killed.
test_single_device_all       one failed device in turn in every device position of every channel.
                             Every read correct, CE counts per device and channel as expected.
test_beyond_design           seeded trials through the ports of two unmarked failed devices (pattern,
                             stuck at 0 or 1, random, one lane) in one channel with another channel
                             dead (garbage, zeros, all ones, silence, stale data), killed by firmware
                             in the second half. At least 99.9% return SLVERR, misses printed. The
                             suite runs 20,000 trials, ``+TRIALS=100000`` the full count, and
                             ``+DEAD`` fixes the dead channel's behaviour for every trial (killed,
                             garbage, zeros, ones, silence, stale or other, the last being the
                             other-lines fault below).
test_dead_channel_other_line 96 written lines of both groups in clusters of neighbours (columns 0
                             and 1 of a row, bank groups and banks differing in bit 0, one cluster
                             at coordinate zero). One channel, left in service, returns for every
                             read the stored burst of another written line of its group, a
                             neighbour where one is written. 2,400 reads, every one OKAY with the
                             written data, and some of them served a neighbour's burst.
                             test_beyond_design_other_line adds two unmarked devices of another
                             channel returning random symbols, both channels drawn again every 120
                             reads. At least 99.9% of 2,400 trials (``+TRIALS``) must return SLVERR
                             and none may return OKAY with wrong data.
test_never_written           reads of lines never written, one at a time and then among reads of
                             written lines on shared IDs. SLVERR on both beats, one ``ERR_UE`` entry
                             per line with SOURCE 0 and the model's channel and device, LINE_UE and
                             CHAN_UE as the model counts them, IRQ_STATUS.UE. A write then makes
                             the line read OKAY.
test_ue_irq                  lines made UE by injected faults. SLVERR, UE log entries, LINE_UE and the
                             UE interrupt.
test_patrol_device           stored cells of one device flipped in some lines of both groups, found by
                             patrol. Every visited line is written back once on every channel with
                             the reference data, counters, ``DEV_CE`` and log entries (SOURCE 1) equal
                             the reference model, host reads afterwards are clean, and a pass started
                             by ``PATROL_CMD`` starts at the first line and counts no mismatch.
test_scrub_source            a host read of a flipped line, its demand scrub and a patrol step. Log
                             SOURCE 0, 2 and 1 in that order, and the demand scrub repairs the line.
test_five_channel_ce         one failed device in each of the five channels, each correctable alone.
                             Every read correct and OKAY, every line counted in all five CHAN_CE
                             counters and LINE_CE, DEV_CE as the model gives it, one ``ERR_CE``
                             entry per line naming channel 0 and its device, IRQ_STATUS.CE without
                             UE.
============================ ==========================================================================

Use case 2: a channel dies under load
-------------------------------------

============================ ==========================================================================
test_read_latency            unloaded reads with ``rd_lat`` 10 and the reset ``CA_WINDOW``, healthy and
                             with a killed channel, to a closed bank (adaptive page policy) and as row
                             hits (open policy, 48 cycles after a read of another column of the row).
                             Reads are told apart by the ACT before their RD. Both medians of AR to
                             first R printed and at most the latency table's totals (32 and 28), RD to
                             first R at most its figure (21), degraded at most 2 cycles above healthy
                             in both cases.
test_kill_channel            random traffic, one channel killed mid-run by firmware. No error
                             response. Before the traffic and after the kill, the mean AR to first
                             R time of the same 16 unloaded reads, degraded at most 2 cycles above
                             healthy, and sequential read utilization degraded within 2% of
                             healthy. One uncounted read of each group comes first, so neither
                             group is in write mode, and each read is sent ``RFC1 + 32`` cycles
                             after a refresh of its rank, so none meets a refresh.
test_kill_throughput         saturated reads, one channel killed by firmware as garbage and in a
                             second run by a stuck alert. Throughput within 2% and unloaded read
                             latency within 2 cycles of the healthy run, both printed.
test_demand_dead_channel     the same measurement with demand scrub on in both runs and a channel
                             killed by firmware. ``DEMAND_QUEUED``, ``DEMAND_DROPPED`` and LINE_CE stay
                             0, and throughput and latency against healthy are printed.
test_stuck_alert_kill        one channel's alert sticks. The channel is killed at RETRY_LIMIT and
                             every request is answered without an error response.
test_second_stuck_alert      one channel killed, then a second channel's alert sticks. The second
                             channel is killed at RETRY_LIMIT, every later read returns SLVERR and
                             every request is answered.
============================ ==========================================================================

Use case 3: live rebuild
------------------------

============================ ==========================================================================
test_rebuild_saturated       a channel killed, its DIMM replaced by one holding stale data, and rebuilt
                             at SHARE 64 under saturated random traffic on all four ports over the
                             walk's first lines. Every line the watermark passes holds a whole stripe,
                             pool lines below it hold their data on all five channels and read back
                             correctly, and a patrol pass started by ``PATROL_CMD`` finds no parity
                             mismatch.
test_rebuild_full            one rank with the bank structure of a 16 Gb device (eight bank groups of
                             four banks) and 512 rows per bank (``ROW_BITS`` 9, below the specified
                             range of 14 to 18), 2^21 lines per group.
                             Every line is a valid stripe before the kill (the zero-fill stripe with
                             its address key, or host data), and the new DIMM holds garbage. Both
                             walks run to their end at SHARE 64 under saturated random traffic on
                             all four ports, then one patrol pass started by ``PATROL_CMD`` covers
                             the population: REBUILD_DONE, HEALTHY, ``WALK_POS`` all ones,
                             PATROL_STEPS up by exactly the line count, PATROL_MISMATCH zero, and
                             every line on every DIMM holds the XOR of its data bursts as its parity
                             burst and its host data or the zero fill. Runs in ``make test-long``
                             (see Long runs). In the suite, test_rebuild_boundaries takes its place
                             for the walk's carries across every row, bank, bank-group, rank and
                             DIMM boundary and for its end, with the same checks. Only this run
                             walks more than two rows per bank and all 32 banks of a rank.
test_rebuild_smallest        the flow and checks of test_rebuild_full at the smallest population the
                             ``POP`` fields hold, which is below the specification's ranges and
                             smaller than any supported device: every ``POP`` field at zero, so one
                             rank, one bank group, one bank and one row of 128 lines per group. Then
                             patrol runs at INTERVAL 1 until both groups have passed their last line
                             and gone on from the first, with no UE line and no suspect channel, and
                             every line is checked again on every DIMM. The walk crosses no row or
                             bank boundary.
test_rebuild_boundaries      the flow and checks of test_rebuild_full on two DIMMs of two ranks, two
                             bank groups of two banks and two rows per bank (``ROW_BITS`` 1), 4,096
                             lines per group, so that each walk crosses every row, bank, bank-group,
                             rank and DIMM boundary and ends. ``ROW_BITS`` 1 is below the
                             specification's range of 14 to 18 and is the smallest setting that
                             gives a bank two rows. ``POP`` must read back as written, and the cycle
                             at which each group's watermark leaves each of its eight rows is
                             printed. While the walk runs, a write-CRC error is aimed at a walk
                             write (a WR of a line no host has written) each time both watermarks
                             have passed another 24th of the walk, a third of them on the rebuilt
                             channel. At least 12 must be aimed and each must raise an alert. Of the
                             lines the hosts leave alone, 96 per group each get a host write 0 to 63
                             cycles after their walk read appears on the PHY. The test prints how
                             many of these writes were enqueued (B received) before any WR of their
                             line followed the walk read, that is between the walk read and the
                             walk write, and fails when none was. Every raced line reads back its
                             newest host data. Seed 84 takes 76,900 cycles, 46,000 of them in the
                             walk, and 143 seconds of one core (``make test``).
test_rebuild_share           SHARE 13, 32 and 64 (10%, 25% and 50% of the data bus) under saturated
                             host traffic (random reads of 64 lines in one row of every bank, 160
                             requests queued per port), whose data-bus use alone is printed first.
                             Over 20,000 cycles of walking, progress within 5% of ``SHARE / 256``
                             lines per cycle and the data bus at least 80% busy, each in each group
                             and all four figures printed, with the cycle account, the write
                             batches and the walk's blocked-cause account of the window (see the
                             data-bus cycle account). Each run ends with a firmware kill of the
                             rebuilt channel, which stops the walk (REBUILD_BUSY clear, DONE clear,
                             KILLED, ERR_REBUILD with DEV 1).
test_rebuild_share_mix       test_rebuild_share at SHARE 64 with the hosts issuing reads and writes
                             half and half, with the same checks.
test_rebuild_share_random    SHARE 64 beside random reads of a written pool of 2,048 lines across the
                             rows of one rank of 16 Gb devices, every port at full rate with 16
                             requests waiting, then the same with the hosts reading and writing half
                             and half. The data-bus use of the reads alone is printed first. In a
                             4,000-cycle window of each, after 1,000 cycles of warm-up, progress within
                             5% of SHARE / 256 lines per cycle and the data bus at least 80% busy, in
                             each group, printed with the cycle account, the write batches and the
                             walk's blocked-cause account.
test_pick_rank_switch        two ranks, open page, and reads of one row of rank 0 on all four ports
                             over every bank group, kept queued without a gap. Odd seeds send six reads
                             to rank 1 in each group, one at a time and 600 cycles apart. The RD of
                             each must go out within ``AGE_CAP + 512`` cycles of its AR handshake, the
                             bound the interface specification gives under Patrol, here with far more
                             than eight reads of the group outstanding. Each wait and the stream's AR
                             to first R time are printed. Even seeds rebuild a channel at SHARE 64 on
                             two ranks of eight bank groups of one bank with two rows (``ROW_BITS`` 1,
                             below the specification's range) holding the zero fill, so that the walk
                             reaches rank 1 within the run. Over 3,000 cycles in each rank the walk
                             must advance within 5% of ``SHARE / 256`` lines per cycle, printed with
                             the data-bus use and the walk's blocked-cause account. A kill of the
                             rebuilt channel then stops the walk.
test_pt2_walk_writeback      test_rb3_writeback_batch at SHARE 64 with host writes sent 0 to 399
                             cycles after the walk read, so they meet write-backs waiting for their
                             batch, taking their write entry, queued and issued. The
                             outcomes are printed by delay, and every walk line reads back its
                             newest host data.
test_pt2_scrub_writeback     the same sweep behind patrol scrub (INTERVAL 4) over 384 written lines
                             per group, while host reads of other lines keep the groups in read
                             mode. At least 8 write-backs dropped and 8 host writes after a
                             write-back entered the queue, and every line reads back its newest
                             host data.
test_pt3_walk_tail           a walk at SHARE 64 with the hosts idle (odd seeds) or reading other
                             lines (even seeds), then SHARE 0. The watermark must pass every line
                             whose walk RD was sent within ``2 * AGE_CAP + 4 * ALERT_WINDOW + 2000``
                             cycles, and the walk moves on at SHARE 64 again. Seeds 3 and 4, in
                             ``make test-long``, instead walk one rank of two bank groups of one
                             bank with 8,192 rows per bank (``ROW_BITS`` 13, 2^21 lines per group)
                             to its end, which must give REBUILD_DONE and HEALTHY within twice the
                             time the share allows.
test_ms2_last_writeback      a walk at SHARE 64 to its end, with the hosts idle on the smallest
                             population of one bank per rank (odd seeds), or reading only on two
                             bank groups of two banks per rank (even seeds), so that a host read of
                             another bank can follow the last write-back. In each group a write-CRC
                             error is aimed at the walk's last write-back, the first WR of the one
                             line not yet written back. The age cap starts that batch. The DIMM
                             drops the write data, and the test raises the alert (1 to 12 cycles
                             long) one cycle after the first RD of that group that follows the WR,
                             as long as that is no later than ``ALERT_WINDOW`` cycles after the WR,
                             and otherwise exactly ``ALERT_WINDOW`` cycles after it. With
                             ``WRDATA_LAT`` 19 and ``ALERT_WINDOW`` 32 that is an ``L_CRC`` of at
                             most 12. With the hosts reading, a host RD must issue between the WR
                             and the alert in each group, so the alert meets the group back in read
                             mode. The write-back must be sent again, and the rebuild must end
                             within ``8 * lines + 4 * AGE_CAP + 8 * ALERT_WINDOW + 4000`` cycles
                             with REBUILD_DONE, HEALTHY and ``WALK_POS`` all ones. Every line then
                             holds its host data or the zero fill on every DIMM and pool lines read
                             back. The test prints, per group, when the alert was raised and why,
                             when the first RD came, and the banks of the WR and that RD.
test_ms3_second_kill         a firmware kill of a second channel while the walk at SHARE 64 has
                             steps between their RD and WR (at least one per group), under host
                             reads and writes of lines outside the walked region. Every walked line
                             whose RD was sent gets its WR, REBUILD_BUSY clears with DONE clear,
                             the watermark stays frozen for 2,000 cycles, ERR_REBUILD with DEV 1 is
                             logged and ``GROUP_IDLE`` is set in both groups. Patrol at INTERVAL 8
                             then makes 64 steps, and host reads of walked lines, with a failed
                             device in a channel in service, queue demand scrubs. PATROL_STEPS,
                             DEMAND_QUEUED and SCRUB_WRITES (after each of the two) must rise, the
                             walked lines read OKAY with their data, and 48 lines per group from the
                             frozen watermark on read SLVERR, also after a host rewrite.
test_ms3_walk_ue_line        eight written lines of the smallest population get two failed devices
                             on one channel other than the rebuilt one, and the walk at SHARE 64
                             runs to its end with the hosts idle. REBUILD_DONE and HEALTHY, one
                             ``ERR_UE`` entry with SOURCE 3 per damaged line naming that channel or
                             the rebuilt one, a whole stripe stored in place of the damaged burst,
                             SLVERR on two reads 500 cycles apart, then OKAY with the new data
                             after a host write.
test_wb_age_self_refresh     two ranks and AGE_CAP 4095. Patrol steps over the first written lines
                             of rank 0 in each group while the hosts keep reading rank 1, then rank
                             0 alone sent into self-refresh (``SCHED_SR``) once their read data has
                             returned, while their write-backs wait for a batch. SRX is sent once
                             the oldest held write-back has waited 2^16 + 600 cycles, so an age
                             that wrapped would look younger than AGE_CAP. The test prints how
                             many write-backs went out before the ``SCHED_SR`` write, between it
                             and SRE, and after SRX. At least one write-back must still wait at
                             SRE (the test stops there otherwise), every held one must go out
                             exactly once and within ``XS + 4 * ALERT_WINDOW + 256`` cycles of
                             SRX, and every line reads back its data. ``+SRX_AFTER`` moves SRX.
                             The test was run against a copy of the RTL whose oldest waiting
                             write-back is over the cap only by its 16-bit stamp difference, as
                             before the saturating age, and it passes there as well: 18
                             write-backs held, the last one 136 cycles after SRX, the same as on
                             the block (19 and 147 cycles with 40 host reads outstanding per port
                             instead of 16). With SRX 3,093 cycles
                             after the first held read, far below AGE_CAP, both send the held
                             write-backs 136 cycles after SRX. The write-backs therefore leave
                             right after SRX whatever their age, no self-refresh length makes
                             the wrapped age matter, and this test does not catch a wrapping age.
                             The ``sched_unit`` run ``wb_wrap_28`` catches it. Host reads keep its
                             group in read mode after SRX, so only the age of the held write-back
                             can turn the group to writes. On such a copy write mode came 1,740
                             cycles after the read phase could end instead of two, and the run
                             failed.
test_rb3_writeback_batch     host reads of other lines keep the groups in read mode while a rebuild
                             at SHARE 32 walks written lines, and a host write is sent 0 to 191
                             cycles after half of the walk reads. The WRs on the PHY sort each race
                             into a dropped write-back, one still waiting in the write queue when the
                             host write was enqueued, and one already issued, and at least 8 races of
                             each of the first two kinds are needed. Odd seeds aim write-CRC and
                             CA-parity errors at WRs during the races instead, and at least 4 must
                             land. A retry can leave a host write torn until it is sent again, so
                             with alerts the stripes below the watermark are checked once the
                             writes have settled rather than as the watermark passes them. Every
                             walk line reads back its newest host data within the drain limit and
                             the cycle watchdog.
test_rebuild_host_wins       host writes sent 0 to 47 cycles after a line's walk read appears on the
                             PHY, so they land before or after the write-back decision. The newest
                             host data is read back and stored on all five channels.
test_rebuild_alert_write     write-CRC errors on walk writes, a third of them on the new DIMM, with no
                             host writes while the walk runs. The watermark never passes a line that
                             does not hold its whole stripe, and memory equals the reference.
test_rebuild_second_kill     a second channel lost during the walk, by a stuck alert and then by
                             garbage data with the bucket kill. REBUILD_BUSY clears with DONE clear,
                             the rebuilt channel stays REBUILDING with a frozen watermark, lines below
                             it read correctly and lines at or above it return SLVERR, even after a
                             host rewrites them.
test_rebuild_refresh_limit   SHARE 64 and row-hit host traffic on one row of every bank group with
                             open pages, REFI 390, no pull-in and POSTPONE_MAX 1 to 3, same-bank or
                             all-bank refresh by seed. The owed count, rebuilt from the REFs on the
                             PHY and counted from ``CTRL.ENABLE``, reaches POSTPONE_MAX in both
                             groups and never passes it, the DIMMs see no violation, and the number
                             of refreshes sent at the limit is printed.
test_rebuild_stale_ue        lines whose burst on another channel is destroyed while the new DIMM
                             holds their data from before the kill. They read SLVERR before and after
                             the walk passes them, their stripe is rewritten as poison, and they read
                             OKAY again after a host write.
test_rebuild_page_policy     rebuild under saturated traffic with closed and then adaptive page
                             policy. Every column command auto-precharges under the closed policy,
                             the bank state of the rebuilt channel equals the others from its join,
                             and the DIMMs see no violation.
test_init_start_rebuild      ``CTRL.INIT_START`` written while the player sends the rebuild list
                             (INIT_BUSY read before and after the write). The start is ignored: the
                             new DIMM receives every list command exactly once, no other channel
                             receives a mode register command during the rebuild or after it stops,
                             the channel joins, and INIT_DONE is set without INIT_BUSY. A second
                             rebuild is then stopped by a firmware kill inside its list. REBUILD_BUSY
                             and INIT_BUSY clear with INIT_DONE clear, and no channel receives a
                             mode register command for 2,000 cycles. INIT_START is then written with
                             ENABLE clear and the list runs as a boot list: every channel in service
                             receives each of its mode register commands once, the killed channel
                             none, and the MRR registers hold its value. A third rebuild then joins.
test_rebuild_reset_mid       ``CTRL.ENABLE`` cleared while the rebuild list plays (no join until it is
                             set again) and in mid-walk (once the steps in flight have completed the
                             watermark holds, then moves on), then a
                             reset in mid-walk under traffic. After the reset every channel reads
                             HEALTHY and the watermarks zero, firmware kills the channel again and a
                             new rebuild starts from the first line.
test_rebuild_join_kill_own   an idle block with one rank rebuilds channel 1, then channel 2, at SHARE
                             64 with a three-entry list (a wait, a PREab and an MRW). An undisturbed
                             rebuild first finds the cycle at which the join REFab reaches the PHY,
                             then each rebuild has a ``CHAN_CMD`` kill of the rebuilt channel
                             complete at one offset from 14 cycles before that cycle to 6 after it,
                             every cycle. Each time the channel reads KILLED and the others HEALTHY,
                             ``REBUILD_BUSY`` clears within 4,000 cycles with ``REBUILD_DONE``
                             clear, exactly one ``ERR_REBUILD`` entry with DEV 1 is logged,
                             ``IRQ_STATUS.REBUILD`` is set, host reads are answered with their data
                             within 4,000 cycles, both groups refresh a channel in service within
                             two REFI, and the DIMMs see no violation.
test_rebuild_join_kill_other the sweep of test_rebuild_join_kill_own with a kill of another channel
                             instead, for the pairs (rebuilt, killed) 2 and 3, 1 and 4, 4 and 0,
                             with a reset and boot after each rebuild. Either the rebuilt channel is
                             KILLED again and took no command after its list, or it reads
                             REBUILDING with both watermarks at zero for 2,000 cycles and every
                             channel in service, the rebuilt one included, received the join REFab
                             of every rank in both groups. From the first command after the list on
                             the rebuilt channel on, no channel takes an ACT or column command for a
                             rank and group before that REFab. The stop, log, interrupt, read, refresh
                             and DIMM checks are those of test_rebuild_join_kill_own, with every
                             read expected SLVERR.
============================ ==========================================================================

Use case 4: row hammer
----------------------

============================ ==========================================================================
test_row_hammer              two to four rows in four banks per group and twelve rows in a fifth bank
                             hammered with closed-page reads, REFsb or REFab by seed, thresholds low
                             enough to be reached (seeds 1 to 4) or drawn over the full field range
                             (5 and 6), with CA-parity alerts on REF and RFM in half the seeds. No
                             DIMM RAA count passes RAA.MMT and no row passes HOT_ROW.THRESHOLD
                             within a refresh window. Seeds 7 to 10 put HOT_ROW.THRESHOLD below
                             RAA.IMT and hammer a single row in one bank, so the tracker's forced
                             RFM is the one that binds, and at least one row must reach the
                             threshold. Every run prints the largest count of each hammered row
                             since its last RFM or window start against the threshold. Seeds 11 to
                             24, and 31 and 32 in ``make test-long``, cover the ranges of the
                             thresholds as the next table gives.
test_urgent_bank_block       same-bank refresh at REFI 544 and POSTPONE_MAX 1, so every refresh set is
                             urgent from its due point, beside hot-row RFMsb (HOT_ROW.THRESHOLD 21,
                             RAA.IMT 500). Closed-page reads and writes, half and half, of three rows
                             of bank index 0 and one row of each other index, all in bank group 0 of
                             both groups, over 24 refresh intervals. The due points come from REFI and
                             the CTRL.ENABLE write, and the sets sent from the REFsb on the PHY. While
                             a rank is urgent, no ACT may reach the bank index of its next REFsb more
                             than three cycles after the due point or after the REFsb before it,
                             because a request takes three cycles to its ACT. Each group must issue an
                             RFM while its rank is urgent, or the case was not reached.
============================ ==========================================================================

From seed 11 on, one bank per group takes every hammered row (three rows, or
one where the table says so) on one rank, and each seed picks RAA_DEC and a
run length that reach the thresholds it names. A run prints the largest DIMM
RAA count against RAA.IMT and RAA.MMT, the largest row count against
HOT_ROW.THRESHOLD and the refresh windows that ended, and fails when a named
threshold is not reached. REF_WINDOW is 8191 and HOT_ROW.THRESHOLD 65535
unless the table gives other values, and refresh is same-bank unless it says
all-bank.

==== ================================================================ ===============
Seed Setting                                                          Must reach
==== ================================================================ ===============
11   IMT 1, MMT 1, RAA_DEC 1                                          IMT, MMT
12   IMT 512, MMT 512, RAA_DEC 1, all-bank                            IMT, MMT
13   IMT 1023, MMT 1023, RAA_DEC 1                                    IMT, MMT
14   IMT 1, MMT 1023, RAA_DEC 1                                       IMT
15   IMT 500, MMT 520, RAA_DEC 1                                      IMT
16   HOT_ROW 1000, IMT and MMT 1023, RAA_DEC 1, one row               HOT_ROW
17   HOT_ROW 700, IMT 900, MMT 1000, RAA_DEC 1, all-bank, one row     HOT_ROW
18   HOT_ROW 1200 above IMT and MMT 400, RAA_DEC 1023, POSTPONE_MAX   HOT_ROW
     1, one row
19   two ranks, rank 1 hammered, HOT_ROW 20, IMT and MMT 48,          HOT_ROW
     REF_WINDOW 64, one row
20   all-bank, random CA-parity and write-CRC errors on any command,  HOT_ROW
     HOT_ROW 24, REF_WINDOW 16, one row
21   CA-parity errors on ACTs of the hammered banks, HOT_ROW 16,      HOT_ROW
     REF_WINDOW 32, one row
22   as 21 with two ranks, rank 1 hammered, all-bank, HOT_ROW 40      HOT_ROW
23   two ranks, rank 1 held in self-refresh (``SCHED_SR``), rank 0    HOT_ROW
     hammered, HOT_ROW 24, one row
24   two ranks, rank 0 idle with ``SCHED_PD.IDLE`` 64, rank 1         HOT_ROW
     hammered, all-bank, HOT_ROW 24, one row
31   HOT_ROW 65535, IMT and MMT 1023, RAA_DEC 1023, one row, 14.6     HOT_ROW after
     million cycles, so one window of 8191 refreshes at the reset     the window's
     REFI ends (after about 12.8 million cycles)                      end
32   HOT_ROW 16000, REF_WINDOW 8191 at REFI 128, RAA_DEC 1023, one    HOT_ROW, two
     row, 2.3 million cycles                                          windows
==== ================================================================ ===============

An RAA_DEC above the ACTs that a bank can take between two of its REFs (about
75 at the reset REFI) keeps the RAA count below IMT, so in seeds 18, 31 and
32 only the tracker forces RFMs. That is how a hot-row threshold above
RAA.MMT binds. Seeds 19 to 24 hammer a single row below IMT, and every
forced RFM takes IMT off the bank's count, so they bind only the hot-row
threshold. In seed 31 the row peaks count afresh once the reference DIMM
has received the window's last refresh (and 64 cycles more, so that the
refresh has retired), so the seed passes only if the threshold binds again
inside the next window.

Use case 5: every parameter set legal and fast
----------------------------------------------

============================ ==========================================================================
test_random_params           one random legal set per seed: DDR5-4800 to 6400, 16, 24, 32 and 64 Gb,
                             1, 2 and 4 ranks, bank-group, bank and row counts, permuted bit-select
                             map with or without XOR hashing, every timing register from the
                             specification's formula plus random slack, PHY latencies, refresh mode
                             and row-hammer thresholds over their fields, page policy. Mixed random
                             traffic with bad shapes. Zero DIMM violations, memory equal to the
                             reference.
test_seq_throughput          sequential single-ID streams on all ports: writes alone, reads alone, and
                             ports 0 and 1 reading while 2 and 3 write. ``SCHED_WM``, ``SCHED_CTRL``,
                             ``HOST_FLOOR`` and ``HOST_CAP`` are programmed to their reset values and
                             read back. At least 85% data-bus utilization in each group for each of
                             the three.
test_random_closed_page      random closed-page reads with random IDs on every port for 1, 2 and 4
                             ranks (seeds 1, 4 and 7, 2, 5 and 8, 3, 6 and 9), measured over eight
                             refresh intervals (12,480 cycles at DDR5-6400) so that where the
                             refreshes fall moves the figure little. At least 85% of the lesser of
                             the activate bound and one line per group per cycle on every seed,
                             both bounds printed, with the read-side account of the observation
                             points (pending reads, ready candidates, row slots by what held them,
                             return slots by what they wait for, enqueue, bank spread). A seed runs
                             in about 30 seconds.
test_dr3_write_stream        four-port sequential writes. At least 85% utilization.
test_full_rate               every port reading and writing at full rate. Lines per cycle on the
                             data buses against the peak of two (204.8 GB/s), at least 85% of it.
                             The mix then runs again with at most 32 reads outstanding per port,
                             so no read waits for a return slot. The 85% must hold again, and every
                             read's AR to first R time must stay within the bound below, whose
                             maximum is printed.
test_rb2_full_rate_rebuild   the second test_full_rate mix beside a rebuild at SHARE 64. At least 85%
                             of the peak, every read within the bound, walk progress printed.
                             test_rb2_full_rate_rebuild_far runs the same mix in row 512 of every
                             bank, which the walk does not reach, first alone and then beside a
                             rebuild at SHARE 64, each measured over 1,600 cycles after 150, with
                             the same checks beside the rebuild. Lines per cycle, data-bus use per
                             group and walk progress are printed.
test_random_all              constrained-random reads and writes on all ports against the reference
                             memory.
test_page_policy             the same random traffic under open, closed and adaptive page policy.
test_refresh_load            refresh under saturated traffic in both refresh modes. Zero violations and
                             no rank past its postpone limit.
test_shadow_commit           a slower shadow set committed under saturated closed-page traffic, and
                             the fast set committed back. TIMING_* read back, the shortest ACT to
                             column spacing follows RCD each time, zero violations across the switch.
test_refresh_postpone_limit  reads of one open row in every bank group of bank 0, kept queued on all
                             ports without a gap, at REFI 390 with no pull-in and POSTPONE_MAX 1, 2,
                             4 and 8 (by seed) in both refresh modes. The owed count rebuilt from the
                             REFs on the PHY reaches POSTPONE_MAX in both groups and never passes
                             it, the DIMM's refresh count never exceeds ``POSTPONE_MAX + 1``, and
                             the number of refreshes sent at the limit is printed.
test_pick_urgent_hits        open-page reads of one row in every bank group of both groups, port p on
                             bank index p, each port pacing nine reads every 20 cycles (0.9 lines per
                             cycle per group, a little under the data bus), so each bank gets a read
                             about every 32 cycles and seldom holds two. POSTPONE_MAX 1, 4, 8 and 2
                             (seeds 1 to 4), same-bank refresh on odd and all-bank refresh on even
                             seeds, over ``POSTPONE_MAX + PULLIN_MAX + 6`` refresh intervals at the
                             reset REFI. The owed count rebuilt from the REFs on the PHY reaches
                             POSTPONE_MAX in both groups and never passes it, the DIMM's refresh count
                             never exceeds ``POSTPONE_MAX + 1`` and every read returns its data. The
                             share of reads that needed no ACT, the mean read queue at the observation
                             points and the stream's AR to first R time are printed. ``+PACE_READS``
                             and ``+PACE_CYCLES`` set another pace.
test_pick_hit_behind_miss    open page. A read R0 to a bank open on another row, then on another port a
                             read R1 of the open row 0 to 3 cycles later, 96 trials per group over its
                             32 banks with 0 to 40 idle cycles before each pair. Then patrol at
                             INTERVAL 128 reads row 0 while the hosts open the bank of every odd step
                             on another row, and R1 of that row has its AR handshake at the RD of the
                             even step before plus INTERVAL plus an offset of -24 to -4 cycles, four
                             times each, so the sweep crosses the cycle in which the patrol read enters
                             the queue. The even steps hit the row 0 that their bank kept open since
                             its step 32 before, so their RD is a fixed time after the step. No DIMM
                             violation, among them a column command to a closed bank, and every read
                             returns its data. R1 must meet its row open at its AR handshake in at
                             least half the host trials of each gap, and the sweep must put the RD of
                             R1 both before the patrol read and, with its row open at the handshake,
                             after it. The outcomes are printed by gap and by offset.
============================ ==========================================================================

The read latency bound of the full-rate tests is built from the programmed
registers. With n reads outstanding per port and a maintenance share s (in
1/128 of the data bus), a read may wait for each of the following in turn:

===================================== ==============================================
Step                                  Cycles
===================================== ==============================================
AR to the scheduler, behind three     2 + 3
other ports in the group arbiter
age cap, then every older read of     ``AGE_CAP + (4n - 1) * 128 / (128 - s)``
the group and the maintenance steps
a write batch under way               ``HIGH - LOW + 24 + RTW + WTR_L``
one refresh of the bank and a row     ``RFCSB`` (``RFC1`` for all-bank refresh)
conflict                              ``+ RP + 3 + RCD``
an unretired write to the line,       ``ALERT_WINDOW + max(CA_WINDOW, RD_LAT_MAX)``
alignment, decode, return buffer      ``+ 1 + 6 + 2``
the port's other reads on R           ``2 (n - 1)``
===================================== ==============================================

For example, at the reset register values and the default DDR5-6400 timing
with n = 32 and no rebuild, the bound comes to about 900 cycles.

Data-bus cycle account
----------------------

Data-bus utilization is the number of bursts on the PHY data ports of the
first channel in service, read and write counted apart, over the cycles of
the window. A cycle can carry read data and write data on the ports at once,
because ``rd_lat`` and ``wrdata_lat`` differ, while the DRAM moves the two
bursts over its data bus in different cycles, so such a cycle counts two.

The throughput tests (test_seq_throughput, test_random_closed_page,
test_full_rate, test_kill_throughput, test_rebuild_share,
test_rebuild_share_mix and test_rb2_full_rate_rebuild) print an account of
every cycle of each measured window beside the figure, one line per group.
The testbench builds it from the AXI ports and the PHY of the first channel
in service. A burst is placed in the cycle of its RD or WR, because the
command fixes its slot on the DRAM data bus. A host request waits in its
group from its AR or AW handshake until the RD or WR of its line appears on
that group's PHY, and a transfer that fails its shape or capacity check
never waits. Each cycle falls in the first category that fits:

==================== ======================================================
Category             Cycle
==================== ======================================================
read bursts          A RD is on the PHY.
write bursts         A WR is on the PHY.
no eligible request  No RD or WR, and no host request waits in the group.
refresh              No RD or WR, and every waiting request is for a bank
                     that a refresh has closed, which is the whole rank for
                     REFab and RFMab and one bank per bank group for REFsb
                     and RFMsb, counted from the command for tRFC1, tRFCsb,
                     tRFM or tRFMsb.
turnaround           No RD or WR and not refresh, with requests waiting, in
                     an idle run whose bursts before and after differ in
                     direction or in rank.
waiting on timing    Every other cycle without a RD or WR. Requests wait,
                     and the bursts on both sides of the idle run are of the
                     same direction and rank, or no burst has ended the run
                     when the window closes.
==================== ======================================================

The six add up to the cycles of the window, and a test whose account does
not add up fails. The bursts of the account and those of the utilization
figure differ only by the few that cross a window edge. Maintenance steps
cannot be seen at the ports, so a cycle in which only a walk or scrub step
waits counts as no eligible request. RDs and WRs that match no waiting host
request are counted apart, as maintenance commands. A maintenance RD of a
line that a host read also waits for ends that host read's wait, which can
only move cycles from waiting on timing to no eligible request.

Every account comes with the write batches that start in its window. A
batch is a run of write bursts between read bursts, so each batch costs one
turnaround pair. The tests give the number of batches, their mean and
longest length in bursts, the turnaround pairs per 1,000 cycles and the
data-bus use.

test_rebuild_share and test_rebuild_share_mix add the walk's blocked-cause
account of the same window, one line per group. It gives the cycles the walk
ran, the cycles in which it sent a step, and the cycles in which it had a line
to send but sent none, by cause: tokens short, walk window full, or the
maintenance port refusing the step. Beside them stand the scheduler's counts of
cycles with the step table full, with no maintenance read entry free, and with
write-backs waiting while no maintenance write entry is free. The figures come from observation counters that the RTL keeps in
simulation builds only. The testbench reads them by hierarchical reference
(``sf_walk_obs_if``). The account explains a shortfall and decides no
result.

Use case 6: alert retry is exact
--------------------------------

============================ ==========================================================================
test_alert_retry             CA-parity and write-CRC alerts at random on every command type,
                             including refreshes and the commands right after them, with reads and
                             writes meeting on the same lines. Memory equals the reference afterwards
                             and the replay buffer neither drops nor duplicates a command (testbench
                             count of commands per queue entry). A read accepted before a write that
                             a retry returned gets old or new data, never SLVERR or a mix.
test_patrol_alert            patrol over written lines with host writes to the same lines and random
                             CA-parity and write-CRC alerts on patrol reads and writes. Memory equals
                             the reference, PATROL_STEPS equals the lines visited, no line is
                             reported corrected and every line reads back.
test_alert_late_read         read data back well inside the alert window, a write to the same line
                             dropped by write-CRC on one channel. The read returns the new data.
test_alert_killed_deadline   a short ``rd_lat_max`` with the latest legal CA-parity alert and a killed
                             channel. The dropped channel is not declared missing before its alert
                             arrives, and the read returns the right data.
test_power_down              power-down entry after SCHED_PD.IDLE idle cycles and exit on traffic, data
                             intact.
test_rw1_older_read          a read accepted before a write of its line but issued after it, with the
                             write's CRC failing on one channel, healthy and with a killed channel. A
                             first write of the line, the read and the second write are queued while
                             the rank is in self-refresh. After SRX both wait for the first write,
                             and tCCD_L_WR is shorter than tWTR_L, so the second write issues ahead
                             of the older read, which follows inside its alert window. The read
                             returns the old or the new line, never SLVERR, and the case must be
                             reached in at least half of 16 attempts per phase.
test_rw2_held_read           a write-CRC alert while a read held by a write of its line is followed by a
                             younger read of another line. Both reads return their data.
test_rw3_late_data           ``rd_lat`` at a ``RD_LAT_MAX`` of 40 with ``ALERT_WINDOW`` 12, CA-parity
                             errors on RD and ACT and write-CRC errors. No orphan burst, no SLVERR.
test_rw4_long_pulse          12-cycle alert pulses with ``CA_WINDOW`` 2 and ``RETRY_LIMIT`` 2. No kill,
                             one log entry per alert, and a channel bucket set to one charge above the
                             alert count kills only at the next alert.
test_dr7_power_alerts        CA-parity errors on PDE, PDX, SRE and SRX. Every power-state command has
                             ``ALERT_WINDOW`` cycles without a command or an alert on any channel
                             before it and without a command after it, a resend goes only to
                             channels that raised an alert, and at least one resend is seen. Zero
                             DIMM violations, memory equal to the reference.
test_player_rewind           CA-parity errors on MRWs in the middle of a two-rank init list. Every MRW
                             of the list reaches every channel finally exactly once (replay check and
                             the DIMM model's count of executed mode register writes).
test_rewind_retired_mrw      a rebuild list of MRR, MRW a and MRW b triples two cycles apart, played
                             with ``CA_WINDOW`` 2 and ``ALERT_WINDOW`` 32 under same-line writes and
                             reads. When an MRR appears while the group's earlier reads are held by
                             unretired writes, a CA-parity error is aimed at the MRW b after it, so
                             the alert comes after MRW a retired and before the MRR did. Where the
                             MRR is sent again, MRW a must appear exactly once in each group and MRW b
                             again. The replay check counts every MRW of the list on the new DIMM
                             finally exactly once, and the MRR registers hold its last MRR.
test_alert_random            CA-parity and write-CRC errors on MRW in the init list, RD, WR, REFsb, RFMsb,
                             ACT, PRE and PDE, with low RFM thresholds. Memory equals the reference and
                             the replay check passes.
test_alert_recovery_timing   ``ALERT_WINDOW``, ``CA_WINDOW`` and ``RD_LAT_MAX`` at their floors (12, 2
                             and 8) at DDR5-6400, errors on WR, ACT, RD, REFsb and RFMsb. Zero DIMM
                             violations, including a PRE that meets a running tRFCsb or tRFMsb.
============================ ==========================================================================

The replay check in the last eight tests works on the PHY stream of every
channel in service. A command reaches a DIMM when the DIMM executes it and,
for a WR, stores its data. The reach is final when no retry returns the
command, which the check decides from the retirement table of the
specification and the alert level of the unmasked channels. Every host write
must reach every channel in service finally exactly once, every host read
must give exactly one final RD of its line on each channel, a command dropped
in a CA-parity block or a WR whose data failed its CRC must never be final,
and the final REFsb commands of a rank must walk the bank indexes in order,
starting again after every REFab, SRE and SRX. The scheduler never takes back a
power-state command, so an SRE or SRX that a DIMM executed counts on its
channel even when an alert from another channel follows it. A read is held by
every earlier unretired WR of its line and by the read before it, whether or
not a retry later returns that command, because the hardware cannot know that
at issue. A command whose verdict changes when its window is moved by one
cycle counts either way.

Host interface, reset and corner cases
--------------------------------------

============================ ==========================================================================
test_ports_each              one line written and read on each port alone.
test_apb_regs                reset values and access types of every register, unmapped addresses and
                             partial strobes.
test_boot_init               firmware boot with the init list. The DIMM model refuses ACT, REF, RFM,
                             PDE and SRE before the first MRW and tMRD.
test_axi_shapes              every illegal shape (len 0, 2, 3, 7, 15 and 255, size 0 to 6, FIXED and
                             the reserved burst, INCR and WRAP off the line boundary, partial or
                             empty strobes), DECERR beyond capacity and illegal shapes beyond it,
                             on every port, alone (no RD or WR may reach the PHY) and among legal
                             traffic on shared IDs. Beat counts, responses, zero data, ``rlast``,
                             R order per ID and B order as specified, memory untouched, and legal
                             exclusive accesses done and answered OKAY.
test_dr2_same_id             interleaved IDs over both groups. R in acceptance order per ID.
test_enable_clear            ``CTRL.ENABLE`` cleared with reads and writes in flight, some writes
                             sending their W beats only after the clear. No AR or AW accepted while
                             clear, every accepted transfer completes, traffic resumes after ENABLE.
test_dr1_w_withheld          a master withholds W beats of a write until an earlier read to the same
                             line returns. No hang within a cycle watchdog.
test_rb4_rready_low          two ports (by seed) fill their 128 reads with RREADY held low while the
                             other two read random lines with random IDs, at the reset HOST_FLOOR
                             and HOST_CAP. The readers' rate with the other ports idle is printed
                             first. Each reader must keep 90% of its floor rate, which is
                             ``min(0.5, 2 * HOST_FLOOR / h)`` lines per cycle with h the closed-bank
                             AR to first R time of the latency table plus one beat, because a floor
                             slot is held for about h cycles and the R channel moves half a line
                             per cycle. Once RREADY rises every held read returns OKAY with the
                             reference data, within the drain limit and the cycle watchdog.
test_outstanding             132 reads and 68 writes offered on every port with R and B held back.
                             Exactly 128 reads and 64 writes are taken, and the next AR and AW only
                             after a read or write of that port has completed.
test_reset_mid               reset in mid-traffic with requests waiting as it ends. An APB read in
                             the first cycle after it, no AR or AW taken before ENABLE, lines
                             written before the last idle read correctly.
test_reset_points            the block has one reset, asserted here in mid-traffic, in mid-retry (alert
                             of a dropped RD high), before an init list, in mid-init (list playing), in
                             mid-commit (groups draining) and idle with an APB read held across it. An
                             APB read of ID starts in the first cycle after the reset, and the held one
                             completes only after it. Registers read their reset values and the
                             init-list RAM its old entries, only init-list commands reach the PHY
                             before ENABLE, an AR and an AW waiting on every port are taken exactly one
                             cycle after the write that sets ENABLE, and traffic resumes with the data
                             the scoreboard allows. Readies low in reset and before ENABLE and PHY
                             slots NOP in reset are checked in every test. Reset in mid-rebuild is
                             test_rebuild_reset_mid.
test_third_device            a third device fails in a channel whose marks are full. The channel is
                             rebuilt from parity and charged, never wrong data.
test_third_device_patrol     the same third device found by patrol. Counters, ``DEV_CE`` and log
                             entries equal the reference model, marks unchanged, never wrong data,
                             and a pass started by ``PATROL_CMD`` counts every failing line in
                             PATROL_MISMATCH.
test_demand_before_patrol    patrol at INTERVAL 1 over a written region, so a step is offered in every
                             cycle, and host reads of four flipped lines per group outside it. The
                             region holds ``4 * (AGE_CAP + 512) + 256`` lines per group, so patrol
                             stays on written lines for as long as the test lets it run. Both bounds of
                             the specification are checked per line against ``AGE_CAP + 512``: the host
                             RD counted from the AR handshake, and the demand scrub's WR counted from
                             the host RD. The request is queued inside the block once the read's
                             data has returned, which the ports don't show, so the host RD is an
                             earlier start and the check is the stricter. Every demand scrub repairs
                             its line, after n patrol steps of a group its first n lines in patrol
                             order have each been read and
                             written back once, the counters and ``DEV_CE`` equal the model, and the
                             log holds one CE per host read and per demand scrub and none from patrol.
                             The test prints an account of every line (the cycles of the AR, the host
                             RD, its first R beat, the scrub RD and the WR, and both delays) and the
                             longest delays against the bound. It gives up after
                             ``4 * (AGE_CAP + 512)`` cycles.
test_scrub_quiesce           a slower timing set committed while patrol offers a step every cycle,
                             then the fast set. The commit completes and reads back, patrol resumes
                             with no line skipped or read twice, every visited line is written back
                             once with its data, and the DIMMs see no violation.
test_commit_retire           ``CTRL.COMMIT`` writes that complete 0 to 25 cycles after a REFsb of an
                             idle block (every offset), then 40 commits under random traffic, then
                             eight rebuild joins, half of them under traffic. A command that reaches
                             the PHY in cycle t retires at ``t + CA_WINDOW``, a WR at
                             ``t + ALERT_WINDOW``. No STATUS read may show ``COMMIT_PENDING`` clear
                             before every command on the PHY ahead of the commit write has retired.
                             Under traffic the first ACT or column command after the quiesce must
                             not come before those commands and the quiesce PREabs have retired.
                             The first command after the list on the rebuilt channel (its join
                             REFab) must not reach the PHY before every earlier command has retired.
test_leak_meets_charge       ``RAS_DEV.LEAK`` 1 (one leak per 40-cycle sweep) and THRESHOLD 40. Lines
                             of a failed device read one at a time, 100 cycles apart per group, take
                             no mark although 48 are charged, and DEV_CE counts every line. Then
                             THRESHOLD 200 and six passes at full rate, so leaks meet charges over
                             many sweeps. A bucket charged at least 200 times more than the sweep
                             can leak must take its mark, no mark comes before 199 charges, and a
                             marked device charges nothing afterwards.
test_leak_meets_stream       one device failing with a fixed XOR pattern, THRESHOLD 600, and three
                             passes of sequential reads over 512 lines per group, so each group
                             decodes a line in nearly every cycle. This runs at ``RAS_DEV.LEAK`` 1
                             (one leak per 40-cycle sweep) and again at LEAK 80, with the marks
                             cleared in between. The testbench takes each line's decode cycle from
                             the read bursts at the PHY and runs the bucket rules of the
                             specification at every leak phase, since the phase is not visible. The
                             stream must put a charge on a leak at every phase. The device takes
                             mark 0 and no second mark, and DEV_CE rises by at least the earliest
                             charge at which a phase reaches the threshold and by no more than the
                             latest such charge plus the lines decoded in the six cycles after it.
test_log_third_lost          both groups read lines of a failed device at full rate with
                             ``AUTO_MARK`` and THRESHOLD 3, so a mark's entry meets two decode
                             entries in one cycle. Held entries plus the OVERFLOW increase equal the
                             noteworthy lines plus the marks, the log never fills, LOG_OVERFLOW is set
                             exactly when something was lost, and a loss must occur within four
                             rounds.
test_demand_cap              an unmarked failed device. One demand scrub per line through the
                             16-line filter, at most ``DEMAND_CAP`` per 1024-cycle window in bursts
                             of 48 reads, none at a cap of 0, and queued plus dropped equal to the
                             requests.
test_second_mark             a second device fails behind one mark. It takes the second mark and the
                             channel stays in service.
test_second_mark_rebuilt     firmware marks device 2 of group 0 rank 0 channel 1, then devices 2 and
                             6 return random symbols, with both thresholds at 3 and no leak. Each
                             line makes the channel suspect and its rebuild names device 6, which
                             takes the second mark at the third line (MARK 0x1612). DEV_CE and MARK
                             after every line, CHAN_UE1 counting the three suspect lines, channel 1
                             HEALTHY. Two more devices then fail, so every line is suspect, and the
                             bucket kill must come with exactly the threshold'th line, which shows
                             that the second mark left the channel bucket empty. Every read correct.
                             test_second_mark_rebuilt_reset does the same at the reset thresholds
                             (16 and 64), with no leak.
test_two_marks_garbage       a channel with both marks used dies. Every line rebuilt from parity.
test_error_log               alert retries on two channels, never-written lines, corrections of one
                             device until its bucket takes a mark, suspect lines until a channel
                             bucket kills the channel, each event alone. Log entries in event order
                             with the fields the model expects (``ERR_ALERT``, ``ERR_UE``,
                             ``ERR_CE``, ``ERR_MARK`` after the line that took it, ``ERR_CHAN_KILL``),
                             counters, exactly the expected IRQ_STATUS causes and ``irq_o``. Then
                             192 corrected lines of both groups at full rate: 32 entries held, each
                             one of the events, and held entries plus OVERFLOW equal to the events,
                             with LOG_OVERFLOW set.
============================ ==========================================================================

Unit benches
============

``ecc_unit`` drives sf_ecc and sf_raim with vectors from galois: every single
symbol error in every position, every pair of erasures, key vectors for every
hash byte of every codeword with stale, misdirected, zero and stuck-at-1
bursts, bursts of neighbouring lines read at each other's address, the decode rules
for E empty, one and two channels, and the three-symbol limit with and without
marks.

``sched_unit`` drives sf_sched and sf_refresh against a bank-state reference:
every timing register at its minimum and at random values, read-after-write
and write-after-write blockers including maintenance writes (also a read
that meets a write-back in the enqueue stage), replay returns,
the write drain watermarks, the age cap, refresh postpone and pull-in, RAA
blocking and the hot-row tracker. Its ``collide_drain_24`` run sends reads
only, and the read of the oldest waiting write-back's line only in write-mode
cycles, so that it meets most drains with no older reads of that line ahead of
it. A read whose write-back its batch left behind must then wait for the WR
through a read phase in which it could otherwise go out.

``refresh_unit`` drives sf_refresh alone from a stand-in of the scheduler and
the issue stage. It hammers eight banks of one rank of 16 Gb devices with ACTs
no closer than RC and only while the bank's ``act_block`` is clear. The banks
hold one row, twelve rows (more than the tracker's eight entries) and two to
four rows. It sends an urgent REF or RFM as soon as the rank's refresh spacing
allows, a due RFM after a drawn delay so that RAA.MMT can be reached, and a
due REF now and then, and holds ACTs off the banks of a REF or RFM it wants to
send. Every row command retires ``CA_WINDOW`` cycles after it, except a drawn
share of the REFs and RFMs that a retry returns instead. The bench keeps its
own reference of each bank's RAA count and each row's ACTs since its bank's
last RFM or its rank's last window end, as a DIMM counts them, with a REF or
RFM that retires in a cycle applied before an ACT of that cycle. A run fails
when an ACT takes a bank's count past RAA.MMT or a row's count past
HOT_ROW.THRESHOLD, when ``act_block`` is clear for a bank that a REF or RFM in
flight covers (from the second cycle after it issued), when a rank (in
same-bank mode, any one bank index of it) owes more than ``POSTPONE_MAX + 1``
refreshes or is more than ``PULLIN_MAX + 1`` ahead, or
when it misses a threshold or window end it must reach. REFI is 1560 (the reset
value) and ``CA_WINDOW`` 12 unless the table says otherwise.

============== ========================================================= ==================
Run            Setting                                                   Must reach
============== ========================================================= ==================
hot_top_sb     HOT_ROW 65535, IMT and MMT 1023, RAA_DEC 1023,            HOT_ROW, one
               REF_WINDOW 1024, same-bank                                window
raa_top_ab     IMT and MMT 1023, RAA_DEC 1, REF_WINDOW 64, all-bank      MMT, two windows
raa_gap_sb     IMT 500, MMT 1023, RAA_DEC 1, RFM up to 20,000 cycles     MMT
               late, same-bank
bottom_sb      IMT, MMT, RAA_DEC, HOT_ROW and REF_WINDOW 1, same-bank    HOT_ROW, MMT, 40
                                                                         windows
two_rank_ab    two ranks, rank 1 hammered, IMT 48, MMT 64, RAA_DEC 8,    HOT_ROW, four
               HOT_ROW 20, REF_WINDOW 16, all-bank                       windows
in_flight_sb   no refresh spacing and ``CA_WINDOW`` 32, so ACTs wait on  HOT_ROW, four
               ``act_block`` for REFs and RFMs in flight, IMT 40, MMT     windows
               80, HOT_ROW 24, REF_WINDOW 8, same-bank
retry_sb       a retry returns 200 of every thousand REFs and RFMs, so    IMT, two windows
               returned REFsb meet picked ones in the same cycle, IMT
               200, MMT 400, RAA_DEC 20, HOT_ROW 1000, REF_WINDOW 64,
               same-bank
long_hot_sb    as hot_top_sb with REF_WINDOW 8191 (``make test-long``)   HOT_ROW, two
                                                                         windows
long_raa_ab    as raa_top_ab with REF_WINDOW 8191 (``make test-long``)   MMT, two windows
============== ========================================================= ==================

A retry returns 5 to 20 of every thousand REFs and RFMs in the short runs but
retry_sb, and 2 in the long ones. long_hot_sb found a REFsb lost from the
same-bank rotation: a REFsb returned in the cycle in which another REFsb of
its rank was picked was dropped from the rotation, and after 16.6 million
cycles bank index 2 owed 6. retry_sb fails the same way within 400,000 cycles
on that RTL, and passes since the rotation takes both.
``dv/unit/refresh/run.sh`` runs the short ones (``make test``), and
``RUN_ONLY`` names a single run, a long one too.

Long runs
=========

``make test-long`` runs the lines of ``dv/tests/long.txt``, which the suite
does not read. Its top-level tests run side by side from one build of the
testbench without coverage, one core each, and the ``refresh_unit`` runs
follow one another beside them. Each run is sized to end within three hours of
one core, which is also its wall-clock limit, and aims at about two hours.
A run that reaches the limit fails with a wall-clock time-out, and its log
shows how far it got: the rebuild walks print both watermarks every 2 million
cycles, seed 31 of test_row_hammer prints the cycle at which its window ended,
and the refresh bench prints its windows every 4 million cycles.

The speeds below were measured with short runs of the same tests, built as
``make test-long`` builds them and shortened by their own plusargs
(``+FULL_ROW_BITS``, ``+FULL_BG_LOG2`` and ``+FULL_BANK_LOG2`` for the walks,
``+HAMMER_SPAN``, ``+HAMMER_WINDOW`` and ``+HAMMER_HOT`` for the row hammer,
``+WATCHDOG`` to stop a run at a given cycle), on an eight-core machine that three
place-and-route runs kept loaded. The load average is given with each figure,
and an idle machine runs faster. Verilator ``--threads 2`` was tried on a walk
of test_rebuild_full under the same load (8 to 10) as a single-threaded build.
It ran 150,000 cycles in 59 s of wall time instead of 72 to 79 s, but took 115
to 117 s of CPU time, and the long runs share the cores, so the build stays
single-threaded.

.. list-table::
   :header-rows: 1
   :widths: 16 24 12 14 14 20

   * - Run
     - Population and window
     - Cycles
     - Sizing speed (load)
     - Result, wall time and speed in ``make test-long``
     - Covers beyond ``make test``
   * - test_rebuild_full 1
     - one rank, 32 banks, 512 rows, 2^21 lines per group
     - about 14.3 million: 8.4 million in the walk (0.25 lines per cycle per
       group), 5.9 million in the patrol pass (0.355)
     - 1,975 cycles/s in the walk (8.4), 1,866 over a whole run of 65,536
       lines per group (8 to 10)
     - passed, 14.24 million cycles (8.39 million in the walk at 0.2499
       lines per cycle, 5.85 million in the patrol pass) in 2 h 16 min,
       1,746 cycles/s
     - a whole walk and patrol pass over 32 banks and 512 rows per bank
       under saturated traffic, where the suite walks at most two rows per
       bank
   * - test_row_hammer 31
     - reset REFI, one window of 8191 refreshes ends
     - 14.6 million
     - 2,301 to 2,409 cycles/s (8 to 9)
     - passed, window ended at cycle 12.78 million, 14.60 million cycles in
       1 h 48 min, 2,255 cycles/s
     - HOT_ROW.THRESHOLD 65535 binding on both sides of a window end at the
       reset REFI
   * - test_row_hammer 32
     - REFI 128, two windows of 8191 refreshes
     - 2.3 million
     - 2,324 cycles/s (4.5)
     - passed, 2.30 million cycles in 17.5 min, 2,195 cycles/s
     - two whole windows of 8191 refreshes at the top level
   * - test_pt3_walk_tail 3
     - two bank groups of one bank, 8,192 rows, 2^21 lines per group, hosts
       idle
     - about 15.2 million (0.138 lines per cycle per group)
     - 2,240 cycles/s over a whole walk of 16,384 lines per group (7)
     - passed, walk of 15.34 million cycles (0.1367 lines per cycle, 91.4%
       of the limit), 15.36 million cycles in 1 h 55 min, 2,236 cycles/s
     - the end of a whole walk of 8,192 rows with the hosts idle
   * - test_pt3_walk_tail 4
     - as seed 3, hosts reading
     - about 15.8 million (0.133 lines per cycle per group)
     - 2,170 cycles/s over a whole walk of 16,384 lines per group (7)
     - passed, walk of 15.35 million cycles (0.1367 lines per cycle, 91.5%
       of the limit), 15.38 million cycles in 1 h 54 min, 2,255 cycles/s
     - the end of a whole walk of 8,192 rows with the hosts reading
   * - refresh_unit long_hot_sb
     - REF_WINDOW 8191 at the reset REFI, two windows
     - about 25.6 million
     - about 114,000 cycles/s (5)
     - passed, 25.56 million cycles in 234 s, refreshes owed per bank index
       between 0 and 1
     - the tracker at HOT_ROW.THRESHOLD 65535 across two window ends of
       8191 refreshes
   * - refresh_unit long_raa_ab
     - REF_WINDOW 8191 at the reset REFI, two windows
     - about 25.6 million
     - about 114,000 cycles/s (5)
     - passed, 25.56 million cycles in 228 s
     - RAA.IMT and RAA.MMT 1023 across two window ends of 8191 refreshes

On two bank groups of one bank the walk of test_pt3_walk_tail makes 0.13 to
0.14 lines per cycle per group, not the 0.25 that SHARE 64 allows. Writes to
one bank group are ``CCD_L_WR`` (8 cycles) apart, so two bank groups take at
most one WR every four cycles, and with a RD per line the walk cannot pass 0.2
lines per cycle. The test's limit of twice the time the share allows left 6%
(hosts reading) and 9% (hosts idle) of slack at 16,384 lines per group, and a
walk of 4,096 lines per group missed it in both seeds. At 2^21 lines per group
both seeds used 91.4% and 91.5% of it.

One ``make test-long`` run, on the tree before stage 2 of the pick was split
into two levels, ended with all seven
runs passed in 2 h 23 min of wall time: the build of 7 min, then the runs side
by side on six cores of an eight-core machine whose other two cores ran CI for
most of that time. The speeds of the table's result column are whole runs,
each on one core. test_rebuild_full also gives the data-bus use of its walk,
65.9% and 66.3%, below the 80% of the SHARE 64 target (see the Known issues),
and its patrol pass found no parity mismatch in 4,194,304 lines. An earlier
run of the same list, on the RTL before the fix of the same-bank rotation
above, failed long_hot_sb and was stopped.

The whole walk of one rank of 16 Gb devices, the smallest specified population
(2^28 lines per group), fits no simulation here. Its walk makes 0.25 lines per
cycle per group, which at the 1,746 cycles/s of the whole test_rebuild_full
run is about 3.1 million lines an hour over both groups, so the walk alone of
its 2^29 lines would take about 170 hours. test_rebuild_full walks the same
bank structure with 512 rows per bank, and test_rebuild_boundaries (``make
test``) covers the walk's carries across every row, bank, bank-group, rank and
DIMM boundary and its end.

Design-review rows
==================

======= ==========================================================================
Row     Tests
======= ==========================================================================
DR-1    test_dr1_w_withheld
DR-2    test_dr2_same_id, sched_unit, test_seq_throughput
DR-3    test_dr3_write_stream, test_full_rate
DR-4    bank-state check in every top-level test, test_rebuild_page_policy, test_rebuild_saturated
DR-5    sched_unit, test_random_closed_page
DR-6    test_dead_channel, test_dead_plus_device, ecc_unit
DR-7    test_dr7_power_alerts
DR-8    sched_unit, test_row_hammer, model issue_pipe
DR-9    test_rebuild_share
DR-10   test_kill_throughput, test_demand_dead_channel
DR-11   regs_unit, sched_unit, test_shadow_commit
DR-12   test_rebuild_second_kill
RB-1    test_rebuild_share (SHARE 64 under saturated random reads)
RB-2    test_full_rate, test_rb2_full_rate_rebuild
RB-3    test_rb3_writeback_batch
RB-4    test_rb4_rready_low
RB-5    test_rebuild_share, test_rebuild_share_mix
PT-1    sched_unit onebg_26 and onebg_27, test_random_params, test_row_hammer
PT-2    test_pt2_walk_writeback, test_pt2_scrub_writeback, test_rb3_writeback_batch
PT-3    test_pt3_walk_tail
PT-4    test_rebuild_share (SHARE 64)
PT-5    test_rebuild_share, test_rebuild_share_mix (write batches printed)
PT-6    test_rb4_rready_low, test_seq_throughput (reset floors and caps)
MS-1    test_rebuild_share, test_rebuild_share_mix (SHARE 64, with the batches and the
        blocked-cause account printed)
MS-2    test_ms2_last_writeback
MS-3    test_ms3_second_kill, test_ms3_walk_ue_line
RW-1    test_rw1_older_read
RW-2    test_rw2_held_read
RW-3    test_rw3_late_data
RW-4    test_rw4_long_pulse
R2-1    test_rebuild_stale_ue, model replay_msgs
R2-2    test_alert_late_read, test_alert_killed_deadline, model replay_msgs
R2-3    ecc_unit, test_dead_channel
R2-4    test_second_mark, test_second_mark_rebuilt, test_second_mark_rebuilt_reset
R2-5    test_two_marks_garbage, ecc_unit
R2-6    test_second_stuck_alert, model issue_pipe
M-1     test_alert_retry, models replay_msgs and issue_pipe
======= ==========================================================================

Model counterexamples
=====================

Each model has switches for the design choices it checks. With a switch
turned away from the specification the model fails, and each such
counterexample is a test.

===== ============ ========================================================= ============================
Id    Model        Counterexample                                            Test
===== ============ ========================================================= ============================
CE-1  replay_msgs  sf_align releases read data on arrival, before the read   test_alert_late_read
                   retires, and returns SLVERR for a good line
CE-2  replay_msgs  a read passes a write that a retry returned and reads a   test_alert_retry
                   torn stripe
CE-3  replay_msgs  a host write passes a queued walk write-back and the      test_rebuild_host_wins
                   poison write-back overwrites it
CE-4  issue_pipe   REF reduces RAA at issue, the REF is dropped on one       test_row_hammer
                   channel and an ACT takes that DIMM past RAA.MMT
CE-5  issue_pipe   a stuck alert is kept in service while another channel    test_second_stuck_alert
                   is killed, and the group retries forever
CE-6  issue_pipe   the torn stripe of CE-2 at cycle level                    test_alert_retry
===== ============ ========================================================= ============================

Cover points
============

Functional cover points are covergroups in the testbench and are read from
the coverage database.

* AXI: every illegal shape, DECERR, exclusive, every port with 128 reads and
  64 writes outstanding, R and B backpressure, W before AW, W withheld.
* Same-line meetings: read after B, read and write in flight together, two
  writes from different ports, host write before the walk read, between the
  walk read and its write-back decision, and after the write-back is queued.
* Decode: each E size (0, 1, 2 or more), each m (0, 1, 2), blamed and
  unblamed mismatch, a candidate rejected by the three-symbol limit, a
  two-mark candidate rebuilt, a suspect rebuild naming one device, poison
  read.
* RAS: mark taken, both marks used, channel killed by bucket, by stuck alert
  and by firmware, second channel refused, log full, two log entries in one
  cycle.
* Retry: an alert on every command type (ACT, RD, WR, PRE, REFab, REFsb,
  RFMab, RFMsb, PDE, PDX, SRE, SRX, MRW, MRR), an alert during steps 2 to 4,
  a retry starting at once after another, a retry with a returned write and
  an older read of its line, an alert on a walk write.
* Refresh: postpone limit reached, pull-in limit reached, urgent refresh
  under saturated rebuild, RFM at IMT, ACT held at MMT, hot-row forced RFM,
  refresh window boundary.
* Power: power-down entry and exit, self-refresh entry and exit, resend to one
  channel, recovery PREab skipping a rank.
* Rebuild: every channel rebuilt, walk across a rank boundary, watermark
  passed by a host write, walk stopped by a second kill.
* Reset: asserted during each of the above, first-cycle accesses after
  release and after ENABLE.
* Parameters: each speed bin, each density, 1, 2 and 4 ranks, both refresh
  modes, each page policy.

Status
======

The test lists hold 100 top-level tests, run 176 times on fixed seeds. Every
test that fails is listed with its reason in the known issues, and the
unit benches under ``make test`` are:

============ ======= ================================================
Bench        Tests   Notes
============ ======= ================================================
ecc_unit     8       includes the 400,000 beyond-design trials
sched_unit   48      includes random legal timing sets
host_unit    5       four random seeds and ``host_return_bound``
rebuild_unit 1       includes the window wrap at 256 and its stall
issue_unit   16
regs_unit    16      includes join_handshake and player_rewind
dimm_unit    57
refresh_unit 6       the two long runs are in ``make test-long``
============ ======= ================================================

The rebuild, row-hammer, random-parameter and beyond-design tests run through
the ports. Earlier drafts of this plan used other names for five of the
tests above, and each of them checks everything the old entry asked for:

====================== ==============================================================
Earlier name           Test that covers it
====================== ==============================================================
test_seq_stream        test_seq_throughput (single-ID sequential reads, writes and a
                       mix on every port, 85% in each group)
test_random_lines      test_random_closed_page (1, 2 and 4 ranks by seed, both bounds
                       printed)
test_peak_mix          test_full_rate (every port reading and writing, lines per cycle
                       against the peak of two)
test_timing_commit     test_shadow_commit (commit under saturated traffic, RCD spacing
                       before and after, zero violations)
test_hammer_alert      test_row_hammer seeds 2, 3, 6, 7 and 10 (CA-parity errors on
                       REF and RFM)
test_power_alert       test_dr7_power_alerts (CA-parity errors on PDE, PDX, SRE and SRX,
                       resends only to alerting channels, zero violations, memory
                       equal to the reference)
====================== ==============================================================

The runs of ``make test-long`` and their sizes are listed under Long runs.
The functional cover points above are not written as covergroups yet. CI
measures line, branch and ``SF_COVER`` point coverage of the RTL instead
(Top-level verification, section Coverage).

The state of the planted faults is given in the known issues, and the
results of ``make model`` in the retry model document.
