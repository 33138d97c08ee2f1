============
Architecture
============

Saalfeld-RAIM treats five DDR5 RDIMM channels as one RAIM array. Channels 0 to
3 hold data and channel 4 holds the XOR of the other four. Every DDR5 channel
has two independent 40-bit subchannels, and we run the same subchannel of all
five channels in lockstep. The controller is therefore two independent
*groups*: group 0 drives subchannel A of every channel and group 1 drives
subchannel B. A 256-byte line lives in one group as one BL16 burst on each of
the five channels, 64 data bytes per data channel plus the parity burst.

There is one clock (``clk_i``, 400 MHz for DDR5-6400 at the 1:8 ratio) and one
active-low asynchronous reset. A group moves one line per cycle, so the two
groups give 2 x 256 B x 400 MHz = 204.8 GB/s. The four AXI ports each move one
128-byte beat per cycle in each direction, which matches that rate exactly.

What the block does at its ports and registers is fixed by the Saalfeld-RAIM
interface specification. This note explains how the units get there.

Data flow
=========

::

   AXI 0..3 --> sf_host (sf_map per port, per-ID order, buffers) --> request arbiter per group
   APB      --> sf_csr (registers, shadow timing set, init-list RAM, RAS window)

   group g (x2)
     commands:  sf_refresh --> sf_sched --> sf_issue --> PHY, subchannel g of channels 0..4
     writes:    write buffer --> sf_raim parity --> sf_ecc encode --> PHY write data
     reads:     PHY read data --> sf_align --> sf_ecc decode --> sf_raim --> read return buffer

   sf_ras      counters, leaky buckets, marks, channel kill, error log, interrupt
   sf_rebuild  init-list player, maintenance ports, rebuild walk

A read goes like this. The port checks the shape, decodes the address through
its ``sf_map`` and parks the read in its 128-entry read table. When the read
leaves the table it takes a slot in its group's read return buffer, and the
group arbiter hands it to ``sf_sched``. The scheduler opens the row if needed
and picks the RD, ``sf_issue`` drives it to the five channels, and
``sf_align`` collects the five bursts once the read has retired. ``sf_ecc``
decodes each channel, ``sf_raim`` cross-checks the five against parity and
rebuilds at most one, and the line lands in the return slot. R then returns
reads per ID in acceptance order.

A write is simpler. The port collects both W beats into a whole line, and the
line enters its group with its data written to the write buffer in the same
cycle. B goes out at that enqueue. When the scheduler issues the WR, the line
is read back from the buffer, parity is formed and all five channels are
encoded and driven ``wrdata_lat`` cycles after the WR.

Units
=====

============ ========= ==============================================================
Unit         Instances Job
============ ========= ==============================================================
sf_host      1         four AXI4 slave ports, per-ID ordering, per-group arbiters,
                       write data and read return buffers of both groups
sf_map       8         address decode of AR and AW on every port, XOR bank hashing,
                       capacity check
sf_sched     2         read and write queues, blockers, bank and rank timing, two-stage
                       pick, write drain, maintenance entries and conflict check
sf_refresh   2         REFab and REFsb with postpone and pull-in, RAA counters and RFM,
                       hot-row tracker
sf_issue     2         lockstep issue with channel masks, replay buffer, alert retry,
                       write data pipeline
sf_align     2         per-channel read deskew into one stripe, deadline, flush on retry
sf_ecc       2         five RS(10,8) encoders and five erasure decoders, eight codewords
                       each per cycle
sf_raim      2         parity generation, cross-check, channel rebuild, decode events
sf_ras       1         counters, device and channel leaky buckets, marks, channel kill,
                       error log, interrupt, scrub
sf_rebuild   1         init-list player, maintenance ports, rebuild walk and watermark,
                       bandwidth share
sf_csr       1         APB slave, registers, active and shadow timing sets, init-list RAM
============ ========= ==============================================================

Shared types live in ``sf_pkg``. The FIFO, the round-robin arbiter, the RAM
wrappers and the assertion macros are common blocks. RAMs go through
``sf_ram_*`` wrappers that map to ASAP7 macros in synthesis and have
behavioural models for simulation.

Requests and ordering
=====================

The coherence point is the enqueue of a write line into its group. B is sent
there, so a read accepted after B returns the new data. A read takes its
return slot when it leaves the port table, and reads with the same ID leave
the table in acceptance order. An older read therefore always holds a slot
before a younger one with its ID, and running out of slots cannot deadlock.
The scheduler is free to issue reads in any order, and the port puts R back
into order.

