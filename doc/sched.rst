=======================
Scheduler and refresh
=======================

Each group has one ``sf_sched`` and one ``sf_refresh``. The scheduler holds every
request of its group until the command that serves it retires, decides which
column command and which row command go out in each cycle, and keeps the bank,
rank and data-bus timing of the group. The refresh unit tells it per rank when a
REF or an RFM is owed and which banks must not be activated.

The scheduler is split into these modules:

======================= =====================================================
Module                  Contents
======================= =====================================================
``sf_sched``            registered picks, column command, write buffer return
``sf_sched_enq``        acceptance, enqueue stage, blockers, ACT of a fresh read
``sf_sched_sides``      both queue sides, entry identifiers to side indices
``sf_sched_queue``      one queue side with stage 1 of the pick
``sf_sched_mode``       read and write modes, write batches, returned writes
``sf_sched_pick``       stage 2 of the pick, its level 2
``sf_sched_level1``     level 1 of stage 2 for one queue side
``sf_sched_hazard``     stage-2 hazard state per bank and rank
``sf_sched_bank``       bank and rank timing counters
``sf_sched_ctrl``       rank busy, pick enable, quiesce, power and join commands
``sf_sched_rank``       refresh, power-down, self-refresh and quiesce per rank
``sf_sched_maint``      maintenance steps, dirty check, maintenance data buffer
``sf_sched_join``       refresh of every rank at a rebuild join
======================= =====================================================

Queues
======

The queue has two sides. The read side holds 128 host entries and 32
maintenance entries, the write side 64 host entries and 32 maintenance entries.
The depths are parameters of ``sf_sched``, set per group from ``sf_top``:

=================== ======================== ======= ===========================
``sf_sched``        ``sf_top``               Default Depth of
=================== ======================== ======= ===========================
``ReadDepth``       ``SchedReadDepth``       128     host read entries
``WriteDepth``      ``WriteBufferDepth``     64      host write entries
``MaintReadDepth``  ``SchedMaintReadDepth``  32      maintenance read entries
``MaintWriteDepth`` ``SchedMaintWriteDepth`` 32      maintenance write entries
``StepDepth``       ``SchedStepDepth``       128     step table and maintenance
                                                     data buffer
=================== ======================== ======= ===========================

The defaults are the package values and also the largest depths allowed. Entry
indices, slots and counts keep their package widths at every depth, so the
issue stage, the host and the data path see the same ports from a reduced
scheduler and need no parameters of their own. The host write side takes the
write buffer's depth because a host write uses the entry of its buffer slot. A
reduced scheduler of 16 reads, 8 writes, 4 maintenance read and write entries
and 8 steps elaborates in Yosys and lints clean in Verilator. The write-back
trigger follows the step depth. It is 50, or half the step table when that is
fewer, so the reduced scheduler starts a batch at 4 waiting write-backs, which
it can reach.
A host write uses the entry whose index equals its write data buffer slot, so
the slot goes back to ``sf_host`` (``wdb_free_valid_o``) in the cycle after the
write retires. Host reads take the lowest free entry.

Requests are accepted into a one-cycle enqueue stage. There we look up the
youngest queued write to the same line (a 32-bit compare against every write
entry that still carries its *youngest* flag, so at most one matches) and record
it as the blocker. A write takes the flag from the write it found. Writes of the
same enqueue cycle count as older than its reads, and the host write counts as
older than a maintenance write-back. An entry is eligible once its blocker has
been picked, becomes blocked again if the blocker is returned by a retry, and
drops the blocker when it retires.

Entries stay allocated until their command retires. The issue stage has a
read lane (``rd_retire_valid_i``, ``rd_retire_i``) and a write lane
(``wr_retire_valid_i``, ``wr_retire_i``), and both can name an entry in the
same cycle, so a read entry usually leaves ``ca_window`` cycles after issue
and a write entry ``alert_window`` cycles after. Write retirements also free
the write buffer slot and go to the maintenance unit for the dirty check and
step completion. ``col_requeue_i`` makes an issued entry pending again with
its original age.

A write returned by a retry may have reached some channels and not others, and
a read of that torn stripe would fail the parity check even if the read is
older than the write. We therefore keep one flag per write entry, set by
``col_requeue_i`` and cleared when the write is picked again. While any flag
is set, no read of either kind is a candidate for the column or the row slot,
and the group stays in write mode. Outside retries the flags are clear and the
pick is unchanged.

Pick
====

The pick has two registered stages, and the second of them runs in two levels.
Stage 1 works per queue side. An older-same-bank matrix (one bit per pair of
entries, set at allocation) gives every entry the answer to "is there an older
eligible request, or an older row hit, in my bank" without comparing ages, so
each bank gets its oldest row hit as the column candidate, and otherwise its
oldest request as the row candidate (ACT when the bank is closed, PRE when
another row is open). Row e of the matrix holds the older entries of the bank
and column e the younger ones, so the bank summaries that an entry needs (any
eligible hit, any over-age request, another pending hit for the page policy) are
OR reductions over both. We never build a per-bank vector from the entries,
because a loop that ORs each entry into its bank's bit turns into a chain
through every entry. When a bank holds a request older than ``age_cap``, its
oldest request is the only candidate, which stops a stream of hits from starving
a miss. The candidate is then qualified by the bank's timing and tagged with an
age class (log2 of its age, class 7 above the cap).

Stage 2 takes one column command from the side of the current mode and one row
command. The row command also comes from the side of the current mode, but when
that side has none to send, an ACT of the other side may take the slot, so the
rows of the next batch are open by the time the mode turns. The other side never
sends a PRE, because the row it would close may still serve the current side.
Stage 2 keeps only the oldest age class present and breaks ties with a rotating
priority, so "oldest first" holds to within a factor of two in age. The row
slot goes, in this order, to a forced rank command (urgent refresh or RFM,
self-refresh entry, quiesce close, power-down exit), an over-age request, a
normal rank command (refresh due, self-refresh exit), any other ACT or PRE of
the current side, the ACT of a host read still in the enqueue stage (see
Unloaded latency), an ACT of the other side, and last a low-priority rank
command (refresh pull-in, power-down entry).

A search over all 160 read and 96 write entries does not fit in the loop from
one pick to the next at 400 MHz, so stage 2 runs in two registered levels.
Level 1 sorts the candidates of each side into groups by their registered rank
and bank group, 32 groups per side, and registers one column winner and one
row winner per group. Within a group it takes the oldest class that stage 1
marked (for the row slot an over-age candidate first) and breaks ties with a
find-first over the entry index, which starts after the entry that last won
that side and slot. A winner is registered with its entry index, its bank
within the group, its class, and the flags that level 2 needs: ACT or PRE,
another pending hit for the page policy, and for a host write whether it counts
toward the host writes of the batch. Level 1 leaves out the candidates that the
busy masks of the picks it knows mark busy (see Timing), the entries that the
column slot took in the two cycles before, and the writes outside the batch as
the batch will stand in the next cycle. On the side that will be out of mode in
the next cycle it keeps only ACT row candidates. The 128 group searches (32
groups, two slots, two sides) are estimated from the cell counts of the
present find-first and field selection at about 260,000 cells per scheduler.
This figure has not been synthesized.

