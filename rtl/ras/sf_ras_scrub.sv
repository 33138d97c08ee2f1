// Patrol and demand scrub of both groups, with the full-pass sequence and the scrub counters.
// Each group has a request register in front of its maintenance port, loaded with the head of
// its demand queue or else with its next patrol line. A pass first lets every patrol step in
// flight complete, then walks both groups once from their first line.
`include "sf_assert.svh"

module sf_ras_scrub
  import sf_pkg::*;
  import sf_ras_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input pop_cfg_t        pop_cfg_i,
    input logic            patrol_en_i,
    input logic     [15:0] interval_i,
    input logic            demand_en_i,
    input logic     [ 7:0] demand_cap_i,

    // Full pass started by firmware
    input logic pass_start_i,

    // Demand requests and failed patrol parity checks from the decode events
    input logic       [NumGroups-1:0] demand_ask_i,
    input dram_addr_t [NumGroups-1:0] demand_addr_i,
    input logic       [NumGroups-1:0] patrol_fail_i,

    // Maintenance ports
    output logic      [NumGroups-1:0] scrub_req_valid_o,
    output mnt_req_t  [NumGroups-1:0] scrub_req_o,
    input  logic      [NumGroups-1:0] scrub_req_ready_i,
    input  logic      [NumGroups-1:0] scrub_done_valid_i,
    input  mnt_done_t [NumGroups-1:0] scrub_done_i,

    // Status and counters
    output logic                  pass_busy_o,
    output logic                  pass_done_o,
    output logic [CountWidth-1:0] patrol_steps_o,
    output logic [CountWidth-1:0] patrol_mismatch_o,
    output logic [CountWidth-1:0] demand_queued_o,
    output logic [CountWidth-1:0] demand_dropped_o,
    output logic [CountWidth-1:0] scrub_writes_o
);

  localparam int unsigned OutstandingWidth = $clog2(MaintDepth + 2);

  typedef enum logic [1:0] {
    PassIdle,
    PassDrain,
    PassRun
  } pass_state_e;

  pass_state_e pass_q, pass_d;

  // Demand queues
  logic       [NumGroups-1:0] demand_valid;
  dram_addr_t [NumGroups-1:0] demand_addr;
  logic       [NumGroups-1:0] demand_pop;
  logic       [NumGroups-1:0] demand_queued;
  logic       [NumGroups-1:0] demand_dropped;
  logic       [NumGroups-1:0] demand_ask;

  assign demand_ask = demand_en_i ? demand_ask_i : '0;

  sf_ras_demand u_demand (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .cap_i    (demand_cap_i),
      .ask_i    (demand_ask),
      .addr_i   (demand_addr_i),
      .valid_o  (demand_valid),
      .addr_o   (demand_addr),
      .pop_i    (demand_pop),
      .queued_o (demand_queued),
      .dropped_o(demand_dropped)
  );

  // Request registers and patrol walkers
  logic       [NumGroups-1:0]                       req_valid_q;
  mnt_req_t   [NumGroups-1:0]                       req_q;
  logic       [NumGroups-1:0]                       accept;
  logic       [NumGroups-1:0]                       load;
  logic       [NumGroups-1:0]                       patrol_held;
  logic       [NumGroups-1:0]                       patrol_enable;
  logic       [NumGroups-1:0]                       patrol_offer;
  dram_addr_t [NumGroups-1:0]                       patrol_addr;
  logic       [NumGroups-1:0]                       patrol_last;
  logic       [NumGroups-1:0]                       patrol_take;
  logic       [NumGroups-1:0]                       patrol_accept;
  logic       [NumGroups-1:0]                       patrol_done;
  logic       [NumGroups-1:0]                       finished_q;
  logic       [NumGroups-1:0][OutstandingWidth-1:0] outstanding_q;
  logic                                             restart;

  for (genvar g = 0; g < NumGroups; g++) begin : g_port
    assign accept[g] = req_valid_q[g] && scrub_req_ready_i[g];
    assign load[g] = !req_valid_q[g] || scrub_req_ready_i[g];
    assign patrol_held[g] = req_valid_q[g] && req_q[g].kind == MNT_SCRUB_PATROL;
    assign patrol_accept[g] = accept[g] && req_q[g].kind == MNT_SCRUB_PATROL;
    assign patrol_done[g] = scrub_done_valid_i[g] && scrub_done_i[g].kind == MNT_SCRUB_PATROL;
    assign patrol_enable[g] = pass_q == PassRun ? !finished_q[g] :
                              pass_q == PassIdle && patrol_en_i;

    // Demand scrubs go ahead of patrol steps
    assign demand_pop[g] = load[g] && demand_valid[g];
    assign patrol_take[g] = load[g] && !demand_valid[g] && patrol_offer[g];

    sf_ras_patrol u_patrol (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .pop_cfg_i (pop_cfg_i),
        .interval_i(interval_i),
        .restart_i (restart),
        .enable_i  (patrol_enable[g]),
        .offer_o   (patrol_offer[g]),
        .addr_o    (patrol_addr[g]),
        .last_o    (patrol_last[g]),
        .take_i    (patrol_take[g]),
        .accept_i  (patrol_accept[g])
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        req_valid_q[g]   <= 1'b0;
        req_q[g]         <= '0;
        outstanding_q[g] <= '0;
      end else begin
        if (load[g]) begin
          req_valid_q[g] <= demand_pop[g] || patrol_take[g];
          req_q[g].addr  <= demand_valid[g] ? demand_addr[g] : patrol_addr[g];
          req_q[g].kind  <= demand_valid[g] ? MNT_SCRUB_DEMAND : MNT_SCRUB_PATROL;
        end
        outstanding_q[g] <= outstanding_q[g] + OutstandingWidth'(patrol_accept[g])
                          - OutstandingWidth'(patrol_done[g]);
      end
    end

    `SF_ASSERT(RequestHeld,
               req_valid_q[g] && !scrub_req_ready_i[g] |=> req_valid_q[g] && $stable(req_q[g]),
               clk_i, rst_ni)
    `SF_ASSERT_NEVER(DoneWithoutStep, patrol_done[g] && outstanding_q[g] == '0, clk_i, rst_ni)
    `SF_ASSERT(OutstandingBound, outstanding_q[g] <= OutstandingWidth'(MaintDepth), clk_i, rst_ni)
  end

  // Full pass
  logic drained;
  logic complete;

  assign drained  = outstanding_q == '0 && patrol_held == '0;
  assign complete = drained && finished_q == '1;
  assign restart  = pass_q == PassDrain && drained && !pass_start_i;

  always_comb begin
    pass_d = pass_q;
    if (pass_start_i) begin
      pass_d = PassDrain;
    end else if (restart) begin
      pass_d = PassRun;
    end else if (pass_q == PassRun && complete) begin
      pass_d = PassIdle;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_q      <= PassIdle;
      finished_q  <= '0;
      pass_done_o <= 1'b0;
    end else begin
      pass_q <= pass_d;
      for (int unsigned g = 0; g < NumGroups; g++) begin
        if (pass_start_i) begin
          finished_q[g] <= 1'b0;
        end else if (pass_q == PassRun && patrol_take[g] && patrol_last[g]) begin
          finished_q[g] <= 1'b1;
        end
      end
      if (pass_start_i) begin
        pass_done_o <= 1'b0;
      end else if (pass_q == PassRun && complete) begin
        pass_done_o <= 1'b1;
      end
    end
  end

  assign pass_busy_o = pass_q != PassIdle;

  // Counters
  function automatic logic [CountWidth-1:0] bump(input logic [CountWidth-1:0] count,
                                                 input logic [NumGroups-1:0] events);
    logic [CountWidth:0] sum;
    sum = {1'b0, count};
    for (int unsigned g = 0; g < NumGroups; g++) begin
      sum = sum + (CountWidth + 1)'(events[g]);
    end
    return sum[CountWidth] ? '1 : sum[CountWidth-1:0];
  endfunction

  logic [NumGroups-1:0] written;
  logic [NumGroups-1:0] mismatch;

  for (genvar g = 0; g < NumGroups; g++) begin : g_count
    assign written[g]  = scrub_done_valid_i[g] && scrub_done_i[g].result == MNT_WRITTEN;
    assign mismatch[g] = pass_q == PassRun && patrol_fail_i[g];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      patrol_steps_o    <= '0;
      patrol_mismatch_o <= '0;
      demand_queued_o   <= '0;
      demand_dropped_o  <= '0;
      scrub_writes_o    <= '0;
    end else begin
      patrol_steps_o    <= bump(patrol_steps_o, patrol_done);
      patrol_mismatch_o <= pass_start_i ? '0 : bump(patrol_mismatch_o, mismatch);
      demand_queued_o   <= bump(demand_queued_o, demand_queued);
      demand_dropped_o  <= bump(demand_dropped_o, demand_dropped);
      scrub_writes_o    <= bump(scrub_writes_o, written);
    end
  end

  assign scrub_req_valid_o = req_valid_q;
  assign scrub_req_o       = req_q;

  `SF_ASSERT_KNOWN(PassKnown, pass_q, clk_i, rst_ni)
  `SF_ASSERT_NEVER(BusyAndDone, pass_done_o && pass_busy_o, clk_i, rst_ni)
  `SF_COVER(PassCompleted, pass_q == PassRun && complete, clk_i, rst_ni)
  `SF_COVER(DemandBeforePatrol, demand_pop[0] && patrol_offer[0], clk_i, rst_ni)

endmodule
