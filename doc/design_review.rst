=============
Design review
=============

The architecture was reviewed twice before the RTL was written, each time by
reviewers who had only the requirements and the plan. They worked concrete
cases through it and reported the faults they could show. Every row below is
a failing case that was found, its severity, how the plan was changed (or why
it was not), and the test or run that covers it. The rules that came out of
the fixes are stated in the Saalfeld-RAIM interface specification, which
decides wherever this table is shorter.

Severity is critical for wrong data, a hang or a missed requirement that no
setting can recover, major for a missed performance or RAS target, and minor
for an outcome that is accepted and only needs to be stated.

First review
============

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - DR-1
     - A port holds read a1 (line L) behind a same-ID read in the other group.
       A write to L is enqueued before its W beats arrive, and a1 blocks on
       it. The master sends the W beats only after a1's data, so the block
       hangs.
     - critical
     - A port holds beat 0 of a write in a register and the write enters its
       group as a whole line, with its data written to the buffer in the same
       cycle. No queue entry ever waits for data.
     - test_dr1_w_withheld
   * - DR-2
     - Same-ID reads were released across groups only after the predecessor
       issued, and issued in order within a group. With the group on a low
       line bit, a single-ID stream got one line per five cycles, about 40% of
       the bus.
     - major
     - A read takes its return slot when it leaves the port table, same-ID
       reads leave in acceptance order, the scheduler issues reads in any
       order and R restores the order.
     - test_dr2_same_id, test_seq_throughput (single-ID streams on every
       port), sched_unit sequential read and write streams
   * - DR-3
     - The write buffer took one 1024-bit beat per cycle, so a group absorbed
       half a line per cycle. Four streaming writers got 102.4 GB/s, half the
       bus, and maintenance write-backs shared the buffer port.
     - critical
     - Whole-line writes, one per group per cycle, and maintenance data in a
       buffer of its own.
     - test_dr3_write_stream, test_full_rate (reads and writes on every port
       against the 204.8 GB/s peak)
   * - DR-4
     - A rebuild write masked to channel c with auto-precharge closes the bank
       on c only. The next lockstep ACT then meets an open bank on the four
       other channels, or a row hit reaches a closed bank on c.
     - critical
     - Every maintenance write, rebuild included, is a full-stripe write to
       every channel in service. Channel masks are used only for killed and
       isolated channels and for power-state resends.
     - Bank-state comparison across channels in service, every cycle of
       every top-level test, with the rebuilt channel compared from its
       join. test_rebuild_page_policy, test_rebuild_saturated
   * - DR-5
     - With two or more ranks, four ACTs per tFAW per rank summed over ranks
       exceeds one line per cycle, so 85% of that bound cannot be reached.
     - major
     - The random-line target is measured against the lesser of the activate
       bound and one line per group per cycle, and the test prints both.
     - sched_unit closed-page runs and test_random_closed_page, each for 1, 2
       and 4 ranks
   * - DR-6
     - A dead channel stuck at zero returns valid codewords. With one failed
       device elsewhere, the cross-check blames the channel that made a
       correction, rebuilds it from the zeros and returns wrong data as OKAY.
       Without the failed device every read is UE and the dead channel is
       never killed.
     - critical
     - An address and channel key in the check symbols makes zero, stale and
       misdirected bursts decode as UE. A correcting channel is blamed only
       when its rebuilt codewords differ in at most three symbols, and a
       mismatch with nobody to blame is counted and raised.
     - test_dead_channel, test_dead_plus_device, ecc_unit key vectors
   * - DR-7
     - One channel drops a self-refresh entry during a CA-parity block. The
       retry either owes the entry again and sends PREab to four ranks that
       are already in self-refresh, or keeps it as done and the fifth rank is
       never refreshed. Power-down has the same problem.
     - major
     - Power-state commands go only after a quiet alert window on all channels
       of both groups, nothing else follows for one window, an alert in that
       time resends the command to the alerting channels alone, and the
       recovery PREab skips ranks in power-down or self-refresh.
     - test_dr7_power_alerts, with a check of the quiet windows and of the
       resend targets on the PHY
   * - DR-8
     - One channel drops an RFM. The controller had already reduced the RAA
       count and cleared the tracker at issue, so ACTs resume and that DIMM
       passes its maximum. Resending the RFM would subtract twice.
     - major
     - RAA reductions and tracker clears are applied when the REF or RFM
       retires, and ACTs to its banks wait until then.
     - sched_unit RAA runs, model issue_pipe, test_row_hammer with CA-parity
       alerts on REF and RFM
   * - DR-9
     - A rebuild step holds its maintenance entries for 40 to 75 cycles, so a
       few reserved entries cap the share near 10 to 20% and higher shares
       miss the 5% tolerance.
     - major
     - 24 maintenance read and write entries per group and a 24-line data
       buffer, sized by Little's law for a 50% share. Maintenance writes count
       toward the drain watermark.
     - test_rebuild_share
   * - DR-10
     - In degraded mode every read is a reconstruction, and every read queued
       a demand scrub that cannot repair the dead channel. That cost 10 to 20%
       of the bus against the 2% budget.
     - major
     - Demand scrub only for unmarked corrections and suspect-channel
       reconstructions in channels in service, behind a recent-line filter
       and a rate cap.
     - test_demand_dead_channel (no demand scrub queued, throughput and
       latency against healthy with demand scrub on), test_kill_throughput
   * - DR-11
     - A shadow timing set committed under saturated traffic waits for an
       idle moment that never comes.
     - minor
     - A commit outside self-refresh quiesces both groups itself.
     - regs_unit commit test, sched_unit quiesce, test_shadow_commit under
       saturated traffic
   * - DR-12
     - A second channel killed during a rebuild makes every line at or above
       the watermark UE, including lines hosts wrote to all five channels
       after the join.
     - minor
     - None. Two channels out is beyond the design. The specification states
       the outcome, and no read returns wrong data.
     - test_rebuild_second_kill

