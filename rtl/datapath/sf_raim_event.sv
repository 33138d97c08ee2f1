// Decode event of one stripe from its cross-check flags
module sf_raim_event
  import sf_pkg::*;
  import sf_ecc_pkg::*;
(
    input  raim_flags_t flags_i,
    output dec_event_t  event_o
);

  always_comb begin
    event_o.source   = flags_i.source;
    event_o.addr     = flags_i.addr;
    event_o.mismatch = flags_i.mismatch;
    event_o.unblamed = flags_i.mismatch && !flags_i.blame;
    event_o.ue       = flags_i.ue;
    for (int unsigned c = 0; c < NumChannels; c++) begin
      logic named;
      logic blamed_device;
      named         = flags_i.rebuild[c] && !flags_i.killed[c] && flags_i.one_diff[c];
      blamed_device = named && flags_i.blame;

      // A blamed channel that differs in one unmarked device is healthy apart from that
      // device, so it is reported as a correction of it and the device bucket is charged
      if (flags_i.missing[c]) begin
        event_o.chan_result[c] = CH_MISSING;
      end else if ((flags_i.erased[c] || flags_i.rebuild[c]) && !blamed_device) begin
        event_o.chan_result[c] = CH_ERASED;
      end else if (flags_i.has_corr[c] || blamed_device) begin
        event_o.chan_result[c] = CH_OK_CORR;
      end else begin
        event_o.chan_result[c] = CH_OK_CLEAN;
      end

      if (named) begin
        event_o.corr_dev[c] = flags_i.diff_dev[c];
      end else if (!flags_i.erased[c] && !flags_i.rebuild[c] && flags_i.has_corr[c] &&
                   !flags_i.multi_dev[c]) begin
        event_o.corr_dev[c] = flags_i.corr_dev[c];
      end else begin
        event_o.corr_dev[c] = NoDevice;
      end

      event_o.multi_dev[c] = !flags_i.killed[c] && flags_i.multi_dev[c];
      event_o.suspect[c]   = (!flags_i.killed[c] && flags_i.suspect[c]) ||
                             (flags_i.blame && flags_i.candidate[c] && !flags_i.one_diff[c]);
      event_o.rebuilt[c] = flags_i.rebuild[c];
    end
  end

endmodule
