=================================
Top-level verification
=================================

The top-level testbench drives ``sf_top`` through its ports only. Four AXI
masters, an APB master with a firmware sequence and five PHY models (each
with two DIMM models) surround the block, and a transaction-level reference
model predicts every response. It is written from the interface
specification, never from the RTL, so where the two disagree the
specification decides which one is fixed.

Testbench
=========

``tb_top`` holds the clock (400 MHz, a 2500 ps period), the reset, ``sf_top``
with ``IdWidth = 8``, one ``sf_axi_if`` per port, one ``sf_apb_if`` and one
``sf_phy_if`` per channel. Everything else is a plain class in ``sf_tb_pkg``.
Masters sample on the rising edge and drive on the falling edge, so the cycle
a handshake happens in is never in doubt.

============== ================================================================
Class          Job
============== ================================================================
sf_axi_agent   one AXI4 master per port with random valid gaps and ready
               backpressure, and the slave-side protocol checks
sf_apb_driver  APB4 master, one access at a time
sf_firmware    boot sequence and RAS controls over APB
sf_ref_code    stripe layout, RS(10,8) encoder and decoder, address key
sf_ref_map     address map from line address to group and DRAM coordinates
sf_ref_ras     decode rules: faults, marks and channel states to the outcome
sf_scoreboard  every response against a sparse reference memory of lines
sf_tb_env      models, agents, monitors and the end-of-test checks
============== ================================================================

The AXI agent checks on every port that ``bvalid`` and ``rvalid`` with their
payload stay stable until ready, that R keeps acceptance order per ID, that B
keeps AW order, that B never comes before the last W beat, that ``rlast``
marks beat ``arlen + 1`` and that the port never holds more than 128 reads or
64 writes outstanding. ``tb_top`` checks that every ready stays low in reset
and that the PHY sees only NOP slots and no write data while ``rst_ni`` is
low. The environment checks every cycle that no ready rises before firmware
sets ``CTRL.ENABLE``, and compares the bank state of all channels in service
through the DIMM models.

Firmware
--------

Every test boots the block the way the specification asks after a reset. The
first APB access (a read of ``ID``) lands in the first cycle after reset
ends. Firmware then programs ``POP`` and the address map, writes the SHADOW
timing set, commits it and reads the TIMING registers back. Refresh,
row-hammer, scheduler, host quota, PHY latency and RAS settings follow. The
init list starts with a NOP entry that waits ``max(RFC1, XS, WR)`` cycles,
then sends per rank a PREAB, MRWs to MR0, MR8 and MR13 and one MRR, each
spaced by the programmed timing. After ``STATUS.INIT_DONE`` the MRR result of
every group and channel is checked and ``CTRL.ENABLE`` is set.

The address map puts the group on line address bit 0, then the bank group,
the column, the bank, the row and the rank. A sequential stream therefore
alternates groups and walks the bank groups of one open row. Selects of
coordinate bits the population does not use point at line address bit 39.

Reference model
===============

The code tables (``gf_exp.hex``, ``gf_log.hex``) and 256 RS(10,8) vectors
come from galois, with every codeword checked against reedsolo, and are
written into the build folder by ``scripts/gen_tb_tables.py``. At start the
reference encoder and single-error decoder must reproduce every vector.

A line is encoded exactly as the data layout section describes: byte
``64k + 8w + d`` is symbol d of codeword w on channel k, the parity channel
encodes the XOR of the four data messages, and the key ``h * C[c] * D[w]`` is
added to both check symbols. The decoder removes the key, finds the syndromes
and corrects one error, one erasure or two erasures.

``sf_ref_ras`` replays the decode rules on the bursts a DIMM model would
return. It applies the injected device faults to the device's pins, as the
DIMM model does, so a fixed pattern becomes a different symbol error in each
codeword through the rotation of the data layout. It applies the dead-channel
kinds, decodes
each channel with its marks, forms the erasure set and runs the parity
cross-check with its blame rule. Random faults (garbage devices, garbage or
stale channels) are drawn four times. The outcome is OKAY when every draw
gives the right line, UE when every draw is uncorrectable, and either
otherwise. A draw that gives wrong data as OKAY is reported as a limit of the
code.

Scoreboard
----------

