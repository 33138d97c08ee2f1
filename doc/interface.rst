=================================
Saalfeld-RAIM interface
=================================

Saalfeld-RAIM is one clock domain (``clk_i``, 400 MHz for DDR5-6400) with one
active-low asynchronous reset (``rst_ni``). It has four AXI4 slave ports, one
APB4 slave, a level interrupt and, per channel (0 to 4) and subchannel (A = 0,
B = 1), a PHY interface at a 1:8 controller-to-DRAM clock ratio. Channels 0 to
3 hold data and channel 4 holds parity. Group g drives subchannel g of all
five channels in lockstep, so the block behaves as two independent memories
(group 0 and group 1) behind one set of ports. A 256-byte line lives in one
group as one BL16 burst on each of the five channels.

Slower speed bins run ``clk_i`` slower (300 MHz for DDR5-4800). Every number
in this document that is given in cycles means ``clk_i`` cycles unless it says
DRAM clocks.

All widths, enums and structs named below come from ``sf_pkg``.

Top-level ports
===============

Clock, reset, interrupt
-----------------------

=========== ===== ===== ==============================================
Port        Dir   Width Description
=========== ===== ===== ==============================================
clk_i       in    1     Controller clock
rst_ni      in    1     Asynchronous reset, active low
irq_o       out   1     Level interrupt, ``IRQ_STATUS & IRQ_ENABLE`` nonzero
=========== ===== ===== ==============================================

AXI4 slave ports
----------------

Every AXI signal is a packed array over the four ports, ``[NumPorts-1:0]``,
with the port index outermost. ``IdWidth`` is a parameter of ``sf_top``
(default 8). Names follow AXI4 with an ``axi_`` prefix and ``_i``/``_o``
suffix: ``axi_aw{valid,ready,id,addr,len,size,burst,lock,cache,prot,qos}``,
``axi_w{valid,ready,data,strb,last}``, ``axi_b{valid,ready,id,resp}``,
``axi_ar{valid,ready,id,addr,len,size,burst,lock,cache,prot,qos}``,
``axi_r{valid,ready,id,data,resp,last}``. Address is 48 bits, data 1024 bits,
strobe 128 bits. ``cache``, ``prot`` and ``qos`` are accepted and ignored.

APB4 slave
----------

``apb_psel_i``, ``apb_penable_i``, ``apb_pwrite_i``, ``apb_paddr_i[15:0]``,
``apb_pwdata_i[31:0]``, ``apb_pstrb_i[3:0]``, ``apb_pprot_i[2:0]``,
``apb_prdata_o[31:0]``, ``apb_pready_o``, ``apb_pslverr_o``. Same clock and
reset. Wait states, access types, byte strobes and the cases that end with
``pslverr`` are given under bus behaviour in the register map.

PHY interface
-------------

=================== ===== ================================= ==========================================
Port                Dir   Type                              Description
=================== ===== ================================= ==========================================
phy_row_o           out   ``phy_row_t [5][2]``              Row slot command, DRAM clock 0 of the cycle
phy_col_o           out   ``phy_col_t [5][2]``              Column slot command, DRAM clock 4
phy_wrdata_en_o     out   ``[5][2]``                        Write burst valid
phy_wrdata_o        out   ``[5][2][639:0]``                 Write burst, 16 beats of 40 bits
phy_rddata_valid_i  in    ``[5][2]``                        Read burst valid
phy_rddata_i        in    ``[5][2][639:0]``                 Read burst
phy_alert_i         in    ``[5]``                           Alert of each channel, both subchannels
=================== ===== ================================= ==========================================

Index order is ``[channel][subchannel]``. A slot whose ``op`` is ``ROW_NOP``
or ``COL_NOP`` carries no command, and its other fields are don't-care.

Row slot (``phy_row_t``): ``op`` (``row_op_e``), ``rank``, ``bg``, ``bank``,
``row``. Operations: ``ROW_ACT`` (rank, bg, bank, row), ``ROW_PRE`` (one bank),
``ROW_PRESB`` (bank index ``bank`` in every bank group), ``ROW_PREAB`` (all
banks of the rank), ``ROW_REFAB``, ``ROW_REFSB`` (bank index ``bank`` in every
bank group), ``ROW_RFMAB``, ``ROW_RFMSB`` (bank index in every bank group),
``ROW_PDE``, ``ROW_PDX``, ``ROW_SRE``, ``ROW_SRX`` (rank only).

Column slot (``phy_col_t``): ``op`` (``col_op_e``), ``ap`` (auto-precharge,
RD and WR only), ``rank``, ``bg``, ``bank``, ``col`` (burst index within the
row, 0 to 127, so the DRAM column address is ``col * 16``), ``mr_addr``,
``mr_data`` (MRW and MRR only).

Write data is driven with ``phy_wrdata_en_o`` exactly ``wrdata_lat``
controller cycles after the cycle that carries the WR. Read data returns in
command order exactly ``rd_lat[c]`` cycles after the RD or MRR on channel c.
``rd_lat`` is a property of the PHY and may differ per channel, but never
exceeds ``rd_lat_max``. For an MRR the burst carries the mode register value
in bits 7:0 of beat 0.

A channel in state KILLED receives only NOP slots and no write data, except
the write data of a WR issued before the kill. A channel in state ISOLATED
receives only the init-list player's commands. Every other command of group g
goes to subchannel g of every channel in service (HEALTHY or REBUILDING) in
the same cycle, so bank state is the same on all of them.
The only commands sent to a subset of the channels in service are the resends
of power-state commands described under power-down and self-refresh.

Host interface rules
====================

Transfer shape and responses
----------------------------

A legal transfer is exactly one 256-byte line: ``len = 1``, ``size = 7``,
burst INCR or WRAP, address 256-byte aligned and, for writes, every strobe bit
set on both beats. With this shape WRAP and INCR move the same beats. Beat 0
carries line bytes 0 to 127 and beat 1 bytes 128 to 255. ``lock`` is ignored,
so an exclusive access is executed as a normal one and returns OKAY, which AXI
defines as a failed exclusive.

The checks are applied in this order:

1. Shape. A transfer of any other shape gets SLVERR and touches no memory.
2. Capacity. A legal transfer whose line address is at or above the populated
   capacity (see the address map) gets DECERR and touches no memory.
3. Data. A read returns OKAY when the line is clean or corrected and SLVERR
   when it is uncorrectable (UE). A write returns OKAY.

========================= ============================================================
Case                      What the port does
========================= ============================================================
Illegal or DECERR read    returns ``arlen + 1`` R beats, each with the error response,
                          ``rlast`` on the last one, data zero
Illegal or DECERR write   accepts ``awlen + 1`` W beats (up to and including the one
                          with ``wlast``), then sends one B with the error response
UE read                   two R beats, both SLVERR, data undefined
Never-written line        the DIMM holds no valid codeword there, so the read is UE
                          and returns SLVERR
========================= ============================================================

Error responses take their place in the ordering rules below exactly like
OKAY responses. A master must give ``wlast`` on beat ``awlen + 1``.

Flow control and limits
-----------------------

* Each port holds at most 128 reads and 64 writes outstanding. A read is
  outstanding from its AR handshake to the handshake of its last R beat, a
  write from its AW handshake to its B handshake. A port with 128 reads or 64
  writes outstanding holds ``arready`` or ``awready`` low.
* The slave may hold ``wready`` low until it holds the AW of the write that
  the beat belongs to. A master must not wait for ``wready`` before sending
  AW.
* A master may hold back the W beats of a write until some earlier read has
  returned. Reads never wait for the W data of any write, so this cannot hang.
* Peak rates: one AR and one AW handshake per cycle, and one R beat and one W
  beat per cycle, on every port at the same time.
* Any ready may be low in any cycle. ``rready`` and ``bready`` low stall only
  the port that drives them.
* Each group has 128 read return slots. A read holds a slot of its group
  from the time it leaves the port's read table until its line is read out
  of the return buffer into the port's R output stage, which holds up to
  three lines outside the slot count. Port n has a reserved floor of ``HOST_FLOOR.PORTn`` slots and a cap
  of ``HOST_CAP.PORTn`` slots in each group, and the slots not reserved by
  any floor form a shared pool. A port takes a slot while it holds fewer
  than its floor, or while it holds fewer than its cap and a pooled slot is
  free. A pooled slot is free when the free slots outnumber the floor slots
  that the other ports hold back, so a port held at its cap, or whose master
  holds ``rready`` low, never takes a slot another port's floor reserves.
  Values above 128 act as 128, and a cap below the floor acts as the floor.
  A floor raised or a cap lowered while slots are held takes effect as those
  slots are released, and a read already granted a slot keeps it.
* The floors must add up to at most 128. With larger floors a port can
  still fall short of its floor while other ports hold slots. A port that
  issues reads must have a floor or a cap of at least 1. While both are 0,
  the port's reads to that group are accepted up to the outstanding limit
  but never answered.
* Nothing is accepted while in reset or before ``CTRL.ENABLE`` is set
  (``awready``, ``wready`` and ``arready`` stay low). Clearing ENABLE lowers
  ``arready`` and ``awready`` only. W beats of writes already accepted are
  still taken, and every transfer already accepted completes.

Latency
-------

