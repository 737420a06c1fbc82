// bsn_axi_mgr_driver: AXI4 manager driver on a virtual bsn_axi_if.
// Function: sends queued transactions: AW and AR in queue order, W beats of each write in AW
// order (by default a write's W beats may start in the cycle its AW goes valid; with
// w_before_aw they may also lead it), with the VALID gaps and READY levels of its timing knobs
// (the W channel's gaps from w_tim where a test sets one).
// Timing: it samples the handshakes at the rising edge (values before the edge) and drives the
// next values with nonblocking assignments at that edge, like a flop. WPOISON (AXI5) goes with
// each W beat from the transaction's wpois, when the port has a poison interface. While rst is
// high it drives every VALID and READY low and drops its queues. With release_start >= 0 it
// acts at the release of the port's reset input instead (AMBA AXI, reset: a manager may assert
// VALID from the first rising edge after the release): queued transactions are kept through the
// reset (for a port that is idle when the reset comes) and the first is driven at the
// (release_start + 1)-th rising edge at which the reset input (cif.rst_in) is low. With
// valid_low_at_rst_in it drives every VALID and READY low at the assertion of the reset input
// itself (AMBA AXI, reset: a manager drives VALID low during reset; a manager reset by an
// asynchronous assertion drops its outputs at once, between clock edges) and keeps them low
// while the reset input or rst is high.
class bsn_axi_mgr_driver;
  string name;
  bsn_axi_vif_t vif;
  bsn_atop_vif_t atop_vif;  // AWATOP of the port, null: the port has no atomics
  bsn_poison_vif_t pois_vif;  // WPOISON / RPOISON of the port, null: none
  bsn_clk_vif_t cif;
  bsn_axi_timing tim;
  bsn_axi_timing w_tim;  // VALID gaps of the W channel, null: those of tim
  int unsigned bus_bytes;
  bit w_before_aw = 1'b0;
  int release_start = -1;
  bit valid_low_at_rst_in = 1'b0;

  protected bsn_axi_txn aw_q[$];
  protected bsn_axi_txn w_q[$];
  protected bsn_axi_txn ar_q[$];
  protected bsn_axi_txn cur_aw;
  protected bsn_axi_txn cur_w;
  protected bsn_axi_txn cur_ar;
  protected int unsigned w_beat;
  protected bit reset_seen;
  protected int unsigned aw_gap;
  protected int unsigned w_gap;
  protected int unsigned ar_gap;
  protected int unsigned r_stall;
  protected int unsigned b_stall;
  protected int rel_edges;  // rising edges with the reset input low (release_start)
  int unsigned n_sent;

  function new(string name, bsn_axi_vif_t vif, bsn_clk_vif_t cif, bsn_axi_timing tim,
               int unsigned bus_bytes);
    this.name      = name;
    this.vif       = vif;
    this.cif       = cif;
    this.tim       = tim;
    this.bus_bytes = bus_bytes;
  endfunction

  function void send(bsn_axi_txn t);
    if (t.dir == AXI_WR) begin
      aw_q.push_back(t);
      if (w_before_aw) w_q.push_back(t);
    end else ar_q.push_back(t);
    n_sent++;
  endfunction

  // Ends the READY stalls and VALID gaps under way, so that timing a test has just set takes
  // effect at the next edge (a long stall drawn before would last up to stall_max cycles).
  function void end_stalls();
    aw_gap  = 0;
    w_gap   = 0;
    ar_gap  = 0;
    r_stall = 0;
    b_stall = 0;
  endfunction

  // Transactions queued or on the bus that have not completed their address and data phases.
  function int unsigned pending();
    return aw_q.size() + ar_q.size() + w_q.size() + (cur_aw != null) + (cur_ar != null) +
        (cur_w != null);
  endfunction

  function void flush();
    aw_q.delete();
    w_q.delete();
    ar_q.delete();
    flush_bus();
  endfunction

  // The handshake state of the bus; the queues stay.
  protected function void flush_bus();
    cur_aw  = null;
    cur_w   = null;
    cur_ar  = null;
    w_beat  = 0;
    aw_gap  = 0;
    w_gap   = 0;
    ar_gap  = 0;
    r_stall = 0;
    b_stall = 0;
  endfunction

  task run();
    idle();
    fork
      forever begin
        @(posedge cif.rst_in);
        if (valid_low_at_rst_in) idle();
      end
    join_none
    forever begin
      @(posedge cif.clk);
      step();
    end
  endtask

  protected task idle();
    if (atop_vif != null) atop_vif.awatop <= 6'd0;
    if (pois_vif != null) pois_vif.wpoison <= 2'b00;
    vif.awvalid <= 1'b0;
    vif.wvalid  <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.rready  <= 1'b0;
    vif.bready  <= 1'b0;
  endtask

  protected task drive_aw(bsn_axi_txn t);
    vif.awid    <= t.id;
    vif.awaddr  <= t.addr;
    vif.awlen   <= t.len;
    vif.awsize  <= t.size;
    vif.awburst <= t.burst;
    vif.awlock  <= t.lock;
    vif.awcache <= t.cache;
    vif.awprot  <= t.prot;
    vif.awqos   <= t.qos;
    if (atop_vif != null) atop_vif.awatop <= t.atop;
    else if (t.atop != 0)
      bsn_tb_log::error(name, $sformatf("atomic %s on a port without AWATOP", t.sprint()));
    vif.awvalid <= 1'b1;
  endtask

  protected task drive_ar(bsn_axi_txn t);
    vif.arid    <= t.id;
    vif.araddr  <= t.addr;
    vif.arlen   <= t.len;
    vif.arsize  <= t.size;
    vif.arburst <= t.burst;
    vif.arlock  <= t.lock;
    vif.arcache <= t.cache;
    vif.arprot  <= t.prot;
    vif.arqos   <= t.qos;
    vif.arvalid <= 1'b1;
  endtask

  // The port is held in reset at this edge: the agent's synchronous view of the reset (with
  // valid_low_at_rst_in also the reset input), or with release_start the reset input and the
  // first release_start edges after its release.
  protected function bit in_reset();
    if (release_start < 0) begin
      return (cif.rst === 1'b1) || (valid_low_at_rst_in && (cif.rst_in === 1'b1));
    end
    if (cif.rst_in !== 1'b0) begin
      rel_edges = 0;
      return 1'b1;
    end
    if (rel_edges <= release_start) rel_edges++;
    return rel_edges <= release_start;
  endfunction

  protected task step();
    if (in_reset()) begin
      reset_seen = 1'b1;
      if (release_start < 0) flush();
      else flush_bus();
      idle();
      return;
    end
    // Idle until the port's first reset.
    if (!reset_seen) return;
    // Address write channel.
    if (cur_aw != null && vif.awvalid && vif.awready) begin
      cur_aw = null;
      aw_gap = tim.gap();
    end
    if (cur_aw == null) begin
      if (aw_gap != 0) aw_gap--;
      else if (aw_q.size() != 0) begin
        cur_aw       = aw_q.pop_front();
        cur_aw.t_gen = $time;
        if (!w_before_aw) w_q.push_back(cur_aw);
        drive_aw(cur_aw);
      end
      if (cur_aw == null) vif.awvalid <= 1'b0;
    end
    // Write data channel: beats of the oldest write.
    if (cur_w != null && vif.wvalid && vif.wready) begin
      w_beat++;
      if (w_beat > cur_w.len) begin
        void'(w_q.pop_front());
        cur_w  = null;
        w_beat = 0;
      end
      w_gap = (w_tim != null) ? w_tim.gap() : tim.gap();
    end
    if (w_gap != 0) begin
      w_gap--;
      vif.wvalid <= 1'b0;
    end else if (w_q.size() != 0) begin
      cur_w = w_q[0];
      vif.wdata  <= cur_w.data[w_beat];
      vif.wstrb  <= cur_w.strb[w_beat];
      vif.wlast  <= (w_beat == cur_w.len);
      vif.wvalid <= 1'b1;
      if (pois_vif != null)
        pois_vif.wpoison <= (w_beat < cur_w.wpois.size()) ? cur_w.wpois[w_beat] : 2'b00;
    end else vif.wvalid <= 1'b0;
    // Address read channel.
    if (cur_ar != null && vif.arvalid && vif.arready) begin
      cur_ar = null;
      ar_gap = tim.gap();
    end
    if (cur_ar == null) begin
      if (ar_gap != 0) ar_gap--;
      else if (ar_q.size() != 0) begin
        cur_ar       = ar_q.pop_front();
        cur_ar.t_gen = $time;
        drive_ar(cur_ar);
      end
      if (cur_ar == null) vif.arvalid <= 1'b0;
    end
    // Response channels.
    vif.rready <= tim.ready(r_stall);
    vif.bready <= tim.ready(b_stall);
  endtask
endclass
