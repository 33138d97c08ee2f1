===============
RAS unit design
===============

sf_ras watches the decode events of both groups and keeps the error state of
the array: counters, per-device correction counts, the marks that the decoders
use, the state of each channel, the error log and the interrupt. It also runs
patrol and demand scrub. Firmware sees all of it in the RAS window of the
register map (see the RAS window section of the register description).

Events
======

Each group's RAIM stage sends at most one ``dec_event_t`` per cycle, and the
aligners report orphan bursts per group and channel. We register these inputs
once and feed the counters, the device counts, the log and the interrupt
status in parallel. The result of an event is visible over APB within three
cycles of ``event_valid``, which any APB read that starts after the event
already covers.

A line is *noteworthy* (not clean) when it is UE, has an unblamed mismatch,
has an unmarked correction in some channel, or has a channel erased (suspect
or missing) while that channel is HEALTHY. A correction is unmarked when the
device it names is not marked for its group, rank and channel, or when more
than one device was corrected. A channel that is erased only because it is
killed, isolated or rebuilding does not make a line noteworthy, so a degraded
array does not count, log or interrupt on every read.

========= ==================================================================
Counter   Adds one per event of either group where
========= ==================================================================
CHAN_CEc  channel c has an unmarked correction
CHAN_UEc  channel c is suspect
LINE_CE   the line is noteworthy and not UE
LINE_UE   the line is UE
MISMATCH  ``unblamed`` is set
ORPHAN    an orphan burst arrives (one per group and channel)
========= ==================================================================

Every counter saturates at all ones and is cleared only by reset. Two events
in one cycle count twice.

``DEV_CE`` holds one 16-bit saturating count per group, rank, channel and
device, and counts the charges of that device's leaky bucket (below). The
counts are flops, 200 per group. A 400-way multiplexer does not fit one cycle,
so a ``DEV_CE`` read takes two steps. In the request cycle we compare the word
address with the 40 ranges of ten devices, select the ten counts of the
matching group, rank and channel into a register, and keep the device offset.
In the next cycle a 10:1 multiplexer picks the count and drives the response,
which the register block takes in that cycle as for every other RAS register.
APB therefore sees the same wait states for ``DEV_CE`` as for the rest of the
window.

Leaky buckets and marks
=======================

A device bucket is charged once per line by an unmarked correction of that
device, or by a rebuilt suspect channel that names exactly one unmarked device
(``multi_dev`` clear). Such a line charges the device in place of the channel
bucket. Corrections of marked devices charge nothing. Each
group has a bank of 40 buckets per channel (rank times device), updated with
one read, add and compare per cycle. A bucket that reaches
``RAS_DEV.THRESHOLD`` restarts from zero and, with ``RAS_CTRL.AUTO_MARK`` set,
takes the first free mark of its group, rank and channel. With both marks used
it charges the channel bucket instead.

A sweep leaks the device buckets. A leak timer counts cycles while
``RAS_DEV.LEAK`` is nonzero and holds at zero while it is zero. In the cycle
in which the timer has reached LEAK - 1 it ticks and restarts from zero. A
tick that finds no sweep running starts one, and a tick during a sweep is
lost. The sweep visits bucket 0 in the cycle after its tick and bucket i
(rank times 10 plus device) i cycles later, in every group and channel at
once, and takes one count from each bucket that is not empty. It ends after
bucket 39. Sweeps therefore start every LEAK cycles for a LEAK of 41 and up,
and every LEAK x ceil(41 / LEAK) cycles below that (41 cycles at LEAK 1, 80 at
LEAK 40).

A write of LEAK does not restart the timer. The new value applies from the
cycle before the APB write completes, and a timer already at or past the new
LEAK - 1 ticks in that cycle. The phase is known when LEAK has been zero for
at least 40 cycles: if LEAK is then written to L and takes effect in cycle W,
bucket i leaks in cycle W + L + i and once per sweep period after that.

A decode event that sf_ras receives in cycle n charges its buckets in cycle
n + 1, the cycle after its input register. The event leaves the RAIM stage six
cycles after its stripe leaves alignment (interface specification, Read
alignment), so a read whose RD reaches the PHY in cycle t charges in cycle
t + max(r, rd_lat[c]) + 8, with r and c as given there.

A leak that meets a charge of the same bucket in the same cycle is skipped,
so the bucket ends one count higher than if the leak had come first. For
example, take THRESHOLD 3 and a bucket that holds one count. Charged in its
leak cycle it holds two, and the next charge takes a mark. Charged one cycle
later it holds one, and the next charge does not.