A slot is held from enqueue until R has sent the line, which covers the queue
wait, any write batch and the DRAM latency. A port that reads alone at its
full R rate needs about 64 slots in a group. Each port therefore has a
reserved floor of slots in each group (16 after reset) and a cap (80 after
reset), and the slots that no floor reserves form a pool shared by all ports.
A port takes a slot while it holds fewer than its floor, or while it holds
fewer than its cap and the free slots outnumber the floor slots the other
ports have not yet used. A port reading alone reaches its cap, and two ports
whose masters hold ``rready`` low can fill the pool but never the other ports'
floors.

Inside a group, a read records the youngest queued write to its line as its
blocker, and so does a write. An entry can issue only after its blocker has
issued, and blocks again if a retry returns the blocker. Host and maintenance
writes count alike. A read and a write that are in flight together on one
line return the old or the new line, never a mix.

For example, port 0 writes line L and port 1 reads L three cycles after port
0's B. The write is already in the queue, so the read blocks on it and returns
the new data. Had port 1's read been accepted before that B, either value
would be legal.

Scheduler
=========

Queue entries stay allocated until their command retires, ``alert_window``
cycles after issue, because a retry must be able to issue them again. The
pick runs in two registered stages. Stage 1 finds one candidate per bank (the
oldest row hit, else the oldest request), and stage 2 picks one column and
one row command across banks, oldest first among those whose timing is met.
An entry older than ``age_cap`` beats everything except forced refresh,
forced RFM and retry recovery. Writes drain between a high and a low
watermark with a minimum batch, so the bus turns around rarely. The page
policy is open, closed or adaptive.

Maintenance steps (scrub and rebuild) have a 128-entry step table with a
128-line data buffer, 32 read entries and 32 write entries of their own. A step
holds its table entry (line address, dirty bit and age stamp) and its data line
from acceptance to its result, and a read entry while its read is queued. When
the read returns, the write-back waits in the table in arrival order and takes
a write entry only when a write batch drains it. A host write enqueued for a
line after its maintenance read, while the read is in flight, while the
write-back waits or in the cycle it is drained, marks the step dirty, and the
write-back is dropped so the host write wins. That check is made when the
write-back takes its write entry. Once it is in, it is an ordinary write that
later host writes to the line wait behind, and it is never dropped, also not
when a retry returns it. Write-backs go out in the write batches with host
writes. A group starts a batch when host writes reach the high watermark, when
50 write-backs wait in the table, or when the oldest waiting write-back or any
pending write entry passes the age cap, and the batch sends only the writes
and write-backs that were waiting at its start, so a read phase always
follows. Every
maintenance write is a full stripe to every channel in service, exactly like a
host write, which keeps bank state equal on all channels.

We issue two commands per channel and cycle, a row slot and a column slot.
A closed-page line needs an ACT and a column command, and tFAW for x4
devices allows one ACT per cycle per rank, so with a single slot random lines
would stop at half the activate-limited bound.

Refresh and row hammer
======================

Refresh runs per group and rank, same-bank by default. Up to ``postpone_max``
refreshes may be owed and up to ``pullin_max`` sent early while the rank is
idle. At the postpone limit the rank is closed and refreshed ahead of all
traffic. Each bank has an RAA counter that asks for RFM at ``raa_imt`` and
stops ACTs at ``raa_mmt``. The reductions of a REF or RFM apply only when it
retires, and ACTs to its banks wait until then. That way a DIMM that dropped
the REF and gets it again after a retry is never above its maximum. An
eight-entry hot-row tracker per bank forces RFM when a tracked row reaches
``hot_threshold``.

Issue, alert and retry
======================

``sf_issue`` sends every command of a group to subchannel g of every channel
in service in the same cycle. A killed channel gets nothing and an isolated
channel gets only init-list commands. Every command goes into a 64-entry
replay buffer and retires ``alert_window`` cycles after it reached the PHY.

An alert does not say which subchannel or command failed, so a retry covers
both groups. Picking stops and we wait until every alert for issued commands
must have arrived. Read data of retired reads is delivered, the rest is
flushed, and every command of the window goes back to its source (queue
entries, owed REF and RFM, the init-list player). A PREab closes the ranks
that had ACTs and picking resumes. Until every returned write has issued
again, the group issues no read, because a write that reached only some
channels leaves a torn stripe. A channel whose alert is still set after
``retry_limit`` retries in a row is killed, even when another channel is
already killed, so a stuck alert cannot hang the block.

These rules were model-checked in Murphi before the RTL was written. The
retry model document describes the models, the decisions they forced and what
they leave out.

Read path
=========

