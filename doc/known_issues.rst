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
   * - Rebuild share (design review rows DR-9, RB-1 and RB-5)
     - test_rebuild_share (seed 73) meets SHARE 13 (0.0506 and 0.0516 lines
       per cycle against 0.0508) and SHARE 32 (0.1253 and 0.1246 against
       0.1250), but at SHARE 64 walks 0.1457 and 0.1460 against 0.2500.
       While the walk runs the data bus is 81 to 83% busy at SHARE 13, 64 to
       69% at SHARE 32 and 58 to 59% at SHARE 64, against at least 80%.
       test_rebuild_share_mix (hosts reading and writing half and half)
       walks 0.1572 and 0.1590 at SHARE 64 with the bus 63% busy. Write-backs
       now join the write batches, and an admitted step outranks young host
       requests in both pick stages, so the walk no longer turns the group
       to writes one write-back at a time. The rest of the gap is the step
       lifetime. A step holds its entry through its read, the wait for a
       write-back batch and the turnaround pair, and 24 steps in flight do
       not cover that at a 50% share. Two attempts made (write-back batching, then the read-phase
       length under a full write stream).
   * - Random closed-page lines, one rank
     - test_random_closed_page seed 1 reaches 84.8% of the activate bound
       against 85% (it reached 88.0% before write-back batching), and seeds
       2 and 3 (two and four ranks) pass. The seed draws reads only, so the
       loss is in the read side of the pick and not in the write batches.
       Not yet investigated.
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
     - test_rebuild_full walks the smallest population (2^22 lines per group)
       under saturated traffic and then runs one patrol pass over all of it.
       Its flow was checked with ``+FULL_ROW_BITS=4`` (4,096 lines per group),
       which passed with no mismatch: the walk made 0.063 lines per cycle per
       group, because one bank in each of two bank groups leaves the data bus
       16.5% busy, and the pass 0.125. At those rates the full run takes about
       100 million cycles, or about 30 hours at the 930 cycles per second that
       the check ran at on a loaded machine, far above the three hours aimed
       at. It runs in ``make test-long`` and has not ended yet.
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
       line was enqueued behind its read, and that it is never dropped
       otherwise. It covers all 24 step slots, with addresses cut to four
       lines. The channel decoder is checked bounded at depth 5 for one failed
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
       suite with coverage on and measured 98.9% of lines and 97.7% of
       branches over the whole RTL, and 107 of 111 cover points. The four
       cover points never hit are listed in ``dv/tests/known_issues.txt``
       with their reasons.
   * - Setup timing at 400 MHz
     - ``make synth`` times the linked block before placement, with the
       schedulers entering it as timing models (see Synthesis and timing).
       On the committed tree before this change it missed 400 MHz by
       1.77 ns, inside the scheduler. The one-hot selection of the winning
       entry's fields was a chain through all 152 entries, and the CSR's
       timing set reached the bank timers by 1.65 ns too late. With the
       selection built as reductions and the timing set registered inside the
       scheduler (the scheduler synthesized again, every other unit taken from
       the run before) the block misses by 285 ps, on the scheduler's path
       from its row command register through the bank state back into the
       next row pick (159 failing endpoints in each scheduler). The
       power-state gate in the sf_top glue missed by 67 ps in that run. It
       now counts from registered issue flags, which gives it about +373 ps
       when timed alone, but the block has not been timed again with it.
       sf_host meets timing alone with +766 ps and every other unit with at
       least +713 ps. Three rounds of fixes were made. The scheduler has
       changed since that run (write-back batching, rank busy, the read-phase
       length and the column exemption of a fresh row), and ``make synth``
       has not been run on it.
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
       Every other row is killed by its named run.
   * - Place and route
     - ``make pnr`` has laid out sf_rebuild (``PNR_UNIT=sf_rebuild``): 7,260
       cells, routed with no open net and no DRC violation, setup slack
       +337.5 ps at the slow and +596.8 ps at the fast corner, hold slack
       +16.2 and +18.3 ps, and its routed netlist leaves reset with every
       output known in Icarus. sf_csr was stopped in detailed routing, and
       sf_refresh and the units above 40,000 cells have not been laid out.
       Their queue depths are package constants, so no reduced-size variant
       of them can be built yet. A top-level test on the synthesized netlist
       of about 4.1 million cells is not run.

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
   * - test_seq_throughput
     - Sequential mix at 81.6% against 85% (see above).
   * - test_rebuild_share
     - SHARE 64 walks 0.146 against 0.250, and the data bus is 58 to 69%
       busy while the walk runs at SHARE 32 and 64 (see above).
   * - test_rebuild_share_mix
     - SHARE 64 walks 0.157 against 0.250 with the bus 63% busy (see above).
   * - test_rb2_full_rate_rebuild
     - 1.314 lines per cycle against 1.70 beside the rebuild (see above).
   * - test_random_closed_page seed 1
     - 84.8% of the activate bound against 85% (see above).
   * - test_kill_channel seed 14
     - Degraded mean read latency 2.1 cycles above healthy against at most 2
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