Level 2 looks the bank of each group winner up in the busy masks again, now
with the pick of the cycle before, and then applies the rules above across the
32 groups of each side, with the same class order and a rotating priority over
the groups. The mode, the read hold, the pick enable and the end of the host
writes of a batch are applied here for the whole side, because they can change
between the two levels. The rank commands, the ACT from the enqueue stage and
the fresh row hit (see Unloaded latency) enter level 2 directly, so their
latency does not grow, and none of them moves a rotation. Once a winner is
chosen, its full address and slot are read from its entry by index, outside the
loop.

While the rank controller closes a rank for an urgent REF or RFM, a
self-refresh entry or a quiesce, its registered block (per rank, or per bank
index for a same-bank command) holds back every ACT and every column command
of that rank at level 2. This covers the queue winners, the ACT from the
enqueue stage and the fresh row hit alike, so a stream of fresh row hits can't
keep the PREab or PREsb of the close waiting. The column block spares a row
whose ACT has not yet had its column command (see Ranks).

A rank switch costs the column slot a cycle (RTR, or RTW to another rank), so
a stream of column commands to one rank would keep every column winner of the
other ranks busy for as long as it lasts. Level 2 therefore looks at the walk
steps and the requests past ``age_cap`` of the top class. When such a column
winner is held back only by the rank-switch spacing of a pick that stage 1 has
not seen, the column slot takes no command of a lower class in that cycle. A
lower-class command could then only be in the rank that the column slot last
served, so the slot stays empty for one cycle per switch, and the walk step or
the over-age request goes once the spacing has passed. The host age classes
below the cap get no such hold, because with two or four ranks it would cost
a column slot at nearly every change of the oldest class. The hold covers a
switch spacing of up to four cycles, which stage 1 still passes while the
other rank is busy. Note that RTR and RTW are 2 at every speed bin of the
timing table, and a register programmed to five or more cycles makes stage 1
itself hold the candidate back until the stream pauses.

Compared with a search over all entries in one cycle, three things change.
Oldest first now holds within a rank and bank group at level 1 and across the
groups at level 2, each to within the factor of two of the classes. A group
offers one candidate per side and slot, so when level 2 finds its winner busy,
the other candidates of the group wait a cycle even if one of them could go.
And the page policy counts the other pending hits as stage 1 saw them two
cycles before the pick instead of one, so a hit that arrives in between may
find its row closed by auto-precharge.

Both levels use rotating find-first searches (``sf_ffs``). The hazard state
against the unseen picks sits in ``sf_sched_hazard``.

Unloaded latency
================

A host read accepted in cycle t (``rd_req_valid_i`` and ``rd_req_ready_o``)
sits in the enqueue stage in t+1 and is a queue entry from t+2. Stage 1 takes
it in t+2, level 1 in t+3 and level 2 in t+4. Two shortcuts keep a read that
meets an idle bank as fast as it was with stage 2 in one level.

A read to a closed bank that holds no other entry of the read side has its ACT
taken by level 2 straight from the enqueue stage in t+1, after every queue
candidate and before a low-priority rank command. The blocker is not known yet
at that point, which does not matter for an ACT, because a blocking write goes
to the same row.

A read that hits the open row of a bank holding no other entry of the read
side, and that has no blocker, is offered to the column slot by level 2 in t+3,
one cycle before its entry comes through level 1. We call it the fresh row hit.
Its bank readiness for the next cycle is taken in t+2. It comes after every
column candidate of the read side, only in read mode with the read hold clear,
and not when a maintenance read enters the same bank beside it, because a walk
read would rank above it in stage 1. A read with a blocker goes the normal way,
since whether its blocker has issued is known only in stage 1.

The enqueue stage decides the fresh row hit in t+1 from the open rows that
stage 1 sees in t+2, which already include the picks of t and a recovery
close of that cycle. The check for other entries of the read side looks at the
entries themselves, and the host or maintenance read of the enqueue stage of t
is an entry by then. For example, take a bank open on row 0x100 with nothing
queued. Read R0 to row 0x200 of that bank is accepted in t-1 and read R1 to
row 0x100 in t. R1 finds R0 in the bank and goes the normal way, so it can't
meet R0's PRE in the same cycle. As a second guard, a fresh row hit is
dropped after the choice when the row slot of the same cycle sends an ACT or
PRE to its bank, just as a column command is dropped for a rank command of
its rank.

Both shortcuts are filtered against the picks that their readiness has not
seen, like any other candidate (see Timing).

======================================== ================ =====================
Bank state at acceptance                 ACT on the PHY   RD on the PHY
======================================== ================ =====================
open, row hit, no other read entry       none             t+4
open, row hit, other entries in the bank none             t+5 or later
closed, no other read entry in the bank  t+2              t+2+RCD (t+8)
closed, other entries in the bank        t+5 or later     ACT+RCD
another row open                         PRE t+5, ACT+RP  ACT+RCD
======================================== ================ =====================

The figures in parentheses are for DDR5-6400 (RCD of 6). The RD after the ACT
from the enqueue stage takes the normal way and reaches level 2 in t+5 at the
earliest, which RCD of at least 5 covers.

Timing
======

Every timing register is a spacing in controller cycles. We keep a down counter
per bank for ACT (RC, RP, RFCSB, RFMSB), column (RCD) and PRE (RAS, RTP, WR),
per rank and bank group for RRD_L and the column spacings of the same bank
group, and per rank for RRD_S, REFSBRD, PPD, the four-activate window (four
slot counters), the rank-wide blocks (RFC1, RFM, XS, XP), CPDED and the column
spacings to other bank groups and other ranks (CCD_S, WTR_S, RTW, RTR).

The ``Ranks`` parameter of sf_sched sets how many ranks, from rank 0 up, the
bank state holds. The product holds all four. A layout piece holds fewer, and
the banks of a rank it does not hold then read as closed and never ready. A
population that names such a rank is a configuration error, which the
``RankNotHeld`` assertion flags.

The counters are loaded from the registered picks, so a pick made in cycle p is
seen by stage 1 in cycle p+2. Stage 1 qualifies its candidates for the cycle in
which level 2 takes them, two cycles on, so a bank is ready for stage 1 when
every counter that applies to it is at most two and the four-activate window
of its rank has a slot that is free by then. Level 2 in cycle c therefore sees candidates that were
qualified without the picks of c-1, c-2 and c-3, and it keeps them away from
those three picks: the same entry, the same bank after a row command or an
auto-precharge, the rank after a rank command, and the column and ACT spacings
of the same rank and bank group (CCD, WTR, RTW, RTR, RRD, PPD), with the
four-activate room reduced by the ACTs in flight.

The rank controller, the ACT from the enqueue stage and the fresh row hit still
take the bank state for the next cycle (counters at most one), one cycle before
level 2 takes their command, so they only need to be kept away from the picks
of c-1 and c-2. A rank command that shares the cycle with a column command to
its rank wins, and the column command waits a cycle, because the row slot comes
first within the cycle.

