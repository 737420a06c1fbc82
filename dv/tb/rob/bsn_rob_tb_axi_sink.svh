// bsn_rob_tb_axi_sink: the AXI manager side of the R and B channels. It drives rready and
// bready at random (rready_pct, bready_pct) with long stalls (a stall of up to stall_max cycles
// starts with probability stall_pct per cycle, on each channel separately) and checks the
// handshake rules: once valid, valid and payload hold until the handshake.
class bsn_rob_tb_axi_sink;
  bsn_rob_tb_cfg       cfg;
  bsn_rob_tb_port_base port;
  int unsigned         r_stall        = 0;
  int unsigned         b_stall        = 0;
  int unsigned         ready_mode     = 0;  // 0: random, 1: always high, 2: always low
  rob_smp_t            prev;
  bit                  prev_ok        = 1'b0;
  longint              stall_cycles_r = 0;

  function new(bsn_rob_tb_cfg cfg, bsn_rob_tb_port_base port);
    this.cfg  = cfg;
    this.port = port;
  endfunction

  function void flush();
    prev_ok = 1'b0;
    r_stall = 0;
    b_stall = 0;
  endfunction

  function void observe(const ref rob_smp_t s, input longint c);
    if (s.rst) begin
      prev_ok = 1'b0;
      return;
    end
    if (prev_ok && prev.rvalid && !prev.rready) begin
      if (!s.rvalid) tb_error("rvalid dropped before its handshake", "r_hold");
      else if (s.rid != prev.rid || s.rdata != prev.rdata || s.rresp != prev.rresp ||
               s.rlast != prev.rlast) begin
        tb_error("R payload changed while rvalid and not rready", "r_stable");
      end
    end
    if (prev_ok && prev.bvalid && !prev.bready) begin
      if (!s.bvalid) tb_error("bvalid dropped before its handshake", "b_hold");
      else if (s.bid != prev.bid || s.bresp != prev.bresp) begin
        tb_error("B payload changed while bvalid and not bready", "b_stable");
      end
    end
    prev    = s;
    prev_ok = 1'b1;
  endfunction

  function bit pick(ref int unsigned stall, input int unsigned pct);
    if (stall > 0) begin
      stall--;
      return 1'b0;
    end
    if (cfg.stall_max > 0 && chance(cfg.stall_pct)) begin
      stall = $urandom_range(cfg.stall_max, 1);
      return 1'b0;
    end
    return chance(pct);
  endfunction

  function void drive(longint c);
    bit r;
    bit b;
    if (ready_mode != 0) begin
      r = (ready_mode == 1);
      b = (ready_mode == 1);
    end else begin
      r = pick(r_stall, cfg.rready_pct);
      b = pick(b_stall, cfg.bready_pct);
    end
    if (!r) stall_cycles_r++;
    port.put_ready(r, b);
  endfunction
endclass
