// bsn_qch_agent: one Q-Channel: the controller driver and the monitor on one bsn_qch_if.
// Function: start() sets QREQn high and starts the driver's synchronizer and the monitor; the
// test calls drv.request() / drv.exit() and reads the monitor's records and counts.
// Latency and handshakes: those of bsn_qch_driver and bsn_qch_mon.
class bsn_qch_agent;
  string         name;
  bsn_qch_driver drv;
  bsn_qch_mon    mon;
  protected bit  started;

  function new(string name, bsn_qch_vif_t vif);
    this.name = name;
    drv       = new({name, ".drv"}, vif);
    mon       = new({name, ".mon"}, vif);
  endfunction

  task start();
    if (started) return;
    started = 1'b1;
    drv.start();
    fork
      mon.run();
    join_none
  endtask
endclass
