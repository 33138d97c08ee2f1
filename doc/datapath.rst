=======================
ECC and RAIM data path
=======================

Each group has one sf_ecc and one sf_raim. On the write side sf_raim XORs the
four data slices of a line into the parity channel's data and sf_ecc encodes
all five channels, eight RS(10,8) codewords each, with the address key in the
check symbols. On the read side sf_ecc removes the key and decodes every
codeword with the marks of its rank and channel, and sf_raim erases suspect,
killed and missing channels, cross-checks the five channels against parity
and rebuilds at most one channel from the other four. The layout, the code,
the key and the decode rules are those of the interface specification (Data
layout, Code, Address key and Decode rules). This note covers how we
implement them.

Pipeline
========

Every stage takes one line per cycle, and the read path has the same latency
in every mode.

======= ================ ====================================================
Cycle   Unit             Stage
======= ================ ====================================================
w+1     sf_raim          parity data (``wr_line_valid_i`` to ``enc_in_valid_o``)
w+2     sf_ecc           encode and key (``enc_in_valid_i`` to ``enc_out_valid_o``)
n+1     sf_ecc           key removal, syndromes, mark selection
n+2     sf_ecc           locate or erasure solve
n+3     sf_ecc           correct and flag (``dec_valid_o``)
n+4     sf_raim          parity sum and decoder summary
n+5     sf_raim          suspects and cross-check
n+6     sf_raim          rebuild and select (``rrb_wr_valid_o``, ``mdb_wr_valid_o``, ``event_valid_o``)
======= ================ ====================================================

The wide data registers are loaded only with a valid line and are not reset.
Valid bits, stripe meta, status and events are reset, so a reset empties both
pipelines at once and no output carries X after it.

Encoder
=======

Symbol d of codeword w is at polynomial degree 9 - d, so its locator is
``X_d = alpha^(9-d)``. The check symbols are a fixed linear function of the 64
data bits, so sf_ecc_enc computes each of the 16 check bits as the parity of
the data bits under one mask (``CheckRows``). The key ``k(c, w) = h(w) * C[c]``
is the codeword's hash byte times a constant of the channel, which is one 8x8
bit matrix per channel (``KeyRows``), the same for all eight codewords. A
poisoned line uses a hash byte of zero in every codeword.

Decoder
=======

Stage 1 XORs the key into symbols 8 and 9 and forms ``S1 = r(alpha)`` and
``S2 = r(alpha^2)`` as 16 parities over the 80 codeword bits
(``SyndromeRows``). It also picks the two marks of the stripe's rank and
channel. A mark with a device above 9 is ignored, and two marks on the same
device count as one. The mode is set by the number of marks left (m).

Stage 2 works per codeword:

* m = 0. A single error at d gives ``S2 = S1 * X_d`` with value ``S1 / X_d``.
  We form both products for all ten positions in parallel and compare. No
  syndrome is clean, one hit is corrected, anything else is UE. Because the
  ten locators are distinct, at most one position can hit.
* m = 1, mark a. The codeword is correctable only when ``S2 = S1 * X_a``, and
  the value is ``S1 / X_a``. Any other syndrome is UE.
* m = 2, marks a and b. The values are
  ``v_a = (S2 + S1 * X_b) * P[a][b]`` and ``v_b = (S2 + S1 * X_a) * P[b][a]``
  with ``P[a][b] = 1 / (X_a * (X_a + X_b))``. The two table entries are read
  in stage 1, so stage 2 has one general GF(2^8) multiply per value.

Stage 3 applies the corrections and flags the channel suspect when any
codeword is UE or the unmarked corrections name more than one device. A
suspect channel leaves with its received key-free symbols in every codeword,
because sf_raim erases it and compares its rebuilt codewords with the received
ones. Otherwise the corrected codewords leave, and a UE codeword is never
changed.

Decoder status
--------------

============== ==============================================================
Field          Meaning
============== ==============================================================
ue[w]          codeword w is uncorrectable
corr[w]        codeword w had an unmarked single-symbol correction (m = 0)
corr_dev[w]    the corrected device when ``corr[w]`` is set
suspect        any ``ue``, or ``corr`` naming more than one device
marks_used     the channel was decoded with two marks
marks          the marks the decoder used, after dropping a device above 9
               and a repeated device. A single mark is always in ``marks[0]``,
               and an unused mark reads as valid 0, device 0
============== ==============================================================