An unloaded read (no other traffic) that hits an open row is budgeted at
about 28 cycles from the AR handshake to the first R beat. A read to a closed
bank adds its ACT and tRCD. A killed channel is not waited for and the decode
has the same depth in every mode, so read latency with a killed channel must
be at most 2 cycles above the healthy figure.

The path of an unloaded read is made up as follows, with t the cycle in which
the RD reaches the PHY and r as in read alignment. The example column is the
case of the latency test: ``rd_lat`` 10 on every channel, the reset
``CA_WINDOW`` (12) and ``TIMING_RCD`` 6.

=============================================== ============================ =======
Step                                            Cycles                       Example
=============================================== ============================ =======
AR handshake to the request at the scheduler    2                            2
request to the RD on the PHY, row hit           5                            5
request to the RD on the PHY, closed bank       3 + ``TIMING_RCD``           9
RD at t to the stripe leaving alignment         ``max(r, rd_lat[c]) + 1``    13
stripe to the line in the return buffer         6 (three decoder and three   6
                                                RAIM stages)
line in the return buffer to the first R beat   2                            2
RD to the first R beat                          ``max(r, rd_lat[c]) + 9``    21
AR handshake to the first R beat, row hit       ``max(r, rd_lat[c]) + 16``   28
AR handshake to the first R beat, closed bank   ``max(r, rd_lat[c]) + 14 +   32
                                                TIMING_RCD``
=============================================== ============================ =======

The row-hit total is the budget of 28 cycles. Under the adaptive page policy
an unloaded read always finds its bank closed, because no other request hits
the row, so it takes the closed-bank figure. The scheduler rows assume a bank
whose timers have run out and no other read queued for it.

The other host latencies, as minimums with no arbitration loss and no
backpressure, are 4 cycles from AR handshake to the first beat of an error
read, 2 cycles from AW handshake to ``wready`` when W is waiting, 1 cycle from
the last W beat to the enqueue request and 1 cycle from the enqueue to
``bvalid``.

Ordering and coherence
----------------------

* R is returned in acceptance order per ID on a port. Reads with different
  IDs may return in any order, and the two beats of one read are always
  consecutive on R.
* B is returned in AW order per port, whatever the IDs.
* B is sent when the write line is enqueued into its group queue. That
  enqueue is the point of coherence. A read accepted after the B of a write to
  the same line returns that write's data or that of a later write.

The table gives the outcome wherever requests meet on one line.

