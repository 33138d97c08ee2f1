// APB4 master

class sf_apb_driver;
  virtual sf_apb_if vif;
  int               wait_limit = 2000;

  // Background pollers and the test body share the bus one access at a time
  semaphore         busy = new(1);

  function new(virtual sf_apb_if vif);
    this.vif = vif;
  endfunction

  function void idle();
    vif.psel    = 0;
    vif.penable = 0;
    vif.pwrite  = 0;
    vif.paddr   = 0;
    vif.pwdata  = 0;
    vif.pstrb   = 0;
    vif.pprot   = 0;
  endfunction

  // Setup phase at the next falling edge, access phase until pready
  task access(bit write, bit [15:0] addr, bit [31:0] wdata, output bit [31:0] rdata, output bit slverr,
              input bit [3:0] strb = 4'hf);
    int waited;
    busy.get(1);
    @(negedge vif.clk);
    vif.psel    = 1;
    vif.penable = 0;
    vif.pwrite  = write;
    vif.paddr   = addr;
    vif.pwdata  = write ? wdata : 32'h0;
    vif.pstrb   = write ? strb : 4'h0;
    vif.pprot   = 0;
    @(negedge vif.clk);
    vif.penable = 1;
    waited = 0;
    forever begin
      @(posedge vif.clk);
      if (vif.pready) break;
      if (++waited > wait_limit) sf_tb_report::fail($sformatf("APB access to %04h never completed", addr));
    end
    rdata  = vif.prdata;
    slverr = vif.pslverr;
    @(negedge vif.clk);
    vif.psel    = 0;
    vif.penable = 0;
    busy.put(1);
  endtask
endclass
