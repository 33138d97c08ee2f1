// Suspects and parity cross-check of one decoded stripe: picks the channel to rebuild, or UE.
// The XOR of all five decoded bursts is the difference between each channel's codewords and
// those rebuilt from the other four, so one sum serves the cross-check, the three-symbol limit,
// the device comparison and the rebuild itself.
module sf_raim_check
  import sf_pkg::*;
  import sf_ecc_pkg::*;
(
    input stripe_meta_t                                   meta_i,
    input logic         [NumChannels-1:0][BurstWidth-1:0] data_i,
    input chan_dec_t    [NumChannels-1:0]                 status_i,

    output logic        [NumDataChannels-1:0][ChanDataWidth-1:0] line_o,
    output logic        [  ChanDataWidth-1:0]                    sum_o,
    output logic        [    NumChannels-1:0]                    rebuild_o,
    output logic                                                 ue_o,
    output raim_flags_t                                          flags_o
);

  function automatic logic several_chan(input logic [NumChannels-1:0] mask);
    return (mask & (mask - 1'b1)) != '0;
  endfunction

  function automatic logic over_limit(input logic [NumDevices-1:0] mask);
    logic [DevIdxWidth-1:0] count;
    count = '0;
    for (int unsigned d = 0; d < NumDevices; d++) begin
      count += DevIdxWidth'(mask[d]);
    end
    return count > DevIdxWidth'(MaxDiffSymbols);
  endfunction

  // Parity sum and its nonzero symbols
  logic      [  BurstWidth-1:0]                 sum;
  burst_cw_t                                    sum_cw;
  logic      [NumCodewords-1:0][NumDevices-1:0] sym_diff;
  logic      [  NumDevices-1:0]                 dev_diff;
  logic                                         beyond_limit;

  always_comb begin
    sum = '0;
    for (int unsigned c = 0; c < NumChannels; c++) begin
      sum ^= data_i[c];
    end
    sum_cw       = burst_to_cw(sum);
    dev_diff     = '0;
    beyond_limit = 1'b0;
    for (int unsigned w = 0; w < NumCodewords; w++) begin
      for (int unsigned d = 0; d < NumDevices; d++) begin
        sym_diff[w][d] = (sum_cw[w][d] != '0);
      end
      dev_diff |= sym_diff[w];
      if (over_limit(sym_diff[w])) beyond_limit = 1'b1;
    end
  end

  // Per-channel view
  logic [NumChannels-1:0]                 killed;
  logic [NumChannels-1:0]                 erased;
  logic [NumChannels-1:0]                 has_corr;
  logic [NumChannels-1:0]                 both_marks;
  logic [NumChannels-1:0]                 candidate;
  logic [NumChannels-1:0]                 one_diff_dev;
  logic [NumChannels-1:0][NumDevices-1:0] unmarked_diff;
  logic [NumChannels-1:0][NumDevices-1:0] corr_devs;

  always_comb begin
    for (int unsigned c = 0; c < NumChannels; c++) begin
      killed[c]        = meta_i.erase_mask[c] || meta_i.missing_mask[c];
      erased[c]        = killed[c] || status_i[c].suspect;
      has_corr[c]      = (status_i[c].corr != '0);
      both_marks[c]    = status_i[c].marks_used;
      candidate[c]     = has_corr[c] || both_marks[c];
      unmarked_diff[c] = dev_diff & ~marked_devices(status_i[c].corr, status_i[c].corr_dev);
      one_diff_dev[c]  = (unmarked_diff[c] != '0) && !several(unmarked_diff[c]);
      corr_devs[c]     = '0;
      for (int unsigned w = 0; w < NumCodewords; w++) begin
        if (status_i[c].corr[w]) corr_devs[c] |= dev_onehot(status_i[c].corr_dev[w]);
      end
    end
  end

  // Blame rule
  logic mismatch;
  logic sole_candidate;
  logic blame;

  always_comb begin
    mismatch = (erased == '0) && (dev_diff != '0);
    sole_candidate = (candidate != '0) && !several_chan(candidate);
    blame = mismatch && sole_candidate && (((candidate & both_marks) != '0) || !beyond_limit);
    if ((erased != '0) && !several_chan(erased)) begin
      rebuild_o = erased;
    end else if (blame) begin
      rebuild_o = candidate;
    end else begin
      rebuild_o = '0;
    end
    ue_o = several_chan(erased) || (mismatch && !blame);
  end

  // Line data and the sum in line order
  always_comb begin
    for (int unsigned k = 0; k < NumDataChannels; k++) begin
      line_o[k] = burst_data(data_i[k]);
    end
    sum_o = burst_data(sum);
  end

  // Flags for the decode event
  always_comb begin
    flags_o.source    = read_source(meta_i.tag.maint, meta_i.tag.kind);
    flags_o.addr      = meta_i.addr;
    flags_o.killed    = killed;
    flags_o.missing   = meta_i.missing_mask;
    flags_o.erased    = erased;
    flags_o.rebuild   = rebuild_o;
    flags_o.has_corr  = has_corr;
    flags_o.candidate = candidate;
    flags_o.one_diff  = one_diff_dev;
    flags_o.mismatch  = mismatch;
    flags_o.blame     = blame;
    flags_o.ue        = ue_o;
    for (int unsigned c = 0; c < NumChannels; c++) begin
      flags_o.suspect[c]   = status_i[c].suspect;
      flags_o.multi_dev[c] = several(corr_devs[c]);
      flags_o.diff_dev[c]  = dev_index(unmarked_diff[c]);
      flags_o.corr_dev[c]  = dev_index(corr_devs[c]);
    end
  end

endmodule
