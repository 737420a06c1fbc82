// bsn_qos_tb_mgr: AXI4 manager on the regulator's up port (agent_clk).
// Function: sends queued requests, AW and AR in queue order, the W beats of each write after its
// AW handshake in AW order; random VALID gaps between transfers (a VALID once high stays high
// with stable payload until READY), random RREADY and BREADY. On reset it drops every queue.
// Timing: samples the handshakes at the rising edge (values before the edge) and drives the next
// values with nonblocking assignments at that edge.
class bsn_qos_tb_mgr;
  qos_axi_vif_t            vif;
  virtual bsn_qos_tb_if    tif;
  int unsigned             gap_pct        = 20;  // percent of transfers preceded by an idle gap
  int unsigned             gap_max        = 3;
  int unsigned             rdy_pct        = 80;  // percent of cycles with RREADY / BREADY high
  int unsigned             w_gap_pct      = 20;
  bsn_qos_tb_txn           aw_q      [$];
  bsn_qos_tb_txn           ar_q      [$];
  bsn_qos_tb_txn           w_q       [$];
  protected bsn_qos_tb_txn cur_aw;
  protected bsn_qos_tb_txn cur_ar;
  protected bsn_qos_tb_txn cur_w;
  protected int unsigned   w_beat;
  protected int unsigned   aw_gap;
  protected int unsigned   ar_gap;
  protected int unsigned   w_gap;
  int unsigned             n_rd_done;
  int unsigned             n_wr_done;
  int unsigned             n_rd_sent;
  int unsigned             n_wr_sent;

  function new(qos_axi_vif_t vif, virtual bsn_qos_tb_if tif);
    this.vif = vif;
    this.tif = tif;
  endfunction

  function void send(bsn_qos_tb_txn t);
    if (t.is_wr) begin
      aw_q.push_back(t);
      n_wr_sent++;
    end else begin
      ar_q.push_back(t);
      n_rd_sent++;
    end
  endfunction

  // Requests not yet through their address and data phases on up.
  function int unsigned pending();
    return aw_q.size() + ar_q.size() + w_q.size() + (cur_aw != null) + (cur_ar != null) +
        (cur_w != null);
  endfunction

  function int unsigned pending_rd();
    return ar_q.size() + (cur_ar != null);
  endfunction

  function int unsigned pending_wr();
    return aw_q.size() + (cur_aw != null);
  endfunction

  function void flush();
    aw_q.delete();
    ar_q.delete();
    w_q.delete();
    cur_aw = null;
    cur_ar = null;
    cur_w  = null;
    w_beat = 0;
    aw_gap = 0;
    ar_gap = 0;
    w_gap  = 0;
  endfunction

  function int unsigned gap(int unsigned pct);
    if (pct != 0 && $urandom_range(99) < pct) return $urandom_range(gap_max, 1);
    return 0;
  endfunction

  task run();
    idle();
    forever begin
      @(posedge tif.agent_clk);
      step();
    end
  endtask

  protected task idle();
    vif.awvalid <= 1'b0;
    vif.wvalid  <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.rready  <= 1'b0;
    vif.bready  <= 1'b0;
  endtask

  protected task drive_aw(axi_req_t r, bit [5:0] atop);
    vif.awid    <= r.id;
    vif.awaddr  <= r.addr;
    vif.awlen   <= r.len;
    vif.awsize  <= r.size;
    vif.awburst <= r.burst;
    vif.awlock  <= r.lock;
    vif.awcache <= r.cache;
    vif.awprot  <= r.prot;
    vif.awqos   <= r.qos;
    vif.awatop  <= atop;
    vif.awvalid <= 1'b1;
  endtask

  protected task drive_ar(axi_req_t r);
    vif.arid    <= r.id;
    vif.araddr  <= r.addr;
    vif.arlen   <= r.len;
    vif.arsize  <= r.size;
    vif.arburst <= r.burst;
    vif.arlock  <= r.lock;
    vif.arcache <= r.cache;
    vif.arprot  <= r.prot;
    vif.arqos   <= r.qos;
    vif.arvalid <= 1'b1;
  endtask

  protected task step();
    if (tif.agent_rst === 1'b1) begin
      flush();
      idle();
      return;
    end
    // AW, then its W beats from the next cycle on.
    if (cur_aw != null && vif.awvalid && vif.awready) begin
      w_q.push_back(cur_aw);
      cur_aw = null;
      aw_gap = gap(gap_pct);
    end
    if (cur_aw == null) begin
      if (aw_gap != 0) aw_gap--;
      else if (aw_q.size() != 0) begin
        cur_aw = aw_q.pop_front();
        drive_aw(cur_aw.req, cur_aw.atop);
      end
      if (cur_aw == null) vif.awvalid <= 1'b0;
    end
    if (cur_w != null && vif.wvalid && vif.wready) begin
      w_beat++;
      if (w_beat == cur_w.data.size()) begin
        cur_w  = null;
        w_beat = 0;
      end
      w_gap = gap(w_gap_pct);
    end
    if (cur_w == null && w_q.size() != 0) cur_w = w_q.pop_front();
    if (w_gap != 0) begin
      w_gap--;
      vif.wvalid <= 1'b0;
    end else if (cur_w != null) begin
      vif.wdata  <= cur_w.data[w_beat];
      vif.wstrb  <= cur_w.strb[w_beat];
      vif.wlast  <= (w_beat + 1 == cur_w.data.size());
      vif.wvalid <= 1'b1;
    end else vif.wvalid <= 1'b0;
    // AR.
    if (cur_ar != null && vif.arvalid && vif.arready) begin
      cur_ar = null;
      ar_gap = gap(gap_pct);
    end
    if (cur_ar == null) begin
      if (ar_gap != 0) ar_gap--;
      else if (ar_q.size() != 0) begin
        cur_ar = ar_q.pop_front();
        drive_ar(cur_ar.req);
      end
      if (cur_ar == null) vif.arvalid <= 1'b0;
    end
    // Responses.
    if (vif.rvalid && vif.rready && vif.rlast) n_rd_done++;
    if (vif.bvalid && vif.bready) n_wr_done++;
    vif.rready <= ($urandom_range(99) < rdy_pct);
    vif.bready <= ($urandom_range(99) < rdy_pct);
  endtask
endclass
