// NI-side AXI4 subordinate memory model (noc_clk), standing in for the initiator NI.
// - Random AWREADY, ARREADY; WREADY only while an accepted AW still expects W beats (like the
//   initiator NI, W is not taken before its AW).
// - Writes go to the byte memory on strobed, addressed lanes when the burst's response is OKAY or
//   EXOKAY; an error burst (response map tb_adapter_errmap) accepts and drops its W beats.
// - B after the last W beat plus a random delay; R beats after a random delay from AR. Responses
//   are chosen at random among the IDs that have one ready (out of order across IDs, in order
//   within an ID); R beats of different IDs interleave beat by beat at a random rate.
// - R data comes from the memory on the addressed lanes, random elsewhere; RRESP per beat from
//   the response map; VALID is held with its payload until READY.
class tb_adapter_sub;
  typedef struct {
    req_t            req;
    int unsigned     beat;
    logic [1:0]      resp;
    longint unsigned ready_cycle;
  } xfer_t;

  axi_vif_t vif;
  clk_vif_t cvif;
  tb_adapter_cfg cfg;
  tb_adapter_mem mem;
  xfer_t aw_pend[$];
  xfer_t b_q[NUM_IDS][$];
  xfer_t r_q[NUM_IDS][$];
  longint unsigned cycle;
  int unsigned n_aw;
  int unsigned n_w;
  int unsigned n_ar;
  int unsigned n_r;
  int unsigned n_err_b_w_pending;  // error B sent while W beats of its ID still arrive

  function new(axi_vif_t vif, clk_vif_t cvif, tb_adapter_cfg cfg, tb_adapter_mem mem);
    this.vif          = vif;
    this.cvif         = cvif;
    this.cfg          = cfg;
    this.mem          = mem;
    this.cycle        = 0;
    n_aw              = 0;
    n_w               = 0;
    n_ar              = 0;
    n_r               = 0;
    n_err_b_w_pending = 0;
  endfunction

  function void flush();
    aw_pend.delete();
    for (int i = 0; i < NUM_IDS; i++) begin
      b_q[i].delete();
      r_q[i].delete();
    end
  endfunction

  function bit idle();
    if (aw_pend.size() != 0) return 1'b0;
    for (int i = 0; i < NUM_IDS; i++) begin
      if (b_q[i].size() != 0 || r_q[i].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  local function longint unsigned delay();
    return cycle + 1 + $urandom_range(cfg.sub_min_delay, cfg.sub_max_delay);
  endfunction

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

  task run();
    vif.awready <= 1'b0;
    vif.wready  <= 1'b0;
    vif.arready <= 1'b0;
    vif.bvalid  <= 1'b0;
    vif.rvalid  <= 1'b0;
    fork
      write_loop();
      read_loop();
    join_none
  endtask

  local task write_loop();
    bit              b_busy;
    int              b_id;
    int unsigned     cand   [$];
    xfer_t           x;
    addr_t           a;
    longint unsigned base;
    int unsigned     nb;
    b_busy = 1'b0;
    b_id   = 0;
    forever begin
      @(posedge cvif.clk);
      cycle++;
      if (cvif.rst !== 1'b0) begin
        vif.awready <= 1'b0;
        vif.wready  <= 1'b0;
        vif.bvalid  <= 1'b0;
        b_busy = 1'b0;
        continue;
      end
      if (vif.awvalid && vif.awready) begin
        x.req  = aw_req();
        x.beat = 0;
        x.resp = tb_adapter_errmap::resp_of(x.req.addr, x.req.lock);
        aw_pend.push_back(x);
        n_aw++;
      end
      if (vif.wvalid && vif.wready && aw_pend.size() != 0) begin
        n_w++;
        a = tb_adapter_axi::beat_addr(
            aw_pend[0].req.addr,
            aw_pend[0].req.len,
            aw_pend[0].req.size,
            aw_pend[0].req.burst,
            aw_pend[0].beat
        );
        nb = 1 << aw_pend[0].req.size;
        if (tb_adapter_axi::resp_ok(aw_pend[0].resp)) begin
          base = tb_adapter_axi::align(a, cfg.ni_bytes);
          for (longint unsigned y = a; y < tb_adapter_axi::align(a, nb) + nb; y++) begin
            if (vif.wstrb[y%cfg.ni_bytes]) mem.write(y, vif.wdata[(y-base)*8+:8]);
          end
        end
        aw_pend[0].beat++;
        if (aw_pend[0].beat == aw_pend[0].req.len + 1) begin
          x             = aw_pend.pop_front();
          x.ready_cycle = delay();
          b_q[x.req.id].push_back(x);
        end
      end
      if (b_busy && vif.bready) begin
        if (b_q[b_id][0].resp == RESP_DECERR || b_q[b_id][0].resp == RESP_SLVERR) begin
          foreach (aw_pend[k]) begin
            if (aw_pend[k].req.id == b_id) begin
              n_err_b_w_pending++;
              break;
            end
          end
        end
        void'(b_q[b_id].pop_front());
        b_busy = 1'b0;
      end
      // Next cycle.
      vif.awready <= ($urandom_range(99) < cfg.sub_awready_pct);
      vif.wready  <= (aw_pend.size() != 0) && ($urandom_range(99) < cfg.sub_wready_pct);
      if (!b_busy) begin
        cand.delete();
        for (int i = 0; i < NUM_IDS; i++) begin
          if (b_q[i].size() != 0 && b_q[i][0].ready_cycle <= cycle) cand.push_back(i);
        end
        if (cand.size() != 0 && $urandom_range(99) < cfg.sub_bvalid_pct) begin
          b_id = cand[$urandom_range(cand.size()-1)];
          vif.bid    <= ID_W'(b_id);
          vif.bresp  <= b_q[b_id][0].resp;
          vif.bvalid <= 1'b1;
          b_busy = 1'b1;
        end else vif.bvalid <= 1'b0;
      end
    end
  endtask

  local task read_loop();
    bit              r_busy;
    int              r_id;
    int              cur_id;
    int unsigned     cand   [$];
    xfer_t           x;
    addr_t           a;
    longint unsigned base;
    int unsigned     nb;
    data_t           d;
    r_busy = 1'b0;
    r_id   = 0;
    cur_id = -1;
    forever begin
      @(posedge cvif.clk);
      if (cvif.rst !== 1'b0) begin
        vif.arready <= 1'b0;
        vif.rvalid  <= 1'b0;
        r_busy = 1'b0;
        cur_id = -1;
        continue;
      end
      if (vif.arvalid && vif.arready) begin
        x.req         = ar_req();
        x.beat        = 0;
        x.resp        = RESP_OKAY;
        x.ready_cycle = delay();
        r_q[x.req.id].push_back(x);
        n_ar++;
      end
      if (r_busy && vif.rready) begin
        n_r++;
        r_busy = 1'b0;
        r_q[r_id][0].beat++;
        if (r_q[r_id][0].beat == r_q[r_id][0].req.len + 1) begin
          void'(r_q[r_id].pop_front());
          if (cur_id == r_id) cur_id = -1;
        end else cur_id = r_id;
      end
      vif.arready <= ($urandom_range(99) < cfg.sub_arready_pct);
      if (!r_busy) begin
        cand.delete();
        for (int i = 0; i < NUM_IDS; i++) begin
          if (r_q[i].size() != 0 && r_q[i][0].ready_cycle <= cycle) cand.push_back(i);
        end
        if (cand.size() != 0 && $urandom_range(99) < cfg.sub_rvalid_pct) begin
          if (cur_id >= 0 && $urandom_range(99) >= cfg.interleave_pct) r_id = cur_id;
          else r_id = cand[$urandom_range(cand.size()-1)];
          x    = r_q[r_id][0];
          a    = tb_adapter_axi::beat_addr(x.req.addr, x.req.len, x.req.size, x.req.burst, x.beat);
          nb   = 1 << x.req.size;
          base = tb_adapter_axi::align(a, cfg.ni_bytes);
          for (int unsigned k = 0; k < MAX_BYTES / 4; k++) d[k*32+:32] = $urandom;
          for (longint unsigned y = a; y < tb_adapter_axi::align(a, nb) + nb; y++)
          d[(y-base)*8+:8] = mem.read(y);
          vif.rid    <= ID_W'(r_id);
          vif.rdata  <= d;
          vif.rresp  <= tb_adapter_errmap::resp_of(a, x.req.lock);
          vif.rlast  <= (x.beat == x.req.len);
          vif.rvalid <= 1'b1;
          r_busy = 1'b1;
        end else vif.rvalid <= 1'b0;
      end
    end
  endtask
endclass
