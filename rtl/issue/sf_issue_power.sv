// Power-state gate of both groups.
// A power-state command (PDE, PDX, SRE, SRX) goes out alone. We stop both schedulers and the
// player, wait until no command and no alert has been seen for alert_window cycles, send the
// command through its group's row pipeline and keep everything stopped for alert_window cycles
// after it. An alert in that time means some DIMMs dropped the command, so once the retry it
// starts is over we resend the command to the alerting channels alone, between the same windows.
`include "sf_assert.svh"

module sf_issue_power
  import sf_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic [            5:0] alert_window_i,
    input logic [NumChannels-1:0] alert_i,
    input logic [NumChannels-1:0] killed_i,

    // Each group's wanted command, commands entering its issue stage and its retry
    input phy_row_t [NumGroups-1:0] want_i,
    input logic     [NumGroups-1:0] issue_busy_i,
    input logic     [NumGroups-1:0] retry_busy_i,

    // Stop, send and the channels of the row command each issue stage takes next
    output logic                                      stop_o,
    output logic     [NumGroups-1:0]                  send_o,
    output phy_row_t                                  send_cmd_o,
    output logic     [NumGroups-1:0][NumChannels-1:0] row_mask_o
);

  typedef enum logic [1:0] {
    PwIdle,
    PwQuiet,
    PwAfter,
    PwRetry
  } state_e;

  localparam int unsigned CountWidth = 7;
  localparam int unsigned GroupWidth = $clog2(NumGroups);

  typedef logic [CountWidth-1:0] count_t;

  state_e                     state_q;
  state_e                     state_d;
  count_t                     count_q;
  count_t                     count_d;
  logic     [ GroupWidth-1:0] group_q;
  logic     [ GroupWidth-1:0] group_d;
  logic     [ GroupWidth-1:0] last_group_q;
  phy_row_t                   cmd_q;
  phy_row_t                   cmd_d;
  logic                       resend_q;
  logic                       resend_d;
  logic     [NumChannels-1:0] alerted_q;
  logic     [NumChannels-1:0] alerted_d;
  logic     [  NumGroups-1:0] send_q;
  logic     [NumChannels-1:0] mask_q;
  logic     [  NumGroups-1:0] issue_busy_q;
  logic     [  NumGroups-1:0] retry_busy_q;
  logic                       stop_q;

  logic     [NumChannels-1:0] live_alert;
  logic     [  NumGroups-1:0] wanted;
  logic                       activity;
  logic                       quiet;
  logic                       choose;
  logic     [ GroupWidth-1:0] chosen;
  logic     [ GroupWidth-1:0] send_group;
  logic                       send;
  count_t                     after_cycles;

  // The issue stage flags arrive late in the cycle, so we count from their registered copies.
  // A command can still enter the issue stage in the first cycle of a stop, which is why the
  // send also waits for the stop to have been up a cycle.
  assign live_alert = alert_i & ~killed_i;
  assign activity   = (issue_busy_q != '0) || (live_alert != '0) || (retry_busy_q != '0);

  always_comb begin
    for (int unsigned g = 0; g < NumGroups; g++) begin
      wanted[g] = want_i[g].op != ROW_NOP;
    end
  end

  // The command reaches the PHY two cycles after the send, and its alert by alert_window later
  assign quiet        = (count_q >= count_t'(alert_window_i)) && !activity;
  assign after_cycles = count_t'(alert_window_i) + count_t'(3);

  // The group not served last goes first
  always_comb begin
    logic [GroupWidth-1:0] candidate;
    chosen = last_group_q;
    for (int unsigned k = NumGroups - 1; k >= 1; k--) begin
      candidate = last_group_q + GroupWidth'(k);
      if (wanted[candidate]) begin
        chosen = candidate;
      end
    end
  end

  assign choose     = resend_q || (wanted != '0);
  assign send_group = resend_q ? group_q : chosen;
  assign send       = (state_q == PwQuiet) && stop_q && quiet && choose;

  // Sequence
  always_comb begin
    state_d = state_q;
    count_d = count_q;
    if (activity) begin
      count_d = '0;
    end else if (count_q != '1) begin
      count_d = count_q + 1'b1;
    end
    group_d   = group_q;
    cmd_d     = cmd_q;
    resend_d  = resend_q;
    alerted_d = alerted_q;

    case (state_q)
      PwIdle: begin
        if (wanted != '0 && retry_busy_q == '0) begin
          state_d = PwQuiet;
        end
      end
      PwQuiet: begin
        if (!choose) begin
          state_d = PwIdle;
        end else if (send) begin
          state_d   = PwAfter;
          count_d   = '0;
          alerted_d = '0;
          if (!resend_q) begin
            group_d = chosen;
            cmd_d   = want_i[chosen];
          end
        end
      end
      PwAfter: begin
        count_d   = count_q + 1'b1;
        alerted_d = alerted_q | live_alert;
        if (count_q >= after_cycles) begin
          if ((alerted_d & ~killed_i) == '0) begin
            state_d  = PwIdle;
            resend_d = 1'b0;
          end else begin
            state_d = PwRetry;
          end
        end
      end
      PwRetry: begin
        // The retry started by the alert returns nothing but our command and closes the awake
        // ranks. We resend once it is over and the alert has gone.
        alerted_d = alerted_q & ~killed_i;
        if (retry_busy_q == '0 && live_alert == '0) begin
          count_d  = '0;
          resend_d = alerted_d != '0;
          state_d  = (alerted_d != '0) ? PwQuiet : PwIdle;
        end
      end
      default: state_d = PwIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= PwIdle;
      count_q      <= '0;
      group_q      <= '0;
      last_group_q <= '0;
      cmd_q        <= '0;
      resend_q     <= 1'b0;
      alerted_q    <= '0;
      send_q       <= '0;
      mask_q       <= '0;
      issue_busy_q <= '0;
      retry_busy_q <= '0;
      stop_q       <= 1'b0;
    end else begin
      state_q      <= state_d;
      count_q      <= count_d;
      group_q      <= group_d;
      cmd_q        <= cmd_d;
      resend_q     <= resend_d;
      alerted_q    <= alerted_d;
      send_q       <= send_o;
      mask_q       <= resend_q ? alerted_q : '1;
      issue_busy_q <= issue_busy_i;
      retry_busy_q <= retry_busy_i;
      stop_q       <= stop_o;
      if (send && !resend_q) begin
        last_group_q <= chosen;
      end
    end
  end

  // Outputs
  always_comb begin
    send_o = '0;
    if (send) begin
      send_o[send_group] = 1'b1;
    end
    for (int unsigned g = 0; g < NumGroups; g++) begin
      row_mask_o[g] = send_q[g] ? mask_q : '1;
    end
  end

  assign send_cmd_o = resend_q ? cmd_q : want_i[chosen];
  assign stop_o     = (state_q != PwIdle);

  `SF_ASSERT_KNOWN(StateKnown, state_q, clk_i, rst_ni)
  `SF_ASSERT(OneSend, $onehot0(send_o), clk_i, rst_ni)
  `SF_ASSERT_NEVER(SendWithoutQuiet, send_o != '0 && count_q < count_t'(alert_window_i), clk_i,
                   rst_ni)
  `SF_ASSERT_NEVER(CommandInAfterWindow,
                   (state_q == PwAfter) && (count_q != '0) && (issue_busy_i != '0), clk_i, rst_ni)
  `SF_ASSERT_NEVER(CommandBesideSend, send_o != '0 && issue_busy_i != '0, clk_i, rst_ni)
  `SF_ASSERT_NEVER(EmptyResend, send_o != '0 && resend_q && (alerted_q == '0), clk_i, rst_ni)
  `SF_COVER(PowerSent, send_o != '0, clk_i, rst_ni)
  `SF_COVER(PowerResent, send_o != '0 && resend_q, clk_i, rst_ni)
  `SF_COVER(BothGroupsWant, wanted == '1 && state_q == PwQuiet, clk_i, rst_ni)

endmodule
