// bsn_axi_mon: passive monitor of one AXI4 port (initiator side or target side).
// Function: samples the five channels at every rising edge of the port clock (values before the
// edge, as the flops see them), rebuilds AW+W writes (W beats belong to AWs in AW order, and may
// arrive before their AW) and reports handshakes to its listeners. With a poison interface it
// keeps each W beat's WPOISON in the write (wpois) and each R beat's RPOISON in r_poison. It
// checks the handshake rules of the AMBA AXI4 specification, section "Basic read and write
// transactions" (poison is part of the payload): once VALID is
// high it stays high with a stable payload until READY (not checked while the port's reset
// input is asserted); no X on VALID after reset; WLAST on the
// last beat only. It also reports, per channel, how long each VALID waited for READY.
class bsn_axi_mon;
  string name;
  int unsigned port;  // initiator or target index
  bit is_target;  // 1: a target port (the DUT is the manager)
  int unsigned bus_bytes;
  bsn_axi_vif_t vif;
  bsn_atop_vif_t atop_vif;  // AWATOP of the port, null: none (reads as zero)
  bsn_poison_vif_t pois_vif;  // WPOISON / RPOISON of the port, null: none (read as zero)
  bit [1:0] r_poison;  // RPOISON of the R beat being reported to the listeners
  bsn_clk_vif_t cif;
  bsn_axi_listener listeners[$];

  protected bsn_axi_txn aw_pend[$];  // writes whose W beats are incomplete
  protected tb_data_t early_data[$];  // W beats that came before their AW
  protected tb_strb_t early_strb[$];
  protected bit early_last[$];
  protected bit [1:0] early_pois[$];
  // Previous-cycle state for the stability checks.
  protected bit aw_wait;
  protected bit w_wait;
  protected bit ar_wait;
  protected bit r_wait;
  protected bit b_wait;
  protected bit [127:0] aw_prev;
  protected bit [159:0] w_prev;
  protected bit [127:0] ar_prev;
  protected bit [159:0] r_prev;
  protected bit [31:0] b_prev;
  protected int unsigned stall[AXI_CHAN_NUM];
  protected bit reset_seen;
  int unsigned n_aw;
  int unsigned n_w;
  int unsigned n_ar;
  int unsigned n_r;
  int unsigned n_b;

  function new(string name, int unsigned port, bit is_target, int unsigned bus_bytes,
               bsn_axi_vif_t vif, bsn_clk_vif_t cif);
    this.name      = name;
    this.port      = port;
    this.is_target = is_target;
    this.bus_bytes = bus_bytes;
    this.vif       = vif;
    this.cif       = cif;
    clear();
  endfunction

  function void add_listener(bsn_axi_listener l);
    listeners.push_back(l);
  endfunction

  function void clear();
    aw_pend.delete();
    early_data.delete();
    early_strb.delete();
    early_last.delete();
    early_pois.delete();
    aw_wait = 0;
    w_wait  = 0;
    ar_wait = 0;
    r_wait  = 0;
    b_wait  = 0;
    foreach (stall[c]) stall[c] = 0;
  endfunction

  // Writes whose AW was seen and whose W beats are not all in (for end-of-test checks).
  function int unsigned open_writes();
    return aw_pend.size() + (early_data.size() != 0);
  endfunction

  task run();
    forever begin
      @(posedge cif.clk);
      sample ();
    end
  endtask

  protected function bit [127:0] aw_payload();
    return {
      vif.awid,
      vif.awaddr,
      vif.awlen,
      vif.awsize,
      vif.awburst,
      vif.awlock,
      vif.awcache,
      vif.awprot,
      vif.awqos,
      atop()
    };
  endfunction

  // AWATOP on the port (an undriven signal reads as zero).
  function bit [5:0] atop();
    if (atop_vif == null) return 6'd0;
    return $isunknown(atop_vif.awatop) ? 6'd0 : atop_vif.awatop;
  endfunction

  // WPOISON and RPOISON on the port (an undriven or unknown signal reads as all set, so that a
  // poison check fails on it).
  function bit [1:0] wpoison();
    if (pois_vif == null) return 2'b00;
    return $isunknown(pois_vif.wpoison) ? 2'b11 : pois_vif.wpoison;
  endfunction

  function bit [1:0] rpoison();
    if (pois_vif == null) return 2'b00;
    return $isunknown(pois_vif.rpoison) ? 2'b11 : pois_vif.rpoison;
  endfunction

  protected function bit [127:0] ar_payload();
    return {
      vif.arid,
      vif.araddr,
      vif.arlen,
      vif.arsize,
      vif.arburst,
      vif.arlock,
      vif.arcache,
      vif.arprot,
      vif.arqos
    };
  endfunction

  protected function bit [159:0] w_payload();
    tb_strb_t m = tb_strb_t'((1 << bus_bytes) - 1);
    return {vif.wdata & data_mask(), vif.wstrb & m, vif.wlast, wpoison()};
  endfunction

  protected function bit [159:0] r_payload();
    return {vif.rid, vif.rdata, vif.rresp, vif.rlast, rpoison()};
  endfunction

  protected function tb_data_t data_mask();
    tb_data_t m = '0;
    for (int unsigned l = 0; l < bus_bytes; l++) m[l*8+:8] = 8'hff;
    return m;
  endfunction

  protected function void err(string msg);
    bsn_tb_log::error(name, msg);
  endfunction

  protected function void count_stall(axi_chan_e ch, bit valid, bit ready);
    if (valid && !ready) stall[ch]++;
    if (valid && ready) begin
      if (stall[ch] != 0) foreach (listeners[i]) listeners[i].on_stall(this, ch, stall[ch]);
      stall[ch] = 0;
    end
  endfunction

  protected function void check_x();
    if ($isunknown({vif.awvalid, vif.wvalid, vif.arvalid, vif.rready, vif.bready}) && is_target)
      err("X on a manager VALID/READY of the target port");
    if ($isunknown({vif.awready, vif.wready, vif.arready, vif.rvalid, vif.bvalid}) && !is_target)
      err("X on a subordinate VALID/READY of the initiator port");
    if ($isunknown({vif.awvalid, vif.wvalid, vif.arvalid, vif.rready, vif.bready}) && !is_target)
      err("X on a VALID/READY driven by the manager agent");
    if ($isunknown({vif.awready, vif.wready, vif.arready, vif.rvalid, vif.bvalid}) && is_target)
      err("X on a VALID/READY driven by the subordinate agent");
  endfunction

  protected function void check_stable();
    // No check while the port's reset input is asserted (before the synchronous rst follows it):
    // a manager may drop its VALIDs with the reset input.
    if (cif.rst_in === 1'b1) begin
      aw_wait = 1'b0;
      w_wait  = 1'b0;
      ar_wait = 1'b0;
      r_wait  = 1'b0;
      b_wait  = 1'b0;
      return;
    end
    if (aw_wait && (!vif.awvalid || aw_payload() != aw_prev))
      err("AW changed or dropped before AWREADY");
    if (w_wait && (!vif.wvalid || w_payload() != w_prev)) err("W changed or dropped before WREADY");
    if (ar_wait && (!vif.arvalid || ar_payload() != ar_prev))
      err("AR changed or dropped before ARREADY");
    if (r_wait && (!vif.rvalid || r_payload() != r_prev)) err("R changed or dropped before RREADY");
    if (b_wait && (!vif.bvalid || {vif.bid, vif.bresp} != b_prev))
      err("B changed or dropped before BREADY");
    aw_wait = vif.awvalid && !vif.awready;
    w_wait  = vif.wvalid && !vif.wready;
    ar_wait = vif.arvalid && !vif.arready;
    r_wait  = vif.rvalid && !vif.rready;
    b_wait  = vif.bvalid && !vif.bready;
    aw_prev = aw_payload();
    w_prev  = w_payload();
    ar_prev = ar_payload();
    r_prev  = r_payload();
    b_prev  = {vif.bid, vif.bresp};
  endfunction

  protected function bsn_axi_txn capture_a(bit is_wr);
    bsn_axi_txn t = new();
    t.bus_bytes = bus_bytes;
    t.ini       = is_target ? -1 : int'(port);
    t.tgt       = is_target ? int'(port) : -1;
    t.t_addr    = $time;
    if (is_wr) begin
      t.dir   = AXI_WR;
      t.id    = vif.awid;
      t.addr  = vif.awaddr;
      t.len   = vif.awlen;
      t.size  = vif.awsize;
      t.burst = vif.awburst;
      t.lock  = vif.awlock;
      t.cache = vif.awcache;
      t.prot  = vif.awprot;
      t.qos   = vif.awqos;
      t.atop  = atop();
      t.data  = new[int'(t.len) + 1];
      t.strb  = new[int'(t.len) + 1];
      t.wpois = new[int'(t.len) + 1];
    end else begin
      t.dir   = AXI_RD;
      t.id    = vif.arid;
      t.addr  = vif.araddr;
      t.len   = vif.arlen;
      t.size  = vif.arsize;
      t.burst = vif.arburst;
      t.lock  = vif.arlock;
      t.cache = vif.arcache;
      t.prot  = vif.arprot;
      t.qos   = vif.arqos;
    end
    t.beat_idx = 0;
    return t;
  endfunction

  // Attach one W beat to the oldest write that still takes beats.
  protected function void w_beat(tb_data_t d, tb_strb_t s, bit last, bit [1:0] p);
    bsn_axi_txn  t = aw_pend[0];
    int unsigned n = t.beat_idx;
    t.data[n]  = d;
    t.strb[n]  = s;
    t.wpois[n] = p;
    if (last != (n == t.len))
      err($sformatf("WLAST=%0d on beat %0d of a %0d-beat write (%s)", last, n, t.len + 1, t.sprint()
          ));
    t.beat_idx++;
    foreach (listeners[i]) listeners[i].on_w_beat(this, t, n);
    if (t.beat_idx > t.len) begin
      void'(aw_pend.pop_front());
      t.beat_idx = 0;
      foreach (listeners[i]) listeners[i].on_write(this, t);
    end
  endfunction

  function void sample ();
    bsn_axi_txn t;
    if (cif.rst === 1'b1) begin
      reset_seen = 1'b1;
      clear();
      return;
    end
    // Nothing is checked before the port's first reset.
    if (!reset_seen) return;
    check_x();
    check_stable();
    count_stall(CH_AW, vif.awvalid, vif.awready);
    count_stall(CH_W, vif.wvalid, vif.wready);
    count_stall(CH_AR, vif.arvalid, vif.arready);
    count_stall(CH_R, vif.rvalid, vif.rready);
    count_stall(CH_B, vif.bvalid, vif.bready);
    if (vif.awvalid && vif.awready) begin
      n_aw++;
      t = capture_a(1'b1);
      aw_pend.push_back(t);
      foreach (listeners[i]) listeners[i].on_aw(this, t);
      while (early_data.size() != 0 && aw_pend.size() != 0)
      w_beat(early_data.pop_front(), early_strb.pop_front(), early_last.pop_front(),
             early_pois.pop_front());
    end
    if (vif.wvalid && vif.wready) begin
      n_w++;
      if (aw_pend.size() != 0) w_beat(vif.wdata & data_mask(), vif.wstrb, vif.wlast, wpoison());
      else begin
        early_data.push_back(vif.wdata & data_mask());
        early_strb.push_back(vif.wstrb);
        early_last.push_back(vif.wlast);
        early_pois.push_back(wpoison());
      end
    end
    if (vif.arvalid && vif.arready) begin
      n_ar++;
      t = capture_a(1'b0);
      foreach (listeners[i]) listeners[i].on_ar(this, t);
    end
    if (vif.rvalid && vif.rready) begin
      n_r++;
      r_poison = rpoison();
      foreach (listeners[i]) listeners[i].on_r(this, vif.rid, vif.rdata, vif.rresp, vif.rlast);
    end
    if (vif.bvalid && vif.bready) begin
      n_b++;
      foreach (listeners[i]) listeners[i].on_b(this, vif.bid, vif.bresp);
    end
  endfunction
endclass
