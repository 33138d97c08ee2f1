===================
Retry model
===================

Alert replay, the rebuild watermark and the dirty check decide together
whether a read can see data that a retry or a rebuild is about to change. We
model-checked them in Murphi (Rumur) before writing sf_issue, sf_align and
sf_rebuild, with two models at the smallest size where requests collide. Both
live in ``model/`` and ``make model`` runs them.

Models
======

replay_msgs
-----------

This model works at the level of messages, with no clock. It holds one line
of one group while channel c is rebuilding, and channel h stands for the four
channels in service. Two host writes, two host reads and one walk step (a
walk read and its write-back under the dirty check) arrive in any order and
issue in any order their blockers allow. Any one command can hit one fault, a
CA-parity error (the channel drops it and everything after it until the
retry) or a write-CRC error (the channel drops that write). A write cannot
retire while any fault at or before it is unseen. Any other command only has
to wait for a CA-parity fault, because its own window is the shorter CA-parity
window, which a write-CRC alert of an older write can outlast. Writes retire
in issue order, a read retires only after every older write and every older
read, and otherwise retirement is free, so reads pass writes. The retry
returns every unretired command. The line either held data before the
rebuild or was never written.

A message that its receiver does not expect in its state is an error (read
data for an entry that is not issued, a walk read result with no conflict
entry, a retire from an empty window, a read answered twice). The model
checks that:

* every read returns a value that the ordering rules of the specification
  allow, and SLVERR only for a line that no host had written when the read
  was accepted;
* no read uses channel c while the watermark calls it valid unless c holds
  the same line as the other channels;
* no write retires after a channel dropped it;
* at the end of every run both channels equal the reference and the
  watermark has passed the line;
* from every state a run can still complete (liveness), and no state is
  stuck.

issue_pipe
----------

This model runs one group cycle by cycle. It has one bank with closed-page
policy, two channels, three queue entries (write W, read O accepted before W,
read R arriving at any cycle after W and waiting for it), one owed REF and the
bank's RAA count, which forces a REF at RAA.MMT. The scheduler picks in two
registered stages and may pick any ready entry and postpone an owed REF. The
issue stage drives the PHY one cycle after the scheduler presents a command.
Every command enters the replay buffer. A WR retires ``alert_window`` cycles
after it reached the PHY, and every other command ``ca_window`` cycles after,
except that a read also waits for every older unretired WR and every older
read. The retry runs the four steps of the specification,
counts stuck alerts and kills at the limit. The DIMMs keep bank state, the
line and an RAA count, and a CA-parity fault drops commands and closes the
bank until the alert pulse ends. Alert delay and pulse width are free within
the specification's limits (a CA-parity alert within ``ca_window``, a write-CRC
alert within ``alert_window``), scaled to ``alert_window = 4`` and
``ca_window = 1``. Four and one is the smallest pair at which read O, picked
right after W, can retire before the latest write-CRC alert of W arrives.

Three scenarios start the model: one transient fault on any command, a stuck
alert on channel 1, and a stuck alert on channel 1 while channel 0 is already
killed. The model checks DIMM bank state (no ACT to an open bank, no column
command or REF to a closed one), RAA counts against RAA.MMT, that no write or
REF retires after a channel dropped it, that released read data is complete,
new where the read waited for W, and never a torn stripe, and that every run
can complete.

What we had to decide
=====================

Writing the models forced these decisions, which are now rules of the
interface specification.

* Read data leaves sf_align only after the read has retired. A retired read
  with a channel missing leaves at ``rd_lat_max`` after issue, or at once if
  it retired later than that.
* Only a WR waits for the write-CRC window. Every other command retires after
  the CA-parity window, and a read waits in addition for every older
  unretired WR of its line, whatever the queue order of the two (RW-1 of the
  design review). Without that rule both models return a torn stripe.
* Reads retire in issue order among reads. The models do not need it, since
  they have no aligner queue, but sf_align releases stripes in issue order,
  so a retired read behind an unretired one would wait for the flush (RW-2).
* Host and maintenance writes count alike as blockers. A host write that
  arrives after a walk write-back was queued waits for it.
* The dirty check covers host writes enqueued from the walk read's enqueue up
  to and including the cycle of the write-back decision, which is made when
  the walk read's data arrives.
* The watermark passes a line when its walk write retires. A step dropped by
  the dirty check passes only once its read data has come back and the
  youngest host write that made it dirty has retired. The model also passes
  with the looser rule in which any host write enqueued after the walk read
  lets the line pass, but a step only tracks the youngest host write that
  hit it, so the design keeps the stricter rule.
* After a retry, a group issues no read until every write returned by the
  retry has issued again (see the counterexamples).
* A CA-parity alert lasts at least two cycles and the controller sends
  nothing after the cycle following the first alert cycle, so every command
  that reaches a blocked DIMM is dropped there. With one-cycle pulses the
  model found a column command reaching a DIMM whose bank the error had
  closed.
