============
Known issues
============

This is what is known not to be built, not to work as specified, or not to be
measured yet, with one line and its reason per entry. Behaviour is specified
in the Saalfeld-RAIM interface specification, whether or not it is built.

Not built
=========

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - Init-list player rewind after a retry
     - The player restarts its current entry instead of the first unretired
       entry of the retry window, so an entry sent earlier in the window is
       not sent again.
   * - Power-state commands and alerts (design review row DR-7)
     - Neither the quiet alert window around power-down and self-refresh
       entry nor the resend to the alerting channels alone is built.

Not working as specified
========================

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - Unloaded read latency
     - test_read_latency measures 39 cycles from AR to the first R beat,
       healthy and with a killed channel alike, against the architecture
       budget of about 28 (``rd_lat`` 10, reset ``CA_WINDOW`` 12). About 16
       of the 39 cycles lie between AR and the RD, most of them the ACT and
       tRCD of a closed bank. From RD to the first R beat it measures 24
       cycles where the latency table of the specification adds up to 23.
       The issue unit bench (phase align_retire_limited) finds the stripe
       leaving alignment in the specified cycle, so the extra cycle lies
       between the aligner and the R channel.
   * - Beyond-design trials (use case 1)
     - Through the ports, 100,000 trials of test_beyond_design (seed 91,
       ``+TRIALS=100000``) flagged 99.831% as uncorrectable against the 99.9%
       target, with 169 OKAY reads of wrong data. 128 of them are one batch:
       two devices of one channel with fixed error patterns (one lane
       flipped, and the pattern 0x50) while another channel returned garbage.
       A fixed pattern gives every codeword of the burst the same syndrome,
       so when the pair miscorrects to a single device it does so in all
       eight codewords, the channel is not suspect, and the dead channel is
       rebuilt from it. The other 41 had the dead channel returning another
       line's data whose address key equals the read line's (one chance in
       255), so it decoded clean. ``make test`` runs 20,000 trials (seed 1),
       which flagged 99.985%.

   * - Scrub write-back of a UE line
     - The Scrub section says a scrub does not write back a UE line, but the
       maintenance path writes every UE step back as poison, scrub and
       rebuild steps alike. The line stays UE either way, and the scheduler
       bench expects the poison write, so the two disagree only on the extra
       write.
   * - Beyond-design faults with fixed patterns
     - Fixed error patterns of two devices give every codeword the same
       syndrome (see the beyond-design row above). Mapping the bits of each
       symbol differently per codeword would make a fixed pin pattern a
       different symbol error in each codeword, but that changes the data
       layout of the specification and has not been tried.