Second review
=============

The second review took the fixed plan and the first draft of the
specification.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - R2-1
     - A rebuild read that decodes UE was logged and not written. The
       watermark passes a line only when its write retires, so the walk stops
       at the first UE line, and every line never written since power-up is
       one.
     - critical
     - A UE walk read is written back as a full stripe with key zero (poison)
       under the same dirty check. The line stays UE until a host writes it,
       and the watermark can pass it.
     - test_rebuild_stale_ue, model replay_msgs
   * - R2-2
     - A read issues right after a write to the same line, and one channel
       drops the write with a write-CRC error. The read's bursts arrive
       before the alert, the stale burst carries the right key, and the
       stripe is released. With another channel dead the stale burst is used
       to rebuild it and old data goes out as OKAY, although the retry then
       sends the write again.
     - critical
     - sf_align releases a stripe, or declares a channel missing, only after
       the read has retired without a retry. The deadline becomes
       ``max(rd_lat_max, alert_window)``.
     - test_alert_late_read, test_alert_killed_deadline, model replay_msgs
       counterexample CE-1
   * - R2-3
     - With the same key factor in all eight codewords, a data bus stuck at
       all ones decodes for some addresses as the same single-device
       correction in every codeword. The channel looks like one failed
       device, and with another channel dead its wrong correction is used to
       rebuild that channel and returns wrong data as OKAY.
     - critical
     - A per-codeword key factor ``D[w] = 0x01 << w``, so a repeated pattern
       gives a different correction in each codeword and the channel is
       suspect.
     - test_dead_channel (all-ones channel), ecc_unit
   * - R2-4
     - A channel has one marked device and a second device starts failing.
       Every line is UE in that channel (m = 1), the channel is suspect and
       rebuilt, and only the channel bucket is charged. The second device
       never takes the free mark and the channel is killed though two marks
       would correct it.
     - major
     - When a suspect channel is rebuilt and exactly one unmarked device
       differs between rebuilt and received codewords, that device's bucket
       is charged instead of the channel's, so it can take the second mark.
     - test_second_mark
   * - R2-5
     - The three-symbol blame limit was applied to every candidate. A channel
       with both marks used that then returns garbage absorbs the key into
       its erasures, so its decoded codewords differ from the rebuilt ones in
       up to four symbols. Every line was UE until the channel was killed,
       although parity rebuilds each of them.
     - major
     - The limit applies only to a candidate with unmarked corrections. A
       sole candidate using both marks is always rebuilt, and reported
       suspect when more than one unmarked device differs.
     - test_two_marks_garbage, ecc_unit
   * - R2-6
     - A second channel's alert sticks while one channel is already killed.
       The one-killed-channel rule kept the second channel in service, every
       retry found the alert still set, and the block retried forever.
     - critical
     - At ``retry_limit`` a channel with a stuck alert is killed and its
       alert masked even when another channel is killed. With two channels
       killed every read is UE and the block keeps responding. The
       one-channel rule applies to bucket kills only.
     - test_second_stuck_alert, model issue_pipe

