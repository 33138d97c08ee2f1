// Suspects and parity cross-check of one stripe: picks the channel to rebuild, or UE.
// The XOR of all five decoded bursts is the difference between each channel's codewords and
// those rebuilt from the other four, so one sum serves the cross-check, the three-symbol limit,
// the device comparison and the rebuild itself. The sum arrives as its nonzero symbols.
module sf_raim_check
  import sf_pkg::*;
  import sf_ecc_pkg::*;
(
    input raim_sum_t summary_i,

    output logic        [NumChannels-1:0] rebuild_o,
    output logic                          ue_o,
    output raim_flags_t                   flags_o
);

  function automatic logic several_chan(input logic [NumChannels-1:0] mask);
    return (mask & (mask - 1'b1)) != '0;
  endfunction

  // Devices that differ from parity
  logic [NumDevices-1:0] dev_diff;
  logic                  beyond_limit;

  always_comb begin
    dev_diff = '0;
    for (int unsigned w = 0; w < NumCodewords; w++) begin
      dev_diff |= summary_i.sym_diff[w];
    end
    beyond_limit = (summary_i.wide != '0);
  end

  // Per-channel view
  logic [NumChannels-1:0]                 erased;
  logic [NumChannels-1:0]                 candidate;
  logic [NumChannels-1:0]                 one_diff_dev;
  logic [NumChannels-1:0][NumDevices-1:0] unmarked_diff;

  always_comb begin
    for (int unsigned c = 0; c < NumChannels; c++) begin
      erased[c]        = summary_i.killed[c] || summary_i.suspect[c];
      candidate[c]     = summary_i.has_corr[c] || summary_i.both_marks[c];
      unmarked_diff[c] = dev_diff & ~summary_i.marked[c];
      one_diff_dev[c]  = (unmarked_diff[c] != '0) && !several(unmarked_diff[c]);
    end
  end

  // Blame rule
  logic mismatch;
  logic sole_candidate;
  logic blame;

  always_comb begin
    mismatch = (erased == '0) && (dev_diff != '0);
    sole_candidate = (candidate != '0) && !several_chan(candidate);
    blame = mismatch && sole_candidate &&
        (((candidate & summary_i.both_marks) != '0) || !beyond_limit);
    if ((erased != '0) && !several_chan(erased)) begin
      rebuild_o = erased;
    end else if (blame) begin
      rebuild_o = candidate;
    end else begin
      rebuild_o = '0;
    end
    ue_o = several_chan(erased) || (mismatch && !blame);
  end

  // Flags for the decode event
  always_comb begin
    flags_o.source    = summary_i.source;
    flags_o.addr      = summary_i.addr;
    flags_o.killed    = summary_i.killed;
    flags_o.missing   = summary_i.missing;
    flags_o.erased    = erased;
    flags_o.rebuild   = rebuild_o;
    flags_o.has_corr  = summary_i.has_corr;
    flags_o.candidate = candidate;
    flags_o.suspect   = summary_i.suspect;
    flags_o.one_diff  = one_diff_dev;
    flags_o.mismatch  = mismatch;
    flags_o.blame     = blame;
    flags_o.ue        = ue_o;
    for (int unsigned c = 0; c < NumChannels; c++) begin
      flags_o.multi_dev[c] = several(summary_i.corr_devs[c]);
      flags_o.diff_dev[c]  = dev_index(unmarked_diff[c]);
      flags_o.corr_dev[c]  = dev_index(summary_i.corr_devs[c]);
    end
  end

endmodule
