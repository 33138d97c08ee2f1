=====================
Host front end design
=====================

sf_host terminates the four AXI4 ports and feeds the two group schedulers with
whole lines. Every port has its own read side and write side, and every group
has a read arbiter with its read return buffer and a write arbiter with its
write data buffer. The AXI rules it implements (shapes, responses, limits,
ordering) are given in the interface specification under host interface rules
and are not repeated here.

======================== ===================================================================
Module                   Contents
======================== ===================================================================
``sf_host``              four ports, two groups and the wiring between them
``sf_host_rd_port``      AR shape check, ``sf_map``, read table, R channel
``sf_host_rd_table``     128-entry read table with the per-ID chains, the two group offers and
                         the return queue
``sf_host_rd_out``       landing register and three-line output stage of one port
``sf_host_rd_group``     return buffer slots, per-port floors and caps, read arbiter, return
                         buffer
``sf_host_wr_port``      AW shape check, ``sf_map``, AW FIFO, line assembly, B FIFO
``sf_host_wr_group``     write buffer slots, write arbiter, write data buffer
``sf_map``               address decode, one registered stage
``sf_host_free``         bitmap free list with a stable registered candidate
``sf_host_pick``         round-robin pick from a rotating start
======================== ===================================================================

Address decode
==============

Each port has one ``sf_map`` for AR and one for AW, eight in all. In the
handshake cycle it picks every coordinate bit from the line address
(``addr[47:8]``) with its 6-bit select and compares the line address against
the capacity mask. In the same cycle it masks the row to ``ROW_BITS``, XORs
the masked row into the bank group and bank bits, and clears every bank
group, bank and rank bit beyond the population. The result is registered. The
masks are registered from POP, so firmware changes POP and the map only while
the ports are idle.

With the reset map and one rank of 16 Gb devices, line address ``0x00002A7``
(byte address ``0x2A700``) decodes to group 1, bank group 3, column 0x2A and
bank 0, row 0. The capacity is ``2^(1 + 0 + 3 + 2 + 16 + 7) = 2^29`` lines, so
any set line address bit from 29 up gives DECERR.

Reads
=====

An AR is accepted while the port has fewer than 128 reads outstanding, so the
read table (also 128 entries) always has room when the decoded read arrives
in the next cycle. The shape check runs beside the decode and the capacity
check inside it. A read that fails either still takes a table entry, marked
as an error read. It never touches a group, and it returns ``arlen + 1`` beats
(two for DECERR) with data zero, in its place among the reads with its ID.

Every table entry sits on two chains of reads with the same ID, both in
acceptance order. The return chain holds every read. The dispatch chain holds
only reads that need a group. New entries find the tail of each chain with an
ID compare over the table, which runs in the AR handshake cycle beside the
decode. Its one-hot result is registered with the insert and the free of that
cycle already applied, so a read that follows another with its ID in the
next cycle still finds it as the tail. A read may be picked into its group's offer
register only when its dispatch predecessor has reached an offer, and an offer
is held from its arbiter until that predecessor has its slot. So an older read
always owns a return slot before a younger one with its ID, and running out of
slots can't deadlock. Reads with other IDs pass freely, and a chain of
same-ID reads still leaves the table at one per cycle.

The offers are normally loaded by a round-robin pick over the table, which
costs a cycle after the insert. A new read whose dispatch predecessor already
holds a slot (or that has none) goes straight from the decoder into its
group's offer register instead, when that register is free and the pick has
no other read for the group. It still takes its table entry in the same cycle.

A group's read arbiter takes one offer per cycle, round robin over the ports
that may take a slot. It presents the read to ``sf_sched`` with the free slot
held by ``sf_host_free``, and it stays on its choice while ``rd_req_ready_i``
is low, so the request is stable until taken. The handshake allocates the slot
and records its owner (port and entry).

