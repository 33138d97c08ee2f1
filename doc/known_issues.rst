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
   * - Rebuild share (design review row DR-9)
     - test_rebuild_share (seed 73) walks far below ``SHARE / 256`` lines per
       cycle: at SHARE 13 group 0 reaches 0.0503 and group 1 0.0292 against
       0.0508, and at SHARE 32 0.0613 and 0.0208 against 0.1250. Host traffic
       fills only about 60% of the data bus in that test, so the walk is not
       held back by the token bucket. A likely cause is that a walk write-back
       waits in the write queue for a drain batch or the age cap, so a step
       holds its maintenance entries for hundreds of cycles rather than the
       75 the 24 entries were sized for. This has not been measured. Under
       the closed page policy group 0 walked 1,801 lines in about 90,000
       cycles at SHARE 48, which test_rebuild_page_policy prints but does not
       judge. The rebuild bench, with models of the schedulers, meets every
       share within 0.1%.
   * - Sequential mix throughput
     - test_seq_throughput: sequential writes reach 100.0% and reads 98.7% of
       the data bus, but two ports reading and two writing reach 78.3% per
       group against 85%. The best figure, 79.8%, was measured before the
       scheduler's mode rule for a side down to fewer than ``min_batch``
       requests, which did not help. Each group serves one reading port,
       whose 32 return slots each hold a line until it has gone out on R, so
       the group reads about 0.3 lines per cycle and turnarounds take the
       rest. With every port reading and writing (test_full_rate) the buses
       reach 98.4%. Two attempts made.
   * - Unloaded read latency
     - test_read_latency measures 32 cycles from AR to the first R beat,
       healthy and with a killed channel alike, against the architecture's
       budget of about 28 (``rd_lat`` 10, reset ``CA_WINDOW`` 12). An
       unloaded read under the adaptive page policy finds its bank closed,
       so 9 cycles lie between the request and the RD (ACT and tRCD), and
       ``CA_WINDOW`` rather than ``rd_lat`` sets the 13 cycles from the RD to
       the stripe leaving alignment. A row hit takes 28 (measured with a
       private variant of the test, not in the suite). Every row of the
       latency table in the specification matches what the test measures.
   * - Init-list player after a retry during a rebuild
     - The player resumes from the oldest command of each group that had not
       retired. If a player MRR waits behind scheduler reads while a later
       MRW of the list retires, that MRW is sent again. This needs the player
       to run while host traffic flows, which happens only for a rebuild
       list. An exact rewind needs a retired flag per list command.
   * - Clearing ``CTRL.ENABLE``
     - sf_refresh resets the owed refresh counts and REFI timers while
       ENABLE is clear, although the specification says that clearing
       ENABLE only lowers ``arready`` and ``awready``.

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
     - A full walk through the ports covers at least ``2^22`` lines per group
       (``ROW_BITS`` is at least 14), which is about 17 million cycles per
       group at the largest share, so top-level runs cover the join and a
       partial walk (2,048 lines per group in test_rebuild_saturated). The
       rebuild bench runs full walks of small populations.
   * - Beyond-design trials at full count
     - 100,000 trials (seed 91, ``+TRIALS=100000``) flagged 99.946% as
       uncorrectable, measured on the tree just before the last round of
       scheduler, issue and host changes. ``make beyond-design`` has not been
       run on the committed tree, where the 20,000 trials of ``make test``
       flag 99.970%.
   * - Other tests of the test plan
     - Tests that the test plan names but the test lists do not hold are not
       yet written.
   * - Formal proofs
     - ``make formal`` holds one harness, the channel decoder fed by the
       encoder, with one failed device in every codeword or two marked
       devices. It runs as a bounded check of depth 5, which carries the
       first input after reset through the three decoder stages, not as an
       unbounded proof, because the induction step had not finished after
       20 minutes. The proof that no rebuild write overwrites a newer host
       write is not written, and the formal target is not part of CI.
   * - Coverage
     - ``make coverage`` has been run over the unit benches except the
       scheduler bench: 97.9% of lines, 95.0% of branches and 72 of 87 cover
       points. The scheduler bench and the top-level suite have not been run
       with coverage, so the figure for the whole RTL is not known, and the
       target is not part of CI because it needs a build of its own of every
       bench.
   * - Setup timing at 400 MHz
     - ``make synth`` times the linked block before placement, with the
       schedulers entering it as timing models (see Synthesis and timing).
       It misses 400 MHz by 42.3 ns with 7,326 failing endpoints. The
       scheduler queue's stage-1 vectors came from a chain of about 1,600
       cells through all queue entries. That chain has since been rewritten
       as reductions over the rows and columns of the older-same-bank matrix,
       but the scheduler has not been synthesized again (about an hour and a
       half). Its stage-2 paths (``col_q``, ``row_q``, ``col_cmd_o``,
       ``rd_col_start_q``, ``quiesce_ack_o``) missed by 1.3 to 1.7 ns and
       ``timing_cfg_i`` into stage 2 by 1.6 ns in the same run. The host read
       return path from ``axi_rready_i`` into ``slot_free`` misses by
       1.38 ns, and the host's ID lookup in the read table by 1.83 ns alone.
       The power-state gate in the sf_top glue misses by 67 ps on an
       unbuffered net with 60 loads. Every other unit meets timing, alone and
       in the block. Two rounds of fixes were made, and the second round's
       scheduler rewrite has not been timed.
   * - CI run time on two cores
     - ``.ci/run`` from a fresh clone took 26.4 minutes on eight cores (lint
       3, elab 3, unit benches 11 and top-level suite 20 minutes side by
       side, then the planted faults 16 minutes after the unit benches).
       Lint, elab, the unit benches and the top-level suite used 72 minutes
       of CPU time together. A two-core run (``JOBS=2``) was started beside
       an earlier six-core run. It finished lint in 16, elab in 15 and the
       unit benches in 35 minutes of wall time and was stopped in the
       top-level suite, so the two-core time is not measured. From the CPU
       times we expect roughly 70 to 90 minutes, which is inside two hours
       but not well inside.
   * - Planted faults
     - The table holds 26 rows. Rows 31 to 38 replaced eight rows whose lines
       were rewritten. Rows 1 and 3 (host) and 35 and 37 (aligner) left when
       the read path was rewritten, and their four replacements have not
       been drawn. In the last CI run 19 rows were killed, rows 8 and 14
       survived under their waivers, and rows 32 and 33 (scheduler) survived
       without a waiver. Both are listed in ``known_survivors.txt`` with
       their reasons and wait for a scheduler bench case or an equivalence
       proof. The rebuild unit's rows 23, 28 and 36 are not run in CI, and
       row 36 survives the register bench.
   * - Place and route
     - ``make pnr`` has not been run. Its script runs the stock flow unit by
       unit.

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
     - Sequential mix at 78.3% against 85% (see above).
   * - test_rebuild_share
     - Walk progress far below the programmed share (see above).
   * - test_row_hammer (seed 7)
     - Seed 7 runs same-bank refresh with ``HOT_ROW.THRESHOLD`` 9 below
       ``RAA.IMT`` and CA-parity errors on 40 REF and RFM commands. Rows of a
       bank take up to 13 ACTs against 9 on the channels that dropped an
       RFMsb of that bank (channels 1 to 3 of group 0 in the first case),
       while the channels that received it stay within the threshold. Seeds
       8 to 10, with all-bank refresh or without alerts, pass since the
       refresh window counts each rank's own retired refreshes. The seed
       failed before that change too. Not yet diagnosed.

Specification questions
=======================

These points came up while the tests were written. The tests take the
reading given here until the specification settles them.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Point
     - Reading taken
   * - Alert of a killed channel during a rebuild
     - A channel killed by its retry limit has its alert masked. The
       specification does not say whether a firmware kill masks it, nor
       whether a rebuild start or the join unmasks it. The rebuild tests
       aim write-CRC errors at the rebuilt channel after its join and expect
       them to be retried like any other.
   * - End of a stopped rebuild
     - Firmware cannot see when the walk steps of a stopped rebuild have
       completed. The tests wait before a new start. A reading such as
       "``STATUS.REBUILD_BUSY`` stays set until every walk step of the
       stopped rebuild has completed" would settle it.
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
   * - Thresholds
     - No legal ranges are given for ``RAA.IMT``, ``RAA.MMT``,
       ``HOT_ROW.THRESHOLD``, ``REF_WINDOW`` or ``POSTPONE_MAX``. The tests
       draw ``IMT`` from 4 and ``MMT`` at least ``IMT``.
   * - Clearing ``CTRL.ENABLE``
     - The cycle from which the ports stop accepting is not given. The tests
       check from the second cycle after the APB write completes.
