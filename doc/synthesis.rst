=====================
Synthesis and timing
=====================

``make synth`` maps the full-size sf_top onto the ASAP7 RVT cells and times it
at 400 MHz (2500 ps with 50 ps of uncertainty) at the slow corner. The block
is too large for one Yosys or OpenROAD run, so we synthesize and buffer every
unit on its own and then time the linked block in OpenSTA, which keeps no
layout database and needs far less memory than OpenROAD.

Flow
====

===================== ========= ===============================================
Step                  Tool      Result
===================== ========= ===============================================
Map each unit         Yosys     gate netlist, cell and area statistics
Map the sf_top glue   Yosys     glue netlist with the units as instances
Buffer each unit      OpenROAD  buffered netlist, cell count and area
Time each unit        OpenSTA   register-to-register slack, timing model
Time the block        OpenSTA   slack of the linked block, worst paths per unit
===================== ========= ===============================================

There are ten unit variants, one per unit, and ``sf_ecc`` is mapped once like
every other unit. Each variant serves all of the unit's instances. Inside a
unit each submodule is mapped on its own and the unit is flattened afterwards,
which keeps Yosys within memory on the scheduler.

Buffering first puts a ``BUFx2`` on every unit port (``buffer_ports``) and
then builds buffer trees on high-fanout nets (``repair_design
-pre_placement``). The port buffers matter once the units are linked. A net
that leaves one unit and fans out inside another is driven through the
receiving unit's own input buffer and tree, instead of loading the sending
cell with a few thousand pins.

The block run reads the glue and the buffered unit netlists and applies
``syn/sf_top.sdc``. Its 800 ps input and output budgets sit on sf_top's own
ports only, so a path from a register in one unit to a register in another
is timed as one path with no budget at the unit boundary. Each unit instance
is its own path group, and the reports list the worst paths ending in every
unit. The unit runs apply ``syn/sf_unit.sdc``, which is the clock alone, so
their figures cover the paths between a unit's own registers.

What is exact
=============

All figures are taken before placement. Wires have no length, so a driver
sees only pin capacitance, the clock is ideal, and the reset is a false path
because it is not buffered yet. We do not run timing repair (sizing for
slack), so cells keep the drive strength ABC gave them except where buffering
changed it. Within these limits:

* Every path that does not touch ``sf_sched`` is timed on the gate netlist of
  the linked block, across every unit boundary on its way.
* The two schedulers are about 4 million of the 5.9 million buffered cells.
  OpenSTA needs about 3 kB per cell, so the block with both of them would
  not fit in the 10 GB we plan for. ``sf_sched`` therefore enters the block as a timing model extracted from
  its own buffered netlist (``write_timing_model``). A path into a scheduler
  is exact up to the scheduler's port, where the model adds the worst
  internal path from that port to a register. A path out of a scheduler
  starts with the worst path from a register to that port, with the port's
  delay interpolated over the load it drives. A failing port therefore counts
  as one endpoint, however many registers behind it fail.
* The paths between the scheduler's own registers are timed in its unit run,
  on the netlist the model was taken from, and the block totals add them once
  per instance.

``SYNTH_MODELS`` names the units that enter the block as models and defaults
to ``sf_sched``. When it is empty every unit is linked as a netlist and every
path is exact. We estimate that this needs about 18 GB and have not run it.

Results
=======

The figures come from one ``make synth`` run (57.2 minutes of wall time and
8.3 GB at its peak on an eight-core machine, beside a ``.ci/run`` on six of
its cores) of the tree with the
repairs of the rebuild join, the urgent blocks, the quiesce, the channel
charge and the address key, the pick in two levels and the scheduler ranked
by source.

Cells and area are counted after buffering. The own-path columns come from
the unit runs, the block columns from the linked block, where each unit is
the path group of the paths that end in it.

============ ==== ========= =========== ====== ========= ============= ========== =========
Unit         Inst Cells     Logic (um2) Macros Own WNS   Own TNS       Block WNS  Block
                                                (ps)      (ps)          (ps)       failing
============ ==== ========= =========== ====== ========= ============= ========== =========
sf_sched     2    2,015,153 223,935     32     -342      -441,737      met        0
sf_host      1    969,881   120,748     128    783       0             met        0
sf_ecc       2    193,442   25,186      0      996       0             met        0
sf_ras       1    191,810   23,271      0      614       0             met        0
sf_refresh   2    37,524    4,624       5      1,012     0             121        0
sf_raim      2    57,862    8,169       0      1,844     0             met        0
sf_issue     2    75,079    9,354       1      1,301     0             met        0
sf_align     2    78,675    10,951      50     1,345     0             met        0
sf_rebuild   1    19,429    2,422       0      1,021     0             met        0
sf_csr       1    10,523    1,328       1      1,261     0             met        0
sf_top glue  1    503       62          0                              met        0
============ ==== ========= =========== ====== ========= ============= ========== =========

The block has 6,107,616 cells, 0.71 mm2 of logic and 305 macros with
0.08 mm2. The linked run, with the schedulers as timing models, gives a
worst slack of +63.5 ps and no failing endpoint, on the pick's stop input
of the scheduler. With the scheduler's own paths added the worst slack is
-342.1 ps, with 2,554 failing endpoints in each scheduler, so the block
misses 400 MHz at the slow corner before placement, inside the scheduler.
The scheduler's netlist is flattened after mapping and its cells have no
names, so the report does not say which submodule the worst path ends in.
It starts at a register with a fanout of about 50, runs through a carry
chain of seven AO21 cells and about 70 further cells with several buffer
trees, and ends at a bank of registers. The previous ``make synth`` run,
made before the pick was ranked by source and split into two levels, gave
the scheduler 1,468,342 cells and +241.3 ps of its own. The two-level pick
alone maps to 693,212 cells at full size against 251,830 in one level
(``sf_sched_pick_full``, see Full-size stage 2). Outside
the scheduler the worst paths run from ``phy_alert_i`` through the issue
stage's alert logic into the refresh unit (+121.2 ps), where the 800 ps
input budget takes a third of the cycle.

The scheduler's stage-2 loop no longer compares candidate addresses with the
picks. In the cycle of a pick the winner's bank, bank group and rank are
decoded into registered masks, and each candidate looks its own bank up in
them (see the Scheduler and refresh specification). With that change the
scheduler's own worst slack went from +60.4 ps to +217.6 ps, measured by two
``make synth`` runs on the trees before and after it, and its cell count grew
by 200,000, the cost of the mask lookups. The maintenance step table of 64
left the scheduler at +213.3 ps, and the table of 128 with its write-back
rules at +241.3 ps, with 47,000 more cells per scheduler, most of them in
``sf_sched_maint``.

Cells per submodule
-------------------

The two largest units, counted by Yosys before flattening and buffering, in
the same run. A row counts the cells of every instance of that module,
without those of its own submodules.

================= ==== ========= ================= ==== =========
sf_sched          Inst Cells     sf_host           Inst Cells
================= ==== ========= ================= ==== =========
sf_sched_queue    2    884,384   sf_host_rd_table  4    400,919
sf_sched_level1   2    327,936   sf_host_rd_out    4    158,072
sf_smear          279  179,189   sf_fifo           8    79,220
sf_ffs            136  139,662   sf_host_wr_port   4    67,940
sf_sched_bank     1    105,584   sf_smear          70   34,750
sf_sched_maint    1    55,973    sf_map            8    28,811
sf_sched_pick     1    43,810    sf_host_wr_group  2    25,004
sf_sched_enq      1    21,132    sf_ffs            26   20,316
sf_fifo           1    15,007    sf_host_rd_group  2    18,422
sf_sched_hazard   1    10,004    sf_host_pick      18   6,276
sf_sched_mode     1    2,646     sf_host_free      8    5,014
sf_sched_rank     1    1,259     sf_onehot_enc     8    1,496
others            14   2,606     others            9    980
================= ==== ========= ================= ==== =========

