// bsn_axi_sub_agent: AXI4 subordinate agent: a memory, a responder, a monitor and their knobs.
// Function: start() forks the responder and the monitor. The memory is the subordinate's whole
// address space; the reference model reads it at the end of a test.
class bsn_axi_sub_agent;
  string             name;
  bsn_axi_sub_knobs  knobs;
  bsn_axi_mem        mem;
  bsn_axi_sub_driver drv;
  bsn_axi_mon        mon;

  function new(string name, int unsigned port, int unsigned bus_bytes, bsn_axi_vif_t vif,
               bsn_clk_vif_t cif);
    this.name = name;
    knobs     = new();
    mem       = new();
    drv       = new({name, ".drv"}, vif, cif, knobs, mem, bus_bytes);
    mon       = new({name, ".mon"}, port, 1'b1, bus_bytes, vif, cif);
  endfunction

  // The port's AWATOP signal (targets that pass atomics to the subordinate).
  function void set_atop(bsn_atop_vif_t v);
    drv.atop_vif = v;
    mon.atop_vif = v;
  endfunction

  // The port's AXI5 poison signals: RPOISON driven from bsn_axi_poison::r_hit.
  function void set_poison(bsn_poison_vif_t v);
    drv.pois_vif = v;
    mon.pois_vif = v;
  endfunction

  task start();
    fork
      drv.run();
      mon.run();
    join_none
  endtask
endclass
