// Parity sum of one decoded stripe and a summary of each channel's decoder status
module sf_raim_sum
  import sf_pkg::*;
  import sf_ecc_pkg::*;
(
    input stripe_meta_t                                   meta_i,
    input logic         [NumChannels-1:0][BurstWidth-1:0] data_i,
    input chan_dec_t    [NumChannels-1:0]                 status_i,

    output logic      [NumDataChannels-1:0][ChanDataWidth-1:0] line_o,
    output logic      [  ChanDataWidth-1:0]                    sum_o,
    output raim_sum_t                                          summary_o
);

  function automatic logic over_limit(input logic [NumDevices-1:0] mask);
    logic [DevIdxWidth-1:0] count;
    count = '0;
    for (int unsigned d = 0; d < NumDevices; d++) begin
      count += DevIdxWidth'(mask[d]);
    end
    return count > DevIdxWidth'(MaxDiffSymbols);
  endfunction

  // Parity sum and its nonzero symbols
  logic      [BurstWidth-1:0] sum;
  burst_cw_t                  sum_cw;

  always_comb begin
    sum = '0;
    for (int unsigned c = 0; c < NumChannels; c++) begin
      sum ^= data_i[c];
    end
    sum_cw = burst_to_cw(sum);
    for (int unsigned w = 0; w < NumCodewords; w++) begin
      for (int unsigned d = 0; d < NumDevices; d++) begin
        summary_o.sym_diff[w][d] = (sum_cw[w][d] != '0);
      end
      summary_o.wide[w] = over_limit(summary_o.sym_diff[w]);
    end
  end

  // Decoder status per channel
  always_comb begin
    summary_o.source  = read_source(meta_i.tag.maint, meta_i.tag.kind);
    summary_o.addr    = meta_i.addr;
    summary_o.missing = meta_i.missing_mask;
    for (int unsigned c = 0; c < NumChannels; c++) begin
      summary_o.killed[c]     = meta_i.erase_mask[c] || meta_i.missing_mask[c];
      summary_o.suspect[c]    = status_i[c].suspect;
      summary_o.has_corr[c]   = (status_i[c].corr != '0);
      summary_o.both_marks[c] = status_i[c].marks_used;
      summary_o.marked[c]     = marked_devices(status_i[c].marks);
      summary_o.corr_devs[c]  = '0;
      for (int unsigned w = 0; w < NumCodewords; w++) begin
        if (status_i[c].corr[w]) summary_o.corr_devs[c] |= dev_onehot(status_i[c].corr_dev[w]);
      end
    end
  end

  // Line data and the sum in line order
  always_comb begin
    for (int unsigned k = 0; k < NumDataChannels; k++) begin
      line_o[k] = burst_data(data_i[k]);
    end
    sum_o = burst_data(sum);
  end

endmodule