Two submodules are above 150,000 cells per instance:

* ``sf_sched_queue`` (about 442,000 cells per side) holds the 160 read or
  96 write entries with their addresses, blockers and row-hit bits, and an
  older-same-bank matrix of N by N bits per side. The matrix lets stage 1
  find every bank's oldest row hit and oldest request with AND-OR
  reductions instead of age compares. Its flops and the per-bank reductions
  over all entries are most of the count.
* ``sf_sched_level1`` (about 164,000 cells per side) is level 1 of the
  pick, and each of its 128 group searches spans every entry of its side.

The host's read tables and read output stages pass 150,000 cells only in
total over their four ports (about 99,000 and 40,000 per port).

Running it
==========

``make synth`` writes to ``build/synth`` and prints ``summary.txt``, which
holds the tables above and the time and peak memory of every step.
``SYNTH_JOBS`` (default 2) sets how many unit runs go at once. The scheduler
is the largest step in each tool, as the table shows, so run it with
``SYNTH_JOBS=1`` when less than 16 GB is free.

======== =============== ==================== ===================
Unit     Yosys           OpenROAD buffering   OpenSTA with model
======== =============== ==================== ===================
sf_sched 22 min, 8.0 GB  15 min, 8.3 GB       17 min, 6.1 GB
sf_host  6 min, 3.6 GB   6 min, 3.9 GB        1 min, 2.7 GB
block                                         3 min, 7.0 GB
======== =============== ==================== ===================

Every other unit takes less than 5 minutes and 1 GB in each step. Most of
the scheduler's OpenSTA time goes into extracting its timing model.
``SYNTH_REUSE=1`` keeps each unit netlist and unit timing run that is newer
than its input, so re-timing the block after a change to a few small units
takes minutes rather than the scheduler's 54 minutes. The script
stops with an error when a unit netlist, a buffered netlist, a timing model
or a report is missing.

Layout
======

``make pnr`` takes the block through the stock OpenROAD flow on ASAP7 piece
by piece, from RTL to a routed and filled layout, and then synthesizes a
reduced sf_top for a top-level test at gate level. The block is far above
40,000 cells, so every piece is its own flow run, and all runs share one
config and ``syn/sf_top.sdc``. ``PNR_UNIT`` lists the pieces (every piece
in the size table below unless it is set), and each run writes to
``build/pnr/<piece>``. For example, ``make pnr PNR_UNIT=sf_csr
NUM_CORES=3`` lays out the register block alone.

The config holds the settings below, and everything else is the platform's
default.

===================== ==========================================================
Setting               Value
===================== ==========================================================
Front end             slang, ``SYNTHESIS`` and ``SF_ASAP7_MACROS`` defined,
                      ``-noabc``, no adder map
Libraries             RVT NLDM, slow (``WC``) for mapping and repair, slow and
                      fast (``WC BC``) for timing
Macros                fakeregfile 64x64 and 128x64, fakeram 256x64, halo 2 um
Floorplan             45% core utilization, placement density 0.60
Pins                  M4 and M6 horizontal, M5 and M7 vertical, one track
                      apart
Hold repair           to a margin of 20 ps (``HOLD_SLACK_MARGIN``)
Piece sizes           top-level parameters (``VERILOG_TOP_PARAMS``) from the
                      size table in ``syn/run_pnr.sh``
===================== ==========================================================

A piece that carries whole lines has far more pins than the platform's
default places. sf_issue has 13,362, and at 45% utilization even one track
apart on four layers its pins would take nearly every track. Such a piece is
bound by its pins rather than its cells, so its die is sized from them. A
square die of side S has 145.8 track ends per micrometre of S on M4 to M7,
and with the pins two tracks apart and a tenth more for the corners, S is
2.2 um per 145.8 pins. This gives 158 um for sf_host_wr_group (10,434 pins),
194 um for sf_ecc_encoders (12,805) and 202 um for sf_issue (13,362), each
listed with its reason in the ``floorplans`` table of ``syn/run_pnr.sh``.
sf_refresh also takes its pins two tracks apart, after its clock pin and the
pins beside it left two spacing violations at one track.

Pieces
------

The small units are laid out whole and at full size. The larger ones are
laid out with their queue, buffer and replay depths reduced, and where the
size is in the data path rather than in a depth, a unit is laid out by its
own submodules. Every piece stays near or below 40,000 cells. The depths are
parameters of sf_top and of each module that uses them. Their defaults are
the product's values, so the shipped build is unchanged, and only the
layout's size table overrides them.

================= ============== ============================================== ===========
Piece             Top module     Size in the layout                             Cells after
(``PNR_UNIT``)                                                                  synthesis
================= ============== ============================================== ===========
sf_csr            sf_csr         full                                           7,558
sf_rebuild        sf_rebuild     full                                           15,099
sf_refresh        sf_refresh     full                                           26,854
sf_ecc_dec        sf_ecc_dec     decoder of channel 0, ``Channel`` 0            25,278
sf_ecc_encoders   sf_ecc         five encoders, ``NumDecoders`` 0 (5)           25,444
sf_issue          sf_issue       ``ReplayEntries`` 16 (64)                      36,543
sf_align          sf_align       ``RecordDepth`` 16 (64)                        27,457
sf_raim_slice     same           codewords 0 and 1 of every burst,              10,144
                                 ``FirstCodeword`` 0, ``Codewords`` 2 (8)
sf_host_rd_table  same           read table of one port, ``Depth`` 8 (128)      6,281
sf_host_rd_out    same           R output stage of one port, full               40,111
sf_host_wr_port   same           write path of one port, ``Depth`` 8 (64)       23,950
sf_host_rd_group  same           return buffer of one group, full               9,715
sf_host_wr_group  same           write buffer of one group, ``Depth`` 8 (64)    12,413
sf_ras_bucket     same           device buckets of one group                    28,046
sf_ras_dev        same           device charge counts of one group              17,131
sf_ras_mark       same           mark table                                     2,898
sf_ras_log        same           error log, ``Depth`` 8 (32)                    3,981
sf_ras_scrub      same           patrol and demand scrub                        9,085
sf_sched_queue    same           read queue, ``N`` 20 (160)                     39,984
sf_sched_queue_wr sf_sched_queue write queue, ``N`` 12 (96)                     24,595
sf_sched_bank     same           bank state of rank 0, ``Ranks`` 1 (4)          25,626
sf_sched_pick     same           stage 2 with the hazard state, ``RdEntries``   30,201
                                 20 (160), ``WrEntries`` 12 (96)
sf_sched_enq      same           ``ReadDepth`` 16 (128), ``WriteDepth`` 8 (64)  18,993
sf_sched_maint    same           ``Depth`` 8 (128), ``RdDepth`` 4 (32),         4,435
                                 ``WrDepth`` 4 (32)
sf_sched_mode     same           ``WriteDepth`` 8 (64), ``MaintWriteDepth`` 4   810
                                 (32), ``StepDepth`` 8 (128)
sf_sched_ctrl     same           rank and power control, full                   1,367
================= ============== ============================================== ===========

The product's values are in parentheses. The cell counts are those of the
flow's synthesis step (``PNR_TARGET=synth``), which stops after mapping and
gives the count in a few minutes. They are before placement, so buffers and
hold cells add to them. sf_align keeps its 50 fakeregfile macros at 16
records, because a tile is at least 64 words deep, and the same holds for the
write buffer at 8 lines. The read path of one port (sf_host_rd_port, 48,870
cells at any depth) is laid out as its read table and its R output stage,
because the output stage holds whole lines. The output stage alone is
40,111 cells.

