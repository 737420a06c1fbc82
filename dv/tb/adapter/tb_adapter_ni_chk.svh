// NI-side checker (noc_clk, passive). Compares what the adapter issues to the NI with the
// conversion model, in order: every AW and AR (all fields: ID, address, length, size, burst,
// lock, cache, prot, QoS) and every W beat (strobes exactly, data on strobed lanes, WLAST).
// Independently of the model it checks AXI4 legality of the NI side: size within the NI width,
// length at most 256, no INCR across 4 KB, WRAP and FIXED rules, strobes only on the lanes each
// beat addresses, WLAST exactly on the last beat of each NI burst.
class tb_adapter_ni_chk;
  typedef struct {
    req_t        req;
    int unsigned beat;
  } wtrack_t;

  axi_vif_t      vif;
  clk_vif_t      cvif;
  tb_adapter_cfg cfg;
  req_t          exp_aw                                                          [$];
  req_t          exp_ar                                                          [$];
  w_beat_t       exp_w                                                           [$];
  wtrack_t       wtrack                                                          [$];
  bit            ignore;  // reset in progress: items without expectation allowed
  int unsigned   n_aw;
  int unsigned   n_ar;
  int unsigned   n_w;
  int unsigned   n_split;  // agent bursts issued as more than one NI burst

  function new(axi_vif_t vif, clk_vif_t cvif, tb_adapter_cfg cfg);
    this.vif  = vif;
    this.cvif = cvif;
    this.cfg  = cfg;
    ignore    = 1'b0;
    n_aw      = 0;
    n_ar      = 0;
    n_w       = 0;
    n_split   = 0;
  endfunction

  function void expect_burst(tb_adapter_burst b);
    if (b.parts.size() > 1) n_split++;
    foreach (b.parts[j]) begin
      if (b.write) exp_aw.push_back(b.parts[j]);
      else exp_ar.push_back(b.parts[j]);
    end
    if (b.write) foreach (b.ni_w[k]) exp_w.push_back(b.ni_w[k]);
  endfunction

  function void flush();
    exp_aw.delete();
    exp_ar.delete();
    exp_w.delete();
    wtrack.delete();
  endfunction

  function bit idle();
    return exp_aw.size() == 0 && exp_ar.size() == 0 && exp_w.size() == 0;
  endfunction

  task run();
    fork
      monitor();
    join_none
  endtask

  local function req_t aw_req();
    req_t r;
    r.id    = vif.awid;
    r.addr  = vif.awaddr;
    r.len   = vif.awlen;
    r.size  = vif.awsize;
    r.burst = vif.awburst;
    r.lock  = vif.awlock;
    r.cache = vif.awcache;
    r.prot  = vif.awprot;
    r.qos   = vif.awqos;
    return r;
  endfunction

  local function req_t ar_req();
    req_t r;
    r.id    = vif.arid;
    r.addr  = vif.araddr;
    r.len   = vif.arlen;
    r.size  = vif.arsize;
    r.burst = vif.arburst;
    r.lock  = vif.arlock;
    r.cache = vif.arcache;
    r.prot  = vif.arprot;
    r.qos   = vif.arqos;
    return r;
  endfunction

  local function bit same_req(req_t a, req_t b);
    return a.id == b.id && a.addr == b.addr && a.len == b.len && a.size == b.size &&
        a.burst == b.burst && a.lock == b.lock && a.cache == b.cache && a.prot == b.prot &&
        a.qos == b.qos;
  endfunction

  local task monitor();
    forever begin
      @(posedge cvif.clk);
      if (cvif.rst !== 1'b0) continue;
      if (vif.awvalid && vif.awready) on_aw();
      if (vif.wvalid && vif.wready) on_w();
      if (vif.arvalid && vif.arready) on_ar();
    end
  endtask

  local function void check_legal(string ch, req_t r);
    string why;
    why = tb_adapter_axi::illegal(r, cfg.ni_bytes);
    if (why != "")
      tb_adapter_log::error("ni", $sformatf(
                            "illegal %s (%s): %s", ch, why, tb_adapter_axi::req_str(r)));
  endfunction

  local function void on_aw();
    req_t r;
    r = aw_req();
    n_aw++;
    check_legal("AW", r);
    wtrack.push_back('{req: r, beat: 0});
    if (exp_aw.size() == 0) begin
      if (!ignore) tb_adapter_log::error("ni", {"unexpected AW: ", tb_adapter_axi::req_str(r)});
      return;
    end
    if (!same_req(r, exp_aw[0]))
      tb_adapter_log::error(
          "ni", {
          "AW ", tb_adapter_axi::req_str(r), ", expected ", tb_adapter_axi::req_str(exp_aw[0])});
    void'(exp_aw.pop_front());
  endfunction

  local function void on_ar();
    req_t r;
    r = ar_req();
    n_ar++;
    check_legal("AR", r);
    if (exp_ar.size() == 0) begin
      if (!ignore) tb_adapter_log::error("ni", {"unexpected AR: ", tb_adapter_axi::req_str(r)});
      return;
    end
    if (!same_req(r, exp_ar[0]))
      tb_adapter_log::error(
          "ni", {
          "AR ", tb_adapter_axi::req_str(r), ", expected ", tb_adapter_axi::req_str(exp_ar[0])});
    void'(exp_ar.pop_front());
  endfunction

  local function void on_w();
    addr_t   a;
    strb_t   m;
    strb_t   strb;
    w_beat_t e;
    bit      last_exp;
    n_w++;
    strb = vif.wstrb & strb_t'((1 << cfg.ni_bytes) - 1);
    // Legality against the NI AW this beat belongs to.
    if (wtrack.size() == 0) begin
      tb_adapter_log::error("ni", "W beat accepted before its AW");
    end else begin
      a = tb_adapter_axi::beat_addr(
          wtrack[0].req.addr,
          wtrack[0].req.len,
          wtrack[0].req.size,
          wtrack[0].req.burst,
          wtrack[0].beat
      );
      m = tb_adapter_axi::lane_mask(a, wtrack[0].req.size, cfg.ni_bytes);
      if ((strb & ~m) != 0)
        tb_adapter_log::error("ni", $sformatf("WSTRB %h outside the addressed lanes %h", strb, m));
      last_exp = (wtrack[0].beat == wtrack[0].req.len);
      if (vif.wlast !== last_exp)
        tb_adapter_log::error("ni", $sformatf(
                              "WLAST=%b on beat %0d of NI burst %s",
                              vif.wlast,
                              wtrack[0].beat,
                              tb_adapter_axi::req_str(
                                  wtrack[0].req
                              )
                              ));
      wtrack[0].beat++;
      if (wtrack[0].beat == wtrack[0].req.len + 1) void'(wtrack.pop_front());
    end
    // Against the model.
    if (exp_w.size() == 0) begin
      if (!ignore) tb_adapter_log::error("ni", "unexpected W beat");
      return;
    end
    e = exp_w.pop_front();
    if (strb !== e.strb)
      tb_adapter_log::error("ni", $sformatf("WSTRB %h, expected %h", strb, e.strb));
    for (int unsigned l = 0; l < cfg.ni_bytes; l++) begin
      if (e.strb[l] && vif.wdata[l*8+:8] !== e.data[l*8+:8]) begin
        tb_adapter_log::error(
            "ni", $sformatf("WDATA lane %0d = %h, expected %h", l, vif.wdata[l*8+:8], e.data[l*8+:8]
            ));
        break;
      end
    end
    if (vif.wlast !== e.last)
      tb_adapter_log::error("ni", $sformatf("WLAST=%b, model expects %b", vif.wlast, e.last));
  endfunction
endclass
