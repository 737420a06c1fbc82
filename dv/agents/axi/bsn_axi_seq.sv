// bsn_axi_seq: base of the AXI4 manager sequences.
// Function: a sequence runs body() on one manager agent; helpers send one transaction and wait
// for a number of clock cycles of that agent.
virtual class bsn_axi_seq;
  string            name;
  bsn_axi_mgr_agent agent;

  function new(string name, bsn_axi_mgr_agent agent);
    this.name  = name;
    this.agent = agent;
  endfunction

  pure virtual task body();

  task wait_cycles(int unsigned n);
    repeat (n) @(posedge agent.drv.cif.clk);
  endtask
endclass