A channel bucket is charged by every suspect line that names no single device
and every missing burst of that channel, by every alert retry the channel
started, and by device buckets over threshold with both marks used. It leaks
one count every ``RAS_CHAN.LEAK`` cycles. At ``RAS_CHAN.THRESHOLD`` it restarts from zero and,
with ``RAS_CTRL.AUTO_KILL`` set, kills the channel when no other channel is
killed. Otherwise the channel stays in service, the event is logged as
``ERR_ALERT`` and ``IRQ_STATUS.SECOND_CHAN`` is set. One bucket kill is made
per cycle at most, the lowest channel first.

Error log
=========

The log is a 32-entry FIFO that takes two entries per cycle. The sources of a
cycle are taken in the order group 0 decode, group 1 decode, kills, second
channels, marks, alert retry, orphans of group 0, orphans of group 1, rebuild
end. We register every source's push, event count and entry at the input of
sf_ras_log, so the arbitration, the lost-event sum and the entry write start
from flops. A decode event therefore reaches the log in the second cycle
after sf_ras registers it, and a mark or kill in the cycle after the one in
which it takes effect. Each source finds out whether it is the first or second
to push from the pushes below it alone, and the lost events are summed in an
adder tree, so the arbitration has no chain across the nine sources. A source
that stands for several events of one cycle (two kills, say) writes one entry
for the first. Every event without an entry, because the log is full, because
it is the third or later of its cycle or because its source already wrote
one, adds one to ``LOG_STATUS.OVERFLOW`` (saturating at 0xFFFF) and sets
``IRQ_STATUS.LOG_OVERFLOW``, so entries held plus OVERFLOW equal the events
logged. Firmware reads the head in
``LOG_ADDR`` and ``LOG_INFO`` and drops it by writing ``LOG_POP``.

================ =================== ==============================================
Event            TYPE                CHAN and DEV
================ =================== ==============================================
unblamed line    ``ERR_MISMATCH``    zero
other UE line    ``ERR_UE``          lowest suspect channel and its ``corr_dev``
other line       ``ERR_CE``          lowest channel that makes the line noteworthy,
                                     its device when a single one is named, else 15
kill             ``ERR_CHAN_KILL``   lowest killed channel
second channel   ``ERR_ALERT``       lowest channel left in service
mark             ``ERR_MARK``        group, channel and device, rank in LOG_ADDR
alert retry      ``ERR_ALERT``       lowest alerting channel
orphan burst     ``ERR_ORPHAN_DATA`` group and lowest channel
rebuild end      ``ERR_REBUILD``     rebuilt channel, DEV 0 completed, 1 stopped
================ =================== ==============================================

An unblamed line is always UE too, so the log checks ``unblamed`` before
``ue``. Line entries take SOURCE from the decode event, which the RAIM stage
derives
from the read's tag (host, patrol, demand or rebuild). The rebuild end comes
from sf_rebuild as a one-cycle ``rebuild_end_t`` on ``rebuild_end_i``.

Channel state and marks
=======================

``chan_state_o`` comes straight from flops. Three sources change it, applied
in this order: a ``CHAN_CMD`` write, a kill, and ``rb_set_*`` from the rebuild
unit. ``CHAN_CMD`` accepts KILLED at any time and HEALTHY only while
``CTRL.ENABLE`` is clear (the register block drops the write otherwise), and
ignores ISOLATED and REBUILDING.

The rebuild unit always wins when it isolates a channel or returns it to
KILLED. It moves a channel into service only from the state it expects, so a
join (REBUILDING) needs the channel still ISOLATED and the rebuild end
(HEALTHY) needs it still REBUILDING after the firmware write and the kills of
that cycle. Without this, a stuck-alert kill of c in the cycle of the rebuild
end would be overwritten and c would return to service. The assertion
``KillStands`` checks that every kill takes effect.

A stuck alert (``alert_stuck`` rising) kills its channel whatever the other
channels do, and ``IRQ_STATUS.CHAN_KILL`` is set for every kill.

Marks are written by firmware through the ``MARK`` array, and the decoders
read them from ``marks_o`` in the next cycle. A channel that enters
``CH_ISOLATED`` loses its marks in every group and rank, because a replaced
DIMM has none of the old faults.

Interrupt
=========

``IRQ_STATUS`` bits are set by the events below and cleared by writing ones. A
set in the same cycle as a clear wins. ``irq_o`` is ``|(IRQ_STATUS &
IRQ_ENABLE)``, taken from the two registers.

============ ==========================================================
Cause        Set by
============ ==========================================================
UE           a UE event
CE           a noteworthy event that is not UE
UNBLAMED     an event with ``unblamed``
CHAN_KILL    a kill by a stuck alert or a channel bucket
LOG_OVERFLOW a dropped log entry
ALERT        any ``alert_retry``
ORPHAN       any orphan burst
MARK         a mark taken by a device bucket
SECOND_CHAN  a channel bucket over threshold while another is killed
REBUILD      ``rebuild_end_i.valid``
============ ==========================================================

