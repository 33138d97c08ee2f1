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
   * - Rebuild share at SHARE 64 (design review rows DR-9, RB-1, RB-5, PT-4 and PT-5)
     - test_rebuild_share (seed 73) meets SHARE 13 (0.0513 and 0.0509 lines
       per cycle against 0.0508, data bus 90.6% and 89.8% busy) and SHARE 32
       (0.1244 and 0.1266 against 0.1250, bus 80.5% and 81.2%), but at
       SHARE 64 walks 0.1431 and 0.1417 against 0.2500 with the bus 79.1%
       and 78.5% busy. test_rebuild_share_mix (hosts reading and writing half
       and half) walks 0.1833 and 0.1856 at SHARE 64 with the bus 73.1% and
       73.5% busy. Write-backs now wait for their batch in a step table of 64
       per group, and at SHARE 64 a step lives 254 to 333 cycles
       (``+sched_stats``), so the table is full (60 to 64 steps in flight).
       Whether the walk's own window of 64 lines limits it as well has not
       been measured. The cycle account of group 0 while the walk runs at
       SHARE 64 gives 64.7% read bursts, 14.4% write bursts, 8.1%
       turnaround, 12.8% waiting on timing and no cycle of refresh or
       missing requests, with write batches of 25.5 bursts on average and
       5.65 turnaround pairs per 1,000 cycles. Three attempts made (write-back batching, the
       read-phase length under a full write stream, the step table).
   * - Scheduler bench, closed-page runs
     - closed_1rank, closed_2rank and closed_4rank give 95.7%, 96.8% and
       96.0% of the activate bound, against 96.1%, 97.5% and 96.5% before
       the step table (and the same before and after the stage-2 hazard
       state). The target of 85% is met. The bench's random stream changed
       with the step table, because maintenance entries are now mapped
       apart from step slots, and how much of the drop is the stream and
       how much the scheduler has not been separated.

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
   * - Beyond-design faults
     - The remaining misses of the beyond-design trials are dead-channel
       bursts of another line whose 8-bit address key equals the read line's
       (one chance in 255), which decode clean. A key with its own address
       byte per codeword would remove most of them but changes the address
       key of the specification.

Not yet verified or measured
============================

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - Full rebuild walk at the top level
     - test_rebuild_smallest runs in ``make test``. It rebuilds the smallest
       population the registers take (every POP field at zero, 128 lines per
       group, below the specified ranges and smaller than any supported
       device) under saturated random traffic, runs one full patrol pass and
       checks every line on every DIMM, in about 10 seconds. Its walk
       crosses no row or bank boundary. test_rebuild_full walks the smallest
       specified population (2^22 lines per group) in the same way. At the
       0.063 lines per cycle per group its ``+FULL_ROW_BITS=4`` form made,
       the full run takes about 100 million cycles, or about 30 hours. It
       runs in ``make test-long`` and has not ended yet.
   * - Row-hammer thresholds
     - test_row_hammer seeds 11 to 24 (suite) and 31 and 32
       (``make test-long``) cover the ends and the middle of the threshold
       ranges, a second rank, all-bank refresh with random alerts, CA-parity
       errors on the ACTs of hammered banks and a rank in power-down or
       self-refresh beside the hammered one. Every suite seed passes. Seed 11
       (IMT and MMT 1) used to hang, because an urgent RFM closed the row its
       own ACT had opened before the column command, and it passes since a
       freshly opened row keeps its first column command. Seeds 31 and 32
       have not ended a ``make test-long`` run yet.
   * - Formal proofs
     - ``make formal`` proves without a bound (abc pdr) that a maintenance
       write-back never enters the write queue after a host write to its
       line was enqueued behind its read, also while the write-back waits in
       the step table for its batch, and that it is never dropped otherwise.
       The proof runs at 4 table entries with 2 maintenance read and 2 write
       entries and addresses cut to four lines. At 8 entries and at full size
       abc pdr had not finished after several minutes, so the full size is
       left to simulation (``tb_formal_maint`` and the scheduler bench's
       collide run). The channel decoder is checked bounded at depth 5 for one failed
       device in every codeword and for two marked devices. That check covers
       one free input after reset, and that it stands for every input rests on
       the decoder pipeline having no feedback. k-induction, with and without
       invariants on the stage registers, did not finish in 20 to 30 minutes.
       The replay buffer is proved without a bound to neither drop nor
       duplicate a command, but only at a depth of 4 with ``alert_window`` 2
       and ``ca_window`` 1. Other windows and the full depth of 64 are left
       to simulation (``tb_formal_replay`` at depth 8, the module's
       assertions and the testbench's replay check).
   * - Coverage
     - The ``.ci/run`` on eight cores built every bench and the top-level
       suite with coverage on and measured 99.0% of lines and 98.0% of
       branches over the whole RTL, and 112 of 112 cover points.
   * - Setup timing with wires
     - ``make synth`` meets 400 MHz at the slow corner with +121.9 ps before
       placement, where wires have no length and the schedulers enter the
       linked block as timing models (see Synthesis and timing). Timing with
       placed cells and routed wires is known only for the units that have
       been laid out.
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
       Every other row is killed by its named run in the ``.ci/run`` of the
       current tree. Rows 31 and 32 moved onto rewritten lines with their
       operators when the step table was added (see the planted-fault
       table's notes).
   * - Place and route
     - ``make pnr`` has routed sf_csr, sf_rebuild and sf_refresh at full size
       and one channel's decoder of sf_ecc with no open net and no DRC
       violation, meeting setup and hold at both corners, and each routed
       netlist leaves reset from X with every control output known in
       Icarus (see Synthesis and timing). sf_refresh met setup on its
       second run, after its settings were registered on entry. sf_issue and
       sf_align have reduced sizes (``ReplayEntries`` 16, ``RecordDepth``
       16) but have not been laid out for want of machine time. sf_raim
       (58,938 cells), sf_ras (104,512 cells at 8 log entries, most of it
       per-device state) and sf_host (314,451 cells at the reduced depths,
       most of it line-wide port registers) stay above 40,000 cells at any
       depth and have not been laid out. The scheduler's depths are package
       constants, so no reduced scheduler and no reduced sf_top can be
       built, and no synthesized sf_top has run a top-level test at gate
       level.

Failing tests
=============

The tests below fail and are listed in ``dv/tests/known_issues.txt``. Each
figure was measured with ``make test`` (``dv/run_tests.sh``), DDR5-6400 and
16 Gb devices unless the test draws a parameter set.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Reason
   * - test_rebuild_share
     - SHARE 64 walks 0.143 and 0.142 against 0.250, with the data bus 79%
       busy while the walk runs (see above).
   * - test_rebuild_share_mix
     - SHARE 64 walks 0.183 and 0.186 against 0.250 with the bus 73% busy
       (see above).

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
