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
================================ ===============================================================

The throughput tests print their figures and fail below the 85% target of
the requirements. The channel-kill test fails when the degraded read latency
is more than 2 cycles above the healthy one or the degraded utilization more
than 2% below it.

Running the tests
=================

``dv/run_tests.sh <build-dir> [test ...]`` generates the tables, builds the
testbench once with Verilator (``--timing --assert``, random initial state)
and runs every test of ``dv/tests/top_tests.txt`` on its fixed seeds, or only
the tests named. It prints one line per run and a final ``N passed, M
failed``, and exits non-zero on any failure. One test runs by hand as::

    export SF_ROOT=$PWD
    bash dv/run_tests.sh build/top test_smoke
    build/top/obj/Vtb_top +TEST=test_smoke +SEED=1 +TABLES=build/top/gen \
        +verilator+rand+reset+2 +verilator+seed+1

``+WATCHDOG=<cycles>`` overrides the cycle watchdog of a test. A test prints
``TEST PASSED: <name>`` and ends with ``$finish``, or prints ``TEST FAILED:
<name>: <reason>`` and ends with ``$fatal``.

Continuous integration
======================

``.ci/run`` installs the tools it needs, or stops and names the one it
cannot install, and then runs ``make ci`` on ``JOBS`` cores (all of them by
default). Lint, elab, the top-level suite and the unit benches run side by
side, and the planted faults follow the unit benches. The top-level model is
built once per run and is the longest path, so the unit benches and the
faults run at a lower priority. Every stage prints its time.

Verilator builds go through ccache when it is installed. A planted fault then
recompiles only the C++ that its changed line reaches and takes the rest from
the bench's own build in the same run.

Planted faults
--------------

``dv/mutants/mutants.tsv`` holds 30 one-line faults, 15 in control logic and
15 in data logic, each with the test that must catch it. That is a unit bench
wherever one reaches the line, or ``top:<test>`` for a single top-level test.
``make mutants`` applies each fault to a copy of the repository and runs its
test. A fault that survives fails the target unless it is one of at most two
waived in ``dv/mutants/waivers.txt``, each with its reason. The rows of a
unit join CI once the unit's own tests pass (``enabled_units.txt``).

Coverage
--------

``make coverage`` builds every unit bench and the top-level testbench with
Verilator line coverage (branches included, toggle coverage off) and the
``SF_COVER`` points, runs the full suite, merges the data with
``verilator_coverage`` and prints lines, branches and cover points per unit.
It fails below 90% of the RTL's lines or branches, or when a cover point is
never hit. Points of several instances of one module count once. Testbench
files are left out, and so is the generated code table
(``sf_ecc_tables_pkg``), which holds no logic. The target runs outside
``make ci`` because it needs its own build of every bench and of the
top-level model.
