// Summary of each channel's decoder status for the cross-check of one stripe
module sf_raim_sum
  import sf_pkg::*;
  import sf_ecc_pkg::*;
(
    input stripe_meta_t                   meta_i,
    input chan_dec_t    [NumChannels-1:0] status_i,

    output raim_status_t summary_o
);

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

endmodule
