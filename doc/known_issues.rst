============
Known issues
============

This is what is known not to be built, not to work as specified, or not to be
measured yet, with one line and its reason per entry. Behaviour is specified
in the Saalfeld-RAIM interface specification, whether or not it is built.

Not built
=========

Every behaviour in the specification has RTL behind it.

Not working as specified
========================

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - Data-bus use while the walk runs at SHARE 64 (design review rows RB-5, PT-5 and MS-1)
     - test_rebuild_share (seed 73, 64 random columns of one random row in
       every bank) meets SHARE 13 (0.0503 and 0.0514 lines per cycle against
       0.0508, data bus 88.7% and 88.9% busy) and SHARE 32 (0.1249 in both
       groups against 0.1250, bus 83.4% and 83.6%). At SHARE 64 the walk
       takes its share, 0.2494 and 0.2498 against 0.2500, but the bus is
       70.2% and 70.3% busy against 80%. test_rebuild_share_mix (hosts
       reading and writing half and half) walks 0.2513 and 0.2497 with the
       bus 73.0% and 72.4% busy. With random lines across rows
       (test_rebuild_share_random, a pool of 2,048 lines, seeds 1 to 4) the
       walk keeps its share (0.2491 to 0.2496 with host reads, 0.2451 to
       0.2570 with reads and writes half and half) and the bus is 68.8% to
       74.0% busy with host reads and 65.1% to 68.2% with the mix. The cycle
       account of group 0 at SHARE 64, taken before the pick was ranked by
       source, gives 44.6% read bursts, 25.0% write bursts, 11.0% turnaround
       and 19.3% waiting on timing with host reads only (batches of exactly
       50 write-backs, 5.0 turnaround pairs per 1,000 cycles, about 22
       cycles per pair), and 36.4%, 37.3%, 7.6% and 18.7% with the mix
       (batches of 47 bursts on average, 7.9 pairs per 1,000 cycles). Host
       traffic alone keeps the bus 84.6% to 87.7% busy in the same tests.
       The step table of 128 never refused a step, and the maintenance read
       entries were all taken in every window (see the Scheduler and refresh
       specification, Sizing). Five attempts made (write-back batching, the
       read-phase length under a full write stream, the step table of 64,
       the step table of 128 with a trigger of 50 and write entries recycled
       within a batch, and batches that over-age reads no longer cut short
       while write-backs are left).
   * - Full-rate mix beside a rebuild, in rows the walk is not passing
     - With each port reading one sequential stream and writing another in
       row 512 of their banks, at most 32 reads per port, the data buses
       move 1.837 lines per cycle without a rebuild and 1.476 beside a
       rebuild at SHARE 64 (each bus 73.8% busy, walk 0.2475 per group),
       against at least 1.70 (test_rb2_full_rate_rebuild_far seed 1). Reads
       also wait up to 1,277 cycles from AR to the first R beat there,
       against the test's bound of 1,028. In row 0 of every bank, the rows
       the walk itself is passing, the same mix moves 1.878
       (test_rb2_full_rate_rebuild), because host and walk share open rows.
       Where the lost cycles go has not been accounted yet, and no RTL
       attempt has been made on it.
   * - Scheduler bench, closed-page runs
     - closed_1rank, closed_2rank and closed_4rank give 95.7%, 96.8% and
       96.0% of the activate bound, against 96.1%, 97.5% and 96.5% before
       the step table (and the same before and after the stage-2 hazard
       state). The target of 85% is met. The bench's random stream changed
       with the step table, because maintenance entries are now mapped
       apart from step slots, and how much of the drop is the stream and
       how much the scheduler has not been separated.
   * - CI time on two cores
     - ``.ci/run`` on two cores, on the tree before the rank controller's
       parallel choice of its command, took 129.5 minutes and passed every
       check, which misses the target of 80 minutes and passes the hard
       limit of 120. On that tree a whole run took about 255 minutes of CPU
       time: 121 in the top-level suite, 65 in the planted faults, 43 in the
       unit benches and 19 in the formal stage, of which 16 go to the four
       decoder checks that run to their CPU limit. The longest top-level
       runs were
       test_pick_hit_behind_miss (637 s on a loaded machine), the four seeds
       of test_pick_urgent_hits and of test_urgent_bank_block (about 1,000 s
       and 1,200 s) and the two of test_pick_rank_switch (544 s). The test
       lists and limits are unchanged, and no attempt at a shorter run has
       been made yet. The six-core run took 47.7 minutes beside the two-core
       run. The last six-core run, of the current tree beside ``make synth``,
       took 31.4 minutes and 175 minutes of CPU time, against 30 minutes on
       eight idle cores, which were not measured.