The scoreboard keeps, per line, the legal writes that may still be visible.
A write W1 is certainly enqueued before W2 when both came from one port in AW
order, or when W1's B was seen before W2's AW handshake. A read accepted in
cycle A and answered in cycle R may return:

* the data of any write whose AW was accepted before R, unless a write that
  certainly follows it had its B seen before A,
* the never-written state (SLVERR) when no write had its B seen before A.

An OKAY read must match one of these values and the RAS model must not call
that value uncorrectable. SLVERR is accepted only for a never-written line or
a value the model finds uncorrectable. Illegal shapes must answer SLVERR and
out-of-range lines DECERR, on reads and writes, in the order the
specification gives.

A reset loses every request in flight. Lines written since both
``STATUS.GROUP_IDLE`` bits were last seen set become uncertain, and so does
every line once a channel has been killed since boot, because that channel
missed writes. A read of an uncertain line may return SLVERR or OKAY with any
value ever written to the line, never anything else. Lines untouched since
the groups were last seen idle keep their values, and the next write makes a
line certain again.

End of test
-----------

Every test ends the same way: traffic drained, both ``STATUS.GROUP_IDLE``
bits set, the stored bursts of every settled line equal to the reference
encoding with its key on every channel in service, the parity burst equal to
the XOR of the four data bursts, zero DIMM timing violations, no bank-state
mismatch and an empty scoreboard.

Observation points
==================

A few figures of the read path can't be rebuilt from the ports, so the RTL
keeps observation signals for simulation only (``ifndef SYNTHESIS``), named
``obs_*``. ``tb_top`` wires them into ``sf_obs_if`` by hierarchical name, and
``sf_read_account`` sums them over a measured window. The scheduler bench
reads the scheduler's own signals directly. No check depends on them, they
only explain a throughput figure.

======================================== ================================================
Signal (module)                          Meaning, per cycle
======================================== ================================================
``obs_rd_pending`` (sf_sched)            read entries not yet issued
``obs_rd_row_ready`` (sf_sched)          stage-1 row candidates of the read side with
                                         their timing met
``obs_rd_col_ready`` (sf_sched)          stage-1 column candidates of the read side with
                                         their timing met
``obs_act_*`` (sf_sched)                 exactly one class of the row slot: a read ACT
                                         (``sent``), another row command
                                         (``row_other``), no pending read for a closed
                                         bank (``no_request``), no four-activate room
                                         (``faw``), a wanted bank free of every limit
                                         (``ready``), or a wanted bank held by one limit
                                         alone, tRRD_S or tRRD_L (``rrd``), tRC or tRP
                                         (``bank``), refresh or the rank state
                                         (``refresh``), and otherwise ``mixed``
``obs_slots_free`` (sf_host_rd_group)    free return slots of the group
``obs_enq_*`` (sf_host_rd_group)         exactly one class of the read enqueue: sent,
                                         scheduler not ready (``stall``), offers but no
                                         free slot (``no_slot``), offers but every
                                         offering port at its quota (``quota``), no
                                         offer (``no_offer``)
``obs_slot_wait`` (sf_host_rd_table)     reads of the port waiting for a slot, per group
``obs_id_wait`` (sf_host_rd_table)       lines back in the return buffer that wait for an
                                         older read with their ID, per group
``obs_r_wait`` (sf_host_rd_table)        lines back that wait for the R channel, in the
                                         return pick or the return queue, per group
======================================== ================================================

The ``obs_act_*`` classes judge a cycle on the bank and rank timers of the
cycle before, which is what the stage-1 candidates of that pick were
qualified with. A wanted bank is a closed bank with a pending read. The bank
state takes two cycles to show a pick, so a bank whose ACT was picked in the
two cycles before still looks closed and free, and a cycle without an ACT
whose only free wanted banks are such banks counts as ``ready``. The
``sf_host_rd_table`` counts are registered, so they are one cycle late.

Tests
=====

================================ ===============================================================
Test                             Stimulus and checks
================================ ===============================================================
test_smoke                       one write and one read of one line on port 0, one rank,
                                 DDR5-6400 16 Gb timing
test_ports_each                  one write and one read of one line on every port
test_random_all                  all ports, few and many IDs, R and B backpressure, hot lines
                                 shared across ports, every illegal shape, out-of-range lines,
                                 XOR bank hashing, per-channel read latency, then requests past
                                 the outstanding limits with responses stalled