When ``sf_raim`` writes a line into a slot, the owner's entry is marked ready
with its response (SLVERR for UE). Ready reads whose return predecessor has
already entered it are picked into a three-entry return queue, one per cycle.
A line written in this cycle goes into the queue at once when its return
predecessor has entered it and the pick has nothing, so an unloaded read skips
the pick. Group 0 goes first when both groups write such a line in one cycle.
Each group is asked for the oldest line of its own in the queue that has no
older entry with its ID, so lines of different IDs may pass each other and
lines of one ID never do. An error read leaves only from the head, and while
it is there the port asks for no line. Each group reads one line per cycle,
round robin over the ports, into the landing register of the port, which
frees the slot. A port lands one line per cycle, so a port that group 0
reads out drops its request to group 1 in that cycle.

A line that passes the queue head could otherwise do so again and again: with
one port streaming reads of group 0 and a lone read of group 1 at the head,
group 0 wins every cycle in which the port has room, and the group 1 line
never leaves. So once a line has left from behind the head, the port offers
only the head until it leaves. The head is passed at most once and then waits
for one round of its group's arbiter. The host bench's ``host_return_bound``
run streams one port's reads to group 0 with one read to group 1 among them,
and fails unless the group 1 line is on R within 100 cycles of its AR (it
takes 30) while the stream keeps R busy.

We ask both groups because the read-out rate of a group (one line per cycle)
equals the R rate of its four ports (half a line per cycle each), so at full
load no read-out cycle can be lost. With one queue head per port, a port whose
head waited for a busy group left the other group idle even when it had a line
of that group behind the head. Random closed-page reads then backed up in the
return slots and stopped short of their target (see the Scheduler
specification, performance, for the figures). The
line then enters the three-line output stage and leaves as two beats. A line
that lands on an empty output stage is already offered on R in its landing
cycle, straight from the buffer read data, and is stored in the stage as
well, so R holds steady while ``rready`` is low. A port moves a line only
when the output stage will have room for it. The room a last beat frees is
counted from the next cycle, which keeps ``rready`` out of the read-out
arbiter and the slot free list. With three lines a port still has a cycle or
two to spare for a lost read-out arbitration and sends one beat every cycle.

Return slots
============

Each port has a floor (``HOST_FLOOR.PORTn``) and a cap (``HOST_CAP.PORTn``) of
slots in each group, and the rule that applies them is given in the interface
specification under flow control and limits. We clamp both settings to 128
and raise a cap below the floor to the floor.

The arbiter grants at most one read per group and cycle, and the read-out
releases at most one slot, so every count moves by at most one per cycle. We
keep them all in registers:

============= ===============================================================
Register      Contents
============= ===============================================================
``held_q``    slots held by each port
``free_q``    free slots of the group, 128 minus the held slots
``others_q``  for each port, the floor slots that the other ports hold back,
              the sum of floor minus held over the ports below their floor
``floor_q``   the clamped floor
``limit_q``   the larger of the clamped cap and the clamped floor
============= ===============================================================

The decision is then two 8-bit compares and one 10-bit compare on registers:
a port may take a slot when ``held_q < floor_q``, or when ``held_q <
limit_q`` and ``free_q > others_q``. The next ``others_q`` is summed from the
registered held counts and the new floors, which are known at the start of
the cycle. The grant and the read-out arrive late, so they only pick that sum
minus one, the sum, or the sum plus one. A grant to another port below its
floor uses one of its reserved slots, and a read-out from another port at or
below its floor returns one.

With the reset values (floors 16, caps 80) a port that reads alone takes 80
slots in each group, which is the group's 128 less the floors of the other
three. When the other three start, each takes its 16 reserved slots, which
the first port could never take, and no pooled slot is left. With floors 40, 8, 0
and 24 and port 2 reading first with a cap of 50, port 2 stops at 50 because
of its cap. When the others join, ports 0 and 3 fill their floors, port 1
takes its 8 and then the 6 pooled slots left, and the group ends with 40, 14,
50 and 24 slots held.

A floor raised while other ports hold pooled slots takes effect as those
slots drain, and so does a cap lowered below the slots a port holds. A
request that is already presented keeps waiting for the scheduler, so a
setting changed in that time applies from the next grant.

