// bsn_qos_tb_sub: AXI4 subordinate on the regulator's dn port (agent_clk), standing in for the
// width and clock adapter.
// Function: random AWREADY, WREADY and ARREADY; reads answered in AR order after a random
// latency, with random RDATA, random gaps between R beats and RLAST on the last beat; writes
// answered with B in AW order once the AW and the burst's WLAST have both been taken. It checks
// the beat count of every write burst against its AWLEN. short_r answers every read with a single
// beat carrying RLAST (used only to reach the byte counters' saturation quickly). An atomic that
// returns data (AWATOP[5] set) is answered with both: R beats (AWLEN + 1, in order with the
// reads, from its AW handshake) and its B.
// Timing: samples at the rising edge, drives with nonblocking assignments at that edge.
class bsn_qos_tb_sub;
  qos_axi_vif_t         vif;
  virtual bsn_qos_tb_if tif;
  int unsigned          rdy_pct = 80;  // percent of cycles with AWREADY / WREADY / ARREADY
  int unsigned          gap_pct = 20;  // percent of R beats and B preceded by an idle gap
  int unsigned          lat_min = 0;
  int unsigned          lat_max = 12;
  bit                   short_r = 1'b0;
  bit                   short_w = 1'b0;  // W bursts of one beat are expected
  typedef struct {
    bit [ID_W_MAX-1:0] id;
    int unsigned       beats;
    longint unsigned   due;
  } rsp_t;
  protected rsp_t rd_q[$];
  protected rsp_t aw_q[$];  // AW taken, WLAST not yet
  protected int unsigned w_done;  // bursts whose WLAST was taken before their AW
  protected int unsigned w_cnt;
  protected rsp_t b_q[$];
  protected bit r_busy;
  protected rsp_t r_cur;
  protected int unsigned r_beat;
  protected bit b_busy;
  protected longint unsigned cyc;
  protected int unsigned wlen_q[$];  // beats expected per burst, in AW order
  protected int unsigned wlen_early[$];  // beat counts of bursts ahead of their AW

  function new(qos_axi_vif_t vif, virtual bsn_qos_tb_if tif);
    this.vif = vif;
    this.tif = tif;
  endfunction

  function void flush();
    rd_q.delete();
    aw_q.delete();
    b_q.delete();
    wlen_q.delete();
    wlen_early.delete();
    w_done = 0;
    w_cnt  = 0;
    r_busy = 1'b0;
    b_busy = 1'b0;
    r_beat = 0;
  endfunction

  function int unsigned busy();
    return rd_q.size() + aw_q.size() + b_q.size() + r_busy + b_busy;
  endfunction

  protected function longint unsigned due();
    return cyc + longint'($urandom_range(lat_max, lat_min));
  endfunction

  task run();
    idle();
    forever begin
      @(posedge tif.agent_clk);
      step();
    end
  endtask

  protected task idle();
    vif.awready <= 1'b0;
    vif.wready  <= 1'b0;
    vif.arready <= 1'b0;
    vif.rvalid  <= 1'b0;
    vif.bvalid  <= 1'b0;
  endtask

  protected function void w_burst_end(int unsigned beats);
    rsp_t r;
    if (aw_q.size() == 0) begin
      wlen_early.push_back(beats);
      return;
    end
    r = aw_q.pop_front();
    check_wlen(r.beats, beats);
    r.due = due();
    b_q.push_back(r);
  endfunction

  protected function void check_wlen(int unsigned exp, int unsigned got);
    if (short_w) exp = 1;
    if (exp != got)
      tb_error($sformatf("dn W burst of %0d beats, AWLEN gives %0d", got, exp), "dn_wlen");
  endfunction

  protected task step();
    cyc++;
    if (tif.agent_rst === 1'b1) begin
      flush();
      idle();
      return;
    end
    // Requests.
    if (vif.arvalid && vif.arready) begin
      rsp_t r;
      r.id    = vif.arid;
      r.beats = short_r ? 1 : int'(vif.arlen) + 1;
      r.due   = due();
      rd_q.push_back(r);
    end
    if (vif.wvalid && vif.wready) begin
      w_cnt++;
      if (vif.wlast) begin
        w_burst_end(w_cnt);
        w_cnt = 0;
      end
    end
    if (vif.awvalid && vif.awready) begin
      rsp_t r;
      r.id    = vif.awid;
      r.beats = int'(vif.awlen) + 1;
      if (vif.awatop[5]) begin
        rsp_t ar;
        ar       = r;
        ar.beats = short_r ? 1 : r.beats;
        ar.due   = due();
        rd_q.push_back(ar);
      end
      if (wlen_early.size() != 0) begin
        check_wlen(r.beats, wlen_early.pop_front());
        r.due = due();
        b_q.push_back(r);
      end else aw_q.push_back(r);
    end
    vif.awready <= ($urandom_range(99) < rdy_pct);
    vif.wready  <= ($urandom_range(99) < rdy_pct);
    vif.arready <= ($urandom_range(99) < rdy_pct);
    // R beats.
    if (r_busy && vif.rvalid && vif.rready) begin
      r_beat++;
      if (r_beat == r_cur.beats) begin
        r_busy = 1'b0;
        r_beat = 0;
      end
    end
    if (!r_busy && rd_q.size() != 0 && rd_q[0].due <= cyc) begin
      r_cur  = rd_q.pop_front();
      r_busy = 1'b1;
    end
    if (r_busy && (vif.rvalid && !vif.rready)) begin
      // hold the beat
    end else if (r_busy && ($urandom_range(99) >= gap_pct)) begin
      vif.rid    <= r_cur.id;
      vif.rdata  <= {$urandom, $urandom, $urandom, $urandom};
      vif.rresp  <= 2'($urandom);
      vif.rlast  <= (r_beat + 1 == r_cur.beats);
      vif.rvalid <= 1'b1;
    end else vif.rvalid <= 1'b0;
    // B.
    if (b_busy && vif.bvalid && vif.bready) b_busy = 1'b0;
    if (!b_busy && b_q.size() != 0 && b_q[0].due <= cyc && ($urandom_range(99) >= gap_pct)) begin
      rsp_t r;
      r = b_q.pop_front();
      vif.bid    <= r.id;
      vif.bresp  <= 2'($urandom);
      vif.bvalid <= 1'b1;
      b_busy = 1'b1;
    end else if (!b_busy) vif.bvalid <= 1'b0;
  endtask
endclass
