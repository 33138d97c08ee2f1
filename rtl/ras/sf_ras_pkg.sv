// Types private to the RAS unit
package sf_ras_pkg;

  import sf_pkg::*;

  localparam int unsigned NumLogSources = 9;
  localparam int unsigned EventWidth = 4;
  localparam int unsigned LogIdxWidth = $clog2(ErrorLogDepth);
  localparam int unsigned LogCountWidth = LogIdxWidth + 1;
  localparam int unsigned CountWidth = 32;
  localparam int unsigned DevCountWidth = 16;
  localparam int unsigned DevsPerGroup = MaxRanks * NumChannels * NumDevices;
  localparam int unsigned BucketsPerChan = MaxRanks * NumDevices;
  localparam int unsigned BucketIdxWidth = $clog2(BucketsPerChan);
  localparam int unsigned ChanIncWidth = 3;
  localparam int unsigned NumMarkSets = NumGroups * MaxRanks * NumChannels;
  localparam int unsigned MarkIdxWidth = $clog2(NumMarkSets);

  // Demand scrub: recent lines remembered and queue entries per group
  localparam int unsigned FilterDepth = 16;
  localparam int unsigned DemandDepth = 4;

  typedef struct packed {
    dram_addr_t addr;
    logic       group;
    logic [2:0] chan;
    logic [3:0] dev;
    err_type_e  kind;
    read_src_e  source;
  } log_entry_t;

  // Interrupt causes, in IRQ_STATUS bit order
  typedef struct packed {
    logic rebuild;
    logic second_chan;
    logic mark;
    logic orphan;
    logic alert;
    logic log_overflow;
    logic chan_kill;
    logic unblamed;
    logic ce;
    logic ue;
  } irq_causes_t;

  localparam int unsigned NumIrqCauses = $bits(irq_causes_t);

endpackage