Stage 2 must pick in every cycle at 400 MHz, so its loop from one pick to the
next holds no comparison of a candidate's address with a pick and no search
over the entries. In the cycle of a pick, ``sf_sched_hazard`` decodes the
winner's rank, bank group and bank (and any power-state command or join REFab
sent beside the pick) into registered busy masks:

=============== ======= =====================================================
Mask            Size    Set when
=============== ======= =====================================================
column, reads   bank    auto-precharge, ACT or PRE to the bank, a rank
                        command covering it, or a column spacing within
                        the pick's rank to a read
column, writes  bank    the same, with the spacing to a write
ACT             bank    a column command or a row command to the bank, a
                        rank command to its rank, RRD_L to its bank group,
                        RRD_S to its rank, or no four-activate room left
PRE             bank    a column command or a row command to the bank, a
                        rank command covering it, or PPD to its rank
rank switch     rank    a column command to another rank, while RTR (or
                        RTW from a read to a write) is longer than the gap
                        (per side)
rank-level      rank    any command to the rank, a rank command, a command
                        to the bank index of a same-bank command, or PPD
entry           entry   the column slot took the entry (level 1 only)
group           group   the column slot took a command to the rank and bank
                        group (level 2 only)
=============== ======= =====================================================

A spacing sets a mask only while it is longer than the gap between the pick and
the cycle that looks the mask up. The masks are kept in three sets, which hold
different picks. The table gives each set as it is looked up in cycle c.

========= ============================ ==========================================
Set       Picks held, with their gap   Looked up by
========= ============================ ==========================================
level 2   c-1 (1), c-2 (2), c-3 (3)    every group winner in level 2, by its bank
level 1   c-1 (2), c-2 (3)             every entry in level 1, by its registered
                                       bank, for the level-2 pick of c+1
direct    c-1 (1), c-2 (2)             the rank commands (rank-level masks), the
                                       ACT from the enqueue stage (ACT masks) and
                                       the fresh row hit (read column masks)
========= ============================ ==========================================

The level-2 set for cycle c+1 is the decode of the pick of c against a gap of
one, ORed with the level-1 set of c. It therefore holds every pick that the
level-2 candidates have not seen, whether or not level 1 already filtered them.
The loop is the lookup of each group winner's bank in the level-2 set, which is
a 4:1 selection because the group fixes the rank and bank group, the ready
mask over the 32 groups, the class choice and find-first over the groups, the
selection of the winner's bank fields, and their decode into the three sets.
The search over the entries sits in level 1, between the registered stage-1
results and the level-1 registers, and reads the level-1 set.

A column winner can be offered again until stage 1 sees it issued, which
reaches level 2 in the fourth cycle after the pick. Level 1 leaves out the
entries that the column slot took in the two cycles before. Level 2 takes no
column command from the rank and bank group that the column slot served in the
cycle before, on either side, because level 1 chose the winner of that group
in the same cycle as the pick. This costs no column command that the timing
allows, since two column commands to one rank and bank group are at least two
cycles apart at every legal register value (CCD_L, CCD_L_WR, WTR_L and RTW are
all at least two). A row winner offered again needs no such rule, because a
row command marks its bank busy in the ACT and PRE masks of all three sets. A
column command dropped for a rank command, or a fresh row hit dropped for a
row command to its bank, still sets the masks, its entry and its group, so it
only holds its bank, its spacings and its entry back for three cycles.

The four-activate room of the level-2 and direct sets comes from the counters
of the cycle before. For cycle c it is the room that those counters give for
cycle c, less the ACTs picked in c-1 and c-2, because they have seen the ACT of
c-3. The level-1 set takes the room for the level-2 cycle less the two ACTs it
knows, and stage 1 only asks for a free slot. So the final check still counts
two ACTs in flight, and the earlier checks may pass a candidate that level 2
then holds back, but never hold back one that may go.

For example, take RRD_L of three cycles, which is legal above the minimum of
two. An ACT to rank 0, bank group 3, bank 0 picked in cycle p marks every bank
of that bank group in the level-2 ACT masks of p+1 and p+2, and in the level-1
ACT mask of p+1, so level 1 offers none of the group's ACTs for p+2. In p+3
the gap is three, which RRD_L allows, and from p+4 on the candidates come from
stage-1 results that saw the ACT. Bank 0 stays busy for ACT and PRE from p+1
to p+3, so its own ACT, which can reach level 2 again until p+3, goes out
once. A RD picked in cycle p blocks a PREsb or PREab of the refresh unit to its
rank in p+1 and p+2 through the direct set, and from p+3 the bank's own RTP
counter holds it, because the rank command of p+3 was chosen in p+2 from
counters that have seen the RD.

Auto-precharge closes the bank in our state at once. The bank may be activated
again RP cycles after the first cycle in which an explicit PRE would have been
allowed (RAS after the ACT, RTP or WR after the column command), which is also
what the testbench checker assumes for the implied precharge.

Modes and page policy
=====================

The group is in read mode or write mode, and writes go out in batches so that
each pair of turnarounds is shared by many writes. Read mode ends when one of
these holds:

* the pending host writes reach ``wr_hi_wm``,
* the write-backs waiting in the step table, together with the maintenance
  writes pending outside a batch, reach the write-back trigger (50 with the
  step table of 128),
* a write in the queue, or the oldest write-back waiting in the step table,
  has waited longer than ``age_cap``,
* the reads are down to a trickle (see below).

When read mode ends, the scheduler takes a snapshot of the pending write
entries and counts the write-backs waiting in the step table. The batch may
pick only those entries, and of the host writes among them only as many as
stand above ``wr_lo_wm`` (at least ``min_batch``, or all of them if fewer, when
the batch was started by the trickle rule or by an over-age host write). The
counted write-backs enter the write side one per cycle during the batch, each
into a free maintenance write entry that joins the batch. Writes and
write-backs that arrive during the batch wait for the next one, so a read phase
always follows. Write mode turns back to reads once the batch has sent its host
writes, every counted write-back has entered or been dropped, and every
write-back of the batch has been picked. Stage 1
leaves writes outside the batch out of its candidates. Its results are two
cycles old when level 2 takes them, so level 1 masks them again with the batch
as it will stand in the next cycle, and level 2 drops a host write once the
batch has sent its count of host writes, which the pick of the cycle before
may have completed. Writes returned by a retry are always open.

Read mode starts in the cycle in which the batch's last WR goes out, but the
first read still waits for its bank. A read to a bank that the batch closed
with auto-precharge waits for the write recovery of that bank and ``rp``
before its ACT, and ``rcd`` before its RD. With one bank per rank, for
example, every pending read waits for the bank of the last WR, so at
DDR5-6400 (``wr`` 20, ``rp`` 7 and ``rcd`` 6 cycles) the first RD goes 33
cycles after the last WR, although ``wtr_l`` alone would allow a read of
another bank after 12. A write-CRC alert on that last WR at 33 cycles, the
latest that a write data latency of 19 and an alert delay of 12 give, then
stops the picks in the cycle of that first RD, and the retry drops it. The
retry and the returned WR add about 120 cycles, and the RD after the
returned WR waits 33 cycles again, so the next RD at the PHY comes 189
cycles after the first WR.