Writes
======

An AW is accepted while the port has fewer than 64 writes outstanding, and
after decode it waits in a 64-entry AW FIFO. ``wready`` is high while the FIFO
holds an AW and the two-line assembly buffer has a free line. Beats fill the
tail line against the AW at the FIFO head, and the strobes are checked on
every beat. After ``awlen + 1`` beats the AW leaves the FIFO and the line is
complete.

The oldest complete line of a port goes to its group's write arbiter, which
takes one line per cycle, round robin over the ports. When ``sf_sched`` takes
the request, the line is written into the free write buffer slot in the same
cycle and the port queues B, so B follows the enqueue in AW order. A write
with a shape, strobe or capacity error completes locally at the same point in
the line order and answers SLVERR or DECERR. A line only leaves when the
two-entry B FIFO has room. Slots return on ``wdb_free_valid_i`` when the write
retires.

Latency and rate
================

The figures are the minimum, with no arbitration loss and no backpressure.

=========================================== ===========
From                                        Cycles
=========================================== ===========
AR handshake to ``rd_req_valid_o``          2
``rrb_wr_valid_i`` to first R beat valid    2
AR handshake to first beat of an error read 4
AW handshake to ``wready`` (W waiting)      2
last W beat to ``wr_req_valid_o``           1
``wr_req`` handshake to ``bvalid``          1
=========================================== ===========

Every port can move one AR, one AW, one R beat and one W beat per cycle. Each
group takes one read and one write line per cycle.

Timing
======

The free lists and the round-robin picks find their lowest set bit with
``sf_ffs``, the find-first module shared with the scheduler and the issue
stage. It builds the lowest set bit from prefix ORs and its index from one OR
tree per bit, both of depth log2(N). A loop over the 128 requests would
synthesize into a chain of 128 multiplexers, because the mapping script does
not rebalance logic. A round-robin pick keeps the bits above its last choice
as a registered start mask. A free list takes its candidate from the
registered bitmap only, so a slot released in this cycle can be handed out
from the next cycle on. This matters only when the list has run empty, and
the read table still has its entry in time, because an AR accepted after a
release is inserted a cycle later.
The read table turns its registered one-hot tail lookups into entry numbers
with ``sf_onehot_enc``, the same OR tree per index bit.

``sf_host`` was timed alone with the synthesis recipe of the block (mapped,
buffered, not placed) at the slow corner, with 800 ps budgets on the AXI ports
and the other ports left free. It meets 400 MHz with no failing endpoint and
has 948,253 cells (151,127 um2) after buffering. That run predates the
return slot floors, caps and pool. With them, ``sf_host_rd_group`` was timed
alone with the same recipe and its ports left free. Its worst register path
runs from the held counts through the sum of held-back floor slots into
``others_q`` and has +1055.8 ps of slack. The whole unit has not been timed
again.

============================================= ===========
Path                                          Slack (ps)
============================================= ===========
worst path of the unit (return pick)          +766.3
``arid`` into the registered ID lookup        +1210.4
registered ID lookup into the insert          +1660.4
``axi_rready_i`` to any register              +1111.2
port credit to the read-out arbiter           +1579.9
group slot free list                          +1573.8
============================================= ===========

Assertions
==========

The modules carry concurrent assertions on the AXI handshakes (valid and
payload held until ready, on inputs as well as outputs), on the scheduler
requests (held until taken), on slot and entry allocation (never allocated
twice, never released while free, never read or written while free), on the
outstanding counts and FIFO levels, and on the ID chains (an offer is never
visible while its predecessor lacks a slot, a tail is unique per ID, and the
registered tail lookup equals a direct one at every insert).