====================================================== ==========================================================
Requests on one line                                   Outcome
====================================================== ==========================================================
Read accepted after the B of a write                   returns that write's data (or a later write's)
Read and write in flight together (read accepted       returns the old line or the new one, never a mix of the
before the write's B)                                  two
Two writes from one port                               land in AW order
Two writes from different ports                        land in their enqueue order, which is free. A write whose
                                                       AW was accepted after the other's B lands last.
Two reads, no write in between                         return the same data
Host write and a scrub or rebuild of the line          the host write wins. A maintenance write-back of a line
                                                       that a host write was enqueued for after the maintenance
                                                       read (or in the same cycle as the write-back decision) is
                                                       dropped.
Host read and a scrub or rebuild of the line           returns the line's data. A maintenance write-back never
                                                       changes the data of a line, except that a rebuild of a UE
                                                       line writes it as poison, which still reads as UE.
Read of a line never written since power-up            SLVERR
====================================================== ==========================================================

Inside a group, a read waits for the youngest write to its line that is
queued when the read arrives, and a write waits for the youngest queued write
to its line. Host and maintenance writes count alike, so a host write that
arrives after a maintenance write-back was queued lands after it. A waiting
entry issues only after the entry it waits for has issued, and waits again if
that entry is returned by a retry.

Requests to different lines are independent. The order in which they reach
the DRAM, and therefore their relative latency, is free. Meeting on one bank,
rank or data bus changes only latency.

Data layout
===========

Bit ``40*b + i`` of a burst is lane i of beat b (b = 0 to 15). Device d (0 to
9) drives lanes ``4d+3 .. 4d``. Devices 0 to 7 carry data and 8 and 9 the check
symbols. Codeword w (0 to 7) uses beats 2w and 2w+1. Symbol d of codeword w is
device d's eight bits over those beats, rotated left by w bits on its way to
the pins. Symbol bit j goes to pin bit ``p = (j + w) mod 8`` of the device,
and pin bit p is lane ``4d+p`` of beat 2w for p < 4 and lane ``4d+p-4`` of
beat 2w+1 for p >= 4. Codeword 0 is not rotated.

The rotation makes a fault with a fixed pin pattern a different symbol error
in each codeword. Without it, two failed devices that flip the same pins in
every beat pair give all eight codewords the same syndrome, so a pair that
miscorrects to one device does so in all eight and the channel is not
suspect. Because the rotation is a fixed bit permutation, the same on every
channel, the parity channel still holds the XOR of the four data bursts.

Line byte ``64k + 8w + d`` (k = 0 to 3, w = 0 to 7, d = 0 to 7) is symbol d of
codeword w on data channel k, with byte bit j equal to symbol bit j. AXI beat 0
carries line bytes 0 to 127 (channels 0 and 1), beat 1 bytes 128 to 255. The
parity channel's data symbols are the XOR of the four data channels' symbols.

For example, line byte 75 (k = 1, w = 1, d = 3) is symbol 3 of codeword 1 on
channel 1, rotated by one bit. Its bits 2:0 are lanes 15:13 of beat 2, its
bits 6:3 are lanes 15:12 of beat 3 and its bit 7 is lane 12 of beat 2. Line
byte 4 (k = 0, w = 0, d = 4) is not rotated, so its bits 3:0 are lanes 19:16
of beat 0 and its bits 7:4 lanes 19:16 of beat 1. A device that flips lane 0
of both beats (pin bits 0 and 4) gives symbol error 0x11 in codeword 0, 0x88
in codeword 1 and 0x44 in codeword 2.

Code
----

Each codeword is galois's ``ReedSolomon(255, 253)`` over GF(2^8) with
primitive polynomial 0x11D, first consecutive root alpha^1 (``c=1``),
systematic, shortened to ten symbols. Message symbols 0 to 7 are the eight
data devices in order (galois's message array order), and check symbols 8 and
9 follow. In galois this is ``ReedSolomon(255, 253, field=GF(2**8,
irreducible_poly=0x11D), c=1)`` with eight-symbol messages, which is the
RS(10, 8) code of the requirements. The generator polynomial is
``x^2 + 6x + 8``.

Address key
-----------

The stored check symbols carry a key. For a line at DRAM coordinates
(rank, bg, bank, row, col) of its group we form the 32-bit word
``{rank[1:0], bg[2:0], bank[1:0], row[17:0], col[6:0]}`` (unused row bits are
zero). Codeword w takes nibble w of that word (bits 4w+3 to 4w) as its hash
byte ``h(w) = {word[4w+3:4w], 4'(w + 1)}``. The key of codeword w on channel c
is

``k(c, w) = h(w) * C[c]`` (GF(2^8) product)

with ``C = {0x01, 0x02, 0x04, 0x08, 0x0F}`` for channels 0 to 4 (the parity
factor is the XOR of the four data factors, so the parity key is the XOR of the
four data keys). The key is added (XOR) to both check symbols 8 and 9 of the
encoded codeword (ratio 1:1). With this ratio a nonzero key difference never
looks like a single-symbol error nor like one erasure, so stale, misdirected or
zero bursts decode as UE with up to one mark.

Every hash byte is nonzero, and the eight bytes together carry the whole word,
so the bursts of two different lines of a group differ in the key of at least
one codeword, and a burst of another line makes its channel suspect. For
example, lines at columns 0 and 1 of one row differ in the key of codeword 0
only. The group is not in the word, because each group has subchannels of its
own. The low nibble differs between the codewords of a burst, so a repeated
pattern (for example a bus stuck at all ones) never gives the same
single-device correction in all eight codewords.

A poisoned line is written with key zero on every channel. No valid line uses
key zero, so it reads as UE until it is written again.

Decode rules
------------

The decoder removes the key, then decodes each codeword with the m marks of its
(group, rank, channel):

* m = 0: a single symbol error is corrected, anything else is UE.
* m = 1: the marked symbol is corrected (erasure), any further error is UE.
* m = 2: both marked symbols are corrected as erasures, nothing further is
  detected.

For an uncorrectable codeword the decoder passes the received, key-free
symbols unchanged.

A channel is suspect for a line when any of its eight codewords is UE or its
unmarked corrections name more than one device. The erasure set E holds the
channels that are KILLED or ISOLATED, REBUILDING with the line at or above the
watermark (tagged when the read issues), missing at the align deadline, or
suspect.

* E empty: the five decoded codewords must XOR to zero for every w. If they
  don't, the candidates are the channels that made an unmarked correction or
  use both marks. With exactly one candidate:

  - a candidate that made an unmarked correction is rebuilt from the other four
    only when the rebuilt codewords differ from its decoded ones in at most
    three symbols each. Otherwise the line is UE.
  - a candidate that uses both marks is always rebuilt, and is reported suspect
    when the rebuilt codewords differ from its received ones in more than one
    unmarked device. The three-symbol limit applies only to a candidate with
    unmarked corrections.

  With no candidate or more than one the line is UE, and a mismatch with no
  channel to blame is counted and raised as an interrupt.
* One channel in E: it is rebuilt from the other four.
* Two or more: UE.

When a suspect channel is rebuilt, its rebuilt codewords are compared with the
received ones. If exactly one unmarked device differs, the decode event names
that device, so its leaky bucket is charged instead of the channel's. This
lets a channel with one marked device and a second failing device take its
second mark rather than be killed.

A blamed channel (E empty, sole candidate) is compared with its decoded
codewords in the same way. When they differ in exactly one unmarked device,
the channel is reported as corrected with that device rather than as erased.
For example, with marks on devices 2 and 5 of channel 1 and device 7 failing
as well, the decoder fills devices 2 and 5, the parity check fails in devices
2, 5 and 7, channel 1 is rebuilt, and the event reports channel 1 corrected
in device 7. Device 7's bucket is charged, and when it reaches its threshold
with both marks used, the channel bucket is charged instead.

Decode event
------------

Every line read, host or maintenance, gives one decode event, from which the
RAS unit counts, logs and raises interrupts. Per channel c it holds:

============ ===================================================================
Field        Value
============ ===================================================================
result       MISSING when c missed the align deadline. ERASED when c is in E or
             was rebuilt, except a blamed channel that differs in exactly one
             unmarked device, which is CORRECTED. CORRECTED also for an
             unmarked correction. CLEAN otherwise.
corr_dev     the single device of c's unmarked corrections or, for a rebuilt
             channel that is not killed or missing, the single unmarked device
             in which rebuilt and received codewords differ. 15 means that no
             single device is named. A channel with a UE codeword that is not
             rebuilt names no device (15).
multi_dev    c's unmarked corrections name more than one device
suspect      c was suspect, or was blamed and differs in more than one unmarked
             device. Never set for a killed or missing channel.
rebuilt      c was rebuilt from the other four
============ ===================================================================

For the line it holds ``source`` (the reader of the line, as the error log's
SOURCE field gives it), ``mismatch`` (the five codewords did not XOR to zero
with E empty), ``unblamed`` (that mismatch made the line UE) and ``ue``.
Corrections of marked devices are not reported.

Read alignment
--------------

sf_align releases a stripe to the decoders once its read has retired and
every expected channel has delivered its burst. A retired read whose data is
still incomplete ``rd_lat_max`` cycles after issue leaves then, with the late
channels marked missing. A killed or isolated channel is not expected. For a
read whose RD reaches the PHY in cycle t and retires in cycle t + r (r is
``ca_window`` unless the read was held, see alert retry), the stripe leaves
alignment in cycle

``t + max(r, rd_lat[c]) + 1``, with c over the expected channels, or
``t + max(r, rd_lat_max) + 1`` when a channel is missing.

The extra cycle is the retirement reaching the aligner, or the last burst
being filed. Stripes leave in issue order, one per cycle at most. With the
reset values (``CA_WINDOW`` 12, ``RD_LAT_MAX`` 24) and ``rd_lat`` of 10 on
every channel, a read issued in cycle 100 leaves alignment in cycle 113.
Holding data until retirement keeps data of a read that a retry will discard
from ever reaching a host or the RAS unit. Read data that arrives with no
expected read is dropped and reported as an orphan.

Address map
===========

The line address is ``axaddr[47:8]``. Each coordinate bit (group, rank, bg,
bank, row, col) takes the line address bit named by its ``MAP_SEL`` field.
Then the row bits selected by ``MAP_BG_XOR[i]`` are XORed into bg bit i and
those selected by ``MAP_BANK_XOR[i]`` into bank bit i:

``bg[i] ^= ^(row & MAP_BG_XOR[i])``, ``bank[i] ^= ^(row & MAP_BANK_XOR[i])``

Coordinate bits beyond the population (bg bits at and above ``BG_LOG2``, bank
bits at and above ``BANK_LOG2``, row bits at and above ``ROW_BITS``, rank bits
beyond the rank count) are zero whatever their select. The population gives
``ranks = (1 + TWO_DIMMS) * (1 + TWO_RANKS)`` and the line count

``lines = 2 * ranks * 2^BG_LOG2 * 2^BANK_LOG2 * 2^ROW_BITS * 128``.

A line address at or above ``lines`` gets DECERR. Firmware must program the
selects of the used coordinate bits as a permutation of line address bits 0
to ``log2(lines) - 1``. Other settings alias lines and are not supported. The
reset map puts the group on bit 0, bank group on bits 1 to 3, column on 4 to
10, bank on 11 and 12, row on 13 to 30 and rank on 31 and 32, which is a legal
map for one rank of 16 Gb devices (``ROW_BITS = 16``). With two DIMMs, rank
``2 * dimm + r`` is rank r of DIMM ``dimm``, and with two one-rank DIMMs rank
1 is DIMM 1.

========= ===== ======== ======= ================================
Density   BGs   Banks    Rows    Settings
========= ===== ======== ======= ================================
16 Gb x4  8     4        2^16    BG_LOG2 3, BANK_LOG2 2, ROW_BITS 16
32 Gb x4  8     4        2^17    ROW_BITS 17
64 Gb x4  8     4        2^18    ROW_BITS 18
========= ===== ======== ======= ================================

24 Gb devices have 3 x 2^15 rows, which a bit-select map cannot cover. They
run with ``ROW_BITS = 16`` and their upper third is not used.

DRAM timing
===========

Timing registers are command-to-command spacings in controller cycles. A
command in controller cycle n occupies DRAM clock ``8n`` (row slot) or
``8n + 4`` (column slot). For a DDR5 constraint of ``t`` DRAM clocks from
command A to command B the register is ``ceil((t + sA - sB) / 8)``, where sA
and sB are the slot offsets (0 or 4) of A and B. The DIMM model checks every
constraint in DRAM clocks on these positions, using the DRAM values of the
parameter set under test. Registers may be larger than this minimum (slower
but legal). REFI is the one register that is an upper limit instead.

The range column gives the minimum register value over DDR5-4800 to 6400 and
16 to 64 Gb x4, and the value at the slowest corner of the range (DDR5-6400,
64 Gb). Because slower bins run ``clk_i`` slower, a constraint given in ns
needs fewer cycles there and one given in DRAM clocks needs the same number,
so the DDR5-6400 values of a density are legal at every slower bin except
REFI. The field width sets the largest value the register holds.

======== ============================== ================ ========= ============ =====
Register From -> to                     DRAM clocks t    6400/16Gb Range        Width
======== ============================== ================ ========= ============ =====
RCD      ACT -> RD/WR bank              tRCD             6         5 to 6       8
RP       PRE -> ACT bank                tRP              7         5 to 7       8
RAS      ACT -> PRE bank                tRAS             13        10 to 13     8
RC       ACT -> ACT bank                tRC              20        15 to 20     8
RRD_S    ACT -> ACT, other BG           tRRD_S           1         1            8
RRD_L    ACT -> ACT, same BG            tRRD_L           2         2            8
FAW      four ACT window rank           tFAW             4         4            8
CCD_S    RD -> RD or WR -> WR, other BG tCCD_S           1         1            8
CCD_L    RD -> RD same BG               tCCD_L           2         2            8
CCD_L_WR WR -> WR same BG               tCCD_L_WR        8         6 to 8       8
WTR_S    WR -> RD other BG              CWL + 8 + tWTR_S 9         7 to 9       8
WTR_L    WR -> RD same BG               CWL + 8 + tWTR_L 12        9 to 12      8
RTW      RD -> WR                       CL + 8 + 2 - CWL 2         2            8
RTR      CAS -> CAS other rank          8 + tRTRS        2         2            8
WR       WR -> PRE bank                 CWL + 8 + tWR    20        16 to 20     8
RTP      RD -> PRE bank                 tRTP             4         3 to 4       8
PPD      PRE -> PRE rank                tPPD             1         1            8
REFSBRD  REFsb -> REFsb/ACT             tREFSBRD         12        9 to 12      8
XP       PDX -> any                     tXP              3         3            8
CPDED    PDE/SRE -> PDX/SRX             tCPDED           1         1            8
MRD      MRW -> non-MR cmd              tMRD             7         5 to 7       8
MRW      MRW -> MRW/MRR                 tMRW             2         2            8
MRR      MRR -> MR cmd                  tMRR             2         2            8
RFC1     REFab -> any, rank             tRFC1            118       89 to 164    10
RFCSB    REFsb -> ACT bank              tRFCsb           52        39 to 76     10
RFM      RFMab -> any, rank             tRFM             118       89 to 164    10
RFMSB    RFMsb -> ACT bank              tRFMsb           52        39 to 76     10
XS       SRX -> any                     tXS              122       92 to 168    10
REFI     average REF interval           tREFI / 8        1560      1170 to 1560 16
======== ============================== ================ ========= ============ =====

REFI must not exceed ``floor(tREFI / 8)`` of the bin in use (1170 at
DDR5-4800, 1560 at DDR5-6400). All other registers must be at least the value
that the formula gives for the bin and density in use.

The DRAM values we assume are the following, with tCK the DRAM clock period
(0.3125 ns at DDR5-6400, 0.4167 ns at DDR5-4800). A value in ns is converted
to DRAM clocks by rounding up, and ``max(a, b)`` is then taken in DRAM clocks.

============== ===================================================================
Parameter      Value
============== ===================================================================
CL             40, 42, 46, 48, 52 DRAM clocks at DDR5-4800, 5200, 5600, 6000, 6400
CWL            CL - 2
tRCD, tRP      CL
tRAS           32 ns
tRC            tRAS + tRP
tRRD_S         8
tRRD_L         max(8, 5 ns)
tFAW           32 (x4 devices)
tCCD_S         8
tCCD_L         max(8, 5 ns)
tCCD_L_WR      max(32, 20 ns)
tWTR_S         max(4, 2.5 ns)
tWTR_L         max(16, 10 ns)
tWR            30 ns
tRTP           max(12, 7.5 ns)
tPPD, tRTRS    2
tREFSBRD       30 ns
tXP            7.5 ns
tCPDED         8
tMRD           max(16, 14 ns)
tMRW           max(8, 5 ns)
tMRR           16
tRFC1, tRFM    295 ns (16 Gb), 410 ns (32 Gb and 64 Gb)
tRFCsb, tRFMsb 130 ns (16 Gb), 190 ns (32 Gb and 64 Gb)
tXS            tRFC1 + 10 ns
tREFI          3.9 us
============== ===================================================================

We take the 32 Gb refresh times for 64 Gb devices. If a longer value applies,
the 10-bit fields hold up to 1023 cycles (2.5 us at 400 MHz).

PHY latencies
-------------

============= ============ ============================================================
Field         Legal range  Rule
============= ============ ============================================================
WRDATA_LAT    3 to 31      write data follows its WR by exactly this many cycles
RD_LAT_MAX    8 to 63      at least ``rd_lat[c]`` of every channel
ALERT_WINDOW  12 to 32     at least ``L_CA``, ``WRDATA_LAT + 1 + L_CRC`` and, whatever
                           the PHY, ``WRDATA_LAT + 1``
CA_WINDOW     2 to 32      at least ``L_CA`` and at most ALERT_WINDOW
RETRY_LIMIT   2 to 15      retries in a row before a stuck alert kills its channel
============= ============ ============================================================

``L_CA`` is the most cycles from a command with a CA-parity error to the
rising alert at ``phy_alert_i``. ``L_CRC`` is the most cycles from the cycle
after the write data to the rising write-CRC alert. WRDATA_LAT cannot go
below 3 because the line is read from its buffer slot, XORed into parity and
encoded on its way to the PHY. The slot is freed when the WR retires, so
ALERT_WINDOW must cover the write data as well. CA_WINDOW only has to cover
the CA-parity alert, because a command that a DIMM drops during the block
time of another command's CA-parity error was issued after that command, so
the retry has started before it can retire. Unloaded read latency grows one
for one with CA_WINDOW above ``rd_lat``. The testbench PHY and DIMM models use
``rd_lat[c]`` from 8 to RD_LAT_MAX, fixed for a run, and ``L_CA`` and
``L_CRC`` from 1 to 12.

DIMM behaviour the controller relies on
---------------------------------------

* A CA-parity error on either subchannel makes the DIMM drop that command and
  every command on both subchannels of the channel until its alert pulse
  ends, close all banks of both subchannels, and pulse alert.
* A write-CRC error drops the write data and pulses alert after the write
  data. The WR itself, including its auto-precharge, still executes, so bank
  state is the same as without the error.
* Every alert caused by a command issued in cycle t rises at ``phy_alert_i``
  no later than cycle ``t + alert_window``. A CA-parity alert lasts 2 to 12
  cycles and a write-CRC alert 1 to 12 cycles. A stuck alert stays asserted.
* A PRE, PRESB or PREAB to a closed bank is legal and does nothing except
  start tRP.
* The DIMM refuses ACT, REF, RFM, PDE and SRE to a rank until it has received
  at least one MRW to that rank and tMRD has passed since the last MRW. The
  DIMM model flags such a command as a violation.
* A reset of the block does not clear DIMM content.
* A location never written holds all-zero bursts in the DIMM model. They fail
  the address key, so such a line reads as UE.

The DIMM model checks timing, refresh and activation counts only on channels
in service. A channel stops being checked when it is killed and is checked
again from its first command after a rebuild starts.

Refresh and row hammer
======================

Refresh runs per group and rank. Each rank owes one refresh per REFI cycles,
counted from the first time ``CTRL.ENABLE`` is set after reset. Clearing
ENABLE later stops only the host ports, and refresh, RFM and the counters
below carry on as before. In all-bank mode
(``REF_CTRL.SAME_BANK = 0``) one refresh is one REFab. In same-bank mode (the
default) one refresh is a set of REFsb commands that covers every bank index
0 to ``2^BANK_LOG2 - 1`` exactly once, each REFsb refreshing its bank index in
every bank group. The controller sends a set in ascending bank index order
and never sends one bank index twice in a set. It never starts a REFab while a
set is partly sent, except the join REFab of a rebuild, after which the set is
finished. Every bank index is therefore refreshed once per REFI
interval on average. Self-refresh ends a set, so a set that is partly sent at
SRE is not finished, and the first set after SRX starts at bank index 0.

Let ``owed`` be the refreshes due minus those sent, per rank. It lies between
``-PULLIN_MAX`` and ``POSTPONE_MAX``.

* With ``owed > 0`` the refresh is sent when the rank's banks can be closed
  without delaying queued requests, and in any case before ``owed`` exceeds
  ``POSTPONE_MAX``.
* At ``owed = POSTPONE_MAX`` the rank is urgent. No new ACT goes to it (in
  same-bank mode, to the bank index of its next REFsb), its open banks are
  closed and the refresh is sent ahead of all traffic.
* With ``owed <= 0`` and no request queued for the rank, a refresh may be sent
  early while ``owed > -PULLIN_MAX``.

A refresh counts as sent when it issues, and a refresh returned by a retry is
owed again. In same-bank mode ``owed`` is counted in REFsb commands,
``2^BANK_LOG2`` to a refresh, and each REFsb counts as sent when it issues.

The limit on ``owed`` holds as long as, for a rank at the limit, at least one
attempt of its urgent refresh in every REFI interval is not returned by a
retry. Alerts that return every attempt of an urgent rank's refresh for a
whole REFI are outside the specification, because no controller can refresh a
DIMM that drops every refresh, and ``owed`` then passes the limit by one for
each such interval.

The DIMM model counts, per rank, REFI intervals elapsed since the
first refresh minus refreshes received. That count must never exceed
``POSTPONE_MAX + 1``. With no refresh pulled in, no rank therefore goes longer
than ``(POSTPONE_MAX + 1) x tREFI`` without its refresh, and each pulled-in
refresh can stretch that gap by one tREFI. Time in self-refresh does not
count, and the count restarts at each SRX. A REFab sent for a rebuild join
counts as one refresh, and when it issues an ``owed`` below zero is raised to
zero, because the rebuilt DIMM received none of the refreshes pulled in
before it.

Each bank has a rolling activation (RAA) counter. An ACT adds one at issue. A
REF covering the bank subtracts ``RAA_DEC`` and an RFM covering it subtracts
``RAA.IMT``, both floored at zero and both applied when the REF or RFM
retires. ACTs to banks covered by a REF or RFM that has issued but not
retired wait until it retires.

* At ``RAA >= RAA.IMT`` an RFM is requested for the bank. In same-bank mode
  it is an RFMsb to the bank's index, otherwise an RFMab to the rank.
* At ``RAA >= RAA.MMT`` no ACT goes to the bank until an RFM covering it
  retires. A bank therefore never holds more than ``RAA.MMT`` activations.

The DIMM model keeps the same counters from the commands it receives and flags
any bank whose count passes ``RAA.MMT``. Because REF and RFM can be executed
twice on a channel after a retry while the controller subtracts once, the
controller's counts are never below the DIMM's.

Each bank also has an eight-entry hot-row tracker with space-saving counts.
An ACT to a tracked row adds one to its count. An ACT to an untracked row
takes a free entry with count one, or else replaces the entry with the least
count and takes that count plus one. Tracked counts are never below the true
count of their row.

* A tracked count reaching ``HOT_ROW.THRESHOLD`` forces an RFM to its bank
  ahead of traffic, and no ACT goes to that bank until it retires.
* An RFM clears the tracker of every bank it covers when it retires.
* Every ``REF_WINDOW.REFS`` refreshes of a rank clear all trackers of that
  rank when the refresh that completes the count retires. This is the refresh
  window. In same-bank mode a refresh is a whole REFsb set, and the count
  advances by one bank index per REFsb.

The DIMM model counts ACTs per row since the last RFM covering the row's bank
or the last window boundary of its rank, whichever is later, and flags a row
whose count passes ``HOT_ROW.THRESHOLD``. The window boundaries are the
controller's. The model therefore counts a refresh toward the window in the
cycle the refresh retires, and a refresh that a retry returns does not count
on any channel, even on one that executed it. Its resend counts when it
retires. For example, a REFsb dropped by channel 0 and executed by channel 1
is returned and sent again, so channel 1 executes it twice. Counting both
would put every later boundary of channel 1 one REFsb early, and ACTs that
the controller counted in the old window would also count in the new one.
An RFM executed twice needs no such care, because it only clears the DIMM's
counts earlier than the controller's.

Threshold ranges
----------------

Firmware must keep the refresh and row-hammer thresholds within the ranges
below. The controller does not check them, and its behaviour outside them is
not specified. Every value in a range is legal together with every value of
the other fields.

===================== ============= ==================================================
Field                 Legal range   Why the range ends there
===================== ============= ==================================================
REF_CTRL.POSTPONE_MAX 1 to 15       At 0 a rank with nothing owed would be urgent and
                                    never take an ACT. Firmware must also stay within
                                    the number of postponed refreshes the DIMM allows.
RAA.IMT               1 to 1023     At 0 every bank would ask for an RFM all the time.
RAA.MMT               RAA.IMT to    Below IMT a bank would stop taking ACTs before its
                      1023          RFM is requested.
HOT_ROW.THRESHOLD     1 to 65535    At 0 every bank would force an RFM all the time.
REF_WINDOW.REFS       1 to 8191     At 0 no refresh would end a window.
===================== ============= ==================================================

A legal threshold is not always reached. A row takes at most one ACT per
``TIMING_RC`` cycles, so a ``HOT_ROW.THRESHOLD`` above the ACTs that fit into
one refresh window is never reached. Every RFM clears the trackers of its
banks, so a hot-row threshold above ``RAA.IMT`` is reached only when the REFs
keep the bank's RAA count below IMT. ``RAA.IMT`` is reached when a bank takes
IMT ACTs between two of its REFs, or more ACTs than ``RAA_DEC`` takes off, and
``RAA.MMT`` only while the RFM that IMT requested is still waiting.

Power-down and self-refresh
===========================

A rank with no queued request for ``SCHED_PD.IDLE`` cycles (0 disables) has
its banks closed with a PREab and is then sent PDE, so power-down is always
precharge power-down. It is sent PDX when a request for it arrives or a
refresh falls due. Setting bit r of ``SCHED_SR.RANKS`` closes rank r's banks
and sends SRE once no request for the rank is queued. Clearing the bit sends
SRX. Requests to a rank in self-refresh wait until it leaves. No refresh is
owed while a rank is in self-refresh. While ``CTRL.ENABLE`` is clear no PDE
or SRE is sent, but PDX, SRX and refreshes are.

Power-state commands (PDE, PDX, SRE, SRX) go out one at a time for both
groups together. When either scheduler has one to send, both schedulers and
the init-list player stop. The command is sent once ``alert_window`` cycles
have passed with no command reaching the PHY and no unmasked alert on any
channel, and nothing else reaches any channel in the ``alert_window`` cycles
after it. When both groups have one, they take turns. A stop therefore costs
both groups about ``2 x alert_window`` cycles per power-state command.

An alert in the window after the command can only mean that DIMMs dropped
it. The alert starts a retry as described under Alert retry. That retry
returns only the power-state command, which the scheduler does not take
back, and closes the awake ranks as usual. Once the retry is over and the
alert has fallen, the command is sent again to the channels that alerted and
are not killed, with the same quiet windows before and after. Each resend
follows a retry, so it counts towards ``RETRY_LIMIT``. A channel whose alert
sticks is killed, and the resend then goes to the others.

The scheduler takes a rank's power state as changed when the command is
first sent, and the exit times (tCPDED, tXP, tXS) start again at every
resend. The recovery PREab of a retry skips ranks in power-down or
self-refresh. A rank is closed before PDE and SRE, and no ACT reaches it
between PDX or SRX and the end of the window after, so a rank whose
power-state command was dropped on some channels never needs that PREab.

Alert retry
===========

Every command enters the replay buffer (64 entries) with its source and the
cycle it appeared on the PHY, and stays there until it retires. Retirement is
what makes a command final: a retired read may deliver its data, a retired WR
frees its write buffer slot and counts for the rebuild watermark and the
maintenance dirty check, and a retired REF or RFM applies its RAA reduction.
A command that appeared on the PHY in cycle t retires in the first cycle, at
or after the cycle in the table, in which no unmasked alert is high and no
retry is running.

=============================== ================================================
Command                         Earliest retirement
=============================== ================================================
WR                              ``t + alert_window``
RD                              ``t + ca_window``, and not before every WR of
                                the same line that appeared on the PHY before
                                it and had not retired in cycle t
MRR                             ``t + ca_window``
every other command             ``t + ca_window``
=============================== ================================================

A CA-parity alert for a command has arrived by ``t + ca_window``, but a
write-CRC alert can come up to ``alert_window`` after the WR. A read issued
after an unretired write to its line (same rank, bank group, bank, row and
column) is therefore held until that write retires, whichever of the two was
enqueued first. Otherwise the read could deliver a mix of the old and new
line when the write fails on one channel.

Reads of a group (RD and MRR, from its scheduler or the init-list player) retire in the
order they appeared on the PHY, at most one per cycle, so a read held by a
write also holds every later read. Retirement of reads, of writes and of the
other commands is otherwise independent, so up to three commands can retire
in one cycle. For example, with ``ca_window`` 12 and ``alert_window`` 24, a
WR to line L in cycle 100 and a RD to L in cycle 104 retire in cycles 124 and
124, a RD to another line in cycle 105 retires in cycle 125 and a PRE in
cycle 105 retires in cycle 117.

The alert does not say which subchannel or command failed, so a retry covers
every unretired command of both groups:

1. When any unmasked alert is high, both groups stop picking and retirement
   stops. If the alert is first high in cycle a, no command reaches the PHY
   after cycle a + 1 until step 4. The groups then wait until at least
   ``alert_window`` cycles have passed since the alert first rose and since
   the last command that reached the PHY, and at least ``rd_lat_max`` cycles
   since the last RD or MRR, so that every alert for issued commands and
   every burst of an issued read has arrived. Both groups end the wait in the
   same cycle.
2. sf_align delivers every retired read, with the channels that returned no
   data marked missing. Data of reads that have not retired is discarded and
   sf_align is flushed.
3. Every unretired command goes back to its source. Queue entries become
   pending again with their blockers, REF and RFM are owed again, and the
   init-list player rewinds (see below). ACT and PRE are regenerated rather
   than replayed.
4. A PREab goes to every rank that has had an ACT since its last PREab,
   REFab, RFMab, PDE or SRE and is not in power-down or self-refresh, at
   most one per cycle and group. Each waits until tRAS, tRTP and tWR of every bank of the rank,
   and any refresh or RFM time still running in the rank, have passed, counted
   from every command that reached the PHY, returned ones included. All banks
   are then marked closed and picking resumes. Until every write returned in
   step 3 has issued again, the group issues no read, host or maintenance.

The last rule matters because a returned write may have reached some
channels and not others. A read of such a torn stripe, even one accepted
before the write, would fail the parity check, or with a channel erased would
rebuild wrong data.

A list command (one rank of one init-list entry, sent to one group) retires
by the table above like any other command, so an MRR retires in read order
and an MRW ``ca_window`` cycles after the PHY. A later command of the list can
therefore retire before an earlier one. The player keeps a retired flag for
every command it has sent to each group, and after a retry it resumes by this
rule:

* It goes back to the entry of the oldest list command that either group had
  sent and not retired, and plays the list on from there with the entries'
  waits, exactly as the first time.
* For each group it sends again exactly the list commands that the retry
  returned from that group, in list order. Every command that the group had
  retired is skipped, also when it comes after a returned one in the list.
* Commands that a group had not yet sent go out as usual.

A skipped command takes one cycle of the player, like one that is sent, so
the entries' waits keep their meaning between the commands that are sent
again.

Every command of the list thus retires exactly once in each of its groups,
whatever the number of retries, and a retired command is never sent again.
Commands that a DIMM dropped during a CA-parity block are among the returned
ones, so every entry finally reaches each of its channels exactly once.

For example, take a one-rank list in group A whose entry 4 is an MRR and
whose entries 5 and 6 are MRWs with no wait, while host reads of group A are
held by a write to their line. The MRR of entry 4 waits behind those reads,
and the MRW of entry 5 retires ``ca_window`` cycles after it reached the PHY.
An alert then comes before the MRR and the MRW of entry 6 have retired. The
player goes back to entry 4, sends its MRR again, skips entry 5 and sends
entry 6 again. Group B, which held nothing, gets nothing until the player has
passed the last command B had sent.

Because of the skip, a resent MRR can reach the DIMM after a later MRW of the
list. A read of the list that is not returned retires at most
``alert_window`` cycles after it reached the PHY, so firmware that needs an
MRR to return the value from before a later MRW gives the MRR's entry a wait
of at least ``alert_window`` cycles.

``STATUS.INIT_DONE`` is set only once the last entry's wait has elapsed and
neither group holds an unretired command of the list or runs a retry.

Alerts that arrive during steps 2 to 4 need no action, because every command
they can belong to is already being returned. At the end of every retry each
unmasked channel whose alert is still asserted adds one to its count of
retries in a row, and every other channel clears its count. A channel whose
count reaches ``RETRY_LIMIT`` is killed and its alert masked. This kill
happens even when another channel is already killed. Any other alert still
asserted starts the next retry at once. Every retry charges the channel bucket
of each channel whose alert started it and sets ``IRQ_STATUS.ALERT``.

Because step 1 waits ``alert_window`` after the alert rose, a retry never
ends while a single legal alert pulse (at most 12 cycles) is still high, so a
healthy channel is charged once per alert and never reaches its retry limit.

RAS
===

Marks and buckets
-----------------

Each (group, rank, channel) has two marks. Each device (group, rank, channel,
device) has a leaky bucket, and each channel has one. A bucket adds one per
event charged to it and leaks one count every ``LEAK`` cycles, floored at
zero. Device buckets are leaked by a sweep that visits the 40 buckets of a
group and channel one per cycle, so a ``RAS_DEV.LEAK`` below 41 leaks once
every LEAK x ceil(41 / LEAK) cycles (41 at LEAK 1). A leak that meets a charge
of the same bucket in the same cycle is skipped. The RAS unit design (leaky
buckets and marks) gives the cycle in which each bucket leaks. A bucket that
reaches its threshold restarts from zero. A threshold of zero turns the
bucket's action off.

* An unmarked correction of device d charges d's bucket once per line. So does
  a rebuilt suspect channel whose rebuilt and received codewords differ in
  exactly one unmarked device (``corr_dev`` below 10 and ``multi_dev``
  clear). Marked devices charge nothing.
* With ``RAS_CTRL.AUTO_MARK`` set, a device bucket at ``RAS_DEV.THRESHOLD``
  takes the first free mark of its (group, rank, channel) and sets
  ``IRQ_STATUS.MARK``.
* A device at threshold with both marks used, a suspect line, a channel
  missing at the align deadline and an alert retry the channel started each
  charge the channel bucket.
* With ``RAS_CTRL.AUTO_KILL`` set, a HEALTHY channel whose bucket reaches
  ``RAS_CHAN.THRESHOLD`` is killed when no other channel is KILLED. An
  ISOLATED or REBUILDING channel does not block the kill. With another
  channel KILLED the channel stays in service, an ``ERR_ALERT`` entry names
  it and ``IRQ_STATUS.SECOND_CHAN`` is set. At most one bucket kill is made
  per cycle, lowest channel first.
* A channel whose alert is still set after ``RETRY_LIMIT`` retries in a row is
  killed whatever state the other channels are in (see alert retry).
* A firmware kill through ``CHAN_CMD`` always takes effect. It writes no log
  entry and sets no interrupt.
* Every kill takes effect even in the cycle in which the rebuild joins or
  ends. The channel then stays KILLED, and the rebuild end is still logged.

With two channels killed every read is UE and returns SLVERR, writes still go
to the channels in service, and the block keeps accepting and answering every
request.

Firmware writes marks through the ``MARK`` registers, and the decoders use
them from the next cycle. A firmware write and a mark taken by a bucket on
the same register in the same cycle leave the firmware value. A channel that
becomes ISOLATED loses its marks in every group and rank.

Scrub
-----

A scrub step reads one line through the maintenance path and writes the
corrected line back as a full stripe to every channel in service, under the
dirty check given in the host interface rules. The dirty check covers every
host write enqueued from the maintenance read's enqueue up to and including
the cycle in which the write-back enters the write queue, where it is decided.
A UE line is not written back by a scrub. The read gives a decode event like
any other, so it is counted, logged and charged to the buckets as a host read
would be, with SOURCE 1 for patrol and 2 for demand scrub.

The maintenance port of each group takes rebuild walk steps first, then
demand scrubs, then patrol steps. Scrub steps wait while the walk or a
quiesce holds the port, as described under channel states and rebuild.

Patrol
~~~~~~

Each group has a patrol position that walks its populated lines in the order
of ``walk_pos_t`` (rank, row, col, bank, bg, with bg lowest): bank groups 0 to
``2^BG_LOG2 - 1``, banks 0 to ``2^BANK_LOG2 - 1``, columns 0 to 127, rows 0 to
``2^ROW_BITS - 1`` and ranks 0 to ``ranks - 1``. After the last line it wraps
to the first, where every coordinate is zero. Reset puts both positions on
the first line, so after n patrol steps of a group the first n lines in this
order have been visited.

While ``RAS_CTRL.PATROL`` is set, a group offers its next patrol step once
``RAS_PATROL.INTERVAL`` cycles have passed since its previous patrol step was
accepted (since reset for the first one), and an INTERVAL of 0 behaves as 1.
A step that waits for the port keeps its place, and the interval is counted
from its acceptance. Clearing PATROL stops new steps, and the position is
kept. For example, with the reset INTERVAL of 4096 one rank of 16 Gb devices
(2^28 lines per group) takes about 46 minutes per pass at 400 MHz.

Writing 1 to ``PATROL_CMD.START`` runs one full pass of both groups:

1. ``PATROL_STATUS.BUSY`` is set, DONE is cleared and ``PATROL_MISMATCH`` is
   cleared.
2. No patrol step is offered until every patrol step in flight has completed.
   Then both positions move to the first line.
3. Each group sends its lines in order at the interval, whether PATROL is set
   or not, and stops after its last line.
4. When both groups have sent their last line and every step of the pass has
   completed, BUSY clears and DONE is set. Patrol then continues from the
   first line if PATROL is set.

A START during a pass restarts the pass from step 1. Changing POP while
patrol or a pass runs is not supported.

A line's parity check fails when its decode event has ``mismatch`` set or
names a suspect channel. ``PATROL_MISMATCH`` adds one for every line of a pass
whose parity check fails, so after a pass it holds the number of such lines
in the array. Patrol lines outside a pass, including those still in flight at
START, are not counted.

The block does not know which lines have been written, and patrol visits
every populated line. A line never written since power-up holds no valid key
in any channel, so it reads as UE with every channel suspect. Such a visit is
handled like any other UE read. It is counted, logged as ``ERR_UE`` with
SOURCE 1, charges the channel bucket of every channel in service, fails the
parity check of a pass and is not written back. With ``RAS_CTRL.AUTO_KILL``
set, a patrol over unwritten memory will therefore kill a healthy channel.
Firmware must write every populated line (a zero fill through the AXI ports
will do) before it sets ``RAS_CTRL.PATROL`` or writes ``PATROL_CMD.START``.

Patrol and demand scrub steps go ahead of host requests younger than
``SCHED_CTRL.AGE_CAP`` and behind those past it, so patrol at any interval
holds a host read back only until the read reaches the age cap. While no
rebuild walk runs and the hosts send the group no requests other than reads,
with at most eight reads of the group outstanding, the RD of every host read
goes out within ``SCHED_CTRL.AGE_CAP`` + 512 cycles of its AR handshake,
whatever the patrol interval. The 512 cycles cover the age counter's step of
eight cycles, the two pick stages, a write batch already under way, a refresh
of the read's bank, its row change and the over-age reads ahead of it in its
bank. A walk step, by contrast, goes ahead of every host request (see
Rebuild).

A patrol step keeps its group busy, so ``STATUS.GROUP_IDLE`` is set only
between steps. A pass cannot be cancelled, so firmware that needs both groups
idle while a pass runs sets ``RAS_PATROL.INTERVAL`` to 0xFFFF, which leaves
about 65,000 idle cycles between steps.

Demand scrub
~~~~~~~~~~~~

With ``RAS_CTRL.DEMAND`` set, a host read asks for a demand scrub of its line
when the line is not UE and some channel that is HEALTHY or REBUILDING, at the
time the RAS unit takes the event, has either an unmarked correction (result
CORRECTED for a device that is not marked) or was rebuilt as suspect. A read
that only rebuilt a KILLED, ISOLATED or REBUILDING channel erased by the
watermark, or only used marks, asks for none. Scrub reads never ask for one.

A request is queued when all three of these hold, and dropped otherwise:

* its line is not among the last 16 lines queued in its group (the
  recent-line filter);
* fewer than ``RAS_CTRL.DEMAND_CAP`` demand scrubs have been queued, both
  groups together, in the current window of 1024 cycles. Windows follow each
  other from reset, and a DEMAND_CAP of 0 queues none;
* the group's demand queue, which holds four requests, has room.

When both groups ask in one cycle, group 0 is taken first. ``DEMAND_QUEUED``
adds one per queued request and ``DEMAND_DROPPED`` one per dropped request.
A dropped request does not enter the filter. The filter is not cleared when
a scrub completes, so a line read again with the same correction is scrubbed
again only after 16 other lines of its group have been queued.

A queued demand scrub goes to the maintenance port ahead of patrol, as soon as
the patrol step that may hold the port's request register has been taken. Its
read then ranks with the other maintenance steps of its bank, and its
write-back leaves in the first write batch after its data returns. That batch
starts at the latest ``SCHED_CTRL.AGE_CAP`` cycles after the data, because the
oldest waiting write-back arrived no later. While the hosts send the group no
requests other than the reads that asked for the scrubs, the WR of a demand
scrub therefore goes out within ``SCHED_CTRL.AGE_CAP`` + 512 cycles of its
request being queued, 1,024 cycles at the reset value of 512, whatever the
patrol interval.

Scrub counters
~~~~~~~~~~~~~~

=============== ===============================================================
Counter         Adds one per
=============== ===============================================================
PATROL_STEPS    completed patrol step of either group, whatever its result
PATROL_MISMATCH line of a pass whose parity check fails
DEMAND_QUEUED   demand scrub request queued
DEMAND_DROPPED  demand scrub request dropped by the filter, the cap or a full
                queue
SCRUB_WRITES    patrol or demand write-back that retired
=============== ===============================================================

These counters saturate and are cleared by reset, and ``PATROL_MISMATCH``
also by ``PATROL_CMD.START``.

Error log, counters and interrupt
---------------------------------

A decode event is noteworthy when the line is UE, has an unblamed mismatch,
has an unmarked correction in some channel, or has a HEALTHY channel erased
(suspect or missing). A channel erased only because it is KILLED, ISOLATED or
REBUILDING does not make a line noteworthy, so a degraded array does not log
every read. Every noteworthy event writes one log entry, and so do the other
events of the table.

================ =================== =================================================
Event            TYPE                CHAN and DEV
================ =================== =================================================
unblamed line    ``ERR_MISMATCH``    zero
other UE line    ``ERR_UE``          lowest suspect channel and its ``corr_dev``
                                     (channel 0 when none is suspect)
other line       ``ERR_CE``          lowest channel that makes the line noteworthy,
                                     and its device when a single one is named,
                                     else 15
kill by sf_ras   ``ERR_CHAN_KILL``   lowest killed channel
second channel   ``ERR_ALERT``       lowest channel over threshold left in service
mark taken       ``ERR_MARK``        group, channel and device, rank in ``LOG_ADDR``
alert retry      ``ERR_ALERT``       lowest alerting channel
orphan data      ``ERR_ORPHAN_DATA`` group and lowest channel
rebuild end      ``ERR_REBUILD``     rebuilt channel, DEV 0 when completed and 1 when
                                     stopped
================ =================== =================================================

An unblamed line is UE as well, and its entry has TYPE ``ERR_MISMATCH``, not
``ERR_UE``. It still counts in ``LINE_UE``.

Line entries carry the line's DRAM address in ``LOG_ADDR``. SOURCE names the
reader of the line: 0 for a host read, 1 for a patrol scrub, 2 for a demand
scrub and 3 for a rebuild walk step.

The log is a 32-entry FIFO read through ``LOG_ADDR`` and ``LOG_INFO`` and
popped with ``LOG_POP``. It takes at most two entries per cycle, from the
sources in this order: group 0 decode, group 1 decode, kills, second
channels, marks, alert retry, orphans of group 0, orphans of group 1, rebuild
end. A source that stands for several events in one cycle (two kills, say)
writes one entry for the first. Orphan bursts of one group in one cycle count as a
single event. Every event without an entry, because the log is full, because
it is the third or later in its cycle or because its source already wrote
one, adds one to ``LOG_STATUS.OVERFLOW`` (saturating) and sets
``IRQ_STATUS.LOG_OVERFLOW``. Entries held plus OVERFLOW therefore equal the
events logged since reset, and held entries keep their event order.

The counters saturate, are cleared only by reset, and count events of both
groups, host and maintenance reads alike. Two events in one cycle count
twice.

============ ==================================================================
Counter      Adds one per
============ ==================================================================
CHAN_CEc     line with an unmarked correction in channel c
CHAN_UEc     line with channel c suspect
LINE_CE      noteworthy line that is not UE
LINE_UE      UE line
MISMATCH     line with ``unblamed``
ORPHAN       burst of any channel with no expected read
DEV_CE       charge of that device's bucket
============ ==================================================================

``IRQ_STATUS`` bits are set by their causes and cleared by writing one. A set
in the same cycle as a clear wins. ``irq_o`` is high while ``IRQ_STATUS &
IRQ_ENABLE`` is nonzero. The result of an event is visible over APB within
three cycles, which any APB read that starts after the event covers. A mark
or channel kill that a bucket takes because of the event is visible in the
same time, but its log entry comes one cycle later.

============ ==============================================================
Cause        Set by
============ ==============================================================
UE           a UE line
CE           a noteworthy line that is not UE
UNBLAMED     a line with ``unblamed``
CHAN_KILL    a kill by a channel bucket or a stuck alert
LOG_OVERFLOW an event without a log entry
ALERT        every alert retry
ORPHAN       every orphan burst
MARK         a mark taken by a device bucket
SECOND_CHAN  a channel bucket at threshold while another channel is KILLED
REBUILD      the end of a rebuild, completed or stopped
============ ==============================================================

Channel states and rebuild
==========================

============= ================================= =====================================
State         Meaning                           Entered by
============= ================================= =====================================
HEALTHY       in service, lockstep              reset, end of a rebuild
KILLED        no commands, always erased        sf_ras (bucket or stuck alert),
                                                firmware (CHAN_CMD), a rebuild
                                                stopped before its join
ISOLATED      only init-list commands, erased   sf_rebuild at rebuild start
REBUILDING    in service, erased at or above    sf_rebuild at the join
              the watermark
============= ================================= =====================================

Firmware may write KILLED to any channel through ``CHAN_CMD`` at any time.
Writing HEALTHY is accepted only while ``CTRL.ENABLE`` is clear. The channel
then takes its group's next command as its DIMM stands, so HEALTHY is only for
a channel that has missed no command. Any other returns through a rebuild.
Writes of ISOLATED or REBUILDING are ignored. A ``CHAN_CMD`` write takes
effect in the cycle before ``pready``, as ``CTRL.ENABLE`` does.

The alert of a KILLED channel is ignored, whatever killed it (retry limit,
bucket, stuck alert or a ``CHAN_CMD`` write). It is taken again from the cycle
in which the channel leaves KILLED, which for a rebuild is the start, when the
channel becomes ISOLATED. An alert of the rebuilt channel during its init
list, the join or the walk therefore starts a retry like the alert of any
other channel, and counts toward its retry limit.

Rebuild sequence
----------------

A rebuild of channel c runs as follows.

1. Firmware loads the new DIMM's init list, sets ``INIT_LEN`` and
   ``REBUILD_CTRL`` and writes ``CTRL.REBUILD_START``. The start is ignored
   unless c is KILLED, every other channel is HEALTHY, no init list is running
   and ``STATUS.REBUILD_BUSY`` is clear. ``CTRL.INIT_START`` is ignored while
   ``REBUILD_BUSY`` is set. ``REBUILD_BUSY`` is set from the start until the
   rebuild ends, or until the last walk step of a stopped rebuild has
   completed (see below), and ``STATUS.REBUILD_DONE`` is cleared at the start.
2. sf_rebuild sets c ISOLATED, which clears c's marks in both groups and
   every rank, and then plays the init list to c alone (every entry's channel
   mask is replaced by c) while the other four channels carry traffic.
   ``STATUS.INIT_BUSY`` and ``INIT_DONE`` behave as for a boot list. An MRR
   of the rebuild list updates only c's byte of the MRR registers in each
   group, and the other channels keep the values of the last boot list.
3. The join starts when the list has ended and ``CTRL.ENABLE`` is set. Both
   groups stop picking, wake ranks in power-down, close every bank and wait
   until no command is unretired. c then becomes REBUILDING with both
   watermarks at walk position zero. Each group sends one REFab to every
   populated rank that is not in self-refresh, on every channel in service
   (c included), and picking resumes after the last of them.
4. Each group walks its lines in physical order (``walk_pos_t``: rank, row,
   col, bank, bg, with bg lowest). A walk step reads the line with c erased
   and writes it back as a full stripe to all five channels, under the same
   dirty check as scrub. A step whose read is UE writes the line back as
   poison (key zero) under the same dirty check, so the line stays UE until a
   host writes it. Such a line is logged with SOURCE 3, and its step
   completes like any other, so the walk goes on past it.
5. The watermark passes a line when its walk step is complete. A step whose
   write-back entered the write queue is complete when that walk write has
   retired. A step dropped by the dirty check is complete when a write batch
   has reached its write-back and the youngest host write that made it dirty
   has retired.
   A walk write returned by a retry is sent again, and the watermark waits for
   its retirement. The watermark passes complete lines in walk order, one
   per cycle, until it reaches the first line whose step is not complete.
6. When both walks have passed their last line, c becomes HEALTHY,
   ``STATUS.REBUILD_DONE`` is set, an ``ERR_REBUILD`` entry with DEV 0 is
   logged and ``IRQ_STATUS.REBUILD`` is set.

The join REFab counts as one refresh of its rank, after which an ``owed``
below zero is raised to zero (see refresh and row hammer). Its RAA reduction
and tracker effects are applied at retirement like those of any REFab. An alert
during the join is retried like any other. A join REFab returned by the retry
is owed again and goes out later as an ordinary refresh, to all five channels.
Firmware must not hold a rank in self-refresh (``SCHED_SR.RANKS``) while a
rebuild runs, because such a rank gets no join REFab and c's copy of it would
not be in self-refresh.

Walk order and watermark
------------------------

The walk visits only populated lines. Position bits beyond the population
(rank bits beyond the rank count, row bits at and above ``ROW_BITS``, bg bits
at and above ``BG_LOG2``, bank bits at and above ``BANK_LOG2``) are always
zero, and the walk steps over them. With one rank of 16 Gb devices each group
walks ``2^(3 + 2 + 16 + 7)`` lines. The first lines are bg 0 to 7 of bank 0,
column 0, row 0, then bg 0 to 7 of bank 1, and so on.

``WALK_POS0`` and ``WALK_POS1`` read the watermark as a packed ``walk_pos_t``
(bits 2:0 bg, 4:3 bank, 11:5 col, 29:12 row, 31:30 rank). They read zero from
the join until the first line passes, and ``0xFFFFFFFF`` once the group's
walk has passed its last line. From then on that group reads c on every line,
even while the other group is still walking.

A read issued for a line at or above its group's watermark erases c, and one
below it uses c. The tag is taken when the read issues.

Bandwidth share
---------------

A token bucket per group admits walk steps at ``REBUILD_CTRL.SHARE / 128`` of
the data-bus cycles of that group. The bucket earns SHARE tokens per cycle and
a step costs 256 tokens (two data-bus cycles). SHARE values above 64 act as
64, and SHARE 0 stops the walk. The bucket holds at most 256 tokens for each
step of the group's step table (32768 tokens for 128 steps), so steps that
could not be sent while the maintenance entries were busy are caught up
later. SHARE may be changed during a rebuild. The new value
applies from the cycle after the register write, and the tokens already in the
bucket are kept, except that no step is admitted while SHARE is 0. Under
saturated host traffic, with eight bank groups of four banks, each group's
walk advances at ``SHARE / 256`` lines per cycle within 5%. For example,
SHARE 32 (25% of the data bus) gives one line every 8 cycles per group.

A group holds at most 128 maintenance steps in flight, shared by the walk and
scrub, and the walk keeps at most 256 lines between the watermark
and the next line to send. For example, while the step of line 300 is slow,
the walk sends steps up to line 555 and then waits for the watermark. The
scheduler puts the read and the write-back of a walk step ahead of every host
request, in its bank and across banks, because the rate of walk steps is
already bounded by the bucket. A walk step therefore does not wait behind
full host queues. Scrub steps rank lower (see Patrol). Write-backs go out in write batches together with host writes.
A group starts a batch at the latest when 50 write-backs wait or the oldest
of them has waited ``SCHED_CTRL.AGE_CAP`` cycles since its read data
returned, and a batch sends every write-back that was waiting when it
started. A maintenance write that an alert retry returns counts as waiting,
so it goes out again in the next batch and is never dropped after it has
entered the write queue.

Each group's maintenance port takes walk steps first. A scrub step is sent
only in a cycle in which no walk step is waiting and no quiesce (timing
commit or rebuild join) is in progress. Completions return to the walk or to
scrub by their step kind. The scrub rules themselves are given under scrub.

Stops, enable and reset
-----------------------

A rebuild stops when a channel other than c is killed, or when c leaves
ISOLATED or REBUILDING other than by the sequence above. The stop logs an
``ERR_REBUILD`` entry with DEV 1 and sets ``IRQ_STATUS.REBUILD`` without
waiting for the walk steps in flight, and ``REBUILD_DONE`` stays clear. Walk steps already in flight
complete normally, and ``STATUS.REBUILD_BUSY`` stays set until every walk
step of the stopped rebuild has completed. Firmware therefore polls
``REBUILD_BUSY`` before it starts a new rebuild. A rebuild stopped before its
join has no walk steps, so its ``REBUILD_BUSY`` clears with the stop.
A walk step whose read returns after another channel has failed reads UE,
because c and that channel are both erased, and writes its line back as
poison. One whose read returned earlier writes the rebuilt line. Either way
the step completes and the step table drains, and the line reads UE because
it is at or above the frozen watermark. Patrol and demand scrub go on, and
scrub leaves a UE line as it is.
A stop while the rebuild list plays also ends the list, so no further command
of it reaches any channel, not even one that a retry returns.
``STATUS.INIT_BUSY`` then clears once no command of the list is unretired, and
``INIT_DONE`` stays clear.

The join is the cycle in which both groups acknowledge the quiesce of step 3.
A kill takes effect even in the cycle in which c changes state, and every stop
releases the quiesce, so both groups resume picking.

=========================================== ===========================================================
Event                                       Outcome
=========================================== ===========================================================
Another channel killed before the join      c returns to KILLED. With two channels killed every read is
                                            UE.
c killed before the join (firmware or stuck c stays KILLED. This includes a kill from the join until c
alert)                                      is REBUILDING, in the cycle of that change too.
Another channel killed after the join (from the join completes: c becomes REBUILDING with both
the join on)                                watermarks at zero and gets the join REFabs of step 3. The
                                            walk then stops, and c stays in service in state
                                            REBUILDING with its watermark frozen, so lines below the
                                            watermark read correctly and lines at or above it read as
                                            UE, even those written by hosts after the join.
c killed after the join (firmware or stuck  c stays KILLED and every line is rebuilt from the other
alert), once c is REBUILDING                four, as before the rebuild.
``CTRL.ENABLE`` cleared                     the rebuild pauses. The init list plays on, a join that has
                                            not started waits and no walk step is admitted. A join
                                            already under way completes, and walk steps in flight
                                            complete and move the watermark. The ports lower
                                            ``arready`` and ``awready`` as they do without a rebuild,
                                            and transfers already accepted complete. Setting ENABLE
                                            again resumes from the watermark.
Reset                                       the rebuild is lost with every other state (see reset).
                                            c comes out of reset HEALTHY although it holds stale data
                                            above the watermark. Firmware must write KILLED to c
                                            through ``CHAN_CMD`` before it sets ``CTRL.ENABLE``, and
                                            then start the rebuild again from the beginning.
=========================================== ===========================================================

Whatever stops a rebuild, no read returns wrong data as OKAY. A line that the
walk had not passed is never read from c.

Init list
=========

The init-list player sends firmware's command list from the init-list RAM.
At boot it runs with the channel and subchannel masks of each entry. During a
rebuild it runs to the rebuilding channel alone (every entry's channel mask
is replaced by that channel). The entry format, the opcodes that send
commands and the time each entry takes are given with the init-list entry
table in the register map. For example, a ``ROW_NOP`` entry with a wait of
100 takes 101 cycles, and an MRW entry with a rank mask of two ranks and a
wait of 7 sends its MRWs in two consecutive cycles n and n + 1, and the next
entry's first command follows in cycle n + 9.

Firmware loads the list, writes ``INIT_LEN`` and sets ``CTRL.INIT_START``.
``STATUS.INIT_BUSY`` is set while the list runs and ``STATUS.INIT_DONE`` when
the last entry's wait has elapsed and every command of the list has retired
(see Alert retry). INIT_DONE clears when the player starts again, and
``CTRL.INIT_START`` is ignored while INIT_BUSY is set. MRR results
are captured per group and channel in the MRR registers, which hold the last
MRR's value. An MRR's value reaches the MRR registers ``rd_lat`` cycles after
the MRR, which can be after INIT_DONE, so a list that ends with an MRR gives it
a wait of at least ``RD_LAT_MAX``. The firmware's waits must meet every DRAM
timing constraint between the list's commands, because the player checks
none.

Register map
============

A write with some strobe bits clear to the RAS window is done as a read, a
merge of the enabled bytes and a write of the whole word, so it takes more
wait states than a full write. Bytes of ``IRQ_STATUS`` that are not enabled
are written as zero and clear nothing. The write covers all four bytes, so
a change that hardware makes to the register between the read and the write
(a mark taken by a bucket, say) is overwritten.

Requests keep being accepted while a timing commit is pending.

.. include:: registers.rst

Reset
=====

The block is one clock domain with one reset, so a reset of that domain is a
reset of the whole block. ``rst_ni`` asserts asynchronously and must be
released synchronously to ``clk_i``.

While ``rst_ni`` is low and after it rises:

============ ====================================================================
Unit         State after reset
============ ====================================================================
sf_host      port tables, AW FIFOs, write and read return buffers empty, every
             ready low until ``CTRL.ENABLE`` is set
sf_sched     queues and conflict table empty, every bank marked closed, timing
             counters expired, no rank in power-down or self-refresh
sf_refresh   ``owed`` zero, refresh timers stopped until ENABLE, RAA counters and
             hot-row trackers cleared
sf_issue     replay buffer empty, no retry, retry counts zero, alerts unmasked,
             NOP slots and no write data on the PHY
sf_align     FIFOs and expected-read queue empty
sf_ecc,      pipelines empty
sf_raim
sf_ras       buckets zero, marks clear, every channel HEALTHY, log empty,
             counters and ``IRQ_STATUS`` zero, ``irq_o`` low
sf_rebuild   player and walk idle, no rebuild running, watermarks and
             ``WALK_POS`` zero
sf_csr       every register at its reset value. The init-list RAM keeps its
             content, which is undefined after power-up.
============ ====================================================================

No port accepts a transfer while the logic behind it is in reset. APB is
answered from the first cycle after ``rst_ni`` rises. AXI is answered once
``CTRL.ENABLE`` is set, which takes effect in the cycle before the APB write
completes (the cycle before ``pready``). A waiting AR or AW may therefore be
taken from that cycle on, and is taken no later than the cycle after the
write completes.

A reset in mid-traffic loses everything queued. Responses not yet sent are
never sent. Lines written since both ``STATUS.GROUP_IDLE`` bits were last seen
set are unknown afterwards. A read of such a line returns its old data, the
data of one of those writes, or SLVERR, never a mix of lines. A reset does not
stop DIMMs that are in power-down or self-refresh, so firmware must not reset
the block while a rank is in either state.

After any reset firmware must:

1. Program POP, the address map, the SHADOW timing set followed by
   ``CTRL.COMMIT``, PHY_LAT, refresh, row-hammer, scheduler and RAS settings,
   and restore any marks it keeps.
2. Load an init list that starts with a ``ROW_NOP`` entry waiting at least
   ``max(RFC1, XS, WR)`` cycles and a PREAB to every rank, followed by the
   MRWs the DIMMs need.
3. Set INIT_LEN and ``CTRL.INIT_START`` and wait for ``STATUS.INIT_DONE``.
4. Set ``CTRL.ENABLE``. Refresh starts then.