A batch may count more write-backs than there are maintenance write entries.
Its write-backs then wait at the head of the table until an entry frees, and
the group stays in write mode meanwhile, because the batch's own write-backs
free their entries ``alert_window`` cycles after their WRs. No rule ends a
batch while write-backs of it are left, neither an empty write side nor the
trickle rule nor reads over the age cap. Those write-backs would start the
next batch at once, and the two modes would then alternate in short phases
with a pair of turnarounds about every 70 cycles. A read therefore waits for
one batch at most. A maintenance write that a
retry returns, or that a batch left pending when it gave way to over-age
reads, counts toward the trigger and joins the next batch. It has entered the
write side, so it is never dropped or checked for dirt again.

For example, with the reset watermarks (48 and 16) and 10 write-backs waiting,
a batch that starts at 48 host writes drains 32 host writes and the 10
write-backs, about 42 column commands between one pair of turnarounds. A
rebuild at a 50% share under host reads alone delivers a write-back every
four cycles, so its batches start every 200 cycles on the write-back trigger.

A group with no eligible read takes a new snapshot in every write-mode cycle,
with every pending host write down to ``wr_lo_wm`` and all of them below it,
so a group that only writes drains everything it holds. A read that becomes
eligible freezes the batch as it stands.

Write mode also ends early when a read has waited longer than ``age_cap`` (once
no write-back of the batch is left), and read mode when a write has. A mode
gives way when its own side is down to a trickle, with fewer than ``min_batch``
requests pending while the other side has at least ``min_batch``. Either switch
waits until ``min_batch`` column commands have been sent in the current mode
(four times that while the own side holds over-age requests), except that a
mode with nothing eligible gives way at once. We apply the minimum batch to
read mode too because otherwise a steady write stream over the cap would switch
modes before any read could be activated. The high-watermark trigger also waits
until read mode has sent as many column commands as the last write batch did,
and, like every other switch, for the four minimum batches while reads are over
age. Under a full write stream the watermark is met again as soon as a batch
ends, and without this wait the reads would get ``min_batch`` slots against a
whole batch of writes. The ages used for the mode decisions are the real ages
of the entries and, for the write-backs in the step table, the age of the
oldest one since its data arrived. Walk entries rank above the age cap in the
pick (see Maintenance) but count only with their real age here, so a
single write-back never turns the group to writes. The age cap on the oldest
waiting write-back is what drains the last write-backs of a walk when the hosts
are idle or only read, since the trigger is then never reached. Write-backs
waiting in the table also count as eligible writes for the mode switch, so a
group whose write side is empty still turns to writes for them.

The trickle rule is for a read port that is held back by its return slots. Such
a port refills the queue at the rate its R channel frees slots, one line every
two cycles, so without the rule read mode would run at half rate until the
write queue reached ``wr_hi_wm``.

The page policy is applied to each column command: open never sets
auto-precharge, closed always does, and adaptive sets it when no other pending
request on the same queue side hits the open row.

Ranks
=====

A rank can have several forced items at once: an urgent RFM, an urgent REF, a
self-refresh request and a quiesce, in that order of urgency. Each of them
blocks the banks it covers, so the block of a rank is the union of all of them,
and each cycle the rank command goes to the first item that has a command
ready. For example, with same-bank refresh an urgent RFMsb of bank index 2
that waits for RP does not let ACTs reach bank index 0 of an urgent REFsb, and
the PREsb of index 0 can go out in the meantime. When nothing is forced, the
rank serves at most one REF or RFM that is due, or a pull-in, in the RFM or
REF item. Every item's readiness is decided at once from the bank summaries,
and a find-first over the four items takes the rank command with its priority
level, or the self-refresh entry.

* An urgent REF or RFM blocks ACTs and column commands to the banks it covers,
  sends PREab (or PREsb for the bank index) as soon as RAS, RTP, WR and PPD
  allow, and then the REF or RFM. A row whose ACT has not yet been followed by
  a column command is exempt from the column block until that command.
* A REF or RFM that is due but not urgent is sent when its banks happen to be
  closed, or, when the rank has nothing queued, after closing them.
* A pull-in is sent only when the rank has nothing queued.

A rank counts as queued while it has a pending entry, and also while a
request or write-back for it is in the enqueue stage and for one cycle after,
because the queue's rank summary is registered and sees a new entry two
cycles after its enqueue stage.

* ``sched_cfg.sr_req`` closes the rank and sends SRE. The rank stays in
  self-refresh until the bit is cleared, then SRX is sent and the rank waits
  XS. Requests to the rank wait meanwhile.
* With ``pd_idle`` nonzero, a rank that has had nothing queued and no command
  for ``pd_idle`` cycles gets PDE, and PDX as soon as a request, a refresh or a
  close arrives for it.

PDE and SRE wait for ``enable_i`` (``CTRL.ENABLE``), and the idle timers stay
at zero until it is set, because firmware programs these settings before the
init list has reached the DIMMs. Refresh needs no gate of its own, since
``sf_refresh`` owes nothing before enable. Exits are not gated, so a rank can
still drain its queue after ENABLE is cleared. Ranks outside the population
get no command at all.

The column exemption of an urgent REF or RFM matters most at ``raa_mmt`` 1 and
``hot_threshold`` 1, where the ACT itself makes the RFM urgent. If the block
also held back the column command that the ACT was sent for, the row would be
closed unused, the RFM would take the count back below ``raa_mmt``, and the same
request would send the same ACT and RFM again forever. The row stays open for
RAS anyway, so its first read or write delays the RFM by a few cycles at most. A
row opened for the other queue side during a write batch can still be closed
before its column command, and its request then activates it again once the RFM
has retired.

A quiesce blocks ACTs and column commands, closes every open bank with PREab,
and raises ``quiesce_ack_o`` once every bank is closed, no entry is issued and
unretired, the pick pipeline is empty, no retry is running and every row
command has retired. The queue entries hold the column commands until they
retire, but no entry holds a PRE, REF or RFM, so the acknowledge waits until
33 cycles have passed since the last row command. That is past its latest
retirement at the largest legal CA_WINDOW (32), because the scheduler does not
see the programmed window. A retry freezes retirement, but it returns every
command still held before the picks resume, and the acknowledge also waits for
that. While the acknowledge is high no
command is picked. ``banks_closed_i`` marks the banks of every rank that is not
in power-down or self-refresh closed, and treats that moment as their PRE.
``pick_stop_i`` in cycle n gives NOP slots from cycle n+1, and the pick resumes
two cycles after the stop, the recovery close and the last requeue have ended,
so that level 1 again holds winners from stage-1 results that have seen the
closed banks and the returned entries.
``close_ok_o`` tells the issue stage, per rank, that its recovery PREab may go
out. It is set when every bank counter of the rank and its tRFC, tRFM, tXP,
tXS and tPPD counters have run out, whether we think the bank open or closed,
because a returned command may have left the DIMM in another state.

Maintenance
===========

