// Channel states and the channel-kill policy
`include "sf_assert.svh"

module sf_ras_state
  import sf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic auto_kill_i,

    // Channel buckets at threshold and alerts still set after the retry limit
    input logic [NumChannels-1:0] over_i,
    input logic [NumChannels-1:0] stuck_i,

    // Firmware command, already checked for a legal state
    input logic              cmd_valid_i,
    input logic        [2:0] cmd_chan_i,
    input chan_state_e       cmd_state_i,

    // Rebuild unit
    input logic              rb_set_valid_i,
    input logic        [2:0] rb_set_chan_i,
    input chan_state_e       rb_set_state_i,

    output chan_state_e [NumChannels-1:0] state_o,
    output logic        [NumChannels-1:0] kill_o,
    output logic        [NumChannels-1:0] second_o,
    output logic        [NumChannels-1:0] isolating_o
);

  chan_state_e [NumChannels-1:0] state_q, state_d;
  logic [NumChannels-1:0] stuck_seen_q;
  logic [NumChannels-1:0] stuck_new;
  logic                   killed_before;

  // A stuck alert kills its channel whatever the others do. A bucket kills
  // only while no other channel is killed, and only one channel per cycle.
  always_comb begin
    stuck_new     = stuck_i & ~stuck_seen_q;
    second_o      = '0;
    killed_before = 1'b0;
    for (int unsigned c = 0; c < NumChannels; c++) begin
      kill_o[c] = stuck_new[c] && state_q[c] != CH_KILLED;
    end
    for (int unsigned c = 0; c < NumChannels; c++) begin
      if (auto_kill_i && over_i[c] && state_q[c] == CH_HEALTHY && !kill_o[c]) begin
        killed_before = 1'b0;
        for (int unsigned k = 0; k < NumChannels; k++) begin
          killed_before |= k != c && (state_q[k] == CH_KILLED || kill_o[k]);
        end
        if (killed_before) begin
          second_o[c] = 1'b1;
        end else begin
          kill_o[c] = 1'b1;
        end
      end
    end
  end

  // Firmware first, then a policy kill, then the rebuild unit, which
  // wins on the same channel because it sequences the channel through rebuild.
  always_comb begin
    state_d = state_q;
    if (cmd_valid_i && cmd_chan_i < 3'(NumChannels)) begin
      state_d[cmd_chan_i] = cmd_state_i;
    end
    for (int unsigned c = 0; c < NumChannels; c++) begin
      if (kill_o[c]) begin
        state_d[c] = CH_KILLED;
      end
    end
    if (rb_set_valid_i && rb_set_chan_i < 3'(NumChannels)) begin
      state_d[rb_set_chan_i] = rb_set_state_i;
    end
    for (int unsigned c = 0; c < NumChannels; c++) begin
      isolating_o[c] = state_d[c] == CH_ISOLATED && state_q[c] != CH_ISOLATED;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumChannels; c++) begin
        state_q[c] <= CH_HEALTHY;
      end
      stuck_seen_q <= '0;
    end else begin
      state_q      <= state_d;
      stuck_seen_q <= stuck_i;
    end
  end

  assign state_o = state_q;

  `SF_ASSERT_KNOWN(StateKnown, state_q, clk_i, rst_ni)
  `SF_ASSERT_NEVER(KillAndSecond, (kill_o & second_o) != '0, clk_i, rst_ni)
  `SF_COVER(PolicyKill, kill_o != '0, clk_i, rst_ni)
  `SF_COVER(SecondChannel, second_o != '0, clk_i, rst_ni)

endmodule