Scrub
=====

sf_ras_scrub drives one request register per group in front of the
maintenance port that sf_rebuild shares with the rebuild walk. Whenever the
register is free, or is being accepted, it loads the head of the group's
demand queue, or else the group's next patrol line when one is due. A request
stays in the register until the port takes it, so a patrol step that waits
behind the walk keeps its place. Completions come back as ``mnt_done_t`` with
the step's kind and feed the counters and the count of patrol steps in flight.

Patrol
------

sf_ras_patrol holds a group's position as a ``walk_pos_t`` and steps it with
the package functions ``walk_next`` and ``walk_last``, the same walk order as
the rebuild walk. The mask of used coordinate bits (``walk_used`` of POP) is
registered, so a step is one masked add. A 16-bit timer counts
the cycles since the last patrol step was accepted, and a step is offered once
it reaches ``RAS_PATROL.INTERVAL``. In the cycle of an acceptance the timer
still holds the old count, so only an interval of 0 or 1 offers again in that
cycle.

A full pass is a small sequence in sf_ras_scrub:

======= =====================================================================
State   What happens
======= =====================================================================
Idle    patrol runs from the current position while ``RAS_CTRL.PATROL`` is set
Drain   entered on ``PATROL_CMD.START``. No patrol step is offered until none
        is in the request registers or in flight, then both positions are
        reset to line 0
Run     both groups send one step per interval whatever PATROL says. A group
        that has sent its last line stops. When both have and nothing is in
        flight, DONE is set and the state returns to Idle
======= =====================================================================

Waiting for the steps in flight keeps the pass exact. Every patrol decode event
seen in Run belongs to the pass, so ``PATROL_MISMATCH`` counts only there. A
line fails the parity check when its event has ``mismatch`` set or names a
suspect channel. The second case covers a line that a rebuild walk never wrote,
because the new DIMM's content fails the address key and the channel is
rebuilt as suspect rather than blamed. sf_raim gives the same flag with every
maintenance line (``mdb_wr_mismatch_o``), for the maintenance path to report
in ``mnt_done_t.mismatch``.

Patrol visits every populated line, written or not, because the block keeps
no record of written lines. What that means for never-written lines, and how
firmware gets both groups idle while a pass runs, is given in the Patrol
section of the specification.

Demand scrub
------------

A host read asks for a demand scrub when it is not UE and some channel in
service (HEALTHY or REBUILDING) had an unmarked correction or was rebuilt as
suspect. A channel erased by state is never suspect in the event, so a
degraded array asks for nothing on reads that only rebuilt the dead channel
(design review row DR-10).

sf_ras_demand registers the request and then compares its line with the 16
lines its group queued last. The filter is a small CAM on flops, replaced in
round-robin order, and the compare and the insertion happen in the same
cycle, so two reads of one line in consecutive cycles queue it once. A
request that misses the filter is queued when the 1024-cycle window still has
room under ``RAS_CTRL.DEMAND_CAP`` and the group's four-entry queue is not
full. Group 0 takes the cap first. Every other request is dropped and counted,
and it does not enter the filter.

For example, with DEMAND_CAP at 16 and a failed device in channel 2, a stream
of reads to distinct lines queues the first 16 requests of each window and
drops the rest, and a line read again soon after its scrub is dropped by the
filter until 16 newer lines of its group have been queued.

Scrub counters
--------------

The five scrub counters (``PATROL_STEPS``, ``PATROL_MISMATCH``,
``DEMAND_QUEUED``, ``DEMAND_DROPPED`` and ``SCRUB_WRITES``) are 32-bit and
saturating and take up to two events per cycle, one per group.
``SCRUB_WRITES`` counts completions with result ``MNT_WRITTEN``.

Timing
======

The deepest logic in sf_ras is the device bucket update, the mark table, the
error log and the ``DEV_CE`` read. A bucket update is a 40:1 read, an
increment and a compare, then the write-back. We register the threshold
minus one, so the compare (level at least threshold minus one) runs beside
the increment instead of after it.

The mark table decides every bucket on its own. The ten buckets of a cycle
(two groups, five channels) each pick their mark set by rank, and the first
taken mark is found with the same below-mask trick as the log, so the count
and the first entry have no chain across buckets. The kill policy is built
the same way. A bucket kills when it is a candidate, no other channel is
down and no lower channel is a candidate, and every other candidate becomes
a second channel.

With these changes and the registered log inputs, sf_ras timed alone in the
ASAP7 flow (slow corner, unplaced, register to register) meets 400 MHz with
712 ps of slack. Before them the worst path ran from a device bucket through
the serial mark loop and the log arbitration into the log entries, at
-2027 ps.