A step (``mnt_req_i``) takes a free entry k of the 128-entry step table and line
k of the maintenance data buffer, and keeps both until it reports its result.
The table entry holds the line address, the step's kind, a dirty bit and the
flags of the read data. A step is accepted only when a maintenance read entry
is free as well, and its read enters the read side in that entry. The read is
issued with ``maint`` set and ``slot`` = k, and every maintenance column
command carries the step's kind (host column commands carry kind 0). The read
entry is free again when the read retires.

When the data path writes line k (``mdb_wr_valid_i``), the write-back joins a
queue of waiting write-backs in arrival order, with the cycle of its arrival as
its age stamp (16 bits). It takes no write entry yet. A write batch drains the
waiting write-backs from the head of that queue, one per cycle, and each one
takes a free maintenance write entry at that point. The dirty check is made
there: if a host write to the line was enqueued after the step's read, while
the read was in flight, while the write-back waited, or in the drain cycle
itself (the host write in the enqueue stage is compared too), the write-back is
dropped and the step reports ``MNT_DIRTY`` once that host write has retired.
Otherwise the write-back enters the write side and is from then on an ordinary
write. A later host write to the line records it as its blocker, and it is
never dropped, also not when a retry returns it. The step reports
``MNT_WRITTEN``, or ``MNT_UE`` for a line that read uncorrectable, when its
write-back retires. A rebuild step still writes an uncorrectable line back,
with poison, so it reads UE until a host writes it. A patrol or demand scrub
step that reads uncorrectable never waits, writes nothing and reports
``MNT_UE`` as soon as its data has arrived. The poison flag travels in the top
bit of ``sched_col_t.slot`` of the maintenance WR, next to the seven bits of
the data buffer line.

Note that a host write to the line of a waiting write-back finds no write to
block on, because the write-back is not in the queue yet. The dirty bit is
what keeps the host write from being overwritten, so the table entry must stay
until the drain. For example, a walk read of line L returns and its
write-back waits for a batch. A host write to L enqueued 20 cycles later sets
the dirty bit, and when the batch reaches the write-back it is dropped. A host
write enqueued one cycle after the drain finds the write-back in the queue and
waits for it.

The age of the oldest waiting write-back is the stamp's distance to the
current cycle, which wraps after 65,536 cycles. We therefore also count the
half-periods of the stamp (every 32,768 cycles) that the waiting write-backs
see. A write-back that has seen two counts as older than any age cap, so its
age saturates and a long quiesce or self-refresh can't make it look young
again. Because write-backs leave the queue in arrival order, those that have
seen at least one half-period, and those that have seen two, are always the
oldest ones of the queue. Two counts of them are kept instead of one per step.
At a half-period the first count takes every waiting write-back and the
second takes the first count, and each count loses one when the head leaves
while it is not zero. The head has seen two half-periods exactly when the
second count is not zero. For example, with 10 write-backs waiting at a
half-period and 4 more arriving before the next one, the counts are 10 and 0
after the first half-period and 14 and 10 after the second, less the
write-backs drained in between.

The pick ranks entries by source. A walk step goes ahead of every host
request in both pick stages, because its share is a requirement and its token
bucket already caps what it takes. A patrol or demand scrub step goes ahead of
host requests younger than ``age_cap`` and behind those past it. Every queue
entry keeps a walk bit, set from the step's kind when its read or write-back
enters the queue. In stage 1 each bank offers, in this order, its oldest walk
entry, its oldest entry past ``age_cap`` (host or scrub), its oldest scrub
entry, and only then its oldest row hit or oldest request. Stage 2 takes the
oldest class among the candidates (within each rank and bank group at level 1,
then across the groups at level 2), and the classes above the host age classes
are, from the top, walk, past ``age_cap`` and scrub. The over-age flag that
wins the row slot ahead of normal-priority rank commands is set on the top
class only when that class is walk or past ``age_cap``, so a walk ACT also
goes ahead of an over-age host ACT. A walk step's read therefore waits only
for bank timing, and its write-back only for the next write batch, never
behind a full host queue.

A scrub step, in turn, can hold a host read back only until the read passes
``age_cap``. From then on the read waits for older requests past the cap in
its bank, a write batch already under way, a refresh of its bank and its own
row change, whatever the patrol interval. For example, with patrol at
INTERVAL 1 a step is pending in nearly every bank, and a host read that
arrives behind it is picked once its age reaches ``age_cap``. The
bound on a host read's delay that follows is given under Patrol in the
Saalfeld-RAIM interface specification. Giving every over-age
host request its turn with walk steps as well was tried and cut the walk
below its share under a read and write mix, which is why the walk keeps the
top class.

The data buffer is 128 lines of 2048 bits behind ``sf_ram_1r1w``. ``sf_issue``
reads it with ``mdb_rd_en_i`` and gets the line in the next cycle.

Sizing
------

A step holds its table entry and data buffer line from acceptance to its
result, so by Little's law the entries in use equal the step rate times the
step lifetime, and we size for the peak rather than the mean. At the largest
share (SHARE 64, a step every four cycles per group) the lifetime is the read
(queue wait, then RD to data at the buffer), the wait in the table for a batch,
and the write (queue wait in the batch, then WR to retirement after
``alert_window``).

=============================== ======= ==========================================
Resource                        Per     Sized for
                                group
=============================== ======= ==========================================
step table, data buffer lines   128     up to 103 steps in flight at SHARE 64,
                                        where a table of 64 held the walk to 0.14
                                        to 0.19 lines per cycle
maintenance read entries        32      the reads in flight, which reach 32 at
                                        SHARE 64 (see below)
maintenance write entries       32      a batch of 50 write-backs, which recycles
                                        them as its WRs retire
write-back trigger              50      a pair of turnarounds every 200 cycles at
                                        a 50% share
=============================== ======= ==========================================

With host reads only, a batch starts when 50 write-backs wait, which at one
every four cycles is every 200 cycles. A write-back waits 100 cycles for its
batch on average and up to 200. The batch drains about one write-back per
cycle, and an entry is free again about 30 cycles after its write-back took it
(``alert_window`` of 24 and the pick and issue stages), so 32 entries roughly
keep up with the drain.

The statistics are printed in simulation with ``+sched_stats``, per window of
4096 cycles and per scheduler: steps completed, mean and peak table entries in
use, the lifetime from Little's law, the number of write batches, the peak
maintenance read and write entries in use, and the cycles counted by the three
observation counters (see Verification). In ``test_rebuild_share`` (seed 73)
and ``test_rebuild_share_mix`` (seed 1), run by ``make test-top`` with the
statistics added by hand, the figures per window while the walk runs at its
share are:

=========== =========== =========== ======== ========== ========
SHARE       steps per   entries in  peak     lifetime   write
            window      use (mean)  entries  (cycles)   batches
=========== =========== =========== ======== ========== ========
13          185 to 217  18 to 20    31 to 34 357 to 422 7 to 8
32          500 to 550  39 to 42    60 to 66 299 to 344 10 to 11
64          1000 to     53 to 61    71 to 87 208 to 248 20 to 21
            1050
64, mix     1013 to     57 to 63    77 to    230 to 249 30 to 34
            1058                    103
=========== =========== =========== ======== ========== ========

