// bsn_top_watchdog: cycle watchdogs of a top-level test.
// Function: counts noc_clk cycles; fails the test when the run exceeds max_cycles, or when
// transactions are outstanding and no AXI handshake has happened anywhere for stall_cycles
// (a hang), printing what is outstanding. It ends the simulation with TEST FAILED itself.
class bsn_top_watchdog;
  string             name         = "watchdog";
  bsn_clk_vif_t      cif;
  bsn_top_scoreboard sb;
  bsn_fabric_model   model;
  longint            max_cycles   = 2000000;
  longint            stall_cycles = 50000;
  longint            cyc;
  protected longint  last_seen;
  protected longint  idle_cyc;

  function new(bsn_clk_vif_t cif, bsn_top_scoreboard sb, bsn_fabric_model model);
    this.cif   = cif;
    this.sb    = sb;
    this.model = model;
  endfunction

  protected function void fail(string msg);
    bsn_tb_log::error(name, msg);
    model.dump_outstanding();
    $display("TEST FAILED");
    $finish;
  endfunction

  task run();
    forever begin
      @(posedge cif.clk);
      cyc++;
      if (cyc > max_cycles) fail($sformatf("test ran past %0d noc_clk cycles", max_cycles));
      if (sb.last_activity != last_seen || model.outstanding() == 0) begin
        last_seen = sb.last_activity;
        idle_cyc  = 0;
      end else if (++idle_cyc > stall_cycles)
        fail($sformatf(
             "%0d transactions outstanding and no handshake for %0d noc_clk cycles",
             model.outstanding(),
             stall_cycles
             ));
    end
  endtask
endclass
