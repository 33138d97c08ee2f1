// APB register block.
// An access is captured in its first access cycle, sent to one of three targets
// (core registers, the RAS window over the register sub-bus, or the init-list
// RAM) and answered from registers, so every access that reaches a target has
// three wait states. Partial writes to the RAS window are done as read, merge
// and write.
`include "sf_assert.svh"

module sf_csr
  import sf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB4
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [ApbAddrWidth-1:0] paddr_i,
    input  logic [            31:0] pwdata_i,
    input  logic [             3:0] pstrb_i,
    input  logic [             2:0] pprot_i,
    output logic [            31:0] prdata_o,
    output logic                    pready_o,
    output logic                    pslverr_o,

    // Configuration
    output host_cfg_t    host_cfg_o,
    output pop_cfg_t     pop_cfg_o,
    output map_cfg_t     map_cfg_o,
    output timing_cfg_t  timing_cfg_o,
    output sched_cfg_t   sched_cfg_o,
    output refresh_cfg_t refresh_cfg_o,
    output phy_cfg_t     phy_cfg_o,
    output ras_cfg_t     ras_cfg_o,
    output rebuild_cfg_t rebuild_cfg_o,

    // Init-list RAM read port of the player
    input  logic                      init_rd_en_i,
    input  logic [ InitAddrWidth-1:0] init_rd_addr_i,
    output logic [InitEntryWidth-1:0] init_rd_data_o,

    // Unit-owned register windows and status
    output reg_req_t        ras_reg_req_o,
    input  reg_rsp_t        ras_reg_rsp_i,
    input  rebuild_status_t rebuild_status_i,

    // Quiesce of both groups for a timing commit or a rebuild join
    output logic                 quiesce_req_o,
    input  logic [NumGroups-1:0] quiesce_ack_i,
    input  logic [NumGroups-1:0] group_idle_i,
    input  logic                 join_req_i,
    output logic                 join_ack_o
);

  // Windows by paddr[15:11]
  localparam logic [4:0] WindowCore0 = 5'h00;
  localparam logic [4:0] WindowCore1 = 5'h01;
  localparam logic [4:0] WindowRas0 = 5'h02;
  localparam logic [4:0] WindowRas1 = 5'h03;
  localparam logic [4:0] WindowInit = 5'h04;

  // The one W1C register of the RAS window; a partial write there must not
  // write back the set bits it read.
  localparam logic [RegAddrWidth-1:0] RasIrqStatus = 12'h010;
  localparam logic [RegAddrWidth-1:0] RasChanCmd = 12'h004;

  typedef enum logic [1:0] {
    TargetCore,
    TargetRas,
    TargetInit,
    TargetNone
  } target_e;

  typedef enum logic [2:0] {
    ApbIdle,
    ApbIssue,
    ApbWait,
    ApbMerge,
    ApbDone
  } apb_state_e;

  apb_state_e state_q, state_d;
  target_e target_q, target_d;
  logic write_q, write_d;
  logic [ApbAddrWidth-1:0] addr_q, addr_d;
  logic [31:0] wdata_q, wdata_d;
  logic [3:0] strb_q, strb_d;
  logic merge_q, merge_d;
  logic [31:0] rdata_q, rdata_d;
  logic error_q, error_d;
  logic           ras_sent_q;

  logic           core_req;
  logic    [31:0] core_rdata;
  logic           core_error;
  logic           init_req;
  logic           init_rsp_valid;
  logic    [31:0] init_rdata;
  logic           ras_req;
  logic           ras_write;
  logic    [31:0] byte_mask;
  logic    [31:0] merged;
  target_e        target_in;
  logic           window_busy;
  logic           chan_cmd_blocked;

  assign chan_cmd_blocked = write_q && !merge_q && addr_q[RegAddrWidth-1:0] == RasChanCmd
                         && wdata_q[5:4] == 2'(CH_HEALTHY) && host_cfg_o.enable;
  assign byte_mask = {{8{strb_q[3]}}, {8{strb_q[2]}}, {8{strb_q[1]}}, {8{strb_q[0]}}};
  assign window_busy = rebuild_status_i.init_busy;

  always_comb begin
    case (paddr_i[15:11])
      WindowCore0, WindowCore1: target_in = TargetCore;
      WindowRas0, WindowRas1:   target_in = TargetRas;
      WindowInit:               target_in = TargetInit;
      default:                  target_in = TargetNone;
    endcase
  end

  // Access sequencing
  always_comb begin
    state_d  = state_q;
    target_d = target_q;
    write_d  = write_q;
    addr_d   = addr_q;
    wdata_d  = wdata_q;
    strb_d   = strb_q;
    merge_d  = merge_q;
    rdata_d  = rdata_q;
    error_d  = error_q;
    core_req = 1'b0;
    init_req = 1'b0;
    ras_req  = 1'b0;
    merged   = (rdata_q & ~byte_mask) | (wdata_q & byte_mask);
    if (addr_q[RegAddrWidth-1:0] == RasIrqStatus) begin
      merged = wdata_q & byte_mask;
    end

    case (state_q)
      ApbIdle: begin
        if (psel_i && penable_i) begin
          state_d  = ApbIssue;
          target_d = target_in;
          write_d  = pwrite_i;
          addr_d   = {paddr_i[ApbAddrWidth-1:2], 2'b00};
          wdata_d  = pwdata_i;
          strb_d   = pwrite_i ? pstrb_i : 4'h0;
          merge_d  = pwrite_i && pstrb_i != 4'hf && target_in == TargetRas;
          rdata_d  = '0;
          error_d  = 1'b0;
        end
      end
      ApbIssue: begin
        case (target_q)
          TargetCore: begin
            core_req = 1'b1;
            state_d  = ApbWait;
          end
          TargetRas: begin
            // A channel returns to HEALTHY by firmware only while the block is
            // disabled; such a write completes without reaching the RAS unit.
            if (chan_cmd_blocked) begin
              state_d = ApbDone;
            end else begin
              ras_req = 1'b1;
              state_d = ApbWait;
            end
          end
          TargetInit: begin
            if (window_busy) begin
              error_d = 1'b1;
              state_d = ApbDone;
            end else begin
              init_req = 1'b1;
              state_d  = ApbWait;
            end
          end
          TargetNone: begin
            error_d = 1'b1;
            state_d = ApbDone;
          end
          default: state_d = ApbIdle;
        endcase
      end
      ApbWait: begin
        case (target_q)
          TargetCore: begin
            rdata_d = core_rdata;
            error_d = core_error;
            state_d = ApbDone;
          end
          TargetRas: begin
            rdata_d = ras_reg_rsp_i.rdata;
            error_d = ras_reg_rsp_i.error;
            state_d = (merge_q && !ras_reg_rsp_i.error) ? ApbMerge : ApbDone;
          end
          TargetInit, TargetNone: begin
            if (init_rsp_valid) begin
              rdata_d = init_rdata;
              state_d = ApbDone;
            end
          end
          default: state_d = ApbIdle;
        endcase
      end
      ApbMerge: begin
        wdata_d = merged;
        merge_d = 1'b0;
        state_d = ApbIssue;
      end
      ApbDone: begin
        state_d = ApbIdle;
        if (write_q) begin
          rdata_d = '0;
        end
      end
      default: state_d = ApbIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= ApbIdle;
      target_q   <= TargetNone;
      write_q    <= 1'b0;
      addr_q     <= '0;
      wdata_q    <= '0;
      strb_q     <= '0;
      merge_q    <= 1'b0;
      rdata_q    <= '0;
      error_q    <= 1'b0;
      ras_sent_q <= 1'b0;
    end else begin
      state_q    <= state_d;
      target_q   <= target_d;
      write_q    <= write_d;
      addr_q     <= addr_d;
      wdata_q    <= wdata_d;
      strb_q     <= strb_d;
      merge_q    <= merge_d;
      rdata_q    <= rdata_d;
      error_q    <= error_d;
      ras_sent_q <= ras_req;
    end
  end

  assign pready_o            = state_q == ApbDone;
  assign prdata_o            = (state_q == ApbDone && !write_q) ? rdata_q : '0;
  assign pslverr_o           = state_q == ApbDone && error_q;

  // RAS window; the read phase of a merge is a plain read
  assign ras_write           = write_q && !merge_q;
  assign ras_reg_req_o.valid = ras_req;
  assign ras_reg_req_o.write = ras_write;
  assign ras_reg_req_o.addr  = addr_q[RegAddrWidth-1:0];
  assign ras_reg_req_o.wdata = ras_write ? wdata_q : '0;

  // Core registers
  sf_csr_regs u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .req_valid_i     (core_req),
      .req_write_i     (write_q),
      .req_word_i      (addr_q[11:2]),
      .req_wdata_i     (wdata_q),
      .req_strb_i      (strb_q),
      .rsp_rdata_o     (core_rdata),
      .rsp_error_o     (core_error),
      .host_cfg_o      (host_cfg_o),
      .pop_cfg_o       (pop_cfg_o),
      .map_cfg_o       (map_cfg_o),
      .timing_cfg_o    (timing_cfg_o),
      .sched_cfg_o     (sched_cfg_o),
      .refresh_cfg_o   (refresh_cfg_o),
      .phy_cfg_o       (phy_cfg_o),
      .ras_cfg_o       (ras_cfg_o),
      .rebuild_cfg_o   (rebuild_cfg_o),
      .rebuild_status_i(rebuild_status_i),
      .group_idle_i    (group_idle_i),
      .quiesce_req_o   (quiesce_req_o),
      .quiesce_ack_i   (quiesce_ack_i),
      .join_req_i      (join_req_i),
      .join_ack_o      (join_ack_o)
  );

  // Init-list RAM
  sf_csr_init u_init (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .req_valid_i   (init_req),
      .req_write_i   (write_q),
      .req_entry_i   (addr_q[10:3]),
      .req_high_i    (addr_q[2]),
      .req_wdata_i   (wdata_q),
      .req_strb_i    (strb_q),
      .rsp_valid_o   (init_rsp_valid),
      .rsp_rdata_o   (init_rdata),
      .init_rd_en_i  (init_rd_en_i),
      .init_rd_addr_i(init_rd_addr_i),
      .init_rd_data_o(init_rd_data_o)
  );

  // pprot and the byte offset carry nothing we act on
  logic unused_apb;
  assign unused_apb = ^{pprot_i, paddr_i[1:0]};

  // Assertions
  `SF_ASSERT_KNOWN(ReadyKnown, pready_o, clk_i, rst_ni)
  `SF_ASSERT(RasRequestOneCycle, ras_sent_q |-> !ras_req, clk_i, rst_ni)
  `SF_ASSERT(ReadyOnlyInAccess, pready_o |-> psel_i && penable_i, clk_i, rst_ni)
  `SF_ASSERT_NEVER(ErrorWithoutReady, pslverr_o && !pready_o, clk_i, rst_ni)
  `SF_COVER(InitWindowBusy, state_q == ApbIssue && target_q == TargetInit && window_busy, clk_i,
            rst_ni)
  `SF_COVER(RasMerge, state_q == ApbMerge, clk_i, rst_ni)

endmodule
