// APB4 driver with one-wait-state check

class sgi_apb_driver;
  string             name                = "apb";
  virtual sgi_apb_if vif;
  semaphore          lock;
  // First cycle out of reset; transfers set up before it may be held
  longint            out_of_reset_cycle;
  int                transfers;
  int                timing_checked;

  function new(virtual sgi_apb_if vif);
    this.vif = vif;
    lock = new(1);
    vif.psel = 0;
    vif.penable = 0;
    vif.pwrite = 0;
    vif.paddr = 0;
    vif.pwdata = 0;
    vif.pstrb = 0;
    vif.pprot = 0;
  endfunction

  // One transfer; returns the cycle of the second access-phase cycle
  task automatic transfer(input bit write, input bit [12:0] addr, input bit [31:0] data,
                          input bit [3:0] strb, output bit [31:0] rdata, output bit err,
                          output longint last_cycle);
    longint setup_cycle;
    int     access_cycles = 0;
    lock.get();
    @(posedge vif.clk);
    setup_cycle = now_cycle();
    vif.psel <= 1;
    vif.penable <= 0;
    vif.pwrite <= write;
    vif.paddr <= addr;
    vif.pwdata <= write ? data : $urandom();
    vif.pstrb <= write ? strb : 4'h0;
    vif.pprot <= 3'(urand(0, 7));
    @(posedge vif.clk);
    vif.penable <= 1;
    forever begin
      @(posedge vif.clk);
      access_cycles++;
      if (vif.pready === 1'b1) break;
      if (access_cycles > 100000) begin
        sgi_report::fail(name, $sformatf("no PREADY for %0d cycles at %h", access_cycles, addr));
        break;
      end
    end
    last_cycle = now_cycle() - 1;
    rdata = vif.prdata;
    err = vif.pslverr === 1'b1;
    if ($isunknown(vif.prdata) || $isunknown(vif.pslverr)) begin
      sgi_report::fail(name, $sformatf("PRDATA or PSLVERR unknown at %h", addr));
    end
    vif.psel <= 0;
    vif.penable <= 0;
    vif.pwrite <= 0;
    transfers++;
    if (setup_cycle >= out_of_reset_cycle + 1) begin
      timing_checked++;
      sgi_report::check(
          access_cycles == 2, name, $sformatf(
          "%s %h took %0d access cycles, expected 2", write ? "write" : "read", addr, access_cycles
          ));
    end
    if (write || err) begin
      sgi_report::check(
          rdata == 0, name, $sformatf(
          "PRDATA %h not zero for a %s at %h", rdata, write ? "write" : "refused read", addr));
    end
    lock.put();
  endtask
endclass