test_reset_mid                   reset in mid-traffic, requests waiting as reset ends, an APB
                                 read in the first cycle after it, reboot and traffic
test_apb_regs                    reset value of every register, read-back of writable fields,
                                 byte strobes, init-list RAM, PSLVERR on unmapped addresses
test_dr1_w_withheld              a write whose W beats wait for an earlier read of its line,
                                 behind a same-ID read queued in the other group
test_dr2_same_id                 same-ID reads across both groups, then one sequential
                                 single-ID read stream per port with data-bus utilization
test_dr3_write_stream            four-port sequential write stream, intake in lines per cycle
                                 per group and data-bus utilization
test_boot_init                   two ranks, random mode register values read back by MRR,
                                 power-down idle timer programmed during boot
test_refresh_load                random traffic over 16 refresh intervals in same-bank and
                                 in all-bank mode
test_page_policy                 open, closed and adaptive page policy, auto-precharge counts
test_power_down                  idle timer set after ENABLE, entry and exit on demand, four
                                 rounds
test_kill_channel                firmware kill through ``CHAN_CMD`` in mid-traffic, unloaded
                                 read latency and sequential read utilization before and after
test_device_errors               every single-device pattern, CE counters and log over APB
test_ue_irq                      two failed devices in each of two channels, SLVERR,
                                 ``IRQ_STATUS.UE`` and ``irq_o`` with and without the enable
test_dead_channel                a dead channel as zeros, ones, garbage, stale data and silence,
                                 alone or with a failed device elsewhere, killed by firmware or
                                 not, with a reset after every kill
test_two_marks_garbage           a channel with two firmware marks turns to garbage
test_two_marks                   two marked devices failing in one channel, then in two
test_never_written               never-written lines alone and among written ones, log and
                                 counters against the RAS model
test_axi_shapes                  every rejected shape and DECERR on every port, alone and among
                                 legal traffic on shared IDs, exclusive accesses
test_outstanding                 R and B held back on every port until 128 reads and 64 writes
                                 are outstanding, then the next request after a completion
test_error_log                   alerts, UE lines, a bucket mark and a bucket kill one at a time,
                                 then a log overflow at full rate
test_reset_points                reset in mid-traffic, mid-retry, idle, mid-init and
                                 mid-commit, an APB read held across the reset, requests
                                 waiting on every port for ENABLE
================================ ===============================================================

The other tests of the lists are described in the test plan.

The throughput tests print their figures and fail below the 85% target of
the requirements. Data-bus utilization counts every burst on the PHY data
ports of the first channel in service, read and write apart, and each figure
comes with a cycle account of its window per group, whose categories the
test plan defines. The channel-kill test fails when the degraded read latency
is more than 2 cycles above the healthy one or the degraded utilization more
than 2% below it.

Observation points
==================

Some figures cannot be seen at the ports, so the tests read a few counters
inside the design by hierarchical name. They exist only in simulation (under
``ifndef SYNTHESIS``), are 64-bit, count from reset and are never cleared
otherwise, so a test reads them at both ends of its window and takes the
difference. The rebuild walk of group g keeps five of them in
``tb_top.dut.u_rebuild.u_walk.g_walk[g].u_group``.

=================== ==========================================================
Counter             Cycles counted
=================== ==========================================================
``obs_walk_cycles`` the walk runs (walk phase, ``CTRL.ENABLE`` set, not
                    stopped)
``obs_walk_steps``  a walk step is taken by the maintenance port
``obs_blk_tokens``  a line is waiting to be sent and the bucket holds fewer
                    than 256 tokens
``obs_blk_window``  the bucket holds enough tokens but the window already
                    holds 256 lines
``obs_blk_sched``   a step is offered and the maintenance port does not take
                    it
=================== ==========================================================

Every cycle in which the walk runs with a line to send and SHARE is not zero
counts in exactly one of the last four. The remaining walk cycles have SHARE
at zero or come after the last line was sent. test_rebuild_share and
test_rebuild_share_mix print the counters over each measurement window.

