// Agent-side checker (agent_clk, passive). For every agent burst handed to the driver it holds
// the expectation of the conversion model and checks the responses at the agent:
// - R: each beat belongs to the oldest outstanding read of its ID (per-ID order); RRESP equals
//   the merge of the predicted NI beats' responses; RLAST exactly on beat len; with an OKAY or
//   EXOKAY beat, every addressed byte equals the reference memory (byte-exact end to end);
// - B: one per write, to the oldest outstanding write of its ID, BRESP the merge over its parts,
//   and only after the last agent W beat of that burst was accepted in an earlier cycle;
// - no R or B of an ID without an outstanding burst, and none left at the end.
// A completed write updates the reference memory (or marks its bytes unknown on an error).
// It also counts W and R beats and cycles for the throughput measurement.
class tb_adapter_agent_chk;
  axi_vif_t vif;
  clk_vif_t cvif;
  tb_adapter_cfg cfg;
  tb_adapter_mem ref_mem;
  tb_adapter_burst rd_out[NUM_IDS][$];
  tb_adapter_burst wr_out[NUM_IDS][$];
  tb_adapter_burst w_order[$];
  tb_adapter_burst completed[$];  // for the environment's outstanding list
  bit measuring;
  longint unsigned m_cycles;
  longint unsigned m_w;
  longint unsigned m_r;
  int unsigned n_rd_done;
  int unsigned n_wr_done;
  int unsigned n_r_beats;
  int unsigned n_err_resp;
  int unsigned n_bytes_checked;
  bit ignore;  // reset in progress: unmatched responses allowed

  function new(axi_vif_t vif, clk_vif_t cvif, tb_adapter_cfg cfg, tb_adapter_mem ref_mem);
    this.vif        = vif;
    this.cvif       = cvif;
    this.cfg        = cfg;
    this.ref_mem    = ref_mem;
    measuring       = 1'b0;
    n_rd_done       = 0;
    n_wr_done       = 0;
    n_r_beats       = 0;
    n_err_resp      = 0;
    n_bytes_checked = 0;
    ignore          = 1'b0;
  endfunction

  function void expect_burst(tb_adapter_burst b);
    if (b.write) begin
      wr_out[b.req.id].push_back(b);
      w_order.push_back(b);
    end else rd_out[b.req.id].push_back(b);
  endfunction

  // Reset: bursts in flight are dropped; their write bytes become unknown.
  function void flush();
    for (int i = 0; i < NUM_IDS; i++) begin
      foreach (wr_out[i][k]) unknown_bytes(wr_out[i][k]);
      wr_out[i].delete();
      rd_out[i].delete();
    end
    w_order.delete();
  endfunction

  function int unsigned outstanding();
    int unsigned n;
    n = 0;
    for (int i = 0; i < NUM_IDS; i++) n += rd_out[i].size() + wr_out[i].size();
    return n;
  endfunction

  local function void unknown_bytes(tb_adapter_burst b);
    for (longint unsigned y = b.lo; y <= b.hi; y++) ref_mem.mark_unknown(y);
  endfunction

  task run();
    fork
      monitor();
    join_none
  endtask

  local task monitor();
    forever begin
      @(posedge cvif.clk);
      if (cvif.rst !== 1'b0) continue;
      if (measuring) begin
        m_cycles++;
        if (vif.wvalid && vif.wready) m_w++;
        if (vif.rvalid && vif.rready) m_r++;
      end
      if (vif.wvalid && vif.wready) on_w();
      if (vif.rvalid && vif.rready) on_r();
      if (vif.bvalid && vif.bready) on_b();
    end
  endtask

  local function void on_w();
    tb_adapter_burst b;
    if (w_order.size() == 0) begin
      if (!ignore) tb_adapter_log::error("agent", "W beat accepted with no write outstanding");
      return;
    end
    b = w_order[0];
    b.w_beats++;
    if (vif.wlast !== (b.w_beats == b.req.len + 1))
      tb_adapter_log::error("agent", $sformatf(
                            "driver WLAST wrong on beat %0d of %s", b.w_beats - 1, b.str()));
    if (b.w_beats == b.req.len + 1) begin
      b.w_done      = 1'b1;
      b.w_done_time = $time;
      void'(w_order.pop_front());
    end
  endfunction

  local function void on_r();
    tb_adapter_burst b;
    int unsigned     i;
    addr_t           a;
    longint unsigned nb;
    byte unsigned    got;
    int unsigned     id;
    id = vif.rid;
    if (rd_out[id].size() == 0) begin
      if (!ignore)
        tb_adapter_log::error("agent", $sformatf("R beat of ID %0d with no read outstanding", id));
      return;
    end
    b = rd_out[id][0];
    i = b.r_beats;
    n_r_beats++;
    if (vif.rresp !== b.exp_rresp[i])
      tb_adapter_log::error(
          "agent", $sformatf(
          "RRESP %0d on beat %0d, expected %0d: %s", vif.rresp, i, b.exp_rresp[i], b.str()));
    if (vif.rlast !== (i == b.req.len))
      tb_adapter_log::error("agent", $sformatf("RLAST=%b on beat %0d: %s", vif.rlast, i, b.str()));
    if (!tb_adapter_axi::resp_ok(b.exp_rresp[i])) n_err_resp++;
    if (tb_adapter_axi::resp_ok(b.exp_rresp[i]) && tb_adapter_axi::resp_ok(vif.rresp)) begin
      a  = b.beat_addr(i);
      nb = 1 << b.req.size;
      for (longint unsigned y = a; y < tb_adapter_axi::align(a, nb) + nb; y++) begin
        if (ref_mem.is_unknown(y)) continue;
        got = vif.rdata[(y%cfg.agent_bytes)*8+:8];
        n_bytes_checked++;
        if (got !== ref_mem.read(y)) begin
          tb_adapter_log::error("agent", $sformatf(
                                "read data byte %h = %h, expected %h (beat %0d of %s)",
                                y,
                                got,
                                ref_mem.read(
                                    y
                                ),
                                i,
                                b.str()
                                ));
          break;
        end
      end
    end
    b.r_beats++;
    if (b.r_beats == b.req.len + 1) begin
      void'(rd_out[id].pop_front());
      completed.push_back(b);
      n_rd_done++;
    end
  endfunction

  local function void on_b();
    tb_adapter_burst b;
    int unsigned     id;
    id = vif.bid;
    if (wr_out[id].size() == 0) begin
      if (!ignore)
        tb_adapter_log::error("agent", $sformatf("B of ID %0d with no write outstanding", id));
      return;
    end
    b = wr_out[id][0];
    void'(wr_out[id].pop_front());
    if (vif.bresp !== b.exp_bresp)
      tb_adapter_log::error("agent", $sformatf(
                            "BRESP %0d, expected %0d: %s", vif.bresp, b.exp_bresp, b.str()));
    if (!b.w_done || b.w_done_time >= $time)
      tb_adapter_log::error("agent", $sformatf("B before the last W beat was accepted: %s", b.str()
                            ));
    if (!tb_adapter_axi::resp_ok(b.exp_bresp)) n_err_resp++;
    // Reference memory: the write's bytes, or unknown if any part failed.
    if (tb_adapter_axi::resp_ok(b.exp_bresp) && tb_adapter_axi::resp_ok(vif.bresp)) begin
      for (int unsigned i = 0; i <= b.req.len; i++) apply_beat(b, i);
    end else unknown_bytes(b);
    completed.push_back(b);
    n_wr_done++;
  endfunction

  local function void apply_beat(tb_adapter_burst b, int unsigned i);
    addr_t           a;
    longint unsigned nb;
    a  = b.beat_addr(i);
    nb = 1 << b.req.size;
    for (longint unsigned y = a; y < tb_adapter_axi::align(a, nb) + nb; y++) begin
      if (b.wstrb[i][y%cfg.agent_bytes]) ref_mem.write(y, b.wdata[i][(y%cfg.agent_bytes)*8+:8]);
    end
  endfunction
endclass
