class acb_apb_master;
  virtual acb_die_if vif;
  int socket;
  semaphore busy;
`ifdef ACB_COVERAGE
  acb_coverage cov;
`endif

  function new(virtual acb_die_if vif, int socket);
    this.vif = vif;
    this.socket = socket;
    busy = new(1);
  endfunction

  function void idle();
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite = 1'b0;
    vif.paddr = '0;
    vif.pwdata = '0;
    vif.pstrb = '0;
    vif.pprot = '0;
  endfunction

  task automatic access(bit write, logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] wdata,
                        output logic [APB_DATA_W-1:0] rdata, output bit err);
    busy.get();
    @(negedge vif.clk);
    vif.psel = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite = write;
    vif.paddr = addr;
    vif.pwdata = wdata;
    vif.pstrb = write ? '1 : '0;
    @(negedge vif.clk);
    vif.penable = 1'b1;
    forever begin
      @(posedge vif.clk);
      if (vif.pready === 1'b1) break;
    end
    rdata = vif.prdata;
    err = vif.pslverr;
`ifdef ACB_COVERAGE
    if (cov != null) cov.apb_access(socket, write, addr, wdata, rdata, err);
`endif
    @(negedge vif.clk);
    idle();
    busy.put();
  endtask

  task automatic write(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] data, output bit err);
    logic [APB_DATA_W-1:0] unused;
    access(1, addr, data, unused, err);
  endtask

  task automatic read(logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data, output bit err);
    access(0, addr, '0, data, err);
  endtask
endclass