The scheduler of group g keeps three more in ``tb_top.dut.g_group[g].u_sched``,
which split the scheduler's side of ``obs_blk_sched`` and show whether the
write-backs wait for write entries.

======================== =====================================================
Counter                  Cycles counted
======================== =====================================================
``obs_mnt_blk_table``    a step is offered and refused because the step table
                         is full
``obs_mnt_blk_rd_entry`` a step is offered and refused because every
                         maintenance read entry is taken, with the table not
                         full
``obs_mnt_blk_wb_wait``  write-backs wait in the step table while every
                         maintenance write entry is taken
======================== =====================================================

Running the tests
=================

``dv/run_tests.sh <build-dir> [test ...]`` generates the tables, builds the
testbench once with Verilator (``--timing --assert``, random initial state)
and runs every test of the lists ``dv/tests/*_tests.txt`` on its fixed seeds,
or only the tests named. A named test that no list holds runs on seed 1.
``SF_TEST_LISTS`` names other lists in place of those, which is how
``make test-long`` runs the top-level lines of ``dv/tests/long.txt``. It
prints one line per run and a final ``N passed, M failed``, and exits non-zero
on any failure. One test runs by hand as::

    export SF_ROOT=$PWD
    bash dv/run_tests.sh build/top test_smoke
    build/top/obj/Vtb_top +TEST=test_smoke +SEED=1 +TABLES=build/top/gen \
        +verilator+rand+reset+2 +verilator+seed+1

``+WATCHDOG=<cycles>`` overrides the cycle watchdog of a test. A test prints
``TEST PASSED: <name>`` and ends with ``$finish``, or prints ``TEST FAILED:
<name>: <reason>`` and ends with ``$fatal``.

``SF_VERILATOR_ARGS`` adds options to the Verilator build, which is how the
gate-level run of ``make pnr`` builds the testbench with a unit's netlist.
``tb_top`` takes the depth parameters of sf_top under the same names and
with the product's defaults, so ``-GSchedReadDepth=16`` builds the block at a
layout piece's reduced size. The netlist has no ``obs_*`` signals, so that
build defines ``SF_GATE_LEVEL``, which ties every observation point to zero.
The replay buffer must be deeper than ``alert_window + 1``, so at 16 entries
``tb_top`` lowers the boot's alert window from 24 to 14 cycles, which the
default PHY model's latencies still allow.
Only test_smoke runs at gate level. The accounts of test_random_closed_page
and test_rebuild_share would print zeros there, and test_outstanding,
test_rb4_rready_low, test_error_log and test_log_third_lost fill a port's
read table and AW FIFO or the error log to the product's depth.

Continuous integration
======================

``.ci/run`` installs the tools it needs, or stops and names the one it
cannot install, and then runs ``make ci`` on ``JOBS`` cores (all of them by
default). ``make ci`` has six stages:

========= ==================================================================
Stage     Make target and contents
========= ==================================================================
lint      ``make lint``: Verilator ``-Wall``, slang and the register check
elab      ``make elab``: Yosys elaboration of the whole design
test      ``make cover-top`` and ``make cover-units``: the top-level suite and
          every unit bench, built once with coverage on
formal    ``make formal``: the SymbiYosys proofs and their SVA benches
coverage  ``make coverage-report``: the report over the runs of the test stage
mutants   ``make mutants``: every planted fault against its named run
========= ==================================================================

The top-level build and its runs are the longest path, so they run at normal
priority. The unit benches and then the planted faults run beside them at a
lower priority, and lint, elab and formal fill the gaps. The planted faults
wait for the unit benches because their builds take the benches' unchanged
objects from ccache. The coverage report follows the test stage. Each stage
prints its wall and CPU time and leaves its log and exit code in
``build/ci``. The run closes with one ``N passed, N failed`` line over every
stage, in which each test run, formal task and planted fault counts once and
lint, elab and coverage count once each. A stage that exits non-zero without
a failing check of its own, or leaves no exit code, counts as failed.

``make test-long`` and ``make beyond-design`` are run by hand, outside CI.

Planted faults
--------------

``dv/mutants/mutants.tsv`` holds 43 one-line faults, numbered 1 to 57, each
with the one run that must catch it. Rows 1 to 44 were drawn at random, the
first 30 of them 15 in control logic and 15 in data logic. Fourteen of those
left the table when their lines were rewritten. Rows 45 to 57 bring back
thirteen of their faults, each on the line that now does the same job; the
fourteenth, the aligner's full flag, has no such line any more.
``dv/mutants/README.rst`` lists them. No row leaves the table any more. The
run of a row is a named run of a unit bench (``sched_unit:closed_1rank``)
wherever a bench reaches the line, or ``top:<test>`` for a top-level test.
Every bench script takes ``RUN_ONLY=<run>`` and then runs that run alone, or
fails when it has no run of that name. ``make mutants`` applies each fault to
a copy of the repository, builds the bench with the usual optimization and
runs the named run once. A fault that survives fails the target unless it is
one of at most two waived in ``dv/mutants/waivers.txt``, each with its reason,
or is proved equivalent by its eqy proof. A build error, a wall-clock time-out
or a failure that is already a listed known issue is no kill; the failure must
match the entry of its own test, seed and failure text, as in the test stage,
and any other failure line of the run makes it a kill. CI runs the
whole table, and the target ends with the counts of rows run, killed, proved
equivalent, waived, known survivors and not killed.

A copy is built exactly like its bench in the test stage, optimized and with
the coverage options, and with ``SF_ROOT`` set to ``.`` from its own root
(the test stage sets it the same way). Verilator writes the source paths into
the C++ it generates, so only then does a copy generate the same C++ as the
bench's own build, except where its fault reaches, and take the rest from
ccache. The copies' coverage data is thrown away. The top-level testbench, the
scheduler bench and the scheduler's copies are compiled at ``-O1`` rather
than Verilator's default ``-Os``. Their flattened models are the largest C++
of the project, and ``-O1`` builds them in under half the time while their
runs stay within a few percent as fast. Both are also split into functions
and files of at most 3,000 statements, which cuts the CPU time of their
builds by about a quarter and a fifth. Coverage is collected over the RTL
alone: ``dv/coverage.vlt`` turns it off in the testbenches and the PHY and
DIMM models, which makes the top-level build about an eighth cheaper and
leaves the report unchanged.

Coverage
--------

``make coverage`` builds every unit bench and the top-level testbench with
Verilator line coverage (branches included, toggle coverage off) and the
``SF_COVER`` points, runs the full suite, merges the data with
``verilator_coverage`` and prints lines, branches and cover points per unit.
It fails below 90% of the RTL's lines or branches, or when a cover point is
never hit. Points of several instances of one module count once. Testbench
files are left out, and so is the generated code table
(``sf_ecc_tables_pkg``), which holds no logic. In ``make ci`` the test stage
makes these builds and runs, and the coverage stage draws the report from
them.

Formal proofs
=============

``make formal`` runs the SymbiYosys harnesses in ``formal/``. A harness
instantiates the real RTL module, drives its inputs freely under the
assumptions it states and checks one-expression assertions, because Yosys
takes only those in proofs. Every property also exists as concurrent SVA
that Verilator runs, so a simulation that breaks it stops at the cycle.

================ ================================= ================= ============= ======
Task             Property                          Engine            Bound         Result
================ ================================= ================= ============= ======
maint/prove      dirty check of maintenance        abc pdr           unbounded     PASS
                 write-backs
maint/cover      dirty drops (during the wait and  smtbmc bitwuzla   12 cycles     PASS
                 in the drain cycle), poison
                 write-back and slot reuse are
                 reachable
ecc/single       one failed device corrected in    smtbmc bitwuzla   6 cycles      no answer
                 every codeword
ecc/marks        two marked devices corrected      smtbmc bitwuzla   6 cycles      no answer
ecc/key_data     burst read at another address is  smtbmc bitwuzla   6 cycles      no answer
                 UE exactly where the hash bytes
                 differ, up to one mark
                 (channel 1)
ecc/key_parity   the same for the parity channel   smtbmc bitwuzla   6 cycles      no answer
replay/col       replay buffer neither drops nor   abc pdr           unbounded,    PASS
                 duplicates a column command                         depth 4
replay/row       same for a REF, RFM or            abc pdr           unbounded,    PASS
                 power-state command                                 depth 4
replay/player    same for an init-list command     abc pdr           unbounded,    PASS
                                                                     depth 4
replay/cover     a watched command retires, and    smtbmc yices      12 cycles     PASS
                 one comes back from a sweep
tb_formal_maint  dirty check as SVA                Verilator         50,000 cycles PASS
tb_formal_ecc    decoder and key properties as SVA Verilator         20,000 cycles PASS
tb_formal_replay replay properties as SVA,         Verilator         120,000       PASS
                 depth 8                                             cycles
================ ================================= ================= ============= ======

The abc pdr tasks run with ABC's anytime schedule turned off (``abc pdr -l``
in their ``.sby`` files, which toggles back the ``-l`` that SymbiYosys
passes). That schedule moves between the properties by run time, so the
proof's path followed the machine's load. On two cores shared with the rest of
``make ci``, maint/prove once had not converged after 240 s (the task's
wall-clock limit), where it takes about 15 s alone. Without the schedule each
proof takes the same steps on every run: maint/prove took 12 to 14 s of CPU
time alone and beside three busy processes on its core, and the rest of
``make formal``, without the four decoder checks that run to their CPU
limit, about two minutes on an otherwise idle core.

The replay harness, its assumptions and its planted faults are described
in the issue stage document (Issue stage and aligner, section Replay proof).

Maintenance write-back
----------------------

A maintenance step (patrol scrub, demand scrub or rebuild walk step) reads a
line and writes the corrected line back. A host write to that line enqueued
after the step's read must win, so the write-back is dropped. We prove this
where it is decided. After its read data arrives the write-back waits in the
step table for a write batch, and it enters the write queue in the cycle the
batch drains it, which is ``wb_valid_o`` without ``wb_drop_o`` in
``sf_sched_maint``. While it waits, a host write to the line finds no write to
block on, so only the step's dirty flag protects it. From the drain on every
later host write to the line takes the write-back as its blocker and lands
after it, so the drain cycle is the last one in which a newer host write could
be overtaken.

"After the step's read" means in a later enqueue cycle than the read's own. A
host write enqueued in the same cycle as the read counts as older. The read
waits for it and returns its data, so writing that data back changes nothing.
A host write in the drain cycle itself still counts as newer.

The harness ``sf_formal_maint`` watches one step slot, which the solver picks
and then holds, and records that step's line, its read, its data and every
host write to its line. It checks the module at a small size, 4 table entries,
2 maintenance read entries and 2 maintenance write entries, so that the
arrival-order queue of waiting write-backs stays within reach of the solver
(at 8 entries abc pdr had not finished after several minutes). The dirty
check is the same logic per entry at every size.

============================== ================================================
Assertion                      Meaning
============================== ================================================
NoWritebackOverHostWrite_A     the write-back never enters the write queue when
                               a host write to its line was enqueued after its
                               read, while the read was in flight, while the
                               write-back waited, or in the drain cycle
CleanWritebackKept_A           otherwise it always enters
WritebackLine_A                the write-back carries the step's own line
============================== ================================================

Addresses are cut down to the two lowest column bits, so four lines compete
for the table entries. Steps in the other slots, host writes, host write
retirements, the batches (``drain_i``), the free maintenance read entries and
the uncorrectable flag of the read data are left free. Only the watched
slot's inputs and the write retirements are constrained, and only as the
scheduler drives them:

=============================================== ==============================================
Assumption                                      Reason
=============================================== ==============================================
reset is asserted in the first cycle            the proof starts from the reset state
the watched slot does not change                one free slot stands for every slot
the step's read is enqueued once, after the     the enqueue stage allocates it in the cycle
step was accepted                               after acceptance
its read data is written once, after the read   a read returns one stripe, which the module
was enqueued                                    also asserts (``DataTwice``)
a maintenance write entry retires only while    the issue stage retires only what it issued,
it holds a write-back                           and the queue shows those entries as in use
=============================================== ==============================================

The cover task reaches a write-back dropped for a host write during its wait,
one dropped for a host write in the drain cycle, a poisoned rebuild
write-back and a second step in a reused slot, so the assumptions leave those
cases open. A scrub step whose read is uncorrectable never waits, which the
module asserts in simulation (``DrainIdleStep``).

In simulation ``sf_sched_maint`` carries the first two properties as
``WritebackOverHostWrite`` and ``CleanWritebackDropped``. They use a shadow
of the host writes that is kept apart from the module's own dirty flags, and
they run in the scheduler bench, in every top-level test and in
``tb_formal_maint``. That bench drives the harness, at the same small size,
with random steps and random batches as the scheduler would (about 11,000
steps in 50,000 cycles, 6,000 of them dropped), and the harness adds its own
three properties as SVA for one slot.

Three planted faults show that the proof catches what it should. Each was
applied to a copy of the RTL and run with ``maint/prove``:

=============================================== =====================================
Fault in ``sf_sched_maint``                     Proof
=============================================== =====================================
host write of the drain cycle left out of       NoWritebackOverHostWrite_A fails, 9
``wb_drop_o``                                   steps
host writes while the write-back waits not      NoWritebackOverHostWrite_A fails, 11
compared (``waiting_q`` left out of             steps
``host_hit``)
host write marks a step dirty before its read   CleanWritebackKept_A fails, 12 steps
is queued (``conflict_q`` and ``waiting_q``
left out of ``host_hit``)
=============================================== =====================================

The simulation side of these faults was not rerun with this design.

The proof ends at the write queue. That a host write queued behind the
write-back lands after it, also when either one is replayed after an alert,
is the write queue's blocker rule, which the scheduler bench and the retry
model check.

Channel decoder
---------------

``sf_formal_ecc`` encodes a free 512-bit burst with eight free hash bytes
through ``sf_ecc_enc``, corrupts one device in every codeword (any device,
any value in each codeword, zero included) or two marked devices, and feeds
the result to ``sf_ecc_dec``. Three cycles later the data must equal the
original, and the status must show no uncorrectable codeword, no suspect
channel and a correction exactly in the codewords that had an error, naming
the failed device.

``sf_formal_key`` encodes a free burst at one free address and decodes it at
another, with the hash bytes computed in the harness from the rule of the
interface specification (Address key) and compared with the RTL's, and with
one free mark or none. The status must show UE in exactly the codewords whose
hash bytes differ and a suspect channel whenever one does. It runs for a data
channel and for the parity channel.

The checks are bounded at 6 cycles: reset in the first, a free input in the
second and its result three stages later. The proof samples a concurrent
assertion at the clock edge and checks it one step after the cycle it names,
so a bound of 5 would check nothing. With the expected status forced wrong,
both harnesses fail at step 5 within seconds. The true checks at this bound
have not given an answer within the CPU limit of ``make formal`` (see the
known issues). The decoder is a pipeline without
feedback in which each stage is loaded only from the stage before it, so its
output in any cycle depends on the input three cycles earlier and on nothing
else. One free input after reset therefore stands for every input, but this
step of the argument is ours and not the tool's. An unbounded proof was
tried three ways, and none gave an answer within 20 minutes: k-induction of
depth 4 on this harness (yices and bitwuzla), the same on a harness with
errors in one codeword only, and k-induction of depth 2 with invariants that
tie every stage register of the decoder to the delayed input.

Running the proofs
------------------

``make formal`` runs every task of every harness one after another, then
builds and runs the simulation bench beside each harness. It prints one line
per task with the result, engine, bound, wall time and CPU time::

    PASS maint/prove      abc pdr -l, unbounded                      11 s,   11 s CPU

and fails when any task ends in anything but PASS, or when a tool is
missing. Each task is limited by its CPU time, 240 s by default
(``SF_FORMAL_CPU_LIMIT``): every process of the task is stopped at that
limit, and a task whose processes took more than it in all fails too. The
task runs under a small wrapper (``formal/cpu_tree.py``) that is the
subreaper of its processes, so a solver stopped at the limit after its parent
has ended is reaped there and its CPU time is counted; the wrapper stops what
the task leaves running when it ends.
Without the anytime schedule a proof takes the same steps on every run, so
its CPU time does not depend on how busy the machine is, where its wall time
does. A wall-clock limit of 30 minutes per task (``SF_FORMAL_TIMEOUT``) is
kept only against a hang. In the last ``.ci/run`` (six cores) the whole
target took 1,156 s and 1,119 s of CPU time beside the other stages, its
tasks running one after another. The four decoder checks take about 245 s
each, because they run to the CPU limit, and the maintenance and replay
proofs take under a minute each.