``sf_align`` keeps a FIFO per channel and a queue of expected reads. A
stripe leaves once every expected channel has data and the read has retired,
or at its deadline with the late channels marked missing. Holding data until
retirement keeps data that a retry will discard away from hosts and from the
RAS unit. A killed channel is not expected, so a dead channel adds no cycles.

Each subchannel carries eight RS(10,8) codewords over GF(2^8), one symbol per
device over two beats. ``sf_ecc`` decodes every codeword with the marks of its
rank and channel: one unknown symbol error without marks, or up to two marked
devices as erasures. An address key mixed into the check symbols makes zero,
stale and misdirected bursts decode as uncorrectable, so a channel stuck at
zero cannot pass as clean data.

``sf_raim`` then erases every channel that is killed, isolated, rebuilding
above the watermark, missing or suspect. With one channel erased it rebuilds
that channel from the other four. With none erased it checks that the five
codewords XOR to zero, and when they do not, it blames a sole correcting or
twice-marked channel and rebuilds it within the limits of the decode rules.
Two or more erased channels make the line uncorrectable. The whole read path
has the same depth in every mode.

RAS
===

``sf_ras`` watches one decode event per group and cycle. A correction of an
unmarked device charges that device's leaky bucket, and a bucket over its
threshold takes a free mark for its group, rank and channel. With both marks
used, further trouble charges the channel bucket, as do suspect lines,
missing bursts and alert retries. A channel bucket over threshold kills its
channel, but only one channel can be killed this way. A second one is logged
and raised as an interrupt and stays in service. The error log is a 32-entry
FIFO read over APB, with lost entries counted.

Patrol scrub walks each group at a programmed interval. Demand scrub follows
host reads that needed an unmarked correction or a suspect-channel rebuild,
behind a recent-line filter and a rate cap. Rebuilds of killed or rebuilding
channels and corrections of marked devices queue no scrub, so a degraded
array does not scrub every line it reads.

Rebuild
=======

Firmware starts a rebuild of a killed channel c. We clear c's marks, isolate
c and let the init-list player send the firmware's list to c alone while the
other four channels carry traffic. To join, both groups stop, close every
bank and refresh every rank, and c returns to the lockstep stream. Each group
then walks its lines in physical order behind its own watermark. A walk step
reads the line with c erased and writes it back as a full stripe under the
same dirty check as scrub. A line that reads uncorrectable is written back as
poison, so it stays uncorrectable until a host writes it and the walk can
move on. A token bucket admits walk steps at the programmed share of data-bus
cycles, up to 50%. When both walks end, c is healthy.

Registers and reset
===================

``sf_csr`` holds the population, address map, two timing sets, refresh and
row-hammer thresholds, scheduler and RAS settings, rebuild control and the
init-list RAM. It forwards the RAS window to ``sf_ras``. A committed shadow
timing set takes effect once both groups are in self-refresh or have stopped
and closed every bank, which the commit arranges itself under traffic.

Reset clears every control register. The PHY sees only NOP slots and the ports
stay not ready until firmware sets ``CTRL.ENABLE``. After any reset firmware
reprograms the block and runs the init list.

RAMs
====

======================= ==================== ========================= =====
RAM                     Size                 Ports                     Count
======================= ==================== ========================= =====
write data buffer       64 x 2048            1R1W, one line per cycle  2
maintenance data buffer 128 x 2048           1R1W, one line per cycle  2
read return buffer      128 x 2048           1R1W, one line per cycle  2
hot-row tracker         128 banks x 8 rows   1R1W                      2
init-list RAM           256 x 64             1RW                       1
======================= ==================== ========================= =====

ASAP7 offers 1RW fakeram macros and small 1R1W fakeregfile macros (64x64,
128x64, 32x46), so we build the 1R1W buffers from fakeregfile tiles.

Budgets
=======

============================= ================================================================
Path                          Budget
============================= ================================================================
line rate per group           one read or write line per cycle, one row and one column command
unloaded read latency         about 28 cycles from AR to the first R beat, equal in healthy
                              and degraded mode
decode pipeline               five stages: syndromes, locate or erasure solve, correct and
                              flag, suspects and cross-check, rebuild and select
write data                    buffer read, then parity and encode, so ``wrdata_lat`` is at
                              least 3
logic per stage (400 MHz, WC) about two 32-bit adds, or a 6:1 mux and a compare
============================= ================================================================

The read latency budget was set before alignment waited for retirement.
Alignment alone now takes at least ``alert_window + 2`` cycles, so the budget
is in question until the latency is measured at the top level.
