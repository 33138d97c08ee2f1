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

There are eleven unit variants. The two decoders differ in their ``Group``
parameter and are mapped as ``sf_ecc_g0`` and ``sf_ecc_g1``. Every other unit
is mapped once and serves all of its instances. Inside a unit each submodule
is mapped on its own and the unit is flattened afterwards, which keeps Yosys
within memory on the scheduler.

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

The figures come from one ``make synth`` run whose unit netlists are older
than the RTL they describe in three places. The ``sf_sched`` netlist predates
the scheduler's stage-1 rewrite (per-bank summaries and rank-busy flags now
reduce rows and columns of the older-same-bank matrix instead of running
through every entry) and its power-state ports (``power_want_o``,
``power_send_i`` and ``power_cmd_i``), which are left unconnected in the
block, so their paths are not timed. The ``sf_host`` netlist predates the
tree find-first of the host's free lists and pickers. The ``sf_refresh``
netlist predates the per-rank refresh window and the join's refresh clear.
The other unit netlists were taken before the last edits to the issue stage,
the aligner and the init-list player, and the block has not been re-timed
since.

Cells and area are counted after buffering. The own-path columns come from
the unit runs, the block columns from the linked block, where each unit is
the path group of the paths that end in it.

============ ==== ========= =========== ====== ========= ============= ========== =========
Unit         Inst Cells     Logic (um2) Macros Own WNS   Own TNS       Block WNS  Block
                                                (ps)      (ps)          (ps)       failing
============ ==== ========= =========== ====== ========= ============= ========== =========
sf_sched     2    1,998,965 241,026     32     -42,302   -50,943,252   -42,084    91 each
sf_host      1    870,389   108,824     128    -893      -1,905,590    -1,380     3,584
sf_ecc_g0    1    193,233   25,166      0      996       0             996        0
sf_ecc_g1    1    193,235   25,166      0      996       0             996        0
sf_ras       1    191,755   23,268      0      713       0             398        0
sf_refresh   2    35,568    4,463       5      1,012     0             355        0
sf_raim      2    58,938    8,287       0      1,844     0             1,633      0
sf_issue     2    71,352    9,018       1      1,297     0             203        0
sf_align     2    78,285    10,895      50     1,345     0             1,103      0
sf_rebuild   1    6,546     789         0      1,149     0             460        0
sf_csr       1    10,308    1,299       1      1,327     0             352        0
sf_top glue  1    498       60          0                              -67        30
============ ==== ========= =========== ====== ========= ============= ========== =========

The block has 5,952,180 cells, 0.73 mm2 of logic and 305 macros with
0.07 mm2. The linked run gives a worst slack of -42,084 ps, a TNS of
-3,297,175 ps and 3,796 failing endpoints. With the scheduler's own paths
added once per instance, the block has a worst slack of -42,302 ps, a TNS of
-105,183,679 ps and 7,326 failing endpoints, so it misses 400 MHz.

Three groups of paths fail:

* The scheduler's stage-1 vectors (``rd_other_hit``, ``rd_row_top``,
  ``rd_col_top``, ``rd_col_ready``, ``rd_row_over``, ``rd_row_ready`` and
  the write side's six) come out of a chain of about 1,600 cells that runs
  through all 152 read entries (88 on the write side), about 42 ns long. In
  the block the same chain shows behind ``sched_cfg_i`` and, at -1,626 ps,
  behind ``timing_cfg_i``.
* The host read return path runs from ``axi_rready_i`` through the read
  port's credit and the group's readout choice into the slot free list
  (``slot_free``), about 95 cells deep. Inside the host the same path starts
  at the port's ``credit`` register and misses by 893 ps.
* 30 registers of the power-state gate in the sf_top glue miss by 67 ps. The
  path leaves the scheduler at ``close_ok_o`` after 1,686 ps and passes
  through ``issue_busy_o`` of sf_issue. In the glue one net drives 60 loads
  with no buffer and costs 238 ps, because the glue never goes through
  OpenROAD.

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
sf_sched 47 min, 5.0 GB  25 min, 7.8 GB       19 min, 5.7 GB
sf_host  13 min, 3.1 GB  9 min, 3.5 GB        2 min, 2.5 GB
block                                         6 min, 6.3 GB
======== =============== ==================== ===================

Every other unit takes less than 5 minutes and 1 GB in each step. Most of
the scheduler's OpenSTA time goes into extracting its timing model.
``SYNTH_REUSE=1`` keeps each unit netlist and unit timing run that is newer
than its input, so re-timing the block after a change to a few small units
takes minutes rather than the hour and a half of the schedulers. The script
stops with an error when a unit netlist, a buffered netlist, a timing model
or a report is missing.
