// Suspects and parity cross-check of one stripe: picks the channel to rebuild, or UE.
// The XOR of all five decoded bursts is the difference between each channel's codewords and
// those rebuilt from the other four, so one sum serves the cross-check, the three-symbol limit,
// the device comparison and the rebuild itself. The sum arrives as its nonzero symbols.
module sf_raim_check
  import sf_pkg::*;
  import sf_ecc_pkg::*;
(
    input raim_status_t                                    status_i,
    input logic         [NumCodewords-1:0][NumDevices-1:0] sym_diff_i,
    input logic         [NumCodewords-1:0]                 wide_i,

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
      dev_diff |= sym_diff_i[w];
    end
    beyond_limit = (wide_i != '0);
  end

  // Per-channel view
  logic [NumChannels-1:0]                 erased;
  logic [NumChannels-1:0]                 candidate;
  logic [NumChannels-1:0]                 one_diff_dev;
  logic [NumChannels-1:0][NumDevices-1:0] unmarked_diff;

  always_comb begin
    for (int unsigned c = 0; c < NumChannels; c++) begin
      erased[c]        = status_i.killed[c] || status_i.suspect[c];
      candidate[c]     = status_i.has_corr[c] || status_i.both_marks[c];
      unmarked_diff[c] = dev_diff & ~status_i.marked[c];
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
        (((candidate & status_i.both_marks) != '0) || !beyond_limit);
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
    flags_o.source    = status_i.source;
    flags_o.addr      = status_i.addr;
    flags_o.killed    = status_i.killed;
    flags_o.missing   = status_i.missing;
    flags_o.erased    = erased;
    flags_o.rebuild   = rebuild_o;
    flags_o.has_corr  = status_i.has_corr;
    flags_o.candidate = candidate;
    flags_o.suspect   = status_i.suspect;
    flags_o.one_diff  = one_diff_dev;
    flags_o.mismatch  = mismatch;
    flags_o.blame     = blame;
    flags_o.ue        = ue_o;
    for (int unsigned c = 0; c < NumChannels; c++) begin
      flags_o.multi_dev[c] = several(status_i.corr_devs[c]);
      flags_o.diff_dev[c]  = dev_index(unmarked_diff[c]);
      flags_o.corr_dev[c]  = dev_index(status_i.corr_devs[c]);
    end
  end

endmodule
