// Test latency: zero-load latency of every channel against the specification's table, with
// everything ready: one single-beat full-size write, then one single-beat read. Measured from
// the clock edge that raises VALID on the sending side to the edge that raises VALID on the
// receiving side: AW, W, AR from the agent to the NI; B and R from the NI to the agent. Converter latency
// from the table (agent_clk cycles): upsizer AW/AR 1, W 1, R 2, B 0; downsizer AW/AR 1, W 2,
// R 2, B 2; equal widths 0. A synchronous port must match it exactly. An asynchronous port
// adds its FIFO, up to one write-clock cycle plus four read-clock cycles, as an upper bound.
// Prints MEASURE adapter_lat_<channel>=<x> in cycles of the receiving clock.
class tb_adapter_test_latency extends tb_adapter_test;
  localparam int NumCh = 5;
  string names[NumCh] = '{"aw", "w", "ar", "b", "r"};
  longint unsigned t_send[NumCh];
  longint unsigned t_recv[NumCh];

  function new(tb_adapter_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.all_ready();
    cfg.incr_weight    = 100;
    cfg.wrap_weight    = 0;
    cfg.fixed_weight   = 0;
    cfg.lock_pct       = 0;
    cfg.full_size_only = 1;
    cfg.unaligned_pct  = 0;
    cfg.fixed_len      = 0;
    cfg.n_ids          = 1;
  endfunction

  // Converter latency in agent_clk cycles (specification table).
  function int unsigned conv_lat(int ch);
    if (cfg.agent_bytes == cfg.ni_bytes) return 0;
    if (cfg.agent_bytes < cfg.ni_bytes) begin
      case (ch)
        0, 1, 2: return 1;
        3: return 0;
        default: return 2;
      endcase
    end
    case (ch)
      0, 2: return 1;
      default: return 2;
    endcase
  endfunction

  // Sending side: the handshake edge h (for R the NI beat with RLAST, which completes the one
  // agent beat also on the downsizer, where the agent beat is two NI beats). Receiving side: the first edge at or after h at which
  // VALID is high, r. Latency from the edge that raised the sending VALID (h less one sending
  // cycle, zero load) to the edge that raised the receiving VALID (r less one receiving cycle).
  local task watch(int ch);
    axi_vif_t a;
    axi_vif_t n;
    bit       to_ni;
    bit       seen;
    a     = env.mgr.vif;
    n     = env.sub.vif;
    to_ni = (ch <= 2);
    case (ch)
      0: do @(posedge env.acvif.clk); while (!(a.awvalid === 1'b1 && a.awready === 1'b1));
      1: do @(posedge env.acvif.clk); while (!(a.wvalid === 1'b1 && a.wready === 1'b1));
      2: do @(posedge env.acvif.clk); while (!(a.arvalid === 1'b1 && a.arready === 1'b1));
      3: do @(posedge env.ncvif.clk); while (!(n.bvalid === 1'b1 && n.bready === 1'b1));
      default:
      do
        @(posedge env.ncvif.clk);
      while (!(n.rvalid === 1'b1 && n.rready === 1'b1 && n.rlast === 1'b1));
    endcase
    t_send[ch] = $time;
    // With one clock the receiving side is sampled at the same edge first.
    seen       = cfg.sync && recv_valid(ch, a, n);
    while (!seen) begin
      if (to_ni) @(posedge env.ncvif.clk);
      else @(posedge env.acvif.clk);
      seen = recv_valid(ch, a, n);
    end
    t_recv[ch] = $time;
  endtask

  local function bit recv_valid(int ch, axi_vif_t a, axi_vif_t n);
    case (ch)
      0: return n.awvalid === 1'b1;
      1: return n.wvalid === 1'b1;
      2: return n.arvalid === 1'b1;
      3: return a.bvalid === 1'b1;
      default: return a.rvalid === 1'b1;
    endcase
  endfunction

  virtual task body();
    for (int ch = 0; ch < NumCh; ch++) begin
      t_send[ch] = 0;
      t_recv[ch] = 0;
    end
    fork
      watch(0);
      watch(1);
      watch(3);
    join_none
    cfg.write_pct = 100;
    env.run_traffic(1);
    env.wait_idle();
    fork
      watch(2);
      watch(4);
    join_none
    cfg.write_pct = 0;
    env.run_traffic(1);
    env.wait_idle();
    // The watchers sample the last edges after the checker has seen the response.
    repeat (4) @(posedge env.acvif.clk);
  endtask

  virtual function void check();
    real t_dst;
    real t_src;
    real lat_ps;
    real bound_ps;
    real conv_ps;
    real fifo_ps;
    bit  to_ni;
    for (int ch = 0; ch < NumCh; ch++) begin
      to_ni = (ch <= 2);
      t_dst = to_ni ? real'(cfg.noc_period_ps) : real'(cfg.agent_period_ps);
      t_src = to_ni ? real'(cfg.agent_period_ps) : real'(cfg.noc_period_ps);
      conv_ps = real'(conv_lat(ch) * cfg.agent_period_ps);
      // FIFO: one write-clock cycle plus four read-clock cycles.
      fifo_ps = cfg.sync ? 0.0 : (to_ni ? real'(cfg.agent_period_ps + 4 * cfg.noc_period_ps) :
                                          real'(cfg.noc_period_ps + 4 * cfg.agent_period_ps));
      bound_ps = conv_ps + fifo_ps;
      if (t_send[ch] == 0 || t_recv[ch] == 0) begin
        tb_adapter_log::error("test", {"latency not measured on ", names[ch]});
        continue;
      end
      lat_ps = (real'(t_recv[ch]) - t_dst) - (real'(t_send[ch]) - t_src);
      $display("MEASURE adapter_lat_%s=%0.2f cycles (bound %0.2f)", names[ch], lat_ps / t_dst,
               bound_ps / t_dst);
      if (cfg.sync ? (lat_ps != bound_ps) : (lat_ps > bound_ps))
        tb_adapter_log::error("test", $sformatf(
                              "%s latency %0.0f ps, specified %s %0.0f ps",
                              names[ch],
                              lat_ps,
                              cfg.sync ? "" : "at most",
                              bound_ps
                              ));
    end
  endfunction
endclass
