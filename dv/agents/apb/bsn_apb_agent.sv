// bsn_apb_agent: APB4 manager agent: a driver and a monitor on one bsn_apb_if.
// Function: read() and write() run one transfer and return its result; start() forks the
// monitor. Transfers are serialized by a busy flag, so several sequences may share the agent.
class bsn_apb_agent;
  string         name;
  bsn_apb_driver drv;
  bsn_apb_mon    mon;
  protected bit  busy;

  function new(string name, bsn_apb_vif_t vif, bsn_clk_vif_t cif);
    this.name = name;
    drv       = new({name, ".drv"}, vif, cif);
    mon       = new({name, ".mon"}, vif, cif);
  endfunction

  task start();
    drv.idle();
    fork
      mon.run();
    join_none
  endtask

  task xfer(bsn_apb_txn t);
    while (busy) @(posedge drv.cif.clk);
    busy = 1'b1;
    drv.xfer(t);
    busy = 1'b0;
  endtask

  task write(bit [11:0] addr, bit [31:0] data, output bit slverr, input bit [3:0] strb = 4'hf);
    bsn_apb_txn t = new();
    t.write = 1'b1;
    t.addr  = addr;
    t.wdata = data;
    t.strb  = strb;
    t.prot  = 3'b000;
    xfer(t);
    slverr = t.slverr;
  endtask

  task read(bit [11:0] addr, output bit [31:0] data, output bit slverr);
    bsn_apb_txn t = new();
    t.write = 1'b0;
    t.addr  = addr;
    t.wdata = '0;
    t.strb  = 4'h0;
    t.prot  = 3'b000;
    xfer(t);
    data   = t.rdata;
    slverr = t.slverr;
  endtask
endclass