Review of the read-retirement change
====================================

A later change lets reads and every other command except WR retire after the
shorter CA-parity window (``ca_window``) instead of ``alert_window``, to bring
unloaded read latency near ``max(ca_window, rd_lat)`` plus the pipeline. One
reviewer with the requirements, the plan and the specification's alert and
alignment sections worked cases through it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - RW-1
     - Read R of line A is older than write W of A, so it has no blocker, but
       it issues 12 cycles after W. R retires at ``ca_window`` and W's
       write-CRC alert comes later. R's data mixes old and new channels. With
       a channel erased it rebuilds wrong data as OKAY, otherwise a good line
       gets SLVERR.
     - critical
     - At issue a RD is compared with every unretired WR in the replay
       buffer and retires no earlier than the youngest match, whatever the
       queue age of the two.
     - test_rw1_older_read, issue_unit (read_held_by_write,
       retry_held_reads), model issue_pipe (CE-7)
   * - RW-2
     - Read R1 is held behind a write of its line and a younger R2 has
       already retired. An alert arrives. sf_align must deliver R2 and
       discard R1, but it releases in issue order, so the retry hangs or R2
       is lost with its return slot.
     - critical
     - Reads retire in issue order among reads.
     - test_rw2_held_read, issue_unit (retry_held_reads)
   * - RW-3
     - With ``rd_lat`` up to ``rd_lat_max`` above the retry wait, sf_align is
       flushed before the data of reads issued before the failing command
       arrives, so those bursts pair with later reads and every following
       stripe is shifted. The old rule had the same hole whenever
       ``RD_LAT_MAX`` exceeded ``ALERT_WINDOW``.
     - critical
     - Step 1 of a retry also waits ``rd_lat_max`` after the last RD or MRR
       before the flush.
     - test_rw3_late_data, issue_unit (retry_short_window,
       retry_window_floors)
   * - RW-4
     - A 12-cycle CA-parity pulse with a short ``ca_window``: the retry ends
       while the pulse is still high, a second retry runs, and at
       ``RETRY_LIMIT`` 2 a healthy channel is killed (and every error is
       charged twice).
     - major
     - Only retirement uses ``ca_window``. A retry waits ``alert_window``
       after the alert rose and after the last command, ending in the same
       cycle in both groups.
     - test_rw4_long_pulse

Review of the return-slot floors and write-back batching
========================================================

