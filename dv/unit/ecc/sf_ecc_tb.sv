// Unit bench of sf_ecc with sf_raim: model vectors, then beyond-design trials

module sf_ecc_tb;

  import sf_pkg::*;

  localparam int unsigned MaxEnc = 1024;
  localparam int unsigned MaxDec = 8192;
  localparam int unsigned EncStimWidth = 1 + 32 + LineWidth;
  localparam int unsigned EncExpWidth = NumChannels * BurstWidth;
  localparam int unsigned MarksWidth = $bits(group_marks_t);
  localparam int unsigned MetaWidth = $bits(stripe_meta_t);
  localparam int unsigned StatusWidth = $bits(chan_dec_t);
  localparam int unsigned DataWidth = NumChannels * BurstWidth;
  localparam int unsigned DecStimWidth = MarksWidth + MetaWidth + DataWidth;
  localparam int unsigned DecExpWidth = NumChannels * StatusWidth + DataWidth;
  localparam int unsigned SynWidth = NumChannels * NumCodewords * 16;
  localparam int unsigned EventWidth = $bits(dec_event_t);
  localparam int unsigned RaimExpWidth = 1 + 7 + 1 + 1 + EventWidth + LineWidth;
  localparam int unsigned TrialBatch = 64;
  localparam int unsigned MaxReports = 20;

  // ---------------------------------------------------------------------------
  // Clock, reset, DUT
  // ---------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n;

  always #1.25 clk = ~clk;

  logic                                              wr_line_valid;
  logic         [  LineWidth-1:0]                    wr_line;
  wr_meta_t                                          wr_meta;
  logic                                              enc_in_valid;
  logic         [NumChannels-1:0][ChanDataWidth-1:0] enc_in_data;
  wr_meta_t                                          enc_in_meta;
  logic                                              enc_out_valid;
  logic         [NumChannels-1:0][   BurstWidth-1:0] enc_out_data;
  group_marks_t                                      marks;
  logic                                              stripe_valid;
  stripe_meta_t                                      stripe_meta;
  logic         [NumChannels-1:0][   BurstWidth-1:0] stripe_data;
  logic                                              dec_valid;
  stripe_meta_t                                      dec_meta;
  logic         [NumChannels-1:0][   BurstWidth-1:0] dec_data;
  chan_dec_t    [NumChannels-1:0]                    dec_status;
  logic                                              rrb_wr_valid;
  rd_ret_meta_t                                      rrb_wr_meta;
  logic         [  LineWidth-1:0]                    rrb_wr_data;
  logic                                              mdb_wr_valid;
  logic         [MdbIdxWidth-1:0]                    mdb_wr_slot;
  logic         [  LineWidth-1:0]                    mdb_wr_data;
  logic                                              mdb_wr_ue;
  logic                                              mdb_wr_mismatch;
  logic                                              event_valid;
  dec_event_t                                        dec_event;

  sf_raim u_raim (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .wr_line_valid_i(wr_line_valid),
      .wr_line_i      (wr_line),
      .wr_meta_i      (wr_meta),
      .enc_in_valid_o (enc_in_valid),
      .enc_in_data_o  (enc_in_data),
      .enc_in_meta_o  (enc_in_meta),
      .dec_valid_i    (dec_valid),
      .dec_meta_i     (dec_meta),
      .dec_data_i     (dec_data),
      .dec_status_i   (dec_status),
      .rrb_wr_valid_o (rrb_wr_valid),
      .rrb_wr_meta_o  (rrb_wr_meta),
      .rrb_wr_data_o  (rrb_wr_data),
      .mdb_wr_valid_o (mdb_wr_valid),
      .mdb_wr_slot_o  (mdb_wr_slot),
      .mdb_wr_data_o  (mdb_wr_data),
      .mdb_wr_ue_o    (mdb_wr_ue),
      .mdb_wr_mismatch_o(mdb_wr_mismatch),
      .event_valid_o  (event_valid),
      .event_o        (dec_event)
  );

  sf_ecc u_ecc (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .enc_in_valid_i (enc_in_valid),
      .enc_in_data_i  (enc_in_data),
      .enc_in_meta_i  (enc_in_meta),
      .enc_out_valid_o(enc_out_valid),
      .enc_out_data_o (enc_out_data),
      .marks_i        (marks),
      .stripe_valid_i (stripe_valid),
      .stripe_meta_i  (stripe_meta),
      .stripe_data_i  (stripe_data),
      .dec_valid_o    (dec_valid),
      .dec_meta_o     (dec_meta),
      .dec_data_o     (dec_data),
      .dec_status_o   (dec_status)
  );

  // Stage 1 syndromes of every decoder
  logic [NumChannels-1:0][NumCodewords-1:0][15:0] syn_probe;
  logic                                           syn_valid;

  for (genvar c = 0; c < NumChannels; c++) begin : gen_probe
    assign syn_probe[c] = u_ecc.gen_dec[c].u_dec.syndrome1_q;
  end
  assign syn_valid = u_ecc.gen_dec[0].u_dec.valid1_q;

  // ---------------------------------------------------------------------------
  // Vectors
  // ---------------------------------------------------------------------------

  logic        [EncStimWidth-1:0] enc_stim  [MaxEnc];
  logic        [ EncExpWidth-1:0] enc_exp   [MaxEnc];
  logic        [DecStimWidth-1:0] dec_stim  [MaxDec];
  logic        [ DecExpWidth-1:0] dec_exp   [MaxDec];
  logic        [    SynWidth-1:0] syn_exp   [MaxDec];
  logic        [RaimExpWidth-1:0] raim_exp  [MaxDec];
  string                          dec_name  [MaxDec];
  int unsigned                    enc_count;
  int unsigned                    dec_count;

  task automatic load_vectors(input string dir);
    int fd;
    int got;
    fd = $fopen({dir, "/counts.txt"}, "r");
    if (fd == 0) $fatal(1, "no vectors in %s", dir);
    got = $fscanf(fd, "%d %d", enc_count, dec_count);
    $fclose(fd);
    if (got != 2 || enc_count > MaxEnc || dec_count > MaxDec) $fatal(1, "bad counts.txt");
    $readmemh({dir, "/enc_stim.hex"}, enc_stim, 0, enc_count - 1);
    $readmemh({dir, "/enc_exp.hex"}, enc_exp, 0, enc_count - 1);
    $readmemh({dir, "/dec_stim.hex"}, dec_stim, 0, dec_count - 1);
    $readmemh({dir, "/dec_exp.hex"}, dec_exp, 0, dec_count - 1);
    $readmemh({dir, "/syn_exp.hex"}, syn_exp, 0, dec_count - 1);
    $readmemh({dir, "/raim_exp.hex"}, raim_exp, 0, dec_count - 1);
    fd = $fopen({dir, "/dec_names.txt"}, "r");
    for (int unsigned i = 0; i < dec_count; i++) begin
      got = $fgets(dec_name[i], fd);
      dec_name[i] = dec_name[i].substr(0, dec_name[i].len() - 2);
    end
    $fclose(fd);
  endtask

  // ---------------------------------------------------------------------------
  // Checkers
  // ---------------------------------------------------------------------------

  bit                                            trial_mode;
  int unsigned                                   enc_seen;
  int unsigned                                   syn_seen;
  int unsigned                                   dec_seen;
  int unsigned                                   raim_seen;
  int unsigned                                   enc_errors;
  int unsigned                                   syn_errors;
  int unsigned                                   dec_errors;
  int unsigned                                   raim_errors;
  int unsigned                                   reports;

  logic        [NumChannels-1:0][BurstWidth-1:0] trial_enc_q [$];
  logic        [    LineWidth:0]                 trial_ret_q [$];

  function automatic void report(input string text);
    if (reports < MaxReports) $display("MISMATCH %s", text);
    reports++;
  endfunction

  // Compare mask of a channel status: corr_dev only where corr is expected
  function automatic logic [StatusWidth-1:0] status_mask(input chan_dec_t expected);
    chan_dec_t mask;
    mask = '1;
    for (int unsigned w = 0; w < NumCodewords; w++) begin
      if (!expected.corr[w]) mask.corr_dev[w] = '0;
    end
    return mask;
  endfunction

  always @(negedge clk) begin
    if (rst_n && enc_out_valid) begin
      if (trial_mode) begin
        trial_enc_q.push_back(enc_out_data);
      end else begin
        if (enc_out_data !== enc_exp[enc_seen]) begin
          enc_errors++;
          report($sformatf("encoder line %0d", enc_seen));
        end
        enc_seen++;
      end
    end

    if (rst_n && syn_valid && !trial_mode) begin
      if (syn_probe !== syn_exp[syn_seen]) begin
        syn_errors++;
        report($sformatf("syndromes stripe %0d (%s)", syn_seen, dec_name[syn_seen]));
      end
      syn_seen++;
    end

    if (rst_n && dec_valid && !trial_mode) begin
      logic [ DecExpWidth-1:0] expected;
      logic [DecStimWidth-1:0] stim;
      expected = dec_exp[dec_seen];
      stim     = dec_stim[dec_seen];
      if (dec_meta !== stim[DataWidth+:MetaWidth]) begin
        dec_errors++;
        report($sformatf("decoder meta stripe %0d", dec_seen));
      end
      if (dec_data !== expected[DataWidth-1:0]) begin
        dec_errors++;
        report($sformatf("decoder data stripe %0d (%s)", dec_seen, dec_name[dec_seen]));
      end
      for (int unsigned c = 0; c < NumChannels; c++) begin
        chan_dec_t want;
        logic [StatusWidth-1:0] mask;
        want = expected[DataWidth+c*StatusWidth+:StatusWidth];
        mask = status_mask(want);
        if ((dec_status[c] & mask) !== (want & mask)) begin
          dec_errors++;
          report($sformatf(
                 "decoder status stripe %0d (%s) channel %0d: got %h want %h",
                 dec_seen,
                 dec_name[dec_seen],
                 c,
                 dec_status[c] & mask,
                 want & mask
                 ));
        end
      end
      dec_seen++;
    end

    if (rst_n && (rrb_wr_valid || mdb_wr_valid)) begin
      logic                 maint;
      logic                 slverr;
      logic [LineWidth-1:0] line;
      maint  = mdb_wr_valid;
      slverr = maint ? mdb_wr_ue : rrb_wr_meta.slverr;
      line   = maint ? mdb_wr_data : rrb_wr_data;
      if (!event_valid) begin
        raim_errors++;
        report("line without decode event");
      end
      if (trial_mode) begin
        trial_ret_q.push_back({slverr, line});
      end else begin
        logic [RaimExpWidth-1:0] expected;
        logic [             6:0] slot;
        expected = raim_exp[raim_seen];
        slot     = maint ? 7'(mdb_wr_slot) : rrb_wr_meta.tag.slot;
        if (maint !== expected[RaimExpWidth-1] || slot !== expected[RaimExpWidth-2-:7] ||
            (!maint && rrb_wr_meta.tag.maint)) begin
          raim_errors++;
          report($sformatf("raim route stripe %0d", raim_seen));
        end
        if (maint && mdb_wr_mismatch !== expected[LineWidth+EventWidth]) begin
          raim_errors++;
          report($sformatf(
                 "raim parity check stripe %0d (%s): mismatch %0b",
                 raim_seen,
                 dec_name[raim_seen],
                 mdb_wr_mismatch
                 ));
        end
        if (slverr !== expected[LineWidth+EventWidth+1]) begin
          raim_errors++;
          report($sformatf(
                 "raim response stripe %0d (%s): slverr %0b", raim_seen, dec_name[raim_seen], slverr
                 ));
        end
        if (line !== expected[LineWidth-1:0]) begin
          raim_errors++;
          report($sformatf("raim line stripe %0d (%s)", raim_seen, dec_name[raim_seen]));
        end
        if (dec_event !== expected[LineWidth+:EventWidth]) begin
          raim_errors++;
          report($sformatf(
                 "raim event stripe %0d (%s): got %h want %h",
                 raim_seen,
                 dec_name[raim_seen],
                 dec_event,
                 expected[LineWidth+:EventWidth]
                 ));
        end
        raim_seen++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------

  task automatic idle_inputs();
    wr_line_valid = 1'b0;
    wr_line       = '0;
    wr_meta       = '0;
    stripe_valid  = 1'b0;
    stripe_meta   = '0;
    stripe_data   = '0;
    marks         = '0;
  endtask

  task automatic run_vectors();
    int unsigned total;
    int unsigned enc_next;
    int unsigned dec_next;
    enc_next = 0;
    dec_next = 0;
    total    = (enc_count > dec_count) ? enc_count : dec_count;
    while (enc_next < enc_count || dec_next < dec_count) begin
      @(negedge clk);
      idle_inputs();
      // Bubbles on either side now and then
      if (enc_next < enc_count && $urandom_range(7) != 0) begin
        wr_line_valid  = 1'b1;
        wr_line        = enc_stim[enc_next][LineWidth-1:0];
        wr_meta.addr   = enc_stim[enc_next][LineWidth+:32];
        wr_meta.poison = enc_stim[enc_next][LineWidth+32];
        enc_next++;
      end
      if (dec_next < dec_count && $urandom_range(7) != 0) begin
        stripe_valid = 1'b1;
        stripe_data  = dec_stim[dec_next][DataWidth-1:0];
        stripe_meta  = dec_stim[dec_next][DataWidth+:MetaWidth];
        marks        = dec_stim[dec_next][DataWidth+MetaWidth+:MarksWidth];
        dec_next++;
      end
    end
    @(negedge clk);
    idle_inputs();
    repeat (10) @(negedge clk);
    if (total == 0) $fatal(1, "no vectors");
  endtask

  // ---------------------------------------------------------------------------
  // Reset with lines in every stage: nothing may come out afterwards
  // ---------------------------------------------------------------------------

  int unsigned stray_outputs;

  task automatic run_reset_check();
    trial_mode = 1'b1;
    for (int unsigned i = 0; i < 4; i++) begin
      @(negedge clk);
      wr_line_valid = 1'b1;
      wr_line       = enc_stim[i][LineWidth-1:0];
      stripe_valid  = 1'b1;
      stripe_data   = dec_stim[i][DataWidth-1:0];
      stripe_meta   = dec_stim[i][DataWidth+:MetaWidth];
    end
    #0.4 rst_n = 1'b0;
    idle_inputs();
    trial_enc_q.delete();
    trial_ret_q.delete();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (10) begin
      @(negedge clk);
      if (enc_in_valid || enc_out_valid || dec_valid || rrb_wr_valid || mdb_wr_valid ||
          event_valid) begin
        stray_outputs++;
      end
    end
    stray_outputs += trial_enc_q.size() + trial_ret_q.size();
    trial_enc_q.delete();
    trial_ret_q.delete();
    trial_mode = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Beyond-design trials: one channel dead, two unmarked failed devices in another
  // ---------------------------------------------------------------------------

  // Faults act on the pins, so these take device d's eight pin bits over beats 2w and 2w+1
  function automatic logic [7:0] get_pins(input logic [BurstWidth-1:0] burst, input int w,
                                          input int d);
    logic [7:0] pins;
    for (int p = 0; p < 8; p++) pins[p] = burst[40*(2*w+p/4)+4*d+p%4];
    return pins;
  endfunction

  function automatic logic [BurstWidth-1:0] set_pins(input logic [BurstWidth-1:0] burst,
                                                     input int w, input int d,
                                                     input logic [7:0] pins);
    logic [BurstWidth-1:0] result;
    result = burst;
    for (int p = 0; p < 8; p++) result[40*(2*w+p/4)+4*d+p%4] = pins[p];
    return result;
  endfunction

  function automatic string kind_name(input int kind);
    case (kind)
      0: return "random";
      1: return "stuck0";
      2: return "stuck1";
      default: return "lane";
    endcase
  endfunction

  function automatic logic [BurstWidth-1:0] fail_device(input logic [BurstWidth-1:0] burst,
                                                        input int d, input int kind, input int lane,
                                                        input bit level);
    logic [BurstWidth-1:0] result;
    logic [           7:0] pins;
    logic [           7:0] lanes;
    result = burst;
    lanes  = 8'(1 << lane) | 8'(1 << (lane + 4));
    for (int w = 0; w < NumCodewords; w++) begin
      pins = get_pins(burst, w, d);
      case (kind)
        0: pins = 8'($urandom);
        1: pins = 8'h00;
        2: pins = 8'hff;
        default: pins = level ? (pins | lanes) : (pins & ~lanes);
      endcase
      result = set_pins(result, w, d, pins);
    end
    return result;
  endfunction

  int unsigned trials_run;
  int unsigned trials_flagged;
  int unsigned trials_wrong;

  task automatic run_trials(input int unsigned count);
    logic       [  LineWidth-1:0]                 lines [TrialBatch];
    dram_addr_t                                   addrs [TrialBatch];
    logic       [NumChannels-1:0][BurstWidth-1:0] stored[TrialBatch];
    string                                        text  [TrialBatch];
    trial_mode = 1'b1;
    while (trials_run < count) begin
      // Write a batch through parity and the encoders
      for (int i = 0; i < TrialBatch; i++) begin
        @(negedge clk);
        idle_inputs();
        for (int k = 0; k < LineWidth / 32; k++) lines[i][k*32+:32] = $urandom;
        addrs[i]       = dram_addr_t'($urandom);
        wr_line_valid  = 1'b1;
        wr_line        = lines[i];
        wr_meta.addr   = addrs[i];
        wr_meta.poison = 1'b0;
      end
      @(negedge clk);
      idle_inputs();
      wait (trial_enc_q.size() == TrialBatch);

      // Read the batch back with the faults
      for (int i = 0; i < TrialBatch; i++) begin
        int dead;
        int chan;
        int dev1;
        int dev2;
        int kind1;
        int kind2;
        bit erase;
        stored[i] = trial_enc_q.pop_front();
        dead = $urandom_range(NumChannels - 1);
        chan = (dead + 1 + $urandom_range(NumChannels - 2)) % NumChannels;
        dev1 = $urandom_range(NumDevices - 1);
        dev2 = (dev1 + 1 + $urandom_range(NumDevices - 2)) % NumDevices;
        kind1 = $urandom_range(3);
        kind2 = $urandom_range(3);
        erase = 1'($urandom_range(1));
        for (int k = 0; k < BurstWidth / 32; k++) stored[i][dead][k*32+:32] = $urandom;
        stored[i][chan] =
            fail_device(stored[i][chan], dev1, kind1, $urandom_range(3), 1'($urandom_range(1)));
        stored[i][chan] =
            fail_device(stored[i][chan], dev2, kind2, $urandom_range(3), 1'($urandom_range(1)));
        text[i] = $sformatf(
            "dead %0d (%s), channel %0d devices %0d (%s) and %0d (%s)",
            dead,
            erase ? string'("erased") : string'("garbage"),
            chan,
            dev1,
            kind_name(
                kind1
            ),
            dev2,
            kind_name(
                kind2
            )
        );
        @(negedge clk);
        idle_inputs();
        stripe_valid           = 1'b1;
        stripe_data            = stored[i];
        stripe_meta.addr       = addrs[i];
        stripe_meta.tag.maint  = 1'b0;
        stripe_meta.tag.slot   = 7'(i);
        stripe_meta.erase_mask = erase ? NumChannels'(1 << dead) : '0;
      end
      @(negedge clk);
      idle_inputs();
      wait (trial_ret_q.size() == TrialBatch);

      for (int i = 0; i < TrialBatch && trials_run < count; i++) begin
        logic [LineWidth:0] got;
        got = trial_ret_q.pop_front();
        trials_run++;
        if (got[LineWidth]) begin
          trials_flagged++;
        end else begin
          if (got[LineWidth-1:0] !== lines[i]) trials_wrong++;
          $display("MISS trial %0d: %s, data %s", trials_run - 1, text[i],
                   (got[LineWidth-1:0] === lines[i]) ? "correct" : "WRONG");
        end
      end
      trial_ret_q.delete();
    end
    trial_mode = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Cycle watchdog, sized from the work loaded
  // ---------------------------------------------------------------------------

  longint unsigned cycles_run;
  longint unsigned cycle_limit;

  always @(posedge clk) begin
    cycles_run++;
    if (cycle_limit != 0 && cycles_run > cycle_limit) begin
      $display("FAIL watchdog: no progress after %0d cycles", cycles_run);
      $fatal(1, "watchdog");
    end
  end

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    string       dir;
    int unsigned trials;
    if (!$value$plusargs("vec_dir=%s", dir)) $fatal(1, "+vec_dir= missing");
    if (!$value$plusargs("trials=%d", trials)) trials = 1000;
    load_vectors(dir);
    cycle_limit = 100000 + 4 * (longint'(enc_count) + dec_count) + 16 * longint'(trials);

    idle_inputs();
    trial_mode = 1'b0;
    rst_n      = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    run_vectors();
    $display("%s enc_vectors: %0d lines, %0d errors",
             (enc_errors == 0 && enc_seen == enc_count) ? "PASS" : "FAIL", enc_seen, enc_errors);
    $display("%s dec_syndromes: %0d stripes, %0d errors",
             (syn_errors == 0 && syn_seen == dec_count) ? "PASS" : "FAIL", syn_seen, syn_errors);
    $display("%s dec_vectors: %0d stripes, %0d errors",
             (dec_errors == 0 && dec_seen == dec_count) ? "PASS" : "FAIL", dec_seen, dec_errors);
    $display("%s raim_vectors: %0d lines, %0d errors",
             (raim_errors == 0 && raim_seen == dec_count) ? "PASS" : "FAIL", raim_seen,
             raim_errors);

    run_reset_check();
    $display("%s reset_flush: %0d outputs after reset", (stray_outputs == 0) ? "PASS" : "FAIL",
             stray_outputs);

    // The first trial line enters in the first cycle after reset
    run_trials(trials);
    $display("Trials: %0d run, %0d flagged UE (%0.3f%%), %0d misses with wrong data", trials_run,
             trials_flagged, 100.0 * trials_flagged / trials_run, trials_wrong);
    $display("%s beyond_design_trials: %0d of %0d flagged",
             (trials_flagged * 1000 >= trials_run * 999) ? "PASS" : "FAIL", trials_flagged,
             trials_run);
    $finish;
  end

endmodule
