// Directed bench of the power-state gate
module tb_issue_power;
  import sf_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  localparam int unsigned Window = 12;

  logic     [NumChannels-1:0]                 alert = '0;
  logic     [NumChannels-1:0]                 killed = '0;
  phy_row_t [  NumGroups-1:0]                 want = '0;
  logic     [  NumGroups-1:0]                 issue_busy;
  logic     [  NumGroups-1:0]                 retry_busy = '0;
  logic                                       stop;
  logic     [  NumGroups-1:0]                 send;
  phy_row_t                                   send_cmd;
  logic     [  NumGroups-1:0][NumChannels-1:0] row_mask;

  sf_issue_power u_power (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .alert_window_i(6'(Window)),
      .alert_i       (alert),
      .killed_i      (killed),
      .want_i        (want),
      .issue_busy_i  (issue_busy),
      .retry_busy_i  (retry_busy),
      .stop_o        (stop),
      .send_o        (send),
      .send_cmd_o    (send_cmd),
      .row_mask_o    (row_mask)
  );

  // Scheduler stand-in: traffic until two cycles after the stop, and each send enters the issue
  // stage one cycle later with the mask the gate gives for it
  logic     [NumGroups-1:0] traffic = '0;
  logic     [NumGroups-1:0] picked_q;
  logic     [NumGroups-1:0] send_q;

  always_ff @(posedge clk) begin
    picked_q    <= traffic & ~{NumGroups{stop}} & 2'($urandom);
    send_q      <= send;
  end

  assign issue_busy = picked_q | send_q;

  // Results
  int unsigned errors = 0;
  int unsigned cycle = 0;
  int unsigned last_busy = 0;
  int unsigned sends = 0;
  int unsigned sent_at = 0;
  phy_row_t    sent_cmd;
  logic [NumGroups-1:0] sent_group;
  logic [NumChannels-1:0] sent_mask;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (issue_busy != '0 && !send_q) last_busy <= cycle;
    if (send != '0) begin
      sends <= sends + 1;
      sent_at <= cycle;
      sent_group <= send;
      sent_cmd <= send_cmd;
      if (cycle - last_busy <= Window) begin
        errors++;
        $display("ERROR @%0d: send %0d cycles after the last command", cycle, cycle - last_busy);
      end
    end
    if (send_q != '0) begin
      for (int g = 0; g < NumGroups; g++) if (send_q[g]) sent_mask <= row_mask[g];
    end
  end

  function automatic phy_row_t power(input row_op_e op, input int unsigned rank);
    phy_row_t cmd;
    cmd      = '0;
    cmd.op   = op;
    cmd.rank = RankWidth'(rank);
    return cmd;
  endfunction

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $display("ERROR @%0d: %s", cycle, what);
    end
  endtask

  task automatic wait_send(input int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (send == '0 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(send != '0, "no send");
  endtask

  task automatic wait_idle(input int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (stop && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(!stop, "gate stays busy");
  endtask

  // The retry the alert starts in the issue stage
  task automatic alert_and_retry(input logic [NumChannels-1:0] channels, input int unsigned pulse);
    alert <= channels;
    @(posedge clk);
    retry_busy <= '1;
    repeat (pulse - 1) @(posedge clk);
    alert <= '0;
    repeat (40) @(posedge clk);
    retry_busy <= '0;
  endtask

  initial begin
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    traffic <= '1;
    repeat (20) @(posedge clk);

    // Clean send from group 0 under traffic
    want[0] <= power(ROW_PDE, 1);
    @(posedge clk);
    wait_send(200);
    check(send == 2'b01 && send_cmd == power(ROW_PDE, 1), "group 0 sends its PDE");
    want[0] <= '0;
    @(posedge clk);
    check(row_mask[0] == '1, "first send goes to every channel");
    wait_idle(100);
    check(sends == 1, "one send without an alert");

    // An alert in the window after: resend to that channel alone after the retry
    want[1] <= power(ROW_SRX, 0);
    @(posedge clk);
    wait_send(200);
    check(send == 2'b10 && send_cmd == power(ROW_SRX, 0), "group 1 sends its SRX");
    want[1] <= '0;
    repeat (5) @(posedge clk);
    alert_and_retry(5'b00100, 3);
    wait_send(200);
    check(send == 2'b10 && send_cmd == power(ROW_SRX, 0), "SRX resent by group 1");
    @(posedge clk);
    @(posedge clk);
    check(sent_mask == 5'b00100, $sformatf("resend mask %05b", sent_mask));
    wait_idle(100);
    check(sends == 3, "two sends and one resend");

    // A killed channel gets no resend
    want[0] <= power(ROW_SRE, 2);
    @(posedge clk);
    wait_send(200);
    want[0] <= '0;
    repeat (3) @(posedge clk);
    fork
      alert_and_retry(5'b10000, 2);
      begin
        repeat (10) @(posedge clk);
        killed <= 5'b10000;
      end
    join
    wait_idle(200);
    check(sends == 4, "no resend to a killed channel");
    killed <= '0;

    // Both groups want: they take turns
    want[0] <= power(ROW_PDE, 0);
    want[1] <= power(ROW_PDE, 0);
    @(posedge clk);
    wait_send(200);
    check(send == 2'b10, "group 1 first, group 0 was served last");
    want[1] <= '0;
    @(posedge clk);
    wait_send(200);
    check(send == 2'b01, "then group 0");
    want[0] <= '0;
    wait_idle(100);

    traffic <= '0;
    repeat (10) @(posedge clk);
    if (errors == 0) $display("TEST PASSED: issue_power (%0d sends)", sends);
    else $display("TEST FAILED: issue_power: %0d errors", errors);
    $finish;
  end

  initial begin
    #200000;
    $display("TEST FAILED: issue_power: watchdog");
    $finish;
  end

endmodule