Not yet verified or measured
============================

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - Refresh postponement at its limit
     - test_refresh_postpone_limit checks that no DIMM count passes
       ``POSTPONE_MAX + 1`` at REFI 390 with saturated row-hit reads, but the
       largest count we saw was 1 for ``POSTPONE_MAX`` of 1, 4, 8 and 15. The
       scheduler refreshes before it has to, so this traffic from the ports
       never drives a rank to its limit.
   * - Rebuild at the top level
     - The rebuild sequence, walk, watermark and share run in rebuild_unit
       against models of the schedulers and channel states. A full walk
       through the ports covers at least ``2^22`` lines per group (``ROW_BITS``
       is at least 14), which is about 17 million cycles per group at the
       largest share, so top-level runs cover the join and a partial walk.
   * - Rebuild end racing a kill of c
     - The walk sets c HEALTHY one cycle after it sees both walks complete. A
       stuck-alert kill of c in that same cycle is overwritten, because sf_ras
       gives the rebuild unit the last word on c.
   * - Patrol and demand scrub at the top level
     - The scrub engines are built as the RAS section of the specification
       describes, but the top-level scrub tests have not yet been run against
       them.
   * - ``CTRL.ENABLE`` clear with requests waiting at the ports
     - test_enable_clear passed with transfers in flight and W beats sent
       after the clear. The check that requests queued during the clear are
       not accepted was added afterwards and has not been run yet. The
       specification does not say in which cycle after the APB write the
       ports stop accepting, so the test checks from the second cycle after
       the write completes.
   * - Other tests of the test plan
     - Tests that the test plan names but the test lists do not hold are not
       yet written.
   * - Formal proofs
     - ``make formal`` holds one harness, the channel decoder fed by the
       encoder, with one failed device in every codeword or two marked
       devices. It runs as a bounded check of depth 5, which carries the
       first input after reset through the three decoder stages, not as an
       unbounded proof, because the induction step had not finished after
       20 minutes. The proof that no
       rebuild write overwrites a newer host write is not written, and the
       formal target is not part of CI.
   * - Coverage
     - The 90% line and branch target is not yet measured, and the Makefile
       has no coverage target.
   * - Setup timing at 400 MHz
     - ``make synth`` now maps every unit (about 5.0 million cells and
       0.60 mm2 of logic plus 0.07 mm2 of macros before buffering), but the
       linked block passed 9.5 GB in OpenROAD while still reading the
       netlists, so the block has not been timed and no slack figure exists
       for the current RTL. The two schedulers are 3.5 million of those
       cells, which is a design problem of the 128-entry queue and its
       compare matrices, not only of the flow. The last slack figures are
       from the earlier unit-alone runs (sf_align -418 ps, sf_raim -1195 ps,
       sf_issue -300 ps). Since then sf_raim was split over three stages and
       sf_ras lost its long log and bucket chains, neither re-timed, and
       sf_align and sf_issue were not pipelined. A next step is to time the
       scheduler alone and link a timing model of it into the block.
   * - ``DEV_CE`` read timing
     - A window read now selects the ten counts of one group, rank and
       channel into a register in the request cycle and the device in the
       next, but the new path has not been timed in the ASAP7 flow.
   * - CI run time
     - Top-level runs are now parallel and the planted-fault benches build
       without optimization. The run time of ``.ci/run`` on two cores was not
       measured. The top-level testbench build alone takes about 16 minutes
       of wall time on eight cores.
   * - Planted faults
     - The table holds 22 rows. Eight rows left it because their lines were
       rewritten, and the draw of their replacements has not been made. The
       rebuild unit's rows 23 and 28 are not run, because its own tests do
       not pass yet, and row 23 was caught only by the register bench's
       failing player rewind case.
   * - Place and route
     - ``make pnr`` has not been run. Its script runs the stock flow unit by
       unit.

Failing tests
=============