The pieces of sf_host, sf_ras and sf_ecc follow their module boundaries.
sf_host is one read path per port (address decode, read table and R output
stage), one write path per port (AW FIFO, W staging and B), and per group a
return buffer and a write buffer with their slot lists and arbiters. sf_ras
keeps its per-device state in two modules per group, the leaky buckets
(``sf_ras_bucket``) and the charge counts (``sf_ras_dev``), beside the mark
table of both groups, the error log and the two scrub engines. The encoder
piece is sf_ecc with no decoder (``NumDecoders`` 0), which leaves the five
encoders, their output register and the stripe meta pipeline. Each of these
pieces has the same ports as in the block, so its timing uses the same port
budgets as a whole unit.

The scheduler at its reduced depths (``SchedReadDepth`` 16,
``WriteBufferDepth`` 8, ``SchedMaintReadDepth`` 4, ``SchedMaintWriteDepth``
4 and ``SchedStepDepth`` 8) is 196,611 cells, most of it per-bank state and
lookups over all 128 banks that do not shrink with the queue depths. We lay
it out by its own submodules, and each piece takes exactly the parameters
that sf_sched passes to that submodule at these depths, so in test_smoke its
netlist replaces the matching instance in both groups. The two queue sides
(sf_sched_sides) are 63,840 cells together, so the read queue and the write
queue are separate pieces of the one module sf_sched_queue. Besides ``N``,
each also takes the ``IsWrite``, ``MaintN`` 4 (32), ``IdxWidth`` and
``CountWidth`` that sf_sched_sides gives it. The hazard state sits inside
the stage-2 pick and is laid out with it (alone it is 25,372 of the pick's
30,201 cells). The enqueue stage, the maintenance table with its data
buffer, the read and write modes, and the rank controller (sf_sched_ctrl
with sf_sched_rank and sf_sched_join) are one piece each. The logic of
sf_sched and sf_sched_sides outside their submodules (the registered picks,
the command register, the copy of the timing set, the age prescaler and the
index mapping of the retirements) is in no piece. The write-queue piece is
named apart from its module, and ``syn/gate_smoke.py`` maps it to
sf_sched_queue.

The bank state holds the open rows and the timing counters of four ranks of
32 banks, 90,448 cells at any depth. sf_sched and sf_sched_bank therefore
take a ``Ranks`` parameter, the number of ranks held from rank 0 up, whose
default of 4 is the product's, and the piece holds rank 0 alone. Its ports
still carry all four ranks. The banks of a rank that is not held read as
closed and never ready, and its rank summaries as closed, with nothing
allowed and the recovery close granted. A population with more ranks than
the scheduler holds is a configuration error, and the ``RankNotHeld``
assertions of sf_sched and sf_sched_bank flag a request or command to such a
rank. The scheduler's unit bench runs one-rank traffic on a scheduler with
``Ranks`` 1 at the reduced depths. The gate-level test_smoke of this piece
builds the block with one-rank schedulers (the sf_top parameter
``SchedRanks`` 1 in ``smoke_params``), and test_smoke populates one rank.

The table below gives the pins of each scheduler piece, counted as port bits
by Yosys after the flow's synthesis, clock and reset included. With pins two
tracks apart on M4 to M7 and a tenth more for the corners, a square die
needs a side of 2.2 um per 145.8 pins. Even the 4,327 pins of sf_sched_maint
then need only 66 um, less than the side of its die at 45% utilization, so
no scheduler piece is bound by its pins. The bank-state piece keeps the
ports of all four ranks, and the three quarters that belong to the ranks it
does not hold are tied off. The data buffer of sf_sched_maint keeps 32
fakeregfile macros at 8 steps, because a line is 32 tiles wide, and they are
32 of its 4,435 cells.

================= ====== ======================================================
Piece             Pins   Widest ports (bits)
================= ====== ======================================================
sf_sched_queue    2,010  entry addresses (640), slots (160), five bank masks
                         (128 each)
sf_sched_queue_wr 1,601  entry addresses (384), five bank masks (128 each)
sf_sched_bank     3,796  open rows with this cycle's picks (2,304), timing set
                         (250), bank masks (128 each)
sf_sched_pick     2,152  candidate addresses (640 and 384), timing set (250),
                         read slots (160)
sf_sched_enq      3,346  open rows with this cycle's picks (2,304), bank masks
                         (128 each)
sf_sched_maint    4,327  line write and read data of the data buffer (2,048
                         each)
sf_sched_mode     185
sf_sched_ctrl     698
================= ====== ======================================================

The depth parameters of sf_top are listed below with the units that take
them.

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - sf_top parameter
     - Default
     - Sizes
   * - ``ReadTableDepth``
     - ``PortReadDepth``
     - read table of each port (sf_host)
   * - ``AwFifoDepth``
     - ``PortWriteDepth``
     - AW FIFO of each port (sf_host)
   * - ``ReturnBufferDepth``
     - ``RrbDepth``
     - read return buffer of each group (sf_host)
   * - ``WriteBufferDepth``
     - ``WdbDepth``
     - write data buffer of each group (sf_host) and the host write entries
       of each scheduler
   * - ``ReplayEntries``
     - ``ReplayDepth``
     - replay buffer (sf_issue)
   * - ``AlignRecordDepth``
     - ``AlignDepth``
     - expected-read records (sf_align)
   * - ``ErrorLogEntries``
     - ``ErrorLogDepth``
     - error log (sf_ras)
   * - ``SchedReadDepth``
     - ``ReadQueueDepth``
     - host read entries of each scheduler
   * - ``SchedMaintReadDepth``
     - ``MaintRdDepth``
     - maintenance read entries of each scheduler
   * - ``SchedMaintWriteDepth``
     - ``MaintWrDepth``
     - maintenance write entries of each scheduler
   * - ``SchedStepDepth``
     - ``MaintDepth``
     - step table and maintenance data buffer of each scheduler
   * - ``SchedRanks``
     - ``MaxRanks``
     - ranks held in the bank state of each scheduler

Index fields in the shared types keep their full width at a reduced depth,
so the units still connect to each other, and a reduced unit uses only the
low indices. The replay buffer, the aligner records and the error log wrap
their pointers at the depth, which must be a power of two.

Gate-level test_smoke
---------------------

``syn/gate_smoke.py`` builds the top-level testbench with one routed piece
in place of its RTL and the rest of the block in RTL, and runs test_smoke.
The testbench takes the depths of sf_top as parameters, so the block is
built at the piece's reduced depths (``smoke_params`` in
``syn/run_pnr.sh``). In a copy of the tree the script renames the RTL
module and puts a wrapper with the RTL's header in its place, which uses the
netlist only in the instances whose parameters equal the piece's. The
decoder of channel 0 therefore replaces only that channel's decoder, the
encoder piece only group 0's encoders, and the slice of codewords 0 and 1
the first slice of sf_raim in each group. The script fails when no instance
takes the netlist or when the netlist's ports differ from the RTL's. The
testbench ties its observation points inside the RTL to zero in this build
(``SF_GATE_LEVEL``). Verilator does not accept the platform's cell models,
which are built on primitive tables, so the script has Yosys write the cells
from the functions in the RVT Liberty files, and the fake RAMs are our own
models.

The reduced sf_top was once synthesized whole (1,604,709 cells) for this
test, but neither its Verilator build (stopped at 14.7 GB) nor its Icarus
build (killed at 13.0 GB) fitted a 24 GB machine, so it is no longer built.

