# Row 23 sets the wait flag on a rewind instead of clearing it. The rewind also clears
# the current entry, and with no current entry the wait flag is never looked at and the next
# advance clears it, so only the wait state differs between the two designs.
#
# Both designs start from their reset state (sim -w). The wait and current-entry registers
# and their next values are left unmatched, so the proof carries them through time inside each
# partition. Every other net is matched.

[gold]
read_slang -D SYNTHESIS +incdir+@GOLD@/rtl/common @GOLD@/rtl/pkg/sf_pkg.sv @GOLD@/rtl/common/sf_fifo.sv @GOLD@/rtl/rebuild/sf_rebuild_player.sv --top sf_rebuild_player
prep -top sf_rebuild_player
flatten
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -w

[gate]
read_slang -D SYNTHESIS +incdir+@GATE@/rtl/common @GATE@/rtl/pkg/sf_pkg.sv @GATE@/rtl/common/sf_fifo.sv @GATE@/rtl/rebuild/sf_rebuild_player.sv --top sf_rebuild_player
prep -top sf_rebuild_player
flatten
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -w

[match *]
gold-nomatch /(waiting|wait|cur_valid)_[dq]/
gate-nomatch /(waiting|wait|cur_valid)_[dq]/

# Induction over 10 steps closes nearly every partition, and PDR takes the rest

[strategy sat]
use sat
depth 10

[strategy pdr]
use sby
depth 10
engine abc pdr
