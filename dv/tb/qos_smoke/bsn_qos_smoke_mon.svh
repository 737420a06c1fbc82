// qos_smoke_mon: monitor of both AXI ports of the regulator (agent clock). Tallies, per
// direction, the bytes of the address handshakes on dn, the cycles in which a request on up was
// held by the regulator (AxVALID on up, not on dn), the outstanding transactions (dn address
// handshake to RLAST / B on up) and escalations; checks, when enabled, the specification's
// bandwidth bound (over every interval of T cycles at most depth + rate * T bytes), the
// outstanding limits, and each dn AxQOS against the specification's rule (urgency level after
// urg_bound held cycles, else the override, else the initiator's AxQOS).
class qos_smoke_mon;
  axi_vif_t up;
  axi_vif_t dn;
  clk_vif_t ck;
  qos_cfg_t set;  // the applied set that the checks assume
  bit check_rate = 1'b0;
  bit check_outst = 1'b0;
  bit check_qos = 1'b0;
  longint unsigned cycle = 0;
  // Per direction (0: read, 1: write)
  longint unsigned bytes[2];
  longint unsigned held[2];
  int outst[2];
  int outst_max[2];
  int unsigned req_held[2];
  int unsigned escalated[2];
  int unsigned requests[2];
  int unsigned added[2][$];  // per request: cycles at up before it showed on dn
  // Bandwidth bound: minimum over past cycles t0 of 256 * bytes before t0 - rate * t0
  longint rate_min[2];
  longint unsigned win_start;
  longint unsigned win_bytes[2];
  longint unsigned last_hs[2];  // cycle of the last address handshake in the window

  function new(axi_vif_t up, axi_vif_t dn, clk_vif_t ck);
    this.up = up;
    this.dn = dn;
    this.ck = ck;
    set     = '0;
    reset_tally();
    outst    = '{0, 0};
    req_held = '{0, 0};
  endfunction

  function void reset_tally();
    bytes     = '{0, 0};
    held      = '{0, 0};
    escalated = '{0, 0};
    requests  = '{0, 0};
    added[0].delete();
    added[1].delete();
    outst_max = outst;
  endfunction

  // Starts the bandwidth check and the rate measurement from this cycle.
  function void start_window();
    win_start  = cycle;
    win_bytes  = '{0, 0};
    last_hs    = '{cycle, cycle};
    rate_min   = '{longint'(0), longint'(0)};
    check_rate = 1'b1;
  endfunction

  function qos_dir_cfg_t dir_cfg(int d);
    return (d == 0) ? set.rd : set.wr;
  endfunction

  function void addr_hs(int d, int unsigned len, int unsigned size, int unsigned qos_up,
                        int unsigned qos_dn);
    qos_dir_cfg_t c = dir_cfg(d);
    int unsigned  want;
    bytes[d] += req_bytes(len, size);
    win_bytes[d] += req_bytes(len, size);
    requests[d]++;
    last_hs[d] = cycle;
    outst[d]++;
    if (outst[d] > outst_max[d]) outst_max[d] = outst[d];
    if (check_outst && (c.max_outst != 0) && (outst[d] > int'(c.max_outst))) begin
      fail($sformatf("dir %0d: %0d outstanding above the limit %0d", d, outst[d], c.max_outst));
    end
    want = qos_up;
    if (c.ovr_en) want = c.ovr_qos;
    if ((set.urg_bound != 0) && (req_held[d] >= set.urg_bound)) begin
      want = set.urg_qos;
      escalated[d]++;
    end
    if (check_qos && (qos_dn != want)) begin
      fail($sformatf(
           "dir %0d: AxQOS %0d on dn after %0d held cycles, expected %0d",
           d,
           qos_dn,
           req_held[d],
           want
           ));
    end
    added[d].push_back(req_held[d]);
    req_held[d] = 0;
  endfunction

  // Over [t0, t]: 256 * (bytes after t - bytes before t0) <= 256 * depth + rate * (t - t0 + 1).
  function void rate_step(int d, longint unsigned bytes_prev, longint unsigned bytes_now);
    qos_dir_cfg_t c = dir_cfg(d);
    longint       t = longint'(cycle - win_start);
    longint       s_before = 256 * longint'(bytes_prev) - longint'(c.rate) * t;
    longint       s_after = 256 * longint'(bytes_now) - longint'(c.rate) * (t + 1);
    if (s_before < rate_min[d]) rate_min[d] = s_before;
    if (c.bucket_en && (s_after - rate_min[d] > 256 * longint'(c.depth))) begin
      fail($sformatf(
           "dir %0d: more than depth + rate * T bytes admitted (excess %0d/256)",
           d,
           s_after - rate_min[d] - 256 * longint'(c.depth)
           ));
    end
  endfunction

  // Bytes per cycle admitted from the window start to the last handshake of direction d.
  function real window_rate(int d);
    if (last_hs[d] <= win_start) return 0.0;
    return real'(win_bytes[d]) / real'(last_hs[d] - win_start);
  endfunction

  task automatic run();
    longint unsigned bytes_prev[2];
    forever begin
      @(posedge ck.agent_clk);
      if (ck.agent_rst) continue;
      cycle++;
      bytes_prev = win_bytes;
      if (up.arvalid && !dn.arvalid) begin
        held[0]++;
        req_held[0]++;
      end
      if (up.awvalid && !dn.awvalid) begin
        held[1]++;
        req_held[1]++;
      end
      if (dn.arvalid && dn.arready) begin
        addr_hs(0, dn.arlen, dn.arsize, up.arqos, dn.arqos);
      end
      if (dn.awvalid && dn.awready) begin
        addr_hs(1, dn.awlen, dn.awsize, up.awqos, dn.awqos);
      end
      if (up.rvalid && up.rready && up.rlast) outst[0]--;
      if (up.bvalid && up.bready) outst[1]--;
      if (check_rate) begin
        rate_step(0, bytes_prev[0], win_bytes[0]);
        rate_step(1, bytes_prev[1], win_bytes[1]);
      end
    end
  endtask

endclass