``corr_dev[w]`` is 15 whenever ``corr[w]`` is clear. Corrections of marked
devices are not reported, because they charge nothing. sf_raim takes the
marked devices from ``marks`` to leave them out of its device comparison.

RAIM read side
==============

Stage 1 forms the sum of the five decoded bursts, and registers its nonzero
symbols, whether each codeword has more than three of them, and a summary of
each channel's decoder status. The codewords that rebuild
channel c from the other four are the sum XOR channel c's own codewords, so
the sum itself is the difference between rebuilt and decoded codewords of
every channel. One sum therefore serves the cross-check (any nonzero symbol),
the three-symbol limit (at most three nonzero symbols in each codeword), the
device comparison (nonzero symbols outside the channel's marks) and the
rebuild.

Stage 2 makes the decision. The erasure set E is ``erase_mask | missing_mask |
suspect``.

* E with one channel. That channel is rebuilt.
* E with two or more channels. The line is UE.
* E empty and a nonzero sum. The candidates are the channels with an unmarked
  correction or two marks. A sole candidate with two marks is always rebuilt,
  and a sole candidate with unmarked corrections is rebuilt only within the
  three-symbol limit. Every other case is UE and ``unblamed``.

Stage 3 XORs the sum into the rebuilt data channel and writes the line to the
read return buffer (``tag.maint = 0``) or the maintenance data buffer (slot
``tag.slot[4:0]``). A UE line leaves with its decoded data unchanged and
``slverr`` (``mdb_wr_ue_o``) set. A rebuilt parity channel leaves the line
unchanged. Beside every maintenance line ``mdb_wr_mismatch_o`` says whether
its parity check failed, which is the event's ``mismatch`` or any suspect
channel.

Codeword slices
===============

Parity, the sum and the rebuild work bit by bit within a codeword, so
sf_raim keeps their data in four instances of sf_raim_slice with two
codewords each (``FirstCodeword`` 0, 2, 4 and 6, ``Codewords`` 2). Slice s
takes bits [160s +: 160] of each channel's burst and bytes [16s +: 16] of
each data channel's 64 bytes of the line. It holds the parity data of the
write side, the nonzero symbols and three-symbol flags of stage 1
(``sym_diff`` and ``wide``), the line and sum registers of stages 1 and 2,
and the line of stage 3. The pin rotation depends on the absolute codeword
index, so a slice maps its symbols from its own first codeword.

sf_raim keeps the decoder summary (sf_raim_sum), the cross-check
(sf_raim_check), the event (sf_raim_event), the tags, the write meta and the
valids, and drives the stage valids and the rebuild mask of every slice from
its own registers. Every output of a slice is a register, so a slice can be
laid out alone against the port budgets (Synthesis and timing, section
sf_raim).

Decode event
============

One ``dec_event_t`` leaves with every line.

============== ==============================================================
Field          Value per channel c
============== ==============================================================
chan_result    MISSING when in ``missing_mask``. ERASED when in E or rebuilt,
               except a blamed channel that differs in exactly one unmarked
               device, which is OK_CORR. OK_CORR for an unmarked correction.
               OK_CLEAN otherwise.
corr_dev       the single device of c's unmarked corrections, or for a rebuilt
               channel that is not killed or missing, the single unmarked
               device in which rebuilt and received codewords differ. 15 when
               no single device is named.
multi_dev      unmarked corrections name more than one device
suspect        c was suspect, or was blamed and differs in more than one
               unmarked device. Never set for a killed or missing channel.
rebuilt        c was rebuilt from the other four
============== ==============================================================

``mismatch`` is set for a nonzero sum with E empty, ``unblamed`` when that
mismatch made the line UE, and ``ue`` for every UE line. Stage 2 registers the
flags behind these fields (``raim_flags_t``) and sf_raim_event assembles the
event in stage 3, beside the line select. SOURCE comes from the stripe's tag
(``read_source``).

A blamed channel with two marks that differs in one unmarked device is a
third failing device behind a full mark table. Reporting it as OK_CORR with
that device makes sf_ras charge the device's bucket, which, with both marks
used, charges the channel. For example, with marks on devices 2 and 5 of
channel 1 and device 7 failing as well, the decoder fills devices 2 and 5 so
that each codeword is valid again, the sum is nonzero in devices 2, 5 and 7,
and the event reads OK_CORR, device 7, rebuilt.

Timing
======

The deepest stages are decoder stage 2 with two marks (a 10:1 multiplexer
after the locator products, an XOR and a general GF(2^8) multiply) and the
RAIM cross-check. Timed alone in the ASAP7 flow at the slow corner, the RAIM
unit with the sum, the symbol count and the blame decision in one stage missed
400 MHz by 1195 ps. We now register the sum's nonzero symbols and the
per-codeword count in stage 1, so stage 2 holds only the ten-bit device
masks and the blame decision, and the event is assembled in stage 3. The line
select in stage 3 fans each rebuild bit out to 128 bits per channel in every
slice. The split adds one cycle to every read, in every mode. The decoder
stages were reviewed against the per-stage budget of the architecture (about
two 32-bit adds) and left as they are. Neither unit has been timed again
since the change.

Generated tables
================

``sf_ecc_tables_pkg`` holds the bit matrices and the pair table P. It is
written from galois by ``scripts/gen_ecc_tables.py``, and
``scripts/gen_ecc_tables.py --check`` fails when the committed file differs.

Unit bench
==========

``dv/unit/ecc/run.sh <build>`` generates the vectors, builds the bench under
Verilator with assertions and runs it on fixed seeds from a random initial
state. ``gen_vectors.py`` computes every expected value with the model in
``ecc_model.py``, which uses galois for the field and the encoder and was
written from the specification. Encodings, syndromes and correctable decodes
are cross-checked with reedsolo set to the same code, and the generator also
checks that the model corrects every case the specification requires. Any
disagreement fails the run. The generator writes the field tables
``gf_exp.hex`` and ``gf_log.hex`` beside the vectors for the top-level
reference model.

The bench compares the encoder bursts, the stage 1 syndromes, the decoder data
and status (the marks included), and the line, response, route, event and
maintenance parity flag of sf_raim with the expected files. Lines and stripes enter with random bubbles. The decode
stripes are:

================ ======= ======================================================
Case             Stripes Content
================ ======= ======================================================
clean            80      no faults, 0 to 2 marks per channel, edge data
single           2550    every symbol value at every position of every
                         codeword, one device per channel
one_mark         100     one mark, failure on the marked or another device
two_marks        225     both marked devices failing, every pair, every channel
key              90      zero, all-ones and misdirected bursts, up to one mark
key_hash         128     the same for every hash byte of every codeword, the
                         misdirected burst differing in that codeword only
neighbour        72      burst of the neighbouring line (column 0 and 1,
                         adjacent column, bank, bank group, row, rank) on one
                         channel or on all five, no mark or one mark
poison           6       poisoned line read back
dead             100     dead channel as erase mask, garbage, zeros or missing
dead_plus_one    400     dead channel and one failed device elsewhere
third_device     100     third failing device behind two marks
marked_garbage   100     a channel with two marks returns garbage
two_candidates   20      two channels with two marks, one of them garbage
limit_accept     40      double error miscorrected within the limit
limit_reject     40      triple error miscorrected beyond the limit
beyond           300     two unmarked failed devices and a dead channel
random           1200    random marks, symbol errors, device failures, masks
================ ======= ======================================================

For a burst written at one address and read at another, the generator checks
that the channel is UE in exactly the codewords whose hash bytes differ (at
least one), so the channel is suspect and is rebuilt from parity. A whole
stripe of the neighbouring line makes every channel suspect and reads UE.

After the vectors the bench resets the block with lines in every stage and
checks that nothing comes out afterwards. It then runs the beyond-design
trials through the write path: a random line is encoded, one channel is
replaced by garbage (erased or not), two devices of another channel fail
(random, stuck-at-0, stuck-at-1 or one stuck lane each) and the line is read
back without marks. Every trial not flagged UE is printed with its faults and
whether its data was still correct.

============================= ================================================
Run                           Result
============================= ================================================
Vectors                       253 encoder lines and 5551 stripes, no mismatch
Reset with lines in flight    no output afterwards
Beyond-design trials          399,997 of 400,000 flagged UE (99.999%), the
                              three others with correct data
Run time                      209 s on an eight-core machine shared with
                              several other builds
============================= ================================================

The faults of the trials act on the pins, so a stuck lane is the same pin in
every codeword and reaches each codeword's symbol rotated by a different
amount (see Data layout in the specification). With the earlier unrotated
layout, 399,996 of 400,000 trials were flagged, and each of the four that were
not had a stuck lane that matched the data in all eight codewords. The trial
count is set by ``ECC_TRIALS`` (400,000 by default). The 100,000-trial target
itself is measured at top level.
