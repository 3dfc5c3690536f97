class cfi_das_tb_apb;

  virtual cfi_das_apb_if vif;
  std::semaphore lock;
  int wait_limit;
  int last_waits;

  function new(virtual cfi_das_apb_if vif);
    this.vif = vif;
    lock = new(1);
    wait_limit = 16;
  endfunction

  function void idle();
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite <= 1'b0;
    vif.paddr <= '0;
    vif.pwdata <= '0;
    vif.pstrb <= '0;
    vif.pprot <= '0;
  endfunction

  // one transfer, started right after a clock edge, with its setup phase in the cycle that follows
  task access(bit write, int addr, logic [31:0] data, logic [3:0] strb, output logic [31:0] rdata,
              output bit slverr);
    int waited;
    lock.get();
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= write;
    vif.paddr <= 16'(addr);
    vif.pwdata <= write ? data : 32'($urandom);
    vif.pstrb <= write ? strb : 4'b0000;
    vif.pprot <= 3'($urandom_range(0, 7));
    @(posedge vif.clk);
    vif.penable <= 1'b1;
    waited = 0;
    forever begin
      @(posedge vif.clk);
      if (vif.pready === 1'b1) break;
      waited++;
      if (waited == wait_limit) begin
        cfi_das_tb_report::error($sformatf("apb: PREADY low for %0d cycles at %04h", waited, addr));
        break;
      end
    end
    rdata = vif.prdata;
    slverr = vif.pslverr;
    last_waits = waited;
    idle();
    lock.put();
  endtask

endclass
