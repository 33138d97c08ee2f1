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
  logic [NumChannels-1:0] stuck_kill;
  logic [NumChannels-1:0] down;
  logic [NumChannels-1:0] candidate;
  logic [NumChannels-1:0] bucket_kill;
  logic                   rb_apply;

  // A stuck alert kills its channel whatever the others do. A bucket kills only while no
  // other channel is killed, and only the lowest candidate. Every channel is decided from
  // the masks alone, so no chain runs across the channels.
  always_comb begin
    for (int unsigned c = 0; c < NumChannels; c++) begin
      stuck_kill[c] = stuck_i[c] && !stuck_seen_q[c] && state_q[c] != CH_KILLED;
      down[c]       = state_q[c] == CH_KILLED || stuck_kill[c];
      candidate[c]  = auto_kill_i && over_i[c] && state_q[c] == CH_HEALTHY && !stuck_kill[c];
    end
    for (int unsigned c = 0; c < NumChannels; c++) begin
      bucket_kill[c] = candidate[c]
                    && (down & ~(NumChannels'(1'b1) << c)) == '0
                    && (candidate & ~({NumChannels{1'b1}} << c)) == '0;
    end
    kill_o   = stuck_kill | bucket_kill;
    second_o = candidate & ~bucket_kill;
  end

  // Firmware first, then a kill, then the rebuild unit. A kill or firmware write in the
  // same cycle as the join or the rebuild end must stand, so the rebuild unit moves a
  // channel back into service only from the state it expects.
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

    rb_apply = rb_set_valid_i && rb_set_chan_i < 3'(NumChannels);
    if (rb_apply && rb_set_state_i == CH_HEALTHY) begin
      rb_apply = state_d[rb_set_chan_i] == CH_REBUILDING;
    end
    if (rb_apply && rb_set_state_i == CH_REBUILDING) begin
      rb_apply = state_d[rb_set_chan_i] == CH_ISOLATED;
    end
    if (rb_apply) begin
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

  // A kill always takes effect, whatever the rebuild unit asks in the same cycle
  for (genvar c = 0; c < NumChannels; c++) begin : gen_kill_check
    `SF_ASSERT(KillStands, kill_o[c] |=> state_q[c] == CH_KILLED, clk_i, rst_ni)
    `SF_ASSERT(ReturnOnlyFromRebuilding,
               state_q[c] != CH_HEALTHY && state_q[c] != CH_REBUILDING
               && !(cmd_valid_i && cmd_chan_i == 3'(unsigned'(c)) && cmd_state_i == CH_HEALTHY)
               |=> state_q[c] != CH_HEALTHY,
               clk_i, rst_ni)
  end
  `SF_COVER(PolicyKill, kill_o != '0, clk_i, rst_ni)
  `SF_COVER(SecondChannel, second_o != '0, clk_i, rst_ni)

endmodule