One reviewer, with the requirements and the plan, checked two changes: a
reading port may hold enough return slots to cover its R channel across a
write batch, and maintenance write-backs join the write batches instead of
switching the group to writes one at a time. The aims are the 85% sequential
mix and a rebuild share within 5% at 50%.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - RB-1
     - At a 50% share under saturated host reads, over 100 host reads wait in
       the read queue. An oldest-first pick gives walk reads at most 24 of
       every 127 read picks, about a 38% share, and more maintenance entries
       only lengthen each step's lifetime.
     - critical
     - A step admitted by its token bucket outranks host requests younger
       than the age cap in both pick stages.
     - test_rebuild_share (SHARE 64 under saturated random reads)
   * - RB-2
     - All four ports read and write at full rate. Writes arrive as fast as
       a batch drains them, so the queue never reaches the low watermark,
       reads leave only past the age cap, and every step lives at least the
       age cap.
     - major
     - A batch drains only the host writes above the low watermark and the
       write-backs pending when it starts. Later writes wait for the next
       batch, so a read phase always follows.
     - test_full_rate, test_rb2_full_rate_rebuild
   * - RB-3
     - A host write to line X records the waiting write-back M of X as its
       blocker, then M is dropped as dirty and never issues, so the host
       write and every later read of X hang.
     - major
     - The dirty check is made when a write-back would enter the write
       queue. Once entered it is an ordinary write that is never dropped,
       also not when a retry returns it.
     - test_rb3_writeback_batch, ``make formal`` (maintenance dirty check)
   * - RB-4
     - Quotas that overcommit the return buffer let two ports whose masters
       hold ``rready`` low fill 64 slots each, so the other ports' reads
       cannot leave their tables and their IDs hang.
     - major
     - Each port has a reserved floor per group (reset 16) and takes pooled
       slots up to its cap (reset 64).
     - test_rb4_rready_low, host_unit
   * - RB-5
     - With host reads only, 12 write-backs build up every 48 cycles at a
       50% share and a turnaround pair costs 9 to 12 cycles, so the data bus
       is 75 to 81% busy against at least 80%.
     - minor
     - The write-back trigger and the maintenance entries are sized
       together, so that at a 50% share a turnaround pair comes at most once
       every 60 cycles.
     - test_rebuild_share, test_rebuild_share_mix (data-bus use while
       walking)

Review of pick timing, the return-slot cap and the write-back table
===================================================================

