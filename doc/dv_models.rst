=========================
PHY and DIMM models
=========================

The testbench puts one PHY model on each channel and one DIMM model on each
subchannel, so a top-level run has five PHY models and ten DIMM models. They
are written from the interface specification alone. The PHY model samples the
row slot, the column slot and the write data of both subchannels on the
falling clock edge, passes them to its two DIMM models, returns read data and
drives alert. A DIMM model keeps the bank, power and refresh state of its
subchannel, checks every command against the DRAM timing, stores write bursts
in a sparse memory and applies the faults that a test injects.

All checks run in DRAM clocks. A command in controller cycle n sits at DRAM
clock 8n in the row slot and 8n + 4 in the column slot, as the specification's
DRAM timing section places them, and every spacing is compared with the DRAM
value of the parameter set under test (``sf_dram_timing``), never with the
register value. A register computed with the wrong slot offsets or rounding
therefore shows up as a violation.

Normal operation
================

A DIMM model is one subchannel of up to four ranks. Each bank is closed or has
one open row. ACT opens a bank, PRE, PRESB and PREAB close the banks they name,
and RD or WR with auto-precharge closes the bank at once for the purpose of
later commands, with the precharge starting at
``max(RD + tRTP, ACT + tRAS)`` or ``max(WR + CWL + 8 + tWR, ACT + tRAS)``. A
PRE to a closed bank restarts tRP and does nothing else.

Every spacing of the Timing registers table is checked, with these readings:

============ =====================================================================
Spacing      Applied between
============ =====================================================================
tRCD         ACT and RD or WR to that bank
tRP          precharge start (PRE, PRESB, PREAB or auto-precharge) and ACT to that bank
tRAS         ACT and PRE of an open bank
tRC          ACT and ACT to one bank
tRRD_S/L     ACTs to one rank, other or same bank group
tFAW         an ACT and the fourth ACT before it to the rank
tCCD_S       RD and RD, or WR and WR, other bank group of one rank
tCCD_L       RD and RD, same bank group
tCCD_L_WR    WR and WR, same bank group
WTR_S/L      WR and RD of one rank, ``CWL + 8 + tWTR_S`` or ``tWTR_L``
RTW          RD (any rank) and WR, ``CL + 8 + 2 - CWL``
RTR          RD or WR and RD or WR to another rank, ``8 + tRTRS``
WR           WR and PRE of that bank, ``CWL + 8 + tWR``
tRTP         RD and PRE of that bank
tPPD         any two precharge commands to one rank
tREFSBRD     REFsb and the next REFsb, or an ACT to another bank index, of the rank
tXP          PDX and any command to the rank
tCPDED       PDE or SRE and PDX or SRX
tMRD         MRW and any command other than MRW or MRR to the rank
tMRW, tMRR   MRW or MRR and the next MRW or MRR to the rank
tRFC1, tRFM  REFab or RFMab and any command to the rank
tRFCsb       REFsb and an ACT to a refreshed bank
tRFMsb       RFMsb and an ACT to a targeted bank
tXS          SRX and any command to the rank
============ =====================================================================

Besides the spacings, the model flags:

* a column command to a closed bank and an ACT to an open one;
* REF, RFM or SRE while a bank they cover is open or still inside tRP of its
  precharge;
* any command other than PDX to a rank in power-down, other than SRX to a
  rank in self-refresh, and PDX or SRX to a rank not in that state;
* ACT, REF, RFM, PDE or SRE to a rank that has not received an MRW;
* a rank, bank group, bank or row outside the population of ``sf_dimm_cfg``;
* two bursts on the subchannel data bus that overlap, where a read burst takes
  8 clocks from ``RD + CL`` and a write burst 8 clocks from ``WR + CWL``, and
  two bursts in one direction from different ranks with fewer than tRTRS idle
  clocks between them;
* write data missing ``wrdata_lat`` cycles after a WR, and write data with no
  WR that many cycles earlier.

Each violation adds one to ``violations`` and a line to ``errors``. The line
names the channel, subchannel, controller cycle, DRAM clock, the command and
the rule, for example::

  DIMM ch2B cycle 5310 clock 42484: COL_RD r0 bg3 b1 col 17 mr 0: tRCD after ACT: 44 clocks, needs 52