The table never refused a step in these runs. At SHARE 64 the read entries
were all taken in every window, and a step waited for one in 47 to 435 cycles
of a window with host reads only and in 243 to 958 with hosts reading and
writing (up to 1,829 in the first windows of the walk). The walk still reaches
its share (0.2496 to 0.2513 lines per cycle against 0.2500), because the token
bucket keeps the steps it could not send. Write-backs waited in the table with
every write entry taken in 270 to 527 cycles of a window with reads only and
138 to 261 with the mix.

With host reads only at SHARE 64 every batch holds exactly 50 write-backs,
with 5.0 pairs of turnarounds per 1,000 cycles. A pair costs about 22 cycles
in this traffic (11% of the cycles), and 19% of the cycles wait on timing, so
the data bus is 70% busy, below the 80% the specification asks for (see Known
issues).

Refresh unit
============

``sf_refresh`` counts what each rank owes. A timer per rank adds one REF every
REFI cycles, or in same-bank mode one REFsb per bank index, so a same-bank
interval owes ``1 << bank_log2`` REFsb. The limits scale the same way:
``postpone_max`` intervals may be owed and ``pullin_max`` sent ahead.

=============== ============================================================
Output          Meaning
=============== ============================================================
``ref_due``     at least one REF (REFsb) owed
``ref_urgent``  one more interval would pass the postponement limit
``ref_pullin``  nothing owed and the pull-in limit not reached
``ref_bank``    next bank index of the same-bank set
``rfm_due``     a bank's RAA count reached ``raa_imt``
``rfm_urgent``  a bank's RAA count reached ``raa_mmt``
``act_block``   bank at ``raa_mmt``, or a REF or RFM covering it in flight
=============== ============================================================

A REF counts as sent when it is picked (``row_issue_i``) and as owed again when
a retry returns it (``row_requeue_i``). A returned REFsb whose bank index is
still marked in the current set clears that mark, so the set sends it next.
When the set has already wrapped (bank index 3 of four returned after it
completed the set, for example), the index is kept in a separate redo mask
instead, and ``ref_bank`` names the lowest redo index until it has been sent
again. Without this the DIMM that dropped the command would fall one REFsb
behind on that bank index for good. A REFsb returned in the cycle in which
another REFsb of the same rank is picked is taken first, and the pick is then
applied to the set or the redo mask, so neither is lost. ACTs add to the bank's
RAA count when picked. The RAA reductions (``raa_ref_dec`` for a REF,
``raa_imt`` for an RFM) are applied when the command retires, and ACTs to its
banks wait until then. Nothing is owed while a rank is absent, disabled or in
self-refresh, and the count starts again from zero after SRX.

The hot-row tracker keeps eight (row, count) pairs per bank in a 128-line RAM
(``sf_ram_1r1w``, 272 bits a line). An ACT reads its bank's line, the next
cycle finds the row or else the pair with the lowest count, and the cycle after
writes the line back with that pair set to the row and its count plus one
(space-saving, so a tracked count never undercounts its row, and an untracked
row has at most the lowest count). A count that reaches ``hot_threshold``
marks the bank hot, which stops ACTs to it and asks for an urgent RFM. A
retired RFM empties the lines of the banks it covers. Each rank also counts
its retired refreshes in REFsb units (a REFab counts one per bank index), and
when the count reaches ``window_refs`` refreshes the lines of that rank are
emptied (zero turns the window off). Because ACTs to one bank are at least RC apart, a line is never read
while its own update is in flight.

Testbench
=========

The unit testbench in ``dv/unit/sched`` drives ``sf_sched`` and ``sf_refresh``
together. It models the issue stage (WRs retire ``alert_window`` cycles after
the command and everything else ``ca_window`` after, reads and writes out of
order with each other and both in one cycle when due, and a retry that stops the pick, returns every command in the
window and closes the banks), the data path of maintenance steps (the line is
written some cycles after the read retires, one in eight uncorrectable) and the
host buffers. A timing checker written from the timing table of the
specification checks every register as a minimum spacing between command
cycles, the four-activate window, bank state (no ACT to an open bank, no
column command to a closed bank or another row, no PRE before RAS, RTP or WR)
and the refresh limit, per rank and in same-bank mode per bank index. It
flags any rank command before enable. It also keeps each bank's RAA count and each row's activations since the
bank's last RFM, and flags an ACT that passes ``raa_mmt`` or ``hot_threshold``.
A PDE, or a REF sent with nothing owed (a pull-in), is flagged when its rank
has an unissued request that was accepted three or more cycles earlier.
The scoreboard checks that every read and write retires
once, that no request issues before its blocker, that no read issues while a
write returned by a retry has not issued again, that maintenance write-backs
carry the right slot, poison and data, that host column commands carry kind 0
and maintenance commands their step's kind, and that every step reports the
expected result. Run it with ``dv/unit/sched/run.sh``.

Results
=======

The bench figures of this section were measured with stage 2 in two levels.
Where a figure of the single-level pick is kept for comparison, the text says
so. The top-level figures under Random closed-page lines were measured with the
single-level pick except for the last column of its seed table, and the step
figures under Sizing were measured with the single-level pick and are to be
measured again. With two levels, ``test_read_latency`` measured 28 cycles
from AR to the first R beat on a row hit and 32 on a closed bank, healthy and
with a channel killed, as the latency table of the interface specification
gives.

``dv/unit/sched/run.sh`` builds the testbench with Verilator (assertions on)
and runs 48 fixed seeds with ``+verilator+rand+reset+2``, the last seven on
two more models with the layout's reduced depths, three of them with one rank
held. The sparse, ``fresh``, ``switch``, ``urgent`` and throughput runs take
20,000 cycles, the random, ``quiesce`` and reduced runs 14,000, the retry, ``retry_write``,
``collide``, ``late_enable``, ``aged``, ``onebg``, ``behind`` and ``turn``
runs 10,000 and ``wb_wrap_28`` 70,000.
The two ``sparse`` runs send a read every 12 cycles and a write every 25 on
average to two ranks with a power-down timer of 1 to 6 cycles, so requests
keep arriving while a rank is on its way into power-down or a pull-in.
The random runs draw the population (1, 2 or 4 ranks, 2 to 8 bank groups, 1
to 4 banks), a timing set between the DDR5-4800 and DDR5-6400 values of the
timing table, the page policy, watermarks, minimum batch, age cap, power-down
timer, refresh mode and limits, RAA thresholds and the alert window. They offer
reads and writes at up to one each per cycle, a quarter of them to 16 hot
lines, plus maintenance steps. Even seeds park rank 1 in self-refresh for 1,500
of every 8,000 cycles, each random run quiesces once, and the retry runs stop
the pick about every 2,000 cycles and return everything in the window. The
``retry_write`` runs start a retry shortly after write commands, so that
returned writes are common. The ``collide`` run is a random run that offers
a maintenance step in 20% of cycles, the highest rate the random runs draw.
In a quarter of the cycles in which write-backs wait in the step table, it
sends a host read of the oldest one's line, so that some reads meet the
write-back in the enqueue stage in the cycle a batch drains it and must wait
for its WR. One host write in eight goes to the line of a waiting write-back,
which must then be dropped. The testbench sees the drain in the scheduler's
maintenance unit and decides from its own record of host writes whether the
write-back is dirty. The run fails when no read met a drain or no host write
went to a waiting line. The ``collide_read_only_24`` run is the same with
reads only (in 40% of cycles), a maintenance step in 1% of cycles and an age
cap of 128. A batch then often holds a single write-back, and the group leaves
write mode one cycle after that write-back takes its write entry, before its
WR, so the write-back waits for the next batch. The run fails unless such a
batch left behind a write-back that a read had met in the enqueue stage, and
that read must wait for it through the read phase. In that run the reads of
a waiting line are drawn in a quarter of all cycles, so many of them queue in
the line's bank while the write-back waits, and a read that met the drain
often sits behind them until the write-back has passed the age cap and sent
its WR. The ``collide_drain_24`` run therefore sends the read of the oldest
waiting line only in cycles in which the group is in write mode or enters it,
so that it meets most drains with no older read of its line ahead of it.
The ``late_enable`` runs hold ``CTRL.ENABLE``
clear for 3,000 cycles with a 16-cycle power-down timer and a self-refresh
request already programmed.