One reviewer, with the requirements and the plan, checked three changes. The
scheduler's stage-2 hazard state moves out of the per-entry comparison so
that the pick loop meets 400 MHz, the per-port return-slot cap gets a new
reset value, and maintenance write-backs wait for their batch in the
maintenance table instead of in pick entries, with batches of at least 30 at
a 50% share.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - PT-1
     - Per-entry hazard bits built from the pick register reach stage 2 one
       cycle late. An ACT to rank 0, bank group 3, bank 0 in cycle t and an
       ACT to bank 2 of the same bank group in t + 1 are 8 DRAM clocks apart
       against a tRRD_L of 16, and the same happens to two RDs in one bank
       group (tCCD_L) and to a refresh PRE one cycle after a RD (tRTP). Built
       in cycle t instead, the winner's one-hot passes a per-entry AND-OR
       inside the loop, and an entry enqueued in t misses the pick.
     - critical
     - Stage 2 keeps its hazard state per bank, bank group and rank. In the
       pick cycle a decode of the winner's fields, and of every rank-level
       command, sets it, and each candidate looks up its own registered bank
       fields.
     - sched_unit runs onebg_26 and onebg_27 (back-to-back ACTs at tRRD_L
       and RDs at tCCD_L in one bank group, and refresh closes one cycle
       after a RD, each run failing unless it reaches those cases),
       test_random_params and test_row_hammer (zero DIMM timing violations)
   * - PT-2
     - A walk read of line L returns and its write-back waits outside the
       queue, where L is no longer in the conflict table. A host write to L
       enqueued 20 cycles later marks nothing dirty and finds no blocker. The
       write-back enters at its batch, lands after the host write, and the
       line reverts to its old data, which later reads return as OKAY.
     - critical
     - A step keeps its table entry and dirty bit until its write-back takes
       a write entry or is dropped, and a host write enqueued in that same
       cycle is compared too.
     - test_pt2_walk_writeback, test_pt2_scrub_writeback (host writes swept
       from the maintenance read to past the batch), test_rb3_writeback_batch,
       sched_unit collide_24 (host writes to waiting write-backs), and the
       maintenance proof of ``make formal``, which covers the wait in the
       step table at a reduced size
   * - PT-3
     - The batch trigger counts write entries or sees no age. At the end of
       a walk fewer than 30 write-backs wait forever with the hosts idle or
       reading only, the watermark never passes them and the rebuild never
       ends. Counted on write entries instead, the table fills and the walk
       stalls after 64 lines.
     - critical
     - The trigger counts write-backs waiting in the table, and each carries
       an age stamp, so the age cap drains the last ones.
     - test_pt3_walk_tail seeds 1 and 2 (the steps in flight when SHARE
       drops to 0 are passed within the drain limit, hosts idle and hosts
       reading only), seeds 3 and 4 in ``make test-long`` (whole walk of
       2^21 lines per group, one rank of two bank groups of one bank with
       8,192 rows, to HEALTHY within a cycle limit, hosts idle and hosts
       reading only)
   * - PT-4
     - The maintenance data buffer still had 24 lines. A read reserves its
       line up front, so at most 24 steps are in flight, which gives 24 to
       32% of the bus against a 50% share.
     - major
     - A 64-line maintenance data buffer per group.
     - test_rebuild_share at SHARE 64
   * - PT-5
     - A read that reserves its write entry up front and a trigger at half
       the write entries contradict batches of 30, because they need 60 pick
       entries. With 32 entries the trigger fires at 16, a turnaround pair
       comes every 64 cycles, the bus is 81% busy and the hosts get 31%.
     - major
     - No write entry is reserved up front. The trigger counts write-backs
       waiting in the table (at least 30), and the maintenance write entries
       cover one batch plus the write-backs inside ``alert_window``.
     - test_rebuild_share, test_rebuild_share_mix (batch length, turnaround
       pairs per 1,000 cycles and data-bus use while walking)
   * - PT-6
     - A cap reset value of 112 subtracted the floor of one other port, but
       four ports share a group's 128 slots. A lone port can only reach 80,
       and honouring 112 above the floors starves the floors of two ports
       while port 0 holds ``rready`` low.
     - minor
     - ``HOST_CAP`` resets to 80, the group's slots less the floors of the
       other three ports.
     - test_rb4_rready_low (two ports hold ``rready`` low at the reset
       floors and caps), test_seq_throughput (reset floors and caps)

Review of the maintenance sizing and the layout partition
=========================================================