Constraints
-----------

The clock is the one synthesis uses, 2500 ps with 50 ps of uncertainty for
setup and 20 ps for hold. A hold check compares two events of the same
edge, so cycle jitter drops out of it. With 50 ps on hold as well, the hold
repair of sf_csr ran into its buffer limit and the routed sf_rebuild missed
hold by 2 ps at the fast corner. The layout runs set ``SF_LAYOUT``, and the
SDC then moves the port budgets to a leaf of the tree and times the reset. Every port except
``clk_i`` has its own maximum and minimum delay.

=========================== ======== ========
Ports                       Max (ps) Min (ps)
=========================== ======== ========
Inputs, ``rst_ni`` included 800      50
Outputs                     800      50
=========================== ======== ========

A layout piece whose neighbours in the block are known may carry its own
maximum port delays in ``syn/budgets/<piece>.tcl``. When that file exists,
``syn/run_pnr.sh`` names it in ``SF_BUDGET_FILE`` and the SDC sources it in
place of the two flat maximum delays, while the minimum delays stay at 50 ps.
A budget is derived from the piece's neighbours and the library, never from
the piece's own result. Every other piece and every synthesis run keeps the
flat budgets above, and only ``sf_sched_pick_full`` has a budget file.

The flat budgets are the same in synthesis and layout, but their reference
differs. Before placement the clock is ideal and a port is timed against the
edge at ``clk_i``. Once the clock is propagated, a piece's own flops see
the insertion delay of its tree, and the units on either side of a port sit
on leaves of the same tree, so an input changes about one insertion delay
after the ideal edge and an output is captured that much later too. The
layout runs therefore time every port against one leaf of the piece's own
tree (``-reference_pin`` on the input and output delays), and the timer
takes that leaf's clock arrival at each corner, for setup and for hold. The
leaf is the clock pin of the first flop by name, so every step of the flow
picks the same one. Synthesis leaves no flop without a load, so the flow
never removes it.

Earlier runs shifted every budget by a fixed 80 ps, a little under the
95 ps of the smallest unit's tree at the fast corner. That fitted only the
small units. The tree of sf_issue at 16 replay entries reached its leaves
far later, and after the tree 6,664 of its endpoints missed hold at the slow
corner by up to 247.2 ps, more than the hold repair could mend. Each
piece's clock arrival range at both corners is printed in the sign-off
figures (``report_clock_latency``), so the spread between the reference
leaf and the others can be read from the summary.

``rst_ni`` is deasserted synchronously outside the block, so the layout runs
time its recovery and removal like any other input once the flow has
buffered it. The synthesis runs keep it as a false path because there it is
one unbuffered net on every flop.

The flow repairs hold on global-route parasitics, which the detailed routes
then move by a few picoseconds. In the first routed sf_csr the data inputs
of the init-list RAM lost up to 14 ps at the fast corner and missed hold by
13.9 ps, so the flow now repairs hold to +20 ps. The sign-off check itself
still asks for zero.

Sign-off figures
----------------

After the flow the script loads ``6_final.odb`` with the extracted
parasitics (``6_final.spef``) and reports setup and hold at each corner
into ``signoff/``. It also counts nets that connect two or more pins but
have no wire. ``syn/pnr_summary.py`` then prints ``build/pnr/summary.txt``
and marks a unit as failing when a net is open, the detailed router's last
iteration left a DRC violation (``5_2_route.log``), any endpoint has
negative setup or hold slack at either corner, or the reset check below
found an unknown output. It also fails a unit whose report is missing or
empty, or holds a line it cannot parse. ``make pnr`` exits non-zero in
either case.

The routed netlist of every unit named in ``PNR_GATE`` (every unit unless
it is set) also goes through ``syn/gate_reset.py``. The check simulates
``6_final.v`` in Icarus with the platform's RVT cell models and our own
models of the fake RAMs (``syn/models``), so every flop and every RAM word
starts at X. All inputs are held at zero, ``rst_ni`` is low for 8 cycles,
and for the 32 cycles after it rises every control output must be 0 or 1.
Data outputs may stay unknown, and ``syn/run_pnr.sh`` names them per unit:
a RAM word (``init_rd_data_o`` of sf_csr, the buffer outputs of
sf_host_rd_group and sf_host_wr_group), the corrected burst of the decoder
(``data_o`` of sf_ecc_dec), the head entry of the error log (``head_o`` of
sf_ras_log, valid while its count is not zero), or the payload beside a
valid that is low after reset (the retire, requeue and write-data outputs of
sf_issue, the encoded burst of sf_ecc_encoders and the staged line of
sf_host_wr_port).

The RAM models follow the macros' pins and Liberty timing. Read data is
registered on the clock edge, a read of the word written on the same edge
returns the old word, the fakeregfile write takes a bit mask, and a write
with an unknown enable or address makes every word it may hit unknown. We
compared them with the behavioural RAM wrappers in Icarus over 20,000
random cycles for a 100-bit RAM tiled from each fakeregfile and a 64-bit
fakeram, with no mismatch.

Layout results
--------------

Every figure below was measured by ``make pnr`` with ``PNR_UNIT`` set to
the unit in the first column and ``NUM_CORES=3`` unless the text says
otherwise. Slack is in picoseconds, hold slack is the worst one, cells
exclude tap and filler cells, and area is the standard-cell area. The run
time was taken on a shared machine.

================= ====== ====== ===== ==== ===== === ====== ========= ===== ====== ====== ===== ===== ======
Piece             Cells  Macros Area  Util Open  DRC WC     WC        WC    BC     BC     BC    Time  Memory
                                (um2) (%)  nets      setup  TNS       hold  setup  TNS    hold  (min) (GB)
================= ====== ====== ===== ==== ===== === ====== ========= ===== ====== ====== ===== ===== ======
sf_ras_mark       3,702  0      420   53.0 0     0   88.7   0         20.6  513.0  0      25.9  13    2.2
sf_ras_log        4,794  0      699   51.5 0     0   956.1  0         17.3  1292.0 0      19.0  34    2.5
sf_host_rd_table  6,688  0      881   48.1 0     0   762.8  0         26.6  1256.0 0      18.5  27    3.9
sf_ras_scrub      10,711 0      1,563 49.9 0     0   491.8  0         21.5  1126.0 0      18.1  27    6.3
sf_ras_dev        23,734 0      2,965 54.1 0     0   971.3  0         27.1  1314.0 0      17.4  24    6.7
sf_host_wr_port   26,646 0      3,773 49.8 0     0   751.0  0         29.8  809.7  0      18.2  41    8.4
sf_ras_bucket     29,954 0      3,871 47.3 0     0   111.2  0         39.4  842.9  0      29.3  47    9.9
sf_ecc_encoders   34,005 0      4,644 12.6 0     0   581.4  0         44.8  1025.0 0      19.1  47    21.4
sf_csr            10,143 1      1,257 50.2 0     0   1018.0 0         22.7  1339.0 0      7.8   17    4.1
sf_rebuild        16,348 0      2,135 47.6 0     0   133.1  0         17.9  519.6  0      18.7  60    5.4
sf_refresh        30,851 5      3,780 47.9 0     0   188.1  0         27.6  629.4  0      8.0   36    9.6
sf_ecc_dec        25,289 0      3,493 46.6 0     0   719.1  0         30.4  1231.0 0      20.7  142   8.0
sf_host_rd_out    43,158 0      5,759 49.1 0     0   496.0  0         34.2  686.7  0      19.0  102   12.5
sf_host_rd_group  22,046 32     2,479 33.5 0     0   63.0   0         33.5  449.3  0      19.6  42    13.1
sf_align          43,265 50     5,695 49.8 0     0   520.6  0         20.7  662.8  0      10.5  99    15.7
sf_sched_mode     926    0      105   50.7 0     0   427.2  0         35.6  656.0  0      27.4  8     1.8
sf_sched_ctrl     1,772  0      192   53.4 0     0   568.5  0         20.5  719.1  0      21.0  4     1.4
sf_sched_bank     27,876 0      3,151 47.0 0     0   127.6  0         26.0  471.2  0      18.9  88    7.8
sf_sched_enq      21,079 0      1,965 49.9 0     0   -7.7   -7.7      24.2  394.3  0      23.6  45    5.8
sf_sched_queue    40,880 0      4,459 46.4 0     0   173.6  0         48.6  535.7  0      24.4  99    12.3
sf_sched_queue_wr 25,283 0      2,789 46.7 0     0   223.8  0         38.2  559.4  0      19.6  47    9.5
sf_sched_pick     34,668 0      3,630 52.7 0     0   -625.9 -32,953.7 46.4  134.7  0      19.8  77    9.8
sf_sched_maint    17,414 32     1,775 34.4 0     0   175.9  0         35.9  517.5  0      15.6  20    11.3
sf_raim_slice     12,428 0      1,931 51.8 0     0   771.0  0         42.5  1197.0 0      26.8  18    4.2
================= ====== ====== ===== ==== ===== === ====== ========= ===== ====== ====== ===== ===== ======

