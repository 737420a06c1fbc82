// bsn_link_env: a set of link agents around a flit-level design (a router or the mesh), ticked
// once per rising clock edge by the bench module (tick()). Injection links carry a driver,
// ejection links a receiver and a monitor; the scoreboard listens to all of them. It owns the
// reset request (rst_req, registered by the bench into rst), the cycle count, the test
// watchdog (max_cycles) and the deadlock watchdog (packets outstanding and no flit delivered for
// deadlock_cycles). Absent links have null agents.
class bsn_link_env;
  int unsigned     n_in;
  int unsigned     n_out;
  int unsigned     vc_depth;
  int unsigned     flit_w;
  bsn_link_drv     drv            [];
  bsn_link_rcv     rcv            [];
  bsn_link_mon     mon            [];
  bsn_link_sb      sb;

  bit              rst_req            = 1'b1;
  longint          cycle              = 0;
  event            cyc_ev;
  longint          max_cycles         = 200000;
  int unsigned     deadlock_cycles    = 4000;
  bit              deadlock_check     = 1'b1;
  longint          last_progress      = 0;
  longint unsigned last_flits         = 0;
  bit              finished           = 1'b0;
  bit              reset_seen         = 1'b0;

  function new(int unsigned n_in, int unsigned n_out, int unsigned vc_depth, int unsigned flit_w);
    this.n_in     = n_in;
    this.n_out    = n_out;
    this.vc_depth = vc_depth;
    this.flit_w   = flit_w;
    drv           = new[n_in];
    rcv           = new[n_out];
    mon           = new[n_out];
    sb            = new();
  endfunction

  function void add_in(int i, string name, bsn_link_port_base port);
    drv[i] = new(name, i, port, vc_depth);
    drv[i].listeners.push_back(sb);
  endfunction

  function void add_out(int i, string name, bsn_link_port_base port);
    rcv[i] = new({name, ".rcv"}, i, port, vc_depth);
    mon[i] = new({name, ".mon"}, i, port);
    mon[i].listeners.push_back(sb);
  endfunction

  // rst is the reset the design sees in the cycle before this edge; until the first reset the
  // design's outputs are not defined, so the agents treat those cycles as reset too.
  function void tick(bit rst_in);
    longint unsigned f;
    bit              rst;
    if (rst_in) reset_seen = 1'b1;
    rst = rst_in || !reset_seen;
    cycle++;
    tb_cycle = cycle;
    f        = 0;
    foreach (mon[i]) begin
      if (mon[i] != null) begin
        mon[i].tick(rst, cycle);
        f += mon[i].flits;
      end
    end
    foreach (rcv[i]) if (rcv[i] != null) rcv[i].tick(rst, cycle);
    foreach (drv[i]) if (drv[i] != null) drv[i].tick(rst, cycle);
    if (rst) sb.flush();
    if (f != last_flits || sb.outstanding() == 0 || rst || !deadlock_check) begin
      last_flits    = f;
      last_progress = cycle;
    end
    if (!finished && cycle - last_progress > longint'(deadlock_cycles)) begin
      tb_error($sformatf(
               {
                 "deadlock watchdog: %0d packets outstanding, ", "no flit delivered for %0d cycles"
               },
               sb.outstanding(),
               deadlock_cycles
               ));
      finish();
    end
    if (!finished && cycle > max_cycles) begin
      tb_error($sformatf("test watchdog: %0d cycles", max_cycles));
      finish();
    end
    ->cyc_ev;
  endfunction

  task wait_cycles(int unsigned n);
    repeat (n) @(cyc_ev);
  endtask

  // Reset for n cycles, then one idle cycle.
  task reset(int unsigned n = 8);
    rst_req = 1'b1;
    wait_cycles(n);
    rst_req = 1'b0;
    wait_cycles(2);
  endtask

  function int unsigned queued();
    int unsigned n;
    n = 0;
    foreach (drv[i]) if (drv[i] != null) n += drv[i].queued();
    return n;
  endfunction

  // Waits until every queued packet has been sent and delivered, at most timeout cycles.
  task drain(int unsigned timeout = 20000);
    longint t0;
    t0 = cycle;
    while ((queued() != 0 || sb.outstanding() != 0) && cycle - t0 < longint'(timeout)) begin
      wait_cycles(1);
    end
    if (queued() != 0 || sb.outstanding() != 0) begin
      tb_error($sformatf(
               "drain: %0d packets queued, %0d outstanding after %0d cycles",
               queued(),
               sb.outstanding(),
               timeout
               ));
    end
  endtask

  function void set_rcv_delay(int unsigned dmin, int unsigned dmax);
    foreach (rcv[i]) if (rcv[i] != null) rcv[i].set_delay(dmin, dmax);
  endfunction

  function void set_rcv_stall(int unsigned pct, int unsigned len_max);
    foreach (rcv[i]) if (rcv[i] != null) rcv[i].set_stall(pct, len_max);
  endfunction

  // Final checks and the one result line.
  function void finish();
    if (finished) return;
    finished = 1'b1;
    sb.final_check();
    bsn_link_hop_chk::get().final_check();
    $display("[cycle %0d] %s", cycle, sb.stats());
    if (tb_errors == 0) $display("TEST PASSED");
    else begin
      $display("%0d errors", tb_errors);
      $display("TEST FAILED");
    end
    $finish;
  endfunction
endclass