The ``aged`` run writes a line in every cycle and reads sequential lines of
other rows (the writes start 256 rows above the reads, so no read waits on a
write to its line), with ``wr_hi_wm`` 60, ``wr_lo_wm`` 56, ``min_batch`` 4 and an age
cap of 128 cycles. Every write batch then takes about eight writes from a full
write queue while reads wait past the age cap. The run fails when a read
phase ends with fewer than four minimum batches (16 reads) while a read that
has waited more than 64 cycles past the age cap is still queued. With the
high-watermark turn that did not wait for over-age reads, 498 of its 515 read
phases ended short. The two ``onebg`` runs send open-page reads to two rows
of each bank of bank group 3 only, with a REFI of 300 cycles and
``postpone_max`` 1, so ACTs and RDs of that bank group follow each other at
RRD_L and CCD_L and urgent refresh closes the rank right behind a RD. Seed 26 runs all-bank and seed 27 same-bank refresh. They fail unless
they saw ACT pairs at exactly RRD_L, RD pairs at exactly CCD_L and refresh
closes within RTP plus two cycles of a RD to a bank they close. With the bank
masks of the hazard state held clear, ``onebg_26`` flags an ACT one cycle after
another ACT of its bank group in cycle 4, and with the rank commands left
unfiltered it flags a PREab two cycles after a RD against an RTP of four.

The ``wb_wrap_28`` run keeps one write-back waiting in the step table through
a self-refresh that outlasts the period of its 16-bit age stamp. It has one
rank, no host writes and an age cap of 2,000 cycles. The bench sends a single
rebuild step, whose line is written back even when it reads uncorrectable. In
the cycle after the step's RD, ``sched_cfg.sr_req`` sends rank 0 into
self-refresh and host reads of sequential lines start, so reads are queued
before the step's data arrives. The group then stays in read mode,
because its reads are eligible and it has sent only the step's RD, fewer than
``min_batch`` (8). The request is cleared once the write-back has waited
65,636 cycles. After SRX the read phase may end when it has sent four minimum
batches (32 column commands, since the queued reads are over age), and the
write-back is then 65,798 cycles old, 262 modulo 2^16. The run fails unless
write mode starts within two cycles of that RD, one cycle for the mode unit to
count the RD and one for the mode register to turn. It also fails when write
mode comes earlier, when anything else waits in the table at the end of the
hold, or when the age modulo 2^16 is not below the age cap, because the run
would then not test the wrap. On the tree, write mode starts two cycles after
that RD. We also ran it on a copy of the tree in which the waiting write-back
is over the cap only by its stamp difference (``seen_two_q != '0`` removed
from ``wait_aged_o``). There it failed on its own check, with no write mode
two cycles after the read phase could end, and write mode came 1,740 cycles
later, when the stamp difference reached the age cap.

Five runs work cases of the two-level pick through. The two ``fresh`` runs
offer a read in 70% of the cycles, each to the next of the 32 banks on the
row that bank has open, so a read nearly always meets its bank idle and goes
as a fresh row hit. Refresh keeps the DDR5-6400 interval with
``postpone_max`` 1 and no pull-in, so every REF is urgent when it becomes due
and its close must get past the fresh row hits. Seed 48 refreshes all-bank
and seed 49 same-bank. The timing checker's refresh limit is the check, and
a run fails when fewer than half of its reads went as fresh row hits. The
``behind_50`` run visits one bank every 20 cycles. When the bank is open on
row X, it sends a read to row X+1 and in the next cycle a read to row X,
with the first read from the host and from a patrol step in turn. A closed
bank gets a read that opens it. The bank-state check is the check, and the
run fails with fewer than 100 such pairs. The ``switch_51`` run streams host
row hits to rank 0 of two ranks, one read per cycle, sends one read in 50 to
a random bank of rank 1, and offers a walk step in rank 1 in 3% of the
cycles, with an age cap of 128. It fails when the column slot never held for
a rank switch, when a walk read waited more than 256 cycles for its RD, or
when a rank-1 host read waited more than the age cap plus 256. The two
``turn`` runs send reads and writes, 40% of the cycles each, to two rows of
each bank of bank group 3, with ``wr_hi_wm`` 6, ``wr_lo_wm`` 2,
``min_batch`` 2, a REFI of 300 cycles and ``postpone_max`` 1. They count a
column command that follows the last command of the other mode to its bank
at exactly WTR_L or RTW, and refresh closes within RTP plus two cycles of a
RD to a bank they close, and they fail unless both happen.

The two ``urgent`` runs send closed-page reads (60% of the cycles) and writes
(30%) to three rows in each of bank indices 0 to 3 of bank group 0, with
same-bank refresh, a REFI of 544 cycles, ``postpone_max`` 1, no pull-in and
``hot_threshold`` 21, so hot-row RFMsb become urgent beside urgent REFsb of
other bank indices. The bench fails on an ACT to a bank index that an urgent
REF or RFM of its rank has covered in both of the two cycles before, and when
no urgent REF met an urgent RFM of another bank index. The ``quiesce`` runs are
random runs that quiesce every 600 cycles, ``quiesce_retry_58`` also with a
retry about every 300 cycles. At each acknowledge the bench fails when a column
or row command is still unretired in its model of the issue stage, or when a
retry is running. The model retires a row command ``ca_window`` cycles after
the PHY, with ``ca_window`` drawn from 2 to ``alert_window``.

We also ran ``switch_51`` on a copy of the tree with the rank-switch hold
removed. Its walk reads then waited up to 4,917 cycles and its rank-1 host
reads up to 10,980, against 103 and 230 on the tree.

All 48 runs end with zero timing violations and zero scoreboard errors, every
request retired exactly once and the scheduler idle. At each quiesce
acknowledge every bank was closed and no column or row command was unretired. The
throughput runs use one rank (or the stated number), eight bank groups of four
banks and the DDR5-6400 timing set.

=================== ================================================ ==========
Run                 Measure                                          Result
=================== ================================================ ==========
``seq_read``        data-bus utilization, sequential reads, open     0.970
``seq_write``       data-bus utilization, sequential writes, open    0.962
``seq_mix``         data-bus utilization, one reading and one        0.762
                    writing port with the return-slot model