Every piece ran with the current config and SDC, three at a time on an
eight-core machine that also ran testbench builds and, for part of the time,
a whole CI run, so their times vary more with the load than with their size.
Where layouts together came near the machine's 24 GB, one was paused
(SIGSTOP) until another had ended. The times of sf_host_rd_out,
sf_sched_bank, sf_sched_queue and sf_ecc_dec include 19, 32, 16 and 83
minutes paused. The
clock arrival at the leaves was 77 to 354 ps at the slow corner and 39 to 227 ps at the fast one,
the widest on the large dies of sf_ecc_encoders and sf_align. Each of these
routed netlists passes the reset check with every control output known, and
test_smoke passed with each in place of its RTL, the block at the piece's
layout depths.

sf_ecc_encoders has 12,805 pins. At 45% utilization its first run put two
input pins (``stripe_data_i[156]`` and ``enc_in_data_i[118]``) on adjacent
M4 tracks at the die edge, and the detailed router left a short and three
end-of-line violations between their wires. Its die is now sized from its
pins, 194 um square with the pins two tracks apart (the ``floorplans`` table
of ``syn/run_pnr.sh`` gives the rule), and it routes with no violation. The
cells then fill only 12.6% of the core, so the density target of placement
is 0.35 to spread them under the wires of the pins. The larger die costs
memory, and its detailed routing peaked at 21.4 GB with six threads, which
leaves no room for another layout beside it on a 24 GB machine.

sf_ras_bucket, one group's device buckets, first ran for 55 minutes until
the machine's out-of-memory killer stopped its detailed routing at 90%, when
three layouts, a CI run and a gate-level build together passed 24 GB. It was
resumed from its global route, and the table gives the time of that second
part. Its worst setup path at the slow corner, +111.2 ps, runs from
``leak_index_i`` into the bucket counts.

sf_csr's worst hold path at the fast corner runs from the staging register of
the init-list player into the data input of its RAM macro (+7.8 ps). The
hold repair added 272 buffers. An earlier run, with hold repaired to zero,
missed hold there by 13.9 ps, which is why the flow now repairs hold to
+20 ps.

sf_rebuild's worst setup path runs from ``chan_state_i`` to ``init_rd_en_o``,
combinational through the sequencer's choice of the init-list read, where the
two port budgets take 1,600 ps of the cycle. An earlier run with 50 ps of hold uncertainty missed
hold at the fast corner by up to 2.0 ps on 50 endpoints, flops that feed back
to themselves through two gates.

sf_refresh (``NUM_CORES=4``) takes its pins two tracks apart. Its first run
with the current config, with the pins one track apart, met setup and hold
and passed the reset check and test_smoke, but the detailed router left two
metal spacing violations on M5 at the die edge, between the clock pin and the
input pins ``timing_cfg_i[242]`` and ``timing_cfg_i[243]`` on the tracks
beside it. The second run, with the pins two tracks apart, routed clean. The
run in the table is of the shipped RTL, after the fix of the same-bank
rotation (a REFsb returned by a retry in the cycle in which another is picked
now keeps its place), with the same settings. Its worst setup path runs from
``row_issue_i`` into the activation counts (+188.1 ps), and its worst hold
path at the fast corner into the data input of a hot-row tracker macro
(+8.0 ps), after 1,809 hold buffers. The unit registers its population and
refresh settings on entry, because a first run with the settings used
straight from the ports missed setup at the slow corner by 47.3 ps on 24
bits of ``refresh_req_o``, each path combinational from ``refresh_cfg_i``
(``raa_imt``) through a 10-bit compare to the RFM request.

sf_ecc_dec, the decoder of channel 0, was routed first with the earlier pin
setting (M4 and M5 only) and SDC. Its run in the table, with the current
config and SDC, routes with no open net and no DRC violation and meets setup
and hold at both corners. Its worst setup path runs from ``marks_i`` into the
stage 1 registers (+719.1 ps), and its routed netlist passes the reset check,
with ``status_o`` known on each of the 32 cycles after reset and the
corrected burst ``data_o`` taken as data.

sf_host_rd_out, the R output stage of one port with its queue of whole
lines, is the largest piece routed (43,158 cells). Its worst setup path runs
from ``rrb_rd_data_i`` to ``rdata_o`` (+496.0 ps), combinational through the
beat select. Its routed netlist left ``free_entry_o`` unknown after reset:
that is the table entry of the line at the head of the queue, read from
storage that is not reset and used only with ``free_valid_o``, which was
known on every cycle, so the reset check takes it as data. Detailed routing
peaked at 12.5 GB.

The scheduler pieces ran with ``NUM_CORES=2``, except the two queue sides
and sf_sched_pick, which ran with 3, and the resumed detailed routing of
sf_sched_maint, with 6 (below). Of them, sf_sched_mode,
sf_sched_ctrl and sf_sched_bank routed clean on their first runs and met
setup and hold at both corners. sf_sched_bank's worst setup path runs from
``row_pick_i`` into ``bank_row_d_o`` (+127.6 ps), the open rows with this
cycle's picks, which its neighbours use in the same cycle. Its test_smoke
runs the block with one-rank schedulers, as above. sf_sched_enq's first run
routed clean and met hold, and its routed netlist passed the reset check and
test_smoke, but one path missed setup at the slow corner by 26.9 ps: from
``wb_addr_i`` through the row lookup of its bank (a selection over 128 banks
and a row compare) to the hit bit of ``wr_alloc_o``, combinational between
two port budgets of 800 ps. The repair had seen it met on placement
parasitics, so its second run, the one in the table, repairs setup to a
margin of 50 ps (``SETUP_SLACK_MARGIN``, in the ``floorplans`` table). The
repair upsized 15 cells on that path, and after routing it still misses by
7.7 ps at the slow corner, the only failing endpoint. It routed clean, met
hold and passed the reset check and test_smoke. Both attempts are used, so
this is a listed miss. The path is combinational from one port to another,
and the two port budgets of 800 ps leave it 850 ps after the setup
uncertainty. Its second run was stopped in detailed routing, to keep three
layouts under the machine's memory, and resumed from its global route, and
the table gives the time of that part.