Limits of the design
====================

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - Power-state commands
     - Each PDE, PDX, SRE or SRX stops both groups for about twice
       ``ALERT_WINDOW`` cycles, because it goes out alone between two quiet
       alert windows. A PDE after the closing PREab also waits a further
       ``SCHED_PD.IDLE``, because the PREab restarts the rank's idle count.

Not yet verified or measured
============================

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - Full rebuild walk at the top level
     - The whole walk of the smallest specified population, one rank of 16
       Gb devices with 2^28 lines per group, is not simulated: at the 3.1
       million lines an hour of test_rebuild_full it would take about 170
       hours. ``make test-long`` runs test_rebuild_full over one rank of 32
       banks with 512 rows each (2^21 lines per group, below the specified
       range) under saturated random traffic, then a full patrol pass, and
       it passed in 2 h 16 min with no parity mismatch and every line equal
       to the reference. test_rebuild_boundaries in ``make test`` covers the
       walk's carries across every row, bank, bank-group, rank and DIMM
       boundary and its end, at two rows per bank.
   * - Row-hammer thresholds
     - test_row_hammer seeds 11 to 24 (suite) and 31 and 32
       (``make test-long``) cover the ends and the middle of the threshold
       ranges, a second rank, all-bank refresh with random alerts, CA-parity
       errors on the ACTs of hammered banks and a rank in power-down or
       self-refresh beside the hammered one. Every seed passes. Seed 31
       holds HOT_ROW.THRESHOLD 65535 over one window of 8191 refreshes at
       the reset REFI (14.6 million cycles), and seed 32 runs two windows at
       REFI 128. Two windows at the reset REFI run only in the refresh bench
       (long_hot_sb and long_raa_ab), because at the top level their 25.6
       million cycles would take more than three hours of one core.
   * - Formal proofs
     - ``make formal`` proves without a bound (abc pdr) that a maintenance
       write-back never enters the write queue after a host write to its
       line was enqueued behind its read, also while the write-back waits in
       the step table for its batch, and that it is never dropped otherwise.
       The proof runs at 4 table entries with 2 maintenance read and 2 write
       entries and addresses cut to four lines. At 8 entries and at full size
       abc pdr had not finished after several minutes, so the full size is
       left to simulation (``tb_formal_maint`` and the scheduler bench's
       collide run). The channel decoder checks (one failed device in every
       codeword, two marked devices) and the address-key checks need a bound
       of 6, the first at which the proof checks a result, and at that bound
       they give no answer within the CPU limit of 240 s. ``ecc/single``,
       ``ecc/marks``, ``ecc/key_data`` and ``ecc/key_parity`` are therefore
       listed in ``dv/tests/known_issues.txt``, which excuses exactly that
       result and never a counterexample. The same properties are checked by
       the ECC unit bench's vectors and by ``tb_formal_ecc`` in Verilator,
       but not for every input. A bounded check covers one free input after reset, and that it
       stands for every input rests on the decoder pipeline having no
       feedback. k-induction, with and without invariants on the stage
       registers, did not finish in 20 to 30 minutes.
       The replay buffer is proved without a bound to neither drop nor
       duplicate a command, but only at a depth of 4 with ``alert_window`` 2
       and ``ca_window`` 1. Other windows and the full depth of 64 are left
       to simulation (``tb_formal_replay`` at depth 8, the module's
       assertions and the testbench's replay check).
   * - Coverage
     - The last ``.ci/run`` built every bench and the top-level suite with
       coverage on and measured 98.6% of lines and 97.9% of branches over
       the whole RTL, and 122 of 123 cover points. The one never hit is
       ``ColFreshHitDropped``, the drop of a fresh RD after the choice when
       a row command of its cycle goes to its bank. It is a second guard
       behind the count of every valid entry of the bank, and no run
       reaches it.
   * - Setup timing before placement
     - ``make synth`` misses 400 MHz at the slow corner inside the
       scheduler, by 342.1 ps before placement, with 2,554 failing
       endpoints in each of its two instances. The linked block with the
       schedulers as timing models meets it with +63.5 ps. The scheduler is
       flattened after mapping, so the failing path has no names in the
       report. It runs from a register through a carry chain and about 70
       further cells into a bank of registers, and the previous run, with
       the pick in one level, had +241.3 ps, so it is most likely in the
       new level 1 of the pick or in the next-cycle batch and mode inputs
       that feed it. The two-level pick is also 693,212 cells at full size
       against 251,830 for one level, because each of its 128 level-1 group
       searches spans every entry of its side, and the scheduler grew to
       2,015,153 cells. Both are to be fixed in the RTL.
   * - Setup timing with wires
     - Timing with placed cells and routed wires is known only for the
       units that have been laid out (see Place and route). Stage 2 of the
       pick in one level, placed at full size, missed by 832.9 ps, and the
       two-level pick has not been placed.
   * - Planted faults
     - The table holds 43 rows, numbered up to 57, all run in ``.ci/run``
       (the numbers of rows that left are not used again). Rows 45 to 57 bring
       back the faults of thirteen rows that had left the table when their
       lines were rewritten, each on the line that now does the same job.
       The fourteenth, row 35 (the aligner's full flag), has no such line,
       because the aligner no longer has a full flag. Rows 8 and 14 survive
       under their two waivers (a PPD check that never fires for a legal
       DDR5 timing set; write-data lanes loaded while their enable is low,
       which the PHY never samples). They are faults a test can't reach,
       not proved equivalent. Rows 23 and 36 are proved equivalent by eqy.
       Every other row was killed by its named run in the last ``.ci/run``.
       Row 46 (a write-back met in the enqueue stage marked as issued) is
       killed by collide_drain_24, which sends the read of a waiting
       write-back's line in write-mode cycles only. Rows 31 and 32 moved
       onto rewritten lines with their operators when the step table was
       added (see the planted-fault table's notes).
   * - Place and route
     - ``make pnr`` routed twenty-five pieces with no open net and no DRC
       violation, each with the current config and SDC, and each routed
       netlist leaves reset from X with every control output known in
       Icarus and passed test_smoke in the block. Twenty-three meet setup and
       hold at both corners. sf_sched_enq misses setup at the slow corner
       by 7.7 ps on one combinational path from ``wb_addr_i`` to
       ``wr_alloc_o`` (-26.9 ps in its first run, -7.7 ps with setup
       repaired to a 50 ps margin), between two port budgets of 800 ps.
       sf_sched_pick misses setup at the slow corner by up to 625.9 ps on
       102 endpoints, 87 of them outputs reached combinationally from the
       candidate addresses through the hazard check and the pick (1,476 ps
       of logic and wire against the 850 ps that two port budgets leave).
       Its second run was not made, because the same SDC cannot close
       626 ps. Stage 2 in one level at the product's 160 read and 96 write
       candidates, placed with its own port budgets and timed on placement
       parasitics, missed by 832.9 ps at the slow corner, and by 604.8 ps on
       its own loop from the busy masks back into them (59 cells, 154 ps of
       wire), so the pick now runs in two levels. Those figures, and the
       layout row of sf_sched_pick, are of the pick in one level. The
       two-level pick maps to 693,212 cells at full size against 251,830
       for one level, because each of its 128 level-1 group searches spans
       every entry of its side. It has not been placed, and its loop is
       timed only before placement, in ``make synth``. sf_host_wr_group,
       with its macros in one array, 5 um channels and the larger
       hold-buffer budget, routed clean in its fifth run with the config
       of its fourth, which had been stopped in detailed routing. sf_issue
       is not routed: with its replay tile at the centre, global routing
       ends with no overflow and +42.1 ps at the slow corner, but detailed
       routing was stopped by the out-of-memory killer in its first
       iteration in both further attempts, at 22.5 GB with six threads and
       at 21.9 GB with two, with no other layout running on a 24 GB
       machine.
       sf_sched_maint routed clean in its fourth run, two more than a
       piece's two attempts: two stopped in the
       floorplan (power grid, then macro placement), one in the hold repair
       at its buffer budget (-6.0 ps), and the fourth, with a larger
       hold-buffer budget, was stopped in detailed routing by the
       out-of-memory killer beside two other layouts and resumed from its
       global route. sf_raim is laid out as the first of its four codeword
       slices (sf_raim_slice), which routed clean in one run and met setup
       and hold at both corners, and its control outside the slices is in
       no piece and is timed in ``make synth`` only, which has not been run
       since the slices were added. Whole, on a die of 188 um, its detailed
       routing had passed 20 GB in both runs. sf_ecc_encoders and sf_align
       reached 21.4 GB and 15.7 GB in detailed routing, and sf_raim whole
       passed 20 GB before it was split, which limits how many layouts run
       together on a 24 GB machine. See Synthesis and timing, Layout
       results.
   * - Long runs
     - ``make test-long`` ended once with every run passed (README, test
       plan Long runs), and ``make beyond-design`` passed on the same RTL.
       Both were run before stage 2 of the pick was split into two levels
       and not since. Its first run found a REFsb lost from the same-bank
       rotation when a retry returned one in the cycle another was picked
       (long_hot_sb), which is fixed and has a short run of its own
       (retry_sb). The whole walks of test_pt3_walk_tail (2^21 lines per
       group) used 91.4% and 91.5% of the test's own walk limit, so the
       long seeds have little slack.
   * - Testbench under slang
     - slang reports an error on ``sf_walk_obs_if``, a hierarchical
       reference inside an interface that is used as a virtual interface.
       Verilator builds it, and ``make lint`` runs slang on the RTL only.

Failing tests
=============

The tests below fail and are listed in ``dv/tests/known_issues.txt``. A line
of that list names the test, its seed and the failure text that the run
prints (``top/test_row_hammer seed 6: <text>``), and it excuses only that
failure of that seed, so any other seed or failure of the test still fails the
suite. Each
figure was measured with ``make test`` (``dv/run_tests.sh``), DDR5-6400 and
16 Gb devices unless the test draws a parameter set.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Reason
   * - test_rebuild_share seed 73
     - SHARE 64 walks 0.2494 and 0.2498 against 0.2500, within 5%, but the
       data bus is 70% busy while the walk runs, against 80% (see above).
   * - test_rebuild_share_mix seed 1
     - SHARE 64 walks 0.2513 and 0.2497 against 0.2500 with the bus 72% to
       73% busy, against 80% (see above).
   * - test_rebuild_share_random seeds 1 to 4
     - With random lines across rows the bus is 68.8% to 74.0% busy with
       host reads and 65.1% to 68.2% with reads and writes half and half,
       against 80%, while the walk keeps its share (see above).
   * - test_rb2_full_rate_rebuild_far seed 1
     - 1.476 lines per cycle beside the rebuild against 1.70, and reads
       waiting up to 1,277 cycles against 1,028 (see above).
   * - test_row_hammer seed 6
     - With all-bank refresh, RAA IMT 389, MMT 612, DEC 17, HOT_ROW 21103,
       REF_WINDOW 447 and alerts on REF and RFM, the refresh owed by rank 0
       of group 1 passes the postponement limit (the refresh unit's
       ``OwedWithinLimit`` assertion). The rank reaches the limit legally
       under hammer traffic, and its urgent REFab then goes out 13 times in
       one REFI, once every 119 cycles, and a CA-parity alert returns every
       one of them. Alerts that return every attempt of an urgent refresh
       for a whole REFI are outside the alert rate that the interface
       specification allows (Refresh and row hammer), and the test's alert
       injection is not yet bounded to that rate.


Specification questions
=======================

These points came up while the tests were written. The tests take the
reading given here until the specification settles them.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Point
     - Reading taken
   * - Quiet window of a power-state command
     - "Nothing else is issued on any channel for alert_window cycles after
       it" could forbid a second power-state command (the other group's SRE,
       say) inside the window. The quiet-window check lets other power-state
       commands through and flags every other command and every alert.
   * - Recovery PREab and refresh times
     - The DIMM behaviour section makes a PRE to a closed bank legal, while
       the alert retry makes the recovery PREab wait for running REFsb and
       RFMsb times. The DIMM model checks the latter only in
       test_alert_recovery_timing.
