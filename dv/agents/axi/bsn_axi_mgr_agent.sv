// bsn_axi_mgr_agent: AXI4 manager agent: a driver, a monitor and their timing knobs on one port.
// Function: start() forks the driver and the monitor; sequences hand transactions to send().
class bsn_axi_mgr_agent;
  string             name;
  bsn_axi_timing     tim;
  bsn_axi_mgr_driver drv;
  bsn_axi_mon        mon;

  function new(string name, int unsigned port, int unsigned bus_bytes, bsn_axi_vif_t vif,
               bsn_clk_vif_t cif);
    this.name = name;
    tim       = new();
    drv       = new({name, ".drv"}, vif, cif, tim, bus_bytes);
    mon       = new({name, ".mon"}, port, 1'b0, bus_bytes, vif, cif);
  endfunction

  // The port's AWATOP signal (ports with atomics).
  function void set_atop(bsn_atop_vif_t v);
    drv.atop_vif = v;
    mon.atop_vif = v;
  endfunction

  // The port's AXI5 poison signals.
  function void set_poison(bsn_poison_vif_t v);
    drv.pois_vif = v;
    mon.pois_vif = v;
  endfunction

  function void send(bsn_axi_txn t);
    drv.send(t);
  endfunction

  task start();
    fork
      drv.run();
      mon.run();
    join_none
  endtask
endclass