The read queue (sf_sched_queue, ``N`` 20) and the write queue
(sf_sched_queue_wr, ``N`` 12) routed clean on their first runs and met setup
and hold at both corners. The read queue's worst setup path runs from
``age_cap_i`` into its row-overflow flags (+173.6 ps), and the write queue's
from ``alloc_i`` to ``alloc_bank_idle_o`` (+223.8 ps), combinational from
port to port. Both routed netlists pass the reset check and test_smoke.

sf_sched_pick routed clean, met hold at both corners and setup at the fast
one, and its routed netlist passed the reset check and test_smoke, but at
the slow corner 102 endpoints miss setup, by up to 625.9 ps (TNS
-32,953.7 ps). 87 of them are outputs (``row_pick_o``, ``col_pick_o`` and
``col_slot_o``) reached combinationally from ``rd_addr_i`` and
``wr_addr_i`` through the hazard check and the pick: the worst, from
``wr_addr_i[187]`` to ``col_pick_o[42]``, has 1,476 ps of logic and wire
against the 850 ps that the two port budgets of 800 ps leave after the setup
uncertainty. The other 15 are flops of ``rd_col_start_q``, by up to 6.7 ps,
from the same inputs. The setup repair on global-route parasitics reported
that it could not repair them (RSZ-0062). In the block, the candidate
addresses are the queues' registers, so these paths begin at a clock edge
rather than 800 ps after it, but the block's own path has not been timed:
sf_sched was last synthesized before its pick was ranked by source. A
second run with the same SDC was not made, because the repair had already
stopped with the paths 626 ps short, and closing them takes either a change
of the piece's port budgets or a register in the pick. It is a listed miss.

Register-file macros written from the ports
-------------------------------------------

sf_host_rd_group, sf_host_wr_group, sf_align and sf_sched_maint keep their
buffers in fakeregfile macros whose write data come straight from the
piece's ports. Each of them has stopped in clock tree synthesis, where the
flow's hold repair reached its buffer limit (RSZ-0060) on the macros'
write-data pins.

We traced sf_host_rd_group (32 fakeregfile_128x64 tiles, 1,443 flops, 30%
utilization) from its placement. TritonCTS builds one tree for the macros'
64 clock pins (average sink wire 273 um) and one for the flops (61 um), and
then delays the register tree to equalize the average arrival of the two.
With placement parasitics the flops' clock arrived at 197 to 223 ps at the
fast corner and the macros' at 225 to 347 ps, so the macros later than the
average stay late. The worst path, the same at both corners, enters at
``rrb_wr_data_i[326]``, whose minimum input delay of 50 ps is taken from
the reference leaf ``floor_q[0]/CLK``, and reaches
``u_rrb.g_tile[5].g_deep.u_macro/wdata_in[6]`` through one buffer.

===== ============== ============ ========== =========== ======
Corn. Reference leaf Data at pin  Macro wclk Macro hold  Slack
===== ============== ============ ========== =========== ======
BC    221.9          320.9        358.8      50          -107.9
WC    334.2          464.8        452.9      50          -58.1
===== ============== ============ ========== =========== ======

Both figures include 20 ps of hold uncertainty. The macro's clock was late
for two reasons. The clock pin sat near a corner by the flops, so the macro
tree began after about 150 um of bare wire. And the 2 um halo of each macro
is also its placement blockage, which leaves no cell site between stacked
macros. The leaf buffer of a cluster of macros is therefore moved up to 40 um
from its cluster during legalization, and the leaf of tile 5 drove four
macros over a long wire with a 270 ps slew at ``wclk``.

Neither the clock tree settings nor a changed balance fixed it. With
placement unchanged, clusters of two macros within 20 um gave -97.0 ps before
repair, a clock buffer every 10 or 20 um gave -118.3 and -106.2 ps, and
``-delay_buffer_derate``, ``-balance_levels`` and further register
clustering changed nothing. ``-no_insertion_delay`` builds one tree for the
macros and the flops, and its macro skew of 213 to 556 ps gave -279.4 ps.
``-macro_clustering_size 1`` stops TritonCTS with a segmentation fault.

The floorplan is the cause that can be changed, so sf_host_rd_group then
kept cell sites between its macros (a halo of 6 um with a blockage of 1 um)
and took its clock at the middle of the bottom edge
(``syn/clock_pin.tcl``). In that run the flops' clock arrived at 141 to
160 ps and the macros' at up to 249 ps at the fast corner, and the worst
hold before repair was -91.4 ps. The repair then stopped at its buffer limit
with -27.3 ps left after 5,779 buffers, against -79.2 ps after 4,045 buffers
before. The spread within the macro tree, 107 ps at each corner, was what
remained. Its upper levels drove clusters of one to four macros of 50 fF
each over wires of different lengths, and the balancing of the averages
cannot take it out.

Its third run places the macros as one regular array
(``syn/macro_array.tcl``, the ``MACRO_PLACEMENT_TCL`` of the piece): the
32 tiles in 8 columns and 4 rows at the centre of the core, in the order of
their names, with the same orientation and 12 um of cell sites between
neighbours. Every leaf of the macro tree then drives a cluster of the same
shape. ``syn/hold_trace.tcl`` builds the flow's clock tree again on the
placed database and reports the hold paths before repair with the whole
clock path. The worst is still ``rrb_wr_data_i`` into ``g_tile[24]``, now
-31.4 ps:

===== ============== ============ ========== =========== ======
Corn. Reference leaf Data at pin  Macro wclk Macro hold  Slack
===== ============== ============ ========== =========== ======
BC    251.4          320.2        281.5      50          -31.4
WC    350.5          438.4        386.5      50          -18.1
===== ============== ============ ========== =========== ======

The macro's clock is now 30 to 36 ps after the reference leaf, and the rest
of the miss is the budget itself. The minimum input delay of 50 ps and one
input buffer bring the data 68.8 ps after the reference leaf at the fast
corner, before the macro's own hold time of 50 ps with the 20 ps of hold
uncertainty has passed, so every write-data bit needs hold buffers even with
no skew. The repair mended all 1,797 failing endpoints to
+20 ps with 4,409 buffers (2.9% of the area), within its budget, and the
piece routed with no violation (see the results above).

sf_host_wr_group (32 fakeregfile_64x64 tiles and 19 flops) was placed on its
die sized from its 10,434 pins. The first run stopped in the hold repair of
clock tree synthesis at -16.1 ps after 5,581 buffers on 1,637 endpoints, the
worst at ``u_wdb.g_tile[25].g_shallow.u_macro/wdata_in[2]``. Before repair
its worst path at the fast corner ran from ``line_data_i[3657]`` into
``g_tile[25]/wdata_in[9]``, the data at 309.3 ps against a ``wclk``
arrival of 282.3 ps, with the leaf buffer 36.6 um from its macros. The second
run, with the same channels and clock pin as sf_host_rd_group (a halo of
4 um, because the macros nearly fill this die), stopped at -18.9 ps after
6,959 buffers. Both runs got past placement, so the pins no longer crowd the
die, but global routing was not reached. Its later runs, with the macro
array, follow the hold-buffer budget below.

sf_align (50 fakeregfile_64x64 tiles, 10 per channel) was placed again at
30% utilization with its earlier floorplan for the trace. The macro tree's
leaf ``clkbuf_leaf_25_clk_i`` stood far from the four macros it drives, and
its wire brought ``wclk`` of ``g_chan[3]...g_tile[4]`` a slew of 790 ps and
332 ps of wire delay at the fast corner:

===== ============== ============ ========== =========== ======
Corn. Reference leaf Data at pin  Macro wclk Macro hold  Slack
===== ============== ============ ========== =========== ======
BC    362.1          453.2        900.5      50          -517.3
WC    526.0          648.6        1089.1     50          -510.5
===== ============== ============ ========== =========== ======