The first ``print_limit`` lines of each model are also printed.

Refresh, RAA and row counts
---------------------------

Refresh is counted per rank from its first REFab or REFsb, as the
specification's refresh section describes. For every bank index, the REFI
intervals elapsed since that first refresh, minus the refreshes of that index
received after it, must not exceed ``postpone_max + 1``. A REFab counts for
every bank index and a REFsb for its own. Nothing is checked while a rank is
in self-refresh, and the count starts again at SRX. For example, with tREFI of
12480 clocks and ``postpone_max`` of 4, a rank refreshed at clock 1000 must
receive its second refresh of each bank index before clock 1000 + 6 x 12480.
``ref_count[r]`` counts every REF command of rank r, and ``max_ref_owed`` holds
the largest count seen just before a refresh arrived, which a test compares
with ``postpone_max + 1``.

Each bank keeps an RAA count. An ACT adds one, a REF covering the bank
subtracts ``raa_ref_dec`` and an RFM covering it subtracts ``raa_imt``, both
floored at zero. A count above ``raa_mmt`` is a violation, and ``max_raa``
holds the largest count seen. ``rfm_count[r]`` counts the RFMs of rank r.

Each row keeps the number of ACTs since the last RFM covering its bank or the
last refresh-window boundary of its rank, whichever is later. A window ends
every ``window_refs`` refreshes of the rank, counted in REFsb commands divided
by the bank count. A count above ``hot_threshold`` is a violation, and
``max_row_acts_in_window`` holds the largest count seen, and
``row_peak_of()`` gives the largest count of one row, so a test can print how
close each hammered row came to the threshold. The controller clears
its trackers when the boundary refresh retires, and in same-bank mode other
banks keep taking ACTs until then, so the model starts the new window
``window_delay`` cycles after the boundary refresh arrived. Tests set it to
``ca_window``, because a REF retires ``ca_window`` cycles after issue and an
ACT in that cycle was picked before the clear. A refresh counts toward the
window only if no alert of a channel in service was high in those
``window_delay`` cycles, because a retry returns it and only its resend
counts. Otherwise a channel that executed both would move its boundaries ahead
of the controller's. RAA counts and the refresh-interval check still take
every refresh the DIMM executes. The two row-hammer violations are also counted on their
own, in ``raa_violations`` and ``hot_row_violations``.

Data
----

Written bursts are kept in ``mem``, keyed by the packed ``dram_addr_t`` of the
open row and the column. A read returns the burst as it stands in command
order, so a RD after a WR to the same burst returns the new data even when the
write data has not arrived yet when the RD is sampled. A burst never written
reads as zero. Read data comes back in command order exactly ``rd_lat[c]``
cycles after the RD or MRR, and write data is taken exactly ``wrdata_lat``
cycles after the WR. An MRR returns the value of the last MRW to that mode
register address of the rank in bits 7:0, and zero if there was none.

The PHY model drives read data and alert on the falling edge of the cycle they
belong to, so the controller samples them on the next rising edge.
``sf_bank_check`` compares a hash of the bank and power state of every channel
in service, subchannel by subchannel, and is called on the rising edge.

A test can start from initialized memory instead. With ``fill`` set, a line
with no stored burst reads as the burst that the fill object gives for the
channel, subchannel and address. The full rebuild test uses the stripe of an
all-zero line with its address key from the reference encoder, which is what
a zero fill through the ports would leave in every line, so every line of the
population is a valid stripe before the kill. A stored burst equal to the
fill's burst is dropped from ``mem`` rather than kept, so a walk that writes
every line back leaves memory no larger than the lines the hosts wrote.

A DIMM replaced while a fill is set keeps only what ``replace(1)`` keeps from
the old one, and every other line holds a fixed random burst of its address
until its first write, as a newly fitted DIMM would. One flag byte per line
marks these lines, so this is limited to populations of at most 2^26 lines per
subchannel.

Faults
======

Device faults change the data of every read burst on the way out and leave the
stored burst alone. Several devices can be faulty at once.

==== ==================================================================
Kind Device fault (``set_device_fault``)
==== ==================================================================
1    XOR with the pattern, bits 3:0 on even beats and 7:4 on odd beats
2    nibble stuck at 0
3    nibble stuck at 1
4    random nibble on every beat
5    lane 0 of the device inverted
==== ==================================================================

