// Host-side interfaces of the top-level testbench

interface sf_sys_if (
  input logic clk
);
  logic   rst_n;
  logic   irq;
  longint cycle;
endinterface

interface sf_apb_if (
  input logic clk
);
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [3:0]  pstrb;
  logic [2:0]  pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
endinterface

interface sf_axi_if (
  input logic clk
);
  logic          awvalid;
  logic          awready;
  logic [7:0]    awid;
  logic [47:0]   awaddr;
  logic [7:0]    awlen;
  logic [2:0]    awsize;
  logic [1:0]    awburst;
  logic          awlock;
  logic [3:0]    awcache;
  logic [2:0]    awprot;
  logic [3:0]    awqos;

  logic          wvalid;
  logic          wready;
  logic [1023:0] wdata;
  logic [127:0]  wstrb;
  logic          wlast;

  logic          bvalid;
  logic          bready;
  logic [7:0]    bid;
  logic [1:0]    bresp;

  logic          arvalid;
  logic          arready;
  logic [7:0]    arid;
  logic [47:0]   araddr;
  logic [7:0]    arlen;
  logic [2:0]    arsize;
  logic [1:0]    arburst;
  logic          arlock;
  logic [3:0]    arcache;
  logic [2:0]    arprot;
  logic [3:0]    arqos;

  logic          rvalid;
  logic          rready;
  logic [7:0]    rid;
  logic [1023:0] rdata;
  logic [1:0]    rresp;
  logic          rlast;
endinterface

// Observation points of the read path inside the block, per group (and per port for the tables)
interface sf_obs_if (
  input logic clk
);
  int rd_pending[2];
  int rd_row_ready[2];
  int rd_col_ready[2];
  bit act_sent[2];
  bit act_row_other[2];
  bit act_no_request[2];
  bit act_faw[2];
  bit act_ready[2];
  bit act_rrd[2];
  bit act_bank[2];
  bit act_refresh[2];
  bit act_mixed[2];
  int slots_free[2];
  bit enq_sent[2];
  bit enq_stall[2];
  bit enq_no_slot[2];
  bit enq_quota[2];
  bit enq_no_offer[2];
  int slot_wait[4][2];
  int id_wait[4][2];
  int r_wait[4][2];
endinterface