* A write-CRC error drops only the data. The WR and its auto-precharge
  execute, so bank state stays the same on every channel.
* Retirement stops while a retry runs. Step 1 waits ``alert_window`` cycles
  after the last command that reached the PHY. Counting from the stop
  instead passed as well, because step 3 returns every unretired command
  anyway, but we kept the stricter rule. The specification also counts from
  the alert's rise and adds ``rd_lat_max`` after the last read, which the
  models cannot see (RW-3 and RW-4).
* A refresh counts as sent when it issues and is owed again when a retry
  returns it, and RAA reductions apply only at retirement.
* A channel whose alert sticks is killed at the retry limit even with another
  channel killed.

Results
=======

The models were run with ``scripts/run_model.sh`` (what ``make model``
calls), which generates the verifier with ``rumur --threads 2``, compiles it
with ``cc -O2 -mcx16`` and fails on any error, on a missing tool, or on a run
longer than 300 s.

=========== =========== ============= ====== ========
Model       States      Rules fired   Time   Result
=========== =========== ============= ====== ========
replay_msgs 851,868     2,286,254     249 s  no error
issue_pipe  4,147       7,125         49 s   no error
=========== =========== ============= ====== ========

These times were taken on a build machine shared with other jobs (load about
30 on eight cores). replay_msgs ran in about 40 s on an idle machine before
reads were allowed to pass writes, so it is close to the 300 s limit only
under load.

Counterexamples
===============

Each model has switches (constants at its top) for the decisions above. With
a switch turned away from the specification the model fails, and every such
failure is a test in the test plan.

===== ============ ============================== ======================================= ============================
Id    Model        Switch set to false            Failure                                 Test
===== ============ ============================== ======================================= ============================
CE-1  replay_msgs  RELEASE_AT_RETIRE              a read is released before it retires     test_alert_read_after_write
                                                  and returns SLVERR for a good line
CE-2  replay_msgs  REPLAYED_WRITES_FIRST          a read issued after a retry reads a      test_alert_torn_line
                                                  stripe that a returned write had
                                                  reached on one channel only
CE-3  replay_msgs  HOST_WAITS_FOR_MAINT           a host write passes a queued poison      test_rebuild_write_race
                                                  write-back, which overwrites it
CE-4  issue_pipe   REDUCE_AT_RETIRE               a REF dropped on one channel, then an    test_hammer_alert
                                                  ACT takes that DIMM past RAA.MMT
CE-5  issue_pipe   STUCK_KILL_ALWAYS              liveness fails, the group retries        test_stuck_alert_second
                                                  forever
CE-6  issue_pipe   REPLAYED_WRITES_FIRST          torn stripe at cycle level               test_alert_torn_line
CE-7  issue_pipe   READ_WAITS_FOR_WRITE           read O, accepted before W, is picked     test_rw1_older_read
                                                  right after W. W fails its CRC check on
                                                  one channel with the alert at the end
                                                  of ``alert_window``, and O retires at
                                                  ``ca_window`` with a torn stripe
CE-8  replay_msgs  READ_WAITS_FOR_WRITE           a read waiting only for W's issue        test_rw1_older_read
                                                  retires before W's write-CRC alert and
                                                  returns SLVERR for a written line
===== ============ ============================== ======================================= ============================

In the unit bench of the issue stage, the phases read_held_by_write,
retry_held_reads and retry_window_floors check the retirement cycle of every
read against the same rules, with alerts among reads held by writes.

CE-2 was a fault in the reviewed architecture. A read accepted before a write
to the same line does not wait for it, so after a retry it could read a
stripe that the returned write had reached on some channels only. That stripe
fails the parity check, or with a channel erased rebuilds wrong data. The
design-review table lists it as M-1, and its fix is the replayed-writes-first
rule of the specification.

What the models leave out
=========================

* One line, one bank and one group. The watermark passes lines in walk order,
  which the models do not check because each line's safety does not depend on
  the others.
* Channel h stands for all four channels in service, so the decode is a
  two-burst abstraction of sf_raim (erased, equal, one keyed burst or two
  disagreeing keyed bursts). The code itself is checked by ecc_unit and the
  formal proofs.
* One transient fault per run in both models. Two faults in one window are
  not checked.
* DRAM timing, refresh intervals, power states, marks, buckets and the init
  list are not modeled. Power-state resends are covered by test_power_alert.
* issue_pipe scales ``alert_window`` to 4 cycles, ``ca_window`` to 1 and the
  retry limit to 2, and has no read latency beyond one cycle, so data of a
  retired read has always arrived by step 2. The ``rd_lat_max`` part of
  step 1 (RW-3) and the order of stripes in sf_align (RW-2) are covered by
  the issue unit bench and the top-level alert tests instead.
* Reads retire at most one per cycle in the design. The models let any
  number retire in one cycle, which allows more orders, not fewer.
* replay_msgs has no clock, so latencies and the quiet windows of
  power-state commands are out of its reach.