The path enters at ``phy_rddata_i[2183]``. The macros' clock arrived at
236.5 to 900.5 ps at the fast corner, so the cause is the one of
sf_host_rd_group, larger on the larger die. Its new run takes the channels
(4 um, so that the array of 10 columns and 5 rows fits the die at 45%), the
array and the larger hold-buffer budget below. Its worst hold before repair
was then -38.5 ps, on ``g_chan[4]...g_tile[0]``, and the repair mended its
2,017 failing endpoints to +20 ps with 4,298 buffers (1.8% of the area).
It routed with no violation and met setup and hold at both corners, with
+10.5 ps of hold at the fast corner into a macro's write data (see the
results above). Its detailed routing peaked at 15.7 GB.

sf_sched_maint (32 fakeregfile_64x64 tiles for its data buffer of 8 lines)
first failed in the power grid, which could not repair a channel on M2
between two macros with a 2 um halo. With the channels of 6 um the macros no
longer fitted the macro placer's area at 45%. In the array at 30% the worst
hold before repair, ``mdb_wr_data_i[1556]`` into ``g_tile[24]``, was
-45.0 ps at the fast corner (reference leaf 250.6 ps, data at 318.3 ps,
``wclk`` at 293.2 ps) and -41.2 ps at the slow one (343.2, 429.9 and
401.2 ps), and the repair stopped at its budget of 4,181 buffers with
-6.0 ps left. The budget is a fifth of the piece's instances, and this piece
has few cells besides its 2,048 write-data bits, each of which needs about
two buffers. ``syn/hold_buffers.tcl``, run before clock tree synthesis
(``PRE_CTS_TCL``), raises the budget of that repair to 40% of the
instances for sf_sched_maint, sf_align and sf_host_wr_group. It changes
nothing else of the repair. In the next run of sf_sched_maint the repair mended its 1,764
failing endpoints to +20 ps with 5,359 buffers, and the run went on to
detailed routing. There the machine's out-of-memory killer stopped it in
the second iteration (9.9 GB), when two other layouts in detailed routing
and a gate-level build together passed 24 GB. Resumed from its global
route with the same config, alone on the machine with ``NUM_CORES=6``, its
detailed routing took 20 minutes and 11.3 GB and ended with no violation.
It meets setup and hold at both corners: its worst setup path runs from
``host_wr_addr_i`` to ``wb_drop_o`` (+175.9 ps), combinational through the
host-write hit of the write-back head, and its worst hold path at the fast
corner into a macro's write data (+15.6 ps). Its routed netlist passes
test_smoke. The reset check first counted the write-back head's step,
address and flags (``wb_slot_o``, ``wb_addr_o``, ``wb_poison_o``,
``wb_walk_o`` and ``wb_drop_o``) as unknown for the 32 cycles after reset.
They are read from the wait FIFO and the step table, which are not reset,
and are used only with ``wb_valid_o``, which was known on every cycle, so
the check takes them as data, and with that it passes. This is its fourth
run, two more than the two attempts a piece has; the table gives it with
the time of its resumed part.

sf_host_wr_group's third run took the cure of sf_host_rd_group on its pin
die: the 32 tiles in 8 columns and 4 rows with its 4 um halo, the clock pin
at mid-edge and the hold-buffer budget of 40%. The worst hold before repair
was -33.0 ps, on the read enable of ``g_tile[24]``, and the repair mended
its 1,489 failing endpoints to +20 ps with 6,544 buffers (4.9% of the
area). Global routing ended with no overflow, and detailed routing with no
violation after 46 minutes at a peak of 12.3 GB, the whole run taking
73 minutes and 12.6 GB. The power-grid check of the final
report then stopped the run (PSM-0069), because the cells in the channel
between the fourth and fifth columns had no ground. The power grid keeps
2 um from every macro, so a 4 um halo leaves a core grid of 4 um between
two macros, less than the 5.4 um pitch of its M5 straps. That channel's VSS
strap fell on the edge of the macro grid at x = 77.0 um, and the grid
generator removed its 237 vias to M2 (PDN-0195 in the floorplan log). The
fourth run therefore has a halo of 5 um, which leaves 6 um of core grid in
every channel, enough for a whole strap pair at any offset, and the array of
136.9 by 142.0 um still fits the core of 155.8 um. In the
fourth run the worst hold before repair was -29.8 ps, again on the read
enable of ``g_tile[24]``, the repair mended its 1,277 failing endpoints to
+20 ps with 5,671 buffers (4.3% of the area), and global routing ended with
no overflow. Its detailed routing was stopped at 80% of its third
iteration, with 285 violations left and 11.1 GB in use, before it had ended.
The same config was then run again from the start with ``NUM_CORES=4``
beside two other layouts. Hold repair and global routing came out as in the
fourth run, and detailed routing ended with no violation after 29 minutes
at a peak of 11.9 GB, the whole run taking 67 minutes and 12.2 GB. It meets
setup and hold at both corners. Its worst setup path runs from
``line_valid_i`` to ``wr_req_o`` (+132.5 ps), and its worst hold path at the
slow corner is the reset to a port lock register (+51.9 ps). Its routed
netlist leaves reset with every control output known and passes
test_smoke. We count this run as the end of its second attempt, because the
config is the one of the fourth run.

sf_issue
--------

sf_issue at 16 replay entries (36,822 cells after synthesis, 13,362 pins)
first failed in clock tree synthesis with the fixed 80 ps port shift. Its
second run was stopped in global routing for want of time. Its die is now
sized from its pins, 202 um square with the pins two tracks apart. At the
density target of 0.60 the cells gathered in the middle of the die under the
wires of every pin, and global placement diverged after inflating them by
217% for routability. At 0.35 it was placed, the hold repair after clock tree
synthesis mended 186 endpoints with 172 buffers, and global routing ended
after its 30 extra iterations with 990 overflowing edges (544 of them on M6),
most near the lower left corner of the die where the pins of both edges
meet. The run took 39 minutes from global placement.

The macro placer had put the one fakeregfile tile of the replay buffer in
that corner, with its lower left edge at (3.1 um, 3.1 um), so the wires from
the pins of both edges near it had to pass the tile and its halo. The tile
now stands at the centre of the core through the macro array script, as in
the buffer pieces. With the tile there, routability-driven global placement
diverged twice (GPL-0305), at density 0.35 after inflating the cells by 95%
and at 0.30 after 72%, so that mode is off for this piece. The run with both
changes, from synthesis to global routing and stopped there because its
detailed routing would not fit beside the other layouts of the machine,
placed the cells at 0.35 (18% of the core), mended hold on 241 endpoints with
244 buffers after the clock tree, and ended global routing with no overflow
after 6 extra iterations, with +42.1 ps of setup slack at the slow corner on
global-route parasitics. It took 37 minutes from global placement on two
cores, with a peak of 2.1 GB.

The same config was run again from synthesis to global routing with
``NUM_CORES=4`` (36 minutes, the same +42.1 ps at the slow corner and +20.5
ps of hold after 3 more hold buffers) and then resumed into detailed
routing, with no other layout on the machine. Detailed routing was stopped
by the out-of-memory killer in its first iteration both times, at 22.5 GB
with six threads after 6 minutes and at 21.9 GB with two threads after 11
minutes, so its memory does not follow the threads. A die of 202 um with
57,552 nets and 1.18 m of global-route wire needs more than this 24 GB
machine gives detailed routing. These were the two further attempts of the
piece, so sf_issue is not routed, and its best result is the clean global
route above. Its sign-off timing, reset check and test_smoke with a routed
netlist are not run.