One reviewer, with the requirements and the plan, checked the sizing of the
maintenance steps over their whole lifetime (a step table and data buffer of
128 steps, a walk window of 256 lines and a write-back age that saturates)
and the partition of the block for layout.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - MS-1
     - With 128 steps and 256 lines the walk reaches its share, but batches
       stay near 30 write-backs, so at 0.2375 lines per cycle a turnaround
       pair comes every 126 cycles. A pair costs about 14 cycles, so
       turnarounds take 11% of the bus and it is only about 76% busy.
     - major
     - The write-back trigger is 50, and a batch whose write-backs wait for
       maintenance write entries keeps write mode while its own writes
       retire and free them.
     - test_rebuild_share and test_rebuild_share_mix at SHARE 64 (walk rate,
       data-bus use, batch length, turnaround pairs per 1,000 cycles and the
       walk's blocked-cause account)
   * - MS-2
     - Hosts idle or reading only. The age cap starts the walk's last batch
       and a write-CRC alert hits its last write-back after the group is
       back in read mode. The retry returns the write-back to pending, but
       write mode is entered only for host writes or write-backs waiting in
       the table, so it is never sent again and the rebuild stops.
     - critical
     - The age cap covers every pending write entry, host or maintenance,
       and a maintenance write returned by a retry counts toward the
       trigger. It is never dropped or checked for dirt again.
     - test_ms2_last_writeback seed 141 (hosts idle) and seed 142 (hosts
       reading only, a known issue because its stimulus does not yet reach
       read mode inside the alert window)
   * - MS-3
     - The plan said that a rebuild line reading UE is logged and not
       written, so its step would never end and the watermark would stop
       there. After a second channel kill the steps in flight would leak.
       The RTL already wrote such a line back poisoned, and the plan text
       was wrong.
     - critical (plan text)
     - A UE rebuild line is written back as a poisoned stripe and its step
       ends like any other.
     - test_ms3_second_kill (a second kill with steps in flight, the table
       drains and scrub runs after), test_ms3_walk_ue_line (two unmarked
       failed devices in one channel, UE until a host writes the line),
       test_rebuild_second_kill
   * - MS-4
     - One group's read half as a single layout run would hold sf_align,
       five decoders and sf_raim, 75,000 to 100,000 cells with no depth to
       reduce.
     - major
     - The block is laid out by named pieces, sf_host by port paths and
       group buffer halves, sf_ecc by one decoder and the encoders, sf_ras
       by channel state, log and scrub engines, and sf_raim whole or by
       channel.
     - ``make pnr`` of every named piece (the layout table in the README
       lists which ran)

Review of the host return queue
===============================

One reviewer, with the requirements, the plan and the specification of the
change, checked the port's return queue of three lines, in which each group
is offered the oldest line of its own with no older line of its ID, so lines
of different IDs pass each other on R.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - RQ-1
     - Port 0 streams ID 2 reads of group 0 lines and sends one ID 1 read of
       a group 1 line. The ID 1 line reaches the head, but in every cycle
       the port has room group 0 grants it a newer line, and the port then
       drops its group 1 request. The queue refills before the next credit,
       so the ID 1 line never leaves, and every later ID 1 read waits behind
       it. In a bench the line was still queued after 20,000 cycles.
     - critical
     - Once a line has left from behind the head, only the head is offered
       until it leaves, so the head is passed at most once.
     - host_unit ``host_return_bound`` (fails on the queue without the fix,
       the line is on R 30 cycles after its AR with it), the
       ``HeadPassedTwice`` assertion, test_random_closed_page
   * - RQ-2
     - The interface specification said a read holds its return slot until
       its line has gone out on R, but the slot is freed when the line is
       read out into the port's output stage. A verifier counting slots from
       the specification expects a port held at its cap with ``rready`` low
       to hold 80 reads, and sees up to three more per group.
     - minor
     - The specification now says the slot is held until the read-out into
       the output stage of up to three lines, outside the slot count.
     - None run. test_rb4_rready_low holds ``rready`` low but does not count
       reads against the cap plus three.

Review of maintenance priority against the age cap
==================================================

One reviewer read the landed pick of the scheduler against the plan's rule
that maintenance steps outrank only host requests younger than the age cap.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - MP-1
     - Patrol at INTERVAL 1 keeps a step pending in nearly every bank. Stage
       1 made a maintenance step the only candidate of its bank, also ahead
       of host reads past the age cap, so host reads waited until patrol was
       stopped. Giving every over-age host request its turn with every step
       cured that but cut the walk below its share under a read and write
       mix.
     - major
     - Priority by source. A walk step admitted by its token bucket
       outranks every host request in both pick stages. A patrol or demand
       scrub step outranks only host requests younger than the age cap, and
       a host request past the cap outranks it in both stages. The
       specification states the resulting bound on a host read's delay.
     - test_demand_before_patrol (both bounds of the specification, seed
       134), test_rebuild_share, test_rebuild_share_mix

Review of the two-level pick
============================

Stage 2 at full size missed 400 MHz by 605 ps on its own loop, so it was
split into two registered levels, and one reviewer with the requirements,
the architecture, the scheduler design and the interface specification
worked cases through the changed plan before the RTL. The cases were two
picks to one bank in consecutive cycles (RD then RD, RD then PRE, ACT then
ACT, PRE then ACT, RD with auto-precharge then ACT), a REFab, a REFsb or a
mode turn between them, a forced rank command with commands in flight or
held in level 1, the four-activate window and RRD with three ACTs in
flight, a stale level-1 winner, retries and the resume after them, and the
end of a write batch. The three sets of busy masks held in every one of
them, and the scheduler bench runs the cases at a mode turn and a refresh
close right behind a RD (turn_52, turn_53, onebg_26 and onebg_27). The
faults were in the new fresh row hit and in a rule that the one-level pick
already had.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - TP-1
     - One rank, open page, four ports stream reads over the open rows, so
       nearly every read is a fresh row hit and no queue read becomes a
       column candidate. The rank turns urgent. Stage 1 drops the rank's
       queue candidates, but fresh RDs keep going, and every cycle the
       PREab finds a RD of the last two cycles in the rank-level masks, so
       the refresh owed passes ``POSTPONE_MAX``. An urgent RFMsb and a
       self-refresh close are held the same way.
     - critical
     - A registered per-rank forced-close block is applied at level 2 to
       every ACT and column candidate of the rank, from the queues and from
       the enqueue stage alike.
     - sched_unit fresh_48 and fresh_49, test_pick_urgent_hits
   * - TP-2
     - A bank is open on row A. Read R0 to row B is accepted in t-1 and read
       R1 to row A in t. Level 2 takes R0's PRE in t+3, and if R1's check
       for other reads in its bank missed R0, which entered the queue in t,
       R1 goes as a fresh row hit in the same cycle and reads a bank that
       is precharging. A maintenance read in front does the same.
     - critical
     - The check counts every valid entry of the bank, so the read that
       was in the enqueue stage the cycle before is counted. After the
       choice, a fresh RD is also dropped when the same cycle's row slot
       sends an ACT or PRE to its bank, and an assertion checks that no
       column command goes to a bank that a row command of its cycle
       addresses.
     - sched_unit behind_50, test_pick_hit_behind_miss
   * - TP-3
     - Two ranks with RTR 2. A walk runs in rank 1 while four ports stream
       reads in rank 0. Every rank-0 RD makes every rank-1 column winner
       busy in the next cycle, the walk RD among them, so the pick falls
       back to a lower class and takes another rank-0 RD, every cycle. The
       walk and any rank-1 read past the age cap wait until rank 0 runs out
       of ready reads. The one-level pick had the same hole.
     - major
     - When a walk or over-age column winner is held back only by the
       rank-switch spacing of the last cycle, no lower-class column command
       goes in that cycle. Holding for every top-class winner cut
       closed-page throughput with two and four ranks from 0.968 and 0.960
       to 0.838 and 0.803, so the hold covers walk and over-age winners
       only. It works for RTR and RTW up to 4 cycles; above that, stage 1
       holds the candidate back until the stream pauses, which the
       scheduler design states.
     - sched_unit switch_51, test_pick_rank_switch
   * - TP-4
     - The plan gave level 1 about 190,000 cells per scheduler. By the
       plan's own cost per input bit it is about 260,000.
     - minor
     - The scheduler design gives the larger estimate until the pick is
       synthesized at full size.
     - ``make synth``

Found by model checking
=======================

The protocol models described in the retry model document were run against
the reviewed plan and found one more failing case.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - M-1
     - Read O of line L is accepted before write W to L, so O does not wait
       for W. W issues and reaches four channels, the fifth drops it with a
       CA-parity error, and the retry returns W. O then issues before W is
       sent again and reads a torn stripe. It fails the parity check and
       returns SLVERR, or with a channel erased (killed, or rebuilding above
       the watermark) rebuilds wrong data and returns it as OKAY.
     - critical
     - After a retry a group issues no read, host or maintenance, until every
       write returned by the retry has issued again.
     - test_alert_retry, models replay_msgs (CE-2) and issue_pipe
