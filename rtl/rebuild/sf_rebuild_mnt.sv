// Maintenance port of one group: rebuild walk steps and scrub steps share it
`include "sf_assert.svh"

module sf_rebuild_mnt
  import sf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Walk steps, already paced by the bandwidth share
    input  logic     walk_valid_i,
    input  mnt_req_t walk_req_i,
    output logic     walk_ready_o,
    output logic     walk_done_valid_o,

    // Quiesce for a timing commit or a rebuild join
    input logic quiesce_i,

    // Scrub steps from the RAS unit
    input  logic     scrub_valid_i,
    input  mnt_req_t scrub_req_i,
    output logic     scrub_ready_o,
    output logic     scrub_done_valid_o,

    // Scheduler maintenance port
    output logic      mnt_valid_o,
    output mnt_req_t  mnt_req_o,
    input  logic      mnt_ready_i,
    input  logic      mnt_done_valid_i,
    input  mnt_kind_e mnt_done_kind_i
);

  // Walk steps go first because their rate is already capped. Scrub also waits out a quiesce,
  // so the join is not held up by steps that would only queue behind it.
  logic scrub_send;

  assign scrub_send         = scrub_valid_i && !walk_valid_i && !quiesce_i;
  assign mnt_valid_o        = walk_valid_i || scrub_send;
  assign mnt_req_o          = walk_valid_i ? walk_req_i : scrub_req_i;
  assign walk_ready_o       = mnt_ready_i;
  assign scrub_ready_o      = mnt_ready_i && !walk_valid_i && !quiesce_i;

  // Completions return by kind
  assign walk_done_valid_o  = mnt_done_valid_i && mnt_done_kind_i == MNT_REBUILD;
  assign scrub_done_valid_o = mnt_done_valid_i && mnt_done_kind_i != MNT_REBUILD;

  // A walk step is withdrawn when the walk stops or pauses, which the walk checks itself
  `SF_ASSERT(WalkStable, walk_valid_i && !walk_ready_o ##1 walk_valid_i |-> $stable(walk_req_i),
             clk_i, rst_ni)
  `SF_ASSERT(ScrubHeld, scrub_valid_i && !scrub_ready_o |=> scrub_valid_i, clk_i, rst_ni)
  `SF_ASSERT(WalkKind, walk_valid_i |-> walk_req_i.kind == MNT_REBUILD, clk_i, rst_ni)
  `SF_ASSERT(ScrubKind, scrub_valid_i |-> scrub_req_i.kind != MNT_REBUILD, clk_i, rst_ni)
  `SF_ASSERT_NEVER(ScrubInQuiesce,
                   mnt_valid_o && mnt_ready_i && quiesce_i && mnt_req_o.kind != MNT_REBUILD, clk_i,
                   rst_ni)
  `SF_COVER(ScrubWaitsForWalk, scrub_valid_i && walk_valid_i && mnt_ready_i, clk_i, rst_ni)
  `SF_COVER(ScrubWaitsForQuiesce, scrub_valid_i && quiesce_i, clk_i, rst_ni)

endmodule