The tests below fail and are listed in ``dv/tests/known_issues.txt``. Each
figure was measured with ``make test`` (``dv/run_tests.sh``), DDR5-6400 and
16 Gb devices.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Reason
   * - test_seq_throughput
     - Sequential writes reach 100.0% and reads 98.7% data-bus utilization,
       but the mix of two ports reading and two writing reaches 79.8% in each
       group against the 85% target. Every port then has to run at its own
       peak at once, and read-write turnarounds take the rest. With every port
       reading and writing (test_full_rate) the buses reach 98.4%. One
       attempt so far.
   * - test_random_closed_page
     - Random closed-page reads reach 85.5% of the bound of one line per
       group per cycle with one rank and 86.1% with two, but 84.3% with four
       ranks (0.859 and 0.828 lines per cycle in groups 0 and 1), against 85%.
       Group 1 is lower in every run. The scheduler alone reaches 96% and
       more (sched_unit). One attempt so far.
   * - Rebuild tests (test_rebuild_saturated, test_rebuild_share,
       test_rebuild_host_wins, test_rebuild_alert_write,
       test_rebuild_second_kill, test_rebuild_refresh_limit,
       test_rebuild_stale_ue, test_rebuild_page_policy,
       test_rebuild_reset_mid)
     - The walk now runs after the join (4,444 lines passed in the saturated
       run, and a patrol pass afterwards found no parity mismatch), but
       the runs then stop on the walk assertion WalkWithoutRebuilding (the
       second-kill run on WalkHeld of the maintenance merge, the page-policy
       run in a simulator crash). Seeds 71, 74 and 83 first count two or
       three lines behind the watermark whose data differ from the
       reference. Not yet diagnosed, so rebuild is not fit for use.
   * - test_patrol_device
     - At the end of the test ``STATUS.GROUP_IDLE`` of group 1 stays clear
       for 20,000 register reads. The test passed on an earlier build of the
       scrub RTL, before the rebuild and scheduler changes that followed.
       Not yet diagnosed.
   * - regs_unit player_rewind
     - The register bench loads a two-entry list and expects its first entry
       on the player port within about 120 cycles. It sees no entry then, no
       resend after the rewind pulse and no ``STATUS.INIT_DONE`` within 200
       polls. The bench checks the earlier rewind rule (resend the current
       entry), which the specification replaces with a rewind to the first
       unretired entry, but the missing first entry is not explained by
       that. Not yet diagnosed.
   * - test_read_latency
     - RD to the first R beat takes 24 cycles where the latency table adds up
       to 23 (see unloaded read latency above).
   * - test_rw1_older_read
     - In 32 attempts the older read never issued within ``ALERT_WINDOW``
       after the failing write of its line, so the case was not reached. No
       SLVERR and no wrong data were seen.
   * - test_dr7_power_alerts
     - CA-parity errors on PDE, PDX, SRE and SRX give 2464 DIMM violations:
       PREab inside tXS after SRX, ACT and PREab to ranks in self-refresh or
       power-down, and PDX or SRX to ranks not in that state. The power-state
       rules are not built.
   * - test_player_rewind, test_alert_random
     - The init-list player rewind is not built (see above). MRWs dropped on
       the alerting channel are not sent again, and test_alert_random reads
       zero from the MRR registers after an alert during the boot list. Its
       random phase also sees PDX to a rank not in power-down, and seed 69
       counts one final RD more than host reads on three lines, on all five
       channels. The latter may come from reads retiring one per cycle across both
       groups rather than per group, which the specification leaves open.

Specification questions
=======================

These points came up while the tests were written. The tests take the
reading given here until the specification settles them.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Point
     - Reading taken
   * - Patrol over never-written lines
     - Such a line is UE with every channel suspect, so each visit charges
       the channel buckets and counts in ``PATROL_MISMATCH``. With
       ``RAS_CTRL.AUTO_KILL`` set, patrol of unwritten memory can kill a
       channel. The tests write the lines they scrub.
   * - Log type of an unblamed line
     - An unblamed line is also UE. The reference model logs it as
       ``ERR_MISMATCH``.
   * - Read retirement order
     - Reads retire in issue order at most one per cycle. The replay check
       takes this per group. test_alert_random seed 69 counts one final RD
       more than host reads on three lines, which fits a limit across both
       groups or a resent retired read.
   * - Recovery PREab and refresh times
     - The DIMM behaviour section makes a PRE to a closed bank legal, while
       the alert retry makes the recovery PREab wait for running REFsb and
       RFMsb times. The DIMM model checks the latter only in
       test_alert_recovery_timing.
   * - Refresh window and thresholds
     - ``REF_WINDOW.REFS`` counts refreshes in the specification and REF
       commands in the register table, which differ in same-bank mode. No
       legal ranges are given for ``RAA.IMT``, ``RAA.MMT``,
       ``HOT_ROW.THRESHOLD``, ``REF_WINDOW`` or ``POSTPONE_MAX``. The tests
       draw ``IMT`` from 4 and ``MMT`` at least ``IMT``.
   * - Clearing ``CTRL.ENABLE``
     - The cycle from which the ports stop accepting is not given. The tests
       check from the second cycle after the APB write completes.