The slot rule has its own set in ``sf_host_rd_group``. A new request always
comes from a port that may take a slot. ``free_q`` equals 128 minus the held
slots and the size of the free list, and ``others_q`` equals a sum taken
directly from the held counts. No more than 128 slots are ever held. While
the floors add up to at most 128, the free slots cover every floor slot not
yet used, so a port below its floor always finds a slot, and no port holds
more than the larger of its floor and cap. These last three are checked only
while no floor has been raised and no cap lowered since the group was last
empty, because such a change may leave the counts outside the rule until
slots drain.

Smoke bench
===========

``dv/unit/host/run.sh [build folder]`` builds ``sf_host`` alone with a fake
scheduler and data path per group, from a random initial state with
assertions on, and runs four seeds. The fake scheduler stores written lines by
decoded address and returns reads out of order after a random latency, with
SLVERR for lines whose first byte is 0xEE. It also checks that every request
carries the decode of an address the masters used, and that no port ever has
more reads at the scheduler in a group than the larger of its floor and cap.
The bench runs seven phases and checks data, responses, R order per ID, B
order and the outstanding limits throughout.

1. Random. Each port writes its 64 lines, then runs a random mix of reads,
   writes and error transfers (bad shape, partial strobe, out of capacity)
   with random valid and ready gaps, scheduler backpressure, floors of 0 and
   unequal caps (40, 16, 3 and 6 for ports 0 to 3).
2. Stream. Every port reads and writes at once with one ID per port and no
   backpressure, and the beat rate is measured over 2,000 cycles.
3. Pressure. Every port streams reads with ID 0 to both groups, returned after
   20 to 220 cycles, with caps of 64 and no floor, so the ports fill 128 reads
   and the caps add up to twice the slot count.
4. Slots. The scheduler holds every read it takes, so its count per port is
   the held count. Some ports send 128 reads to group 0, then the others join,
   and after each step the bench compares the counts with the rule: a port
   with reads left over must be at its limit, or at its floor with no pooled
   slot free. The cases and their expected counts are in the table below.
5. Stalled R. Ports 0 and 1 hold ``rready`` low with 128 reads outstanding
   while ports 2 and 3 stream reads of both groups at the reset floors and
   caps. The R rate of ports 2 and 3 is measured over 2,000 cycles, and then
   every read must complete within 50,000 cycles.
6. Fairness. All four ports always have a read for group 0 and no floor or
   cap binds. For each port with a read waiting, the bench counts the grants
   to other ports since its last grant, which must stay at or below 8.
7. Reset. A reset in mid-traffic, after which no ready or request may rise
   before ENABLE. Then every port fills its lines again and runs a shorter
   random mix.

================== ============== ============== ============ ==================
Slot case          Floors         Caps           First ports  Held at the end
================== ============== ============== ============ ==================
reset values       16 each        64 each        0            64 on port 0 first,
                                                              128 in all
reset values       16 each        64 each        all          128 in all
unequal            40, 8, 0, 24   30, 200, 50,   1            64 on port 1 first,
                                  24                          then 40, 64, 0, 24
unequal            40, 8, 0, 24   30, 200, 50,   2            50 on port 2 first,
                                  24                          then 40, 14, 50, 24
================== ============== ============== ============ ==================

=========================================== ==================================
Result (seeds 1 to 4)                       Value
=========================================== ==================================
R beats per cycle per port                  1.000 on every port (stream phase)
W beats per cycle per port                  1.000 on every port (stream phase)
R beats per cycle beside two stalled ports  1.000 on ports 2 and 3
Grants to other ports while a read waited   3 at most, on every port
Slot cases                                  every count as expected
Reads outstanding per port                  128 at most, reached on every port
Lines checked per seed                      about 19,000
=========================================== ==================================

The fairness phase catches a pick that always searches from entry 0. With
the prefix OR of the start mask turned into an AND (planted fault 40, run
while the smear was still part of the pick), ports 2 and 3 were passed over
about 2,890 times in a row on seed 1. The same fault now sits in the common
``sf_smear`` as planted fault 57. There it reaches every find-first as well,
and the free-list count assertion fails before the fairness phase.

The bench does not cover ENABLE cleared with traffic in flight.
