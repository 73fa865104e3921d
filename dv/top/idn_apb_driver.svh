// idn_apb_driver: APB4 master on the register port (host clock). One transfer at a time:
// setup phase, access phase held until pready; read data and pslverr captured in the
// cycle pready is high. Drives at the falling edge; a busy flag serializes callers (the
// test and check happen without a wait in between, so no other process interleaves).
class idn_apb_driver;
  virtual idn_apb_if vif;
  bit                busy;
  int unsigned       accesses;

  function new(virtual idn_apb_if vif_i);
    vif = vif_i;
  endfunction

  function void idle();
    apb_req_t req;
    req = '0;
    vif.req <= req;
  endfunction

  task transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                output logic [31:0] rdata, output bit slverr);
    apb_req_t req;
    int unsigned waited;
    while (busy) @(negedge vif.clk);
    busy = 1;
    @(negedge vif.clk);
    req = '0;
    req.psel = 1'b1;
    req.paddr = addr;
    req.pwrite = write;
    req.pwdata = write ? wdata : 32'h0;
    req.pstrb = write ? 4'hF : 4'h0;
    vif.req <= req;
    @(negedge vif.clk);
    req.penable = 1'b1;
    vif.req <= req;
    waited = 0;
    forever begin
      #1;
      if (vif.rsp.pready === 1'b1) break;
      @(negedge vif.clk);
      waited++;
      if (waited > 1000) begin
        idn_dv_log::error($sformatf("apb: no pready within 1000 cycles at %h", addr));
        break;
      end
    end
    rdata  = vif.rsp.prdata;
    slverr = vif.rsp.pslverr;
    @(negedge vif.clk);
    req.psel = 1'b0;
    req.penable = 1'b0;
    vif.req <= req;
    accesses++;
    busy = 0;
  endtask

  task write(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    bit err;
    transfer(1'b1, addr, data, unused, err);
    if (err) idn_dv_log::error($sformatf("apb: pslverr on write of %h", addr));
  endtask

  task read(input logic [11:0] addr, output logic [31:0] data);
    bit err;
    transfer(1'b0, addr, 32'h0, data, err);
    if (err) idn_dv_log::error($sformatf("apb: pslverr on read of %h", addr));
  endtask
endclass