sf_raim
-------

sf_raim is laid out by slices of its data path. Parity, the parity sum and
the rebuild are bitwise per RS codeword, so sf_raim holds them in four
instances of sf_raim_slice with two codewords of every burst each (ECC and
RAIM data path, section Codeword slices). The piece is the slice of
codewords 0 and 1 (``FirstCodeword`` 0, ``Codewords`` 2). The other three
differ from it only in which bits they take and in the pin rotation of their
symbols, which is wiring. The piece has 2,496 pins: 160 bits of each of the
five decoded bursts, 128 bits of each data channel of the write line, the
five encoder inputs and the read line at the same widths, the rebuild mask,
the valids and the 22 nonzero-symbol and three-symbol flags. Every output
is a register, and the inputs come from registers of sf_raim and sf_ecc and
from the write line of sf_issue, so the port budgets of the SDC hold for it
as for a whole unit. Its die, sized by the config's 45% utilization, is 63
um square, and its pins go two tracks apart (``floorplans`` in
``syn/run_pnr.sh`` gives why).

What stays outside every slice is the control of sf_raim: the decoder
summary (sf_raim_sum) with its stage 1 registers, the cross-check
(sf_raim_check) with the stage 2 registers, the event (sf_raim_event), the
stage 3 registers, the write meta, and the tag and valid of every stage.
These are in no layout piece. Their paths, from the decoder status through
the cross-check into the event registers and from the rebuild mask into the
slices, are timed with the rest of sf_raim in ``make synth``, which
synthesizes the unit whole.

The slice routed clean in one run of 18 minutes on two cores, at a peak of
4.2 GB, beside other layouts on the shared machine. Clock tree synthesis
found no hold violation, and detailed routing ended with no violation. The
worst setup paths at both corners run from ``wr_line_valid_i`` into the
encoder input registers, with +771.0 ps at the slow corner. test_smoke passed with the routed netlist in
the first slice of sf_raim in both groups, and the RTL in the other six.

sf_raim was first laid out whole, on a die of 188 um square sized from its
12,434 pins (the five decoded bursts, the five encoder inputs, the write
line and the read line to both buffers). It was placed and globally routed
with no overflow in 19.5 minutes on eight cores, alone on the machine, but
detailed routing grew past 20 GB in the first 30% of its first iteration,
with six threads (stopped by the out-of-memory killer at 24.4 GB) and with
three (stopped at 20.6 GB). The memory did not depend on the number of
threads.

Full-size stage 2
-----------------

In the product, stage 2 chooses among all 160 read and 96 write candidates
of a group in one cycle, so the reduced ``sf_sched_pick`` piece does not
show whether its loop fits at 400 MHz. ``sf_sched_pick_full`` is the same
module with its hazard state at its default parameters (``RdEntries`` 160,
``WrEntries`` 96). The flow's own synthesis, ABC with its delay script on
the whole flattened module, had not finished after more than 100 minutes,
so the piece is mapped by the recipe of ``make synth`` (``syn/run_synth.sh``
with ``SYNTH_VARIANT``) and handed to the flow as its netlist
(``SYNTH_NETLIST_FILES``). It is then taken through the stock flow up to
global placement and the placement's ``repair_design``, and no further, and
``syn/time_placed.tcl`` times ``3_4_place_resized.odb`` on placement
parasitics (``estimate_parasitics -placement``) at both corners. The clock
is ideal there, because no tree is built. The floorplan's setup repair is
skipped (``REMOVE_ABC_BUFFERS``), so apart from the buffering and sizing of
``repair_design`` for slew, capacitance and fanout, the cells keep the
sizes that synthesis gave them, and the slack is what the logic and the
wires leave before any timing repair. The piece is not in the default list
of ``make pnr``, and it is run with ``make pnr PNR_UNIT=sf_sched_pick_full``.

Its port budgets stand for the neighbours it has in the block. Every input
is launched by a register on the far side of a full-size queue side (the
stage-1 candidates), and every output is captured by one of the few pick
registers (``col_q`` and ``row_q`` in sf_sched), which are placed beside the
piece. We size a queue side from the routed read queue at ``N`` 20, whose
cells take 4,459 um2, scaled by its entries at the config's 45%
utilization. That gives a square core of 281.6 um for the read queue
(``N`` 160, 35,672 um2 of cells) and 218.1 um for the write side (``N``
96, 21,403 um2). A wire across it is buffered with the RVT buffer (of ``BUFx2`` to
``BUFx12``) that gives the least delay per micrometre at the slow corner,
which is ``BUFx6f`` every 80 um at 74.6 ps per segment, with the platform's
signal wire RC (32.3 Ohm and 0.173 fF per um) taken as an Elmore delay. The
register is ``DFFASRHQNx1`` at the slow corner, with a clock slew of 40 ps.
An output gets the setup time of that register and one repeater segment of
wire. The inputs that are not candidates (the timing set, the pick
registers, the rank commands) take the read side's budget, which is
pessimistic for the pick registers beside the piece.

=================================== ============= ============== ========
Ports                               Register (ps) Wire (ps)      Max (ps)
=================================== ============= ============== ========
``wr_*``                            98.0 to Q     204.1 (218 um) 302
All other inputs                    98.0 to Q     264.3 (282 um) 362
Outputs                             28.8 setup    74.6 (80 um)   103
=================================== ============= ============== ========

``syn/budgets/derive_pick_full.py`` reads these figures from the slow
Liberty files and ``setRC.tcl`` and writes
``syn/budgets/sf_sched_pick_full.tcl``. With them a path from a read
candidate to a pick output has 2,500 - 50 - 362 - 103 = 1,985 ps of logic
and wire, against the 850 ps of the flat budgets.

The first run of ``make pnr PNR_UNIT=sf_sched_pick_full NUM_CORES=3``
was stopped in the flow's synthesis step, after more than 100 minutes in
ABC with the flow's delay script on the whole flattened module. With the
mapping of ``make synth`` (251,830 cells in 79 s) the run with
``NUM_CORES=2`` placed the piece on a die of 229.6 um at the config's 45%
utilization in 55 minutes up to ``3_4_place_resized.odb`` (2.7 GB), with
316,090 cells after ``repair_design``. Its timing on placement parasitics
took a further 42 minutes, most of it in the path queries per group.

================ ================= ================================= ========= =====
Corner           Worst slack (ps)  Worst path                        Cells     Wire
================ ================= ================================= ========= =====
slow, overall    -832.9            ``rd_addr_i`` to a pick register  58        160.2
slow, reg to reg -604.8            busy mask to a pick register      59        153.7
slow, to output  -812.6            ``rd_addr_i`` to ``col_pick_o``   57        152.5
fast             +563.1            ``rd_addr_i`` to ``row_pick_o``   56        284.6
================ ================= ================================= ========= =====

Wire is the part of the path's delay, in picoseconds, between cells. At the
slow corner 1,137 endpoints fail, with a total of -670.6 ns. The loop from
the busy masks through the find-first over all entries back into the masks
misses by 605 ps with 154 ps of wire, so the miss is in the depth of the
logic more than in the wires, and stage 2 in one cycle does not meet
400 MHz at full size.

The piece counts and runs of this section were made with stage 2 in a single
level. Stage 2 now runs in two levels (Saalfeld-RAIM scheduler and refresh
specification, section Pick), and ``sf_sched_pick`` holds level 1 as well, so
the search over the entries sits between the stage-1 result registers and the
level-1 registers and no longer in the loop from one pick to the next. The
cell count of ``sf_sched_pick`` in the piece table, its layout figures and the
figures of ``sf_sched_pick_full`` above are therefore to be measured again.