``closed_1rank``    ACT rate / activate-limited bound (1.0)          0.970
``closed_2rank``    ACT rate / min(2 x 4 / FAW, 1 line per cycle)    0.973
``closed_4rank``    ACT rate / min(4 x 4 / FAW, 1 line per cycle)    0.962
``aged_25``         read phases, of them shorter than four minimum   263, 0
                    batches with over-age reads waiting
``onebg_26``        ACT pairs at RRD_L, RD pairs at CCD_L, refresh   169, 2,332,
                    closes within RTP + 2 of a RD (all-bank)         28
``onebg_27``        the same, same-bank refresh                      1, 4,142,
                                                                     109
``wb_wrap_28``      write-back age when read mode may end (modulo    65,798
                    2^16), cycles from then to write mode            (262), 2
``fresh_48``        fresh row hits of the reads, REFab sent          10,298 of
                                                                     14,086, 12
``fresh_49``        the same, REFsb sent                             12,584 of
                                                                     14,056, 48
``behind_50``       reads one cycle behind a miss to their bank      372
``switch_51``       longest wait of a walk read and of a rank-1      103, 230,
                    host read, walk share of the column commands,    0.079,
                    cycles held for a rank switch                    1,086
``turn_52``         picks at a mode turn, refresh closes near a RD   24, 7
``turn_53``         the same                                         56, 13
``urgent_54``       cycles with an urgent REFsb and an urgent RFMsb  43
                    of another bank index in one rank
``urgent_55``       the same                                         89
=================== ================================================ ==========

Before this change, with stage 2 in a single level, the bench gave 0.970, 0.962, 0.755, 0.957,
0.968 and 0.960 for the six throughput runs, 261 read phases, and 186, 2,180
and 25, and 2, 4,163 and 103 for the ``onebg`` runs. A first version of the
rank-switch hold that held for any top-class winner cut ``closed_2rank`` to
0.838 and ``closed_4rank`` to 0.803, which is why it now holds only for walk
steps and requests past the age cap.

The ``seq_mix`` run models the sequential mix of the top-level test for one
group: one port reads with a quota of 32 return slots, each held from enqueue
until the line has gone out on R (24 cycles after the RD at the earliest, one
line every two cycles), and one port writes a line every two cycles, two banks
ahead of the reads. It reached 0.789 before write batches took a snapshot,
0.755 with stage 2 in one level and 0.762 with two. In this traffic the reads run out after a few column commands,
so most batches start on the trickle rule and take only ``min_batch`` host
writes, and each short batch costs a pair of turnarounds. Its limit remains
the read port, which never has more than 32 lines between enqueue and R.

The ``sparse`` runs checked 81 and 244 PDEs and 68 and 57 pulled-in REFs
against the requests of their ranks.

In the throughput runs the longest wait from enqueue to issue was 275 to 495
cycles against an age cap of 512. The random runs are overloaded on purpose
(about two requests offered per cycle, and the hot lines pile up in a few
banks), so their longest wait measures the backlog of the busiest bank rather
than the age cap. It reached up to 7,185 cycles against age caps of 154 to
1,001. In the runs with the thresholds set, the peak RAA count never passed
``raa_mmt`` and the peak row count never passed ``hot_threshold``, and most
runs reached them.

Random closed-page lines
------------------------

The closed-page runs measure over the last 15,000 of their 20,000 cycles,
about ten refresh intervals, and print a read-side account from the
scheduler's observation points (listed in the top-level verification
document). ``test_random_closed_page`` prints the same account at the top
level over eight refresh intervals (12,480 cycles at DDR5-6400), and its
figure there was eleven points below the bench's. The table compares
``closed_1rank`` with seed 1 of the test (one rank, groups 0 and 1) before
and after the return-queue change described in the host specification, all
measured with ``make test``.

======================================== ============ ============ ============
Per cycle, per group                     bench        top before   top after
======================================== ============ ============ ============
lines (ACTs) per cycle                   0.957        0.842, 0.811 0.890, 0.863
pending reads, mean                      103.2        29.4, 25.9   41.6, 37.8
pending reads, least                     45           1, 2         6, 1
row candidates with their timing met     12.20        3.93, 3.45   5.29, 4.80
slots held by lines waiting for R        none         69.6, 71.7   57.4, 60.7
slots held by lines behind their ID      none         6.3, 7.6     5.0, 6.0
row slots with a ready bank and no ACT   0.7%         9.6%, 12.1%  5.9%, 7.9%
row slots lost to tRRD                   1.3%         1.6%, 1.8%   2.3%, 1.6%
row slots lost to tRC                    0.4%         1.9%, 2.7%   1.2%, 1.9%
row slots lost to tFAW or refresh        0.0%         0.0%         0.0%
======================================== ============ ============ ============

A bench read frees its return slot when it retires, so the bench keeps about
100 reads pending. At the top level a read holds its slot until R has sent
its line, and the four ports' R channels together move two lines per cycle,
exactly what the two groups can read out of their return buffers. Each port
used to offer only the head of its return queue, so a head that waited for a
busy group left the other group's read-out idle. The R channels then fell
behind, about 70 of each group's 128 slots held lines waiting for R, and
fewer than 30 reads were left to the pick. With that few, one row slot in ten
went without an ACT although a closed bank with a pending read looked free
of every limit, against 0.7% in the bench. That class also holds banks whose
ACT was picked in the two cycles before, which the bank state does not show
yet, and the account does not split it further. tFAW, refresh and the bank spread after the map (quietest bank
0.75, busiest 1.33 of the mean) cost almost nothing, and slots held by lines
waiting behind an older read of their ID stayed near 7.

Each port now offers a line to each group from a three-entry queue. Every
seed passes, the lowest at 86.8% (seed 4, one rank):

=============== ======= ===================== ===================== =====================
Seeds           Ranks   Before (mean, %)      After (mean, %)       Two levels (mean, %)
=============== ======= ===================== ===================== =====================
1, 4, 7         1       82.7, 83.1, 83.4      87.7, 86.8, 86.9      86.6, 87.0, 87.1
2, 5, 8         2       84.9, 85.1, 85.6      88.8, 89.5, 89.4      87.7, 87.7, 89.2
3, 6, 9         4       85.4, 85.1, 84.7      91.0, 89.9, 87.0      89.0, 87.6, 87.5
=============== ======= ===================== ===================== =====================

The last column was measured with stage 2 in two levels, the others with it in
one level. With two levels every seed still passes, the lowest at 86.6% (seed
1, one rank), and the lowest group at 85.5% (seed 7, group 0).

The R channels remain the limit at the top level, with 38 to 67 slots per
group still held by lines waiting for R and 30 to 62 reads pending, which is
why the top level stays several points below the bench.

Not built yet
=============

* The quiet ``alert_window`` before PDE and SRE, which needs the alert window
  and the idleness of the other group in the scheduler, or a hold in
  ``sf_issue``.
* ``mnt_done_o.mismatch`` is always zero, because the parity mismatch of a
  step is not passed to the scheduler.