==== ==================================================================
Kind Dead DIMM (``set_dead``)
==== ==================================================================
1    random bursts
2    all zeros
3    all ones
4    silence, no read data at all (MRR included)
5    the burst of another address (column bit 0 flipped, else the last
     burst written elsewhere)
6    a failed address path, the stored burst of another written line of
     the subchannel
==== ==================================================================

Kind 6 tries, for each read, one neighbour of the line: column bit 0, bank
group bit 0 or bank bit 0 flipped, or one coordinate bit at random, with
equal odds. When that line has been written its burst is returned, and
otherwise the burst of a written line drawn at random. The DIMM keeps a list
of its written lines while this fault is set, and ``near_reads`` and
``far_reads`` count the two cases, so a test can show that neighbours were
served.

Device and dead-DIMM faults other than silence do not touch MRR data.

``inject_ca_parity`` arms the next command on that subchannel. That command
and every command on both subchannels of the channel are dropped until the
alert pulse ends, all banks of both subchannels are closed and alert rises
``ca_alert_delay`` cycles after the command for ``ca_alert_pulse`` cycles
(at least two, so the block covers the cycle after the alert rises). A
dropped WR still has its write data taken and thrown away. The DIMMs are
marked as diverged, so ``sf_bank_check`` accepts their closed banks until the
states match again, for at most ``diverge_limit`` cycles.

``inject_write_crc`` arms the next WR. Its data is not stored and alert rises
``crc_alert_delay`` cycles after the cycle following the write data, for
``crc_alert_pulse`` cycles. The WR and its auto-precharge still execute.
``stuck_alert`` on the PHY model holds alert high.

A killed channel is taken out of checking with ``set_checking(0)``. A rebuild
replaces its DIMMs: ``replace()`` clears memory, mode registers and all state,
so the new DIMM must see an MRW before it is used, and ``set_checking(1)``
starts the checks again from the first command of the init list.
``replace(1)`` keeps the memory, so the new DIMM holds the old one's content
from the kill. For every line written since, that is a burst with a valid key
and stale data, which only the walk may replace. The rebuild tests use it to
check that no line the walk has not passed is read from the new DIMM.

Replay observation
==================

A PHY model with an ``observer`` set passes it every command with its cycle
and whether the CA-parity block dropped it, every write burst with whether the
DIMM stored it, and every change of its alert level. The replay check of the
alert tests is such an observer. Each DIMM model also counts the commands it
executes, per rank and row operation in ``row_received`` and per rank, mode
register and value in ``mr_received`` (MRR with value zero), so a test can see
how often each init-list entry arrived.

``pre_refresh_check`` makes a PRE, PRESB or PREAB that covers a bank inside
tRFCsb of its REFsb or tRFMsb of its RFMsb a violation. It is off by default,
because the specification allows a precharge of a closed bank at any time and
asks for the wait only from the recovery PREab of a retry. The alert test with
the windows at their floors turns it on.

What the models do not do
=========================

* They do not check that the ACT and column slots of a cycle target a legal
  combination beyond the spacings above, nor data-bus turnarounds other than
  overlap and the rank gap. Read to write and write to read turnarounds are
  covered by RTW and WTR.
* PDE is accepted with banks open, and the DDR5 entry delays after RD, WR and
  PRE are not checked. There is no minimum time in power-down or
  self-refresh.
* REFsb order inside a set and pulling refreshes in beyond ``pullin_max`` are
  not checked, because a retry can resend a REFsb the DIMM already executed.
* RFMsb to REFsb, REFsb to RFMsb and RFMsb to RFMsb spacings are not in the
  specification's table and are not checked.
* A ``rd_lat`` shorter than ``wrdata_lat`` is reported only when a read
  overtakes the write data of an earlier WR to its burst. That read returns
  the stored burst.
* The DIMM keeps its banks, memory and mode registers across a reset of the
  controller, as a real DIMM does. Because the controller clears its refresh
  debt and RAA counts in reset, ``controller_reset()`` on the PHY model
  restarts the refresh and activation counts of both DIMMs and drops the
  writes still waiting for data, which the reset cuts off. Without that call
  such writes are reported as missing write data.
