// bsn_axi_sub_driver: AXI4 subordinate with a memory, driven on a virtual bsn_axi_if.
// Function: accepts AR, AW and W with random READY (or always, in zero-wait mode), reads its
// memory when it accepts a read (the data the read returns is the memory at that time), writes
// its memory when the last W beat of a write is in, and returns R and B after a random latency.
// Per ID it keeps AXI order (only the oldest request of an ID may answer); across IDs it answers
// in FIFO, random or reverse order, and may interleave the R beats of different IDs. Pages marked
// as error pages answer SLVERR and are not written. Exclusive accesses (AMBA AXI4, exclusive
// accesses): the monitor holds one reservation per ARID, the byte range of that ID's latest
// exclusive read, which returns EXOKAY; an exclusive write succeeds (EXOKAY, written) only if its
// AWID holds a reservation of exactly its byte range, else it answers OKAY and is not written;
// every write that changes memory, from any ID, clears every reservation it overlaps. AXI5
// atomics (AWATOP): executed on the memory when the last W beat is in (bsn_axi_amo_alu), the
// result written, B and, for AtomicLoad, Swap and Compare, the original bytes on R (RID = AWID).
// AXI5 RPOISON: each data beat of a read poisons the granules that bsn_axi_poison::r_hit names.
// knobs.ready_hold holds every READY low for that many cycles.
// Timing: samples handshakes at the rising edge and drives with nonblocking assignments; a
// request accepted at edge t can answer at edge t (VALID visible from t on) with zero latency.
class bsn_axi_sub_driver;
  string name;
  bsn_axi_vif_t vif;
  bsn_atop_vif_t atop_vif;  // AWATOP of the port, null: none (no atomics)
  bsn_poison_vif_t pois_vif;  // WPOISON / RPOISON of the port, null: none
  bsn_clk_vif_t cif;
  bsn_axi_sub_knobs knobs;
  bsn_axi_mem mem;
  int unsigned bus_bytes;

  protected bsn_axi_txn rd_list[$];  // accepted reads, oldest first
  protected bsn_axi_txn aw_list[$];  // accepted writes waiting for W beats
  protected bsn_axi_txn b_list[$];  // writes with all data, waiting for B
  protected tb_data_t early_data[$];
  protected tb_strb_t early_strb[$];
  protected bsn_axi_txn cur_r;
  protected bsn_axi_txn cur_b;
  // Exclusive monitor: per ID the byte range of its latest exclusive read.
  protected tb_addr_t resv_lo[tb_id_t];
  protected tb_addr_t resv_hi[tb_id_t];
  protected bit reset_seen;
  protected longint cyc;
  protected longint oldest_wait;
  protected int unsigned r_gap;
  protected int unsigned b_gap;
  protected int unsigned ar_stall;
  protected int unsigned aw_stall;
  protected int unsigned w_stall;
  int unsigned n_rd;
  int unsigned n_reordered;  // responses sent before an older one of another ID
  int unsigned n_interleaved;  // R beats that switched away from a burst under way
  int unsigned n_wr;
  int unsigned n_excl_ok;  // exclusive writes that succeeded
  int unsigned n_excl_fail;  // exclusive writes that failed
  int unsigned n_amo;  // atomics executed

  function new(string name, bsn_axi_vif_t vif, bsn_clk_vif_t cif, bsn_axi_sub_knobs knobs,
               bsn_axi_mem mem, int unsigned bus_bytes);
    this.name      = name;
    this.vif       = vif;
    this.cif       = cif;
    this.knobs     = knobs;
    this.mem       = mem;
    this.bus_bytes = bus_bytes;
  endfunction

  // Ends the READY stalls and response gaps under way, so that timing a test has just set takes
  // effect at the next edge (a long stall drawn before would last up to stall_max cycles).
  function void end_stalls();
    ar_stall = 0;
    aw_stall = 0;
    w_stall  = 0;
    r_gap    = 0;
    b_gap    = 0;
  endfunction

  function int unsigned pending();
    return rd_list.size() + aw_list.size() + b_list.size() + early_data.size();
  endfunction

  function void flush();
    rd_list.delete();
    aw_list.delete();
    b_list.delete();
    early_data.delete();
    early_strb.delete();
    resv_lo.delete();
    resv_hi.delete();
    cur_r    = null;
    cur_b    = null;
    r_gap    = 0;
    b_gap    = 0;
    ar_stall = 0;
    aw_stall = 0;
    w_stall  = 0;
  endfunction

  task run();
    idle();
    forever begin
      @(posedge cif.clk);
      step();
    end
  endtask

  protected task idle();
    vif.arready <= 1'b0;
    vif.awready <= 1'b0;
    vif.wready  <= 1'b0;
    vif.rvalid  <= 1'b0;
    vif.bvalid  <= 1'b0;
    if (pois_vif != null) pois_vif.rpoison <= 2'b00;
  endtask

  // RPOISON of a read data beat at address a: the granules of the bus word whose r_hit is set;
  // an error response and an atomic's data carry none.
  protected function bit [1:0] r_poison(tb_addr_t a, bit [1:0] resp, bit is_atomic);
    bit       [1:0] p = '0;
    tb_addr_t       base = a & ~tb_addr_t'(bus_bytes - 1);
    if (is_atomic || !(resp inside {RESP_OKAY_C, RESP_EXOKAY_C})) return p;
    for (int unsigned g = 0; g < bsn_axi_poison::grans(bus_bytes); g++)
    p[g] = bsn_axi_poison::r_hit(base + tb_addr_t'(8 * g));
    return p;
  endfunction

  protected function int unsigned latency();
    return $urandom_range(knobs.lat_max, knobs.lat_min);
  endfunction

  // ---- Exclusive monitor ---------------------------------------------------------------------
  // A write that changes memory clears every reservation that overlaps its bytes, whatever the ID.
  protected function void resv_clear(tb_addr_t lo, tb_addr_t hi);
    tb_id_t ids[$];
    foreach (resv_lo[id]) if (resv_lo[id] <= hi && lo <= resv_hi[id]) ids.push_back(id);
    foreach (ids[k]) begin
      resv_lo.delete(ids[k]);
      resv_hi.delete(ids[k]);
    end
  endfunction

  // An exclusive read sets its ID's reservation, replacing the one the ID held.
  protected function void resv_set(tb_id_t id, tb_addr_t lo, tb_addr_t hi);
    resv_lo[id] = lo;
    resv_hi[id] = hi;
  endfunction

  protected function bit resv_match(tb_id_t id, tb_addr_t lo, tb_addr_t hi);
    return resv_lo.exists(id) && resv_lo[id] == lo && resv_hi[id] == hi;
  endfunction

  // Reservations held (for tests and reports).
  function int unsigned resv_count();
    return resv_lo.num();
  endfunction

  // ---- Request acceptance --------------------------------------------------------------------
  protected function bsn_axi_txn capture(bit is_wr);
    bsn_axi_txn t = new();
    t.bus_bytes = bus_bytes;
    t.dir       = is_wr ? AXI_WR : AXI_RD;
    t.id        = is_wr ? vif.awid : vif.arid;
    t.addr      = is_wr ? vif.awaddr : vif.araddr;
    t.len       = is_wr ? vif.awlen : vif.arlen;
    t.size      = is_wr ? vif.awsize : vif.arsize;
    t.burst     = is_wr ? vif.awburst : vif.arburst;
    t.lock      = is_wr ? vif.awlock : vif.arlock;
    t.qos       = is_wr ? vif.awqos : vif.arqos;
    t.atop      = (is_wr && atop_vif != null && !$isunknown(atop_vif.awatop)) ? atop_vif.awatop : 0;
    t.beat_idx  = 0;
    return t;
  endfunction

  protected function void accept_ar();
    bsn_axi_txn       t = capture(1'b0);
    tb_addr_t         lo;
    tb_addr_t         hi;
    bit         [1:0] resp;
    t.get_footprint(lo, hi);
    resp = knobs.is_err(t.addr) ?
        RESP_SLVERR_C : (t.lock && knobs.excl_en) ? RESP_EXOKAY_C : RESP_OKAY_C;
    if (resp == RESP_EXOKAY_C) resv_set(t.id, lo, hi);
    t.rdata = new[int'(t.len) + 1];
    t.rresp = new[int'(t.len) + 1];
    t.rpois = new[int'(t.len) + 1];
    for (int unsigned n = 0; n <= t.len; n++) begin
      tb_addr_t ba = bsn_axi_txn::beat_addr(t.addr, t.len, t.size, t.burst, n);
      t.rdata[n] = mem.read_word(ba, bus_bytes);
      t.rresp[n] = resp;
      t.rpois[n] = r_poison(ba, resp, 1'b0);
    end
    t.due = cyc +
        (knobs.slow_page.exists(t.addr[39:12]) ? knobs.slow_page[t.addr[39:12]] : latency());
    rd_list.push_back(t);
    n_rd++;
  endfunction

  protected function void accept_aw();
    bsn_axi_txn t = capture(1'b1);
    t.data = new[int'(t.len) + 1];
    t.strb = new[int'(t.len) + 1];
    aw_list.push_back(t);
    n_wr++;
    while (early_data.size() != 0 && aw_list.size() != 0)
    accept_w_beat(early_data.pop_front(), early_strb.pop_front());
  endfunction

  // Atomic t with all its W beats: read, operate, write, queue R (if it returns data) and B.
  protected function void complete_atomic(bsn_axi_txn t);
    int unsigned n = bsn_axi_amo_alu::data_bytes(t.atop, t.len, t.size);
    int unsigned rb = bsn_axi_amo_alu::r_beats(t.atop, t.len);
    bit [2:0] rsize = (bsn_axi_amo_alu::is_compare(t.atop) && t.len == 0) ? t.size - 1 : t.size;
    bit [7:0] old[] = new[n];
    bit [7:0] opnd[] = new[n];
    bit [7:0] swap[] = new[n];
    bit [7:0] res[];
    bit [7:0] byte_at[tb_addr_t];
    bit err = knobs.is_err(t.addr) || !bsn_axi_amo_alu::legal_atop(t.atop);
    bsn_axi_txn r;
    n_amo++;
    for (int unsigned b = 0; b <= t.len; b++) begin
      tb_addr_t ba = bsn_axi_txn::beat_addr(t.addr, t.len, t.size, t.burst, b);
      for (int unsigned l = 0; l < bus_bytes; l++)
      if (t.strb[b][l]) byte_at[bsn_axi_txn::lane_addr(ba, l, bus_bytes)] = t.data[b][l*8+:8];
    end
    for (int unsigned k = 0; k < n; k++) begin
      tb_addr_t a = t.addr + tb_addr_t'(k);
      tb_addr_t s = (t.addr ^ tb_addr_t'(n)) + tb_addr_t'(k);
      old[k]  = mem.read(a);
      opnd[k] = byte_at.exists(a) ? byte_at[a] : 8'h00;
      swap[k] = byte_at.exists(s) ? byte_at[s] : 8'h00;
    end
    bsn_axi_amo_alu::result(t.atop, old, opnd, swap, res);
    if (!err) begin
      tb_addr_t lo = t.addr;
      tb_addr_t hi = t.addr + tb_addr_t'(n - 1);
      for (int unsigned k = 0; k < n; k++) mem.write(t.addr + tb_addr_t'(k), res[k]);
      resv_clear(lo, hi);
    end
    t.bresp = err ? RESP_SLVERR_C : RESP_OKAY_C;
    t.due   = cyc + latency();
    b_list.push_back(t);
    if (!bsn_axi_amo_alu::returns_data(t.atop)) return;
    r           = new();
    r.bus_bytes = bus_bytes;
    r.dir       = AXI_RD;
    r.id        = t.id;
    r.addr      = t.addr;
    r.len       = 8'(rb - 1);
    r.size      = rsize;
    r.burst     = BURST_INCR_C;
    r.beat_idx  = 0;
    r.rdata     = new[rb];
    r.rresp     = new[rb];
    for (int unsigned b = 0; b < rb; b++) begin
      tb_addr_t ba = bsn_axi_txn::beat_addr(r.addr, r.len, r.size, r.burst, b);
      tb_strb_t m = bsn_axi_txn::lane_mask(r.addr, r.len, r.size, r.burst, b, bus_bytes);
      r.rdata[b] = '0;
      for (int unsigned l = 0; l < bus_bytes; l++)
      if (m[l] && !err) begin
        tb_addr_t a = bsn_axi_txn::lane_addr(ba, l, bus_bytes);
        if (a >= t.addr && a < t.addr + tb_addr_t'(n)) r.rdata[b][l*8+:8] = old[a-t.addr];
      end
      r.rresp[b] = err ? RESP_SLVERR_C : RESP_OKAY_C;
    end
    r.due = cyc + latency();
    rd_list.push_back(r);
  endfunction

  protected function void complete_write(bsn_axi_txn t);
    tb_addr_t lo;
    tb_addr_t hi;
    bit       write_mem;
    if (t.atop[5:4] != 2'b00) begin
      complete_atomic(t);
      return;
    end
    t.get_footprint(lo, hi);
    if (knobs.is_err(t.addr)) begin
      t.bresp   = RESP_SLVERR_C;
      write_mem = 1'b0;
    end else if (t.lock && knobs.excl_en) begin
      write_mem = resv_match(t.id, lo, hi);
      t.bresp   = write_mem ? RESP_EXOKAY_C : RESP_OKAY_C;
      if (write_mem) n_excl_ok++;
      else n_excl_fail++;
    end else begin
      t.bresp   = RESP_OKAY_C;
      write_mem = 1'b1;
    end
    if (write_mem) begin
      for (int unsigned n = 0; n <= t.len; n++)
      mem.write_word(bsn_axi_txn::beat_addr(t.addr, t.len, t.size, t.burst, n), bus_bytes,
                     t.data[n], t.strb[n]);
      resv_clear(lo, hi);
    end
    t.due = cyc + latency();
    b_list.push_back(t);
  endfunction

  protected function void accept_w_beat(tb_data_t d, tb_strb_t s);
    bsn_axi_txn t = aw_list[0];
    t.data[t.beat_idx] = d;
    t.strb[t.beat_idx] = s;
    t.beat_idx++;
    if (t.beat_idx > t.len) begin
      void'(aw_list.pop_front());
      t.beat_idx = 0;
      complete_write(t);
    end
  endfunction

  // ---- Response selection ----------------------------------------------------------------------
  // Index of the response to send next from list, or -1: only the oldest entry of each ID is a
  // candidate, and only once its latency has passed.
  protected function int pick(ref bsn_axi_txn list[$], input bit allow_batch_hold);
    bit seen      [tb_id_t];
    int cand      [      $];
    int ready_cnt;
    int chosen;
    foreach (list[i]) begin
      if (!seen.exists(list[i].id)) begin
        seen[list[i].id] = 1'b1;
        if (list[i].due <= cyc) cand.push_back(i);
      end
    end
    if (cand.size() == 0) return -1;
    if (allow_batch_hold && knobs.batch_n != 0) begin
      ready_cnt = cand.size();
      if (ready_cnt < knobs.batch_n && cyc - list[cand[0]].due < knobs.batch_wait) return -1;
    end
    case (knobs.order)
      SUB_ORDER_FIFO: chosen = cand[0];
      SUB_ORDER_REVERSE: chosen = cand[cand.size()-1];
      default: chosen = cand[$urandom_range(cand.size()-1)];
    endcase
    if (chosen != cand[0]) n_reordered++;
    return chosen;
  endfunction

  protected task drive_r();
    int         i;
    bsn_axi_txn t;
    // A burst under way continues unless the knobs ask for interleaving; a new burst (or, when
    // interleaving, any beat) is picked among the candidates.
    if (cur_r != null && cur_r.beat_idx != 0 && !knobs.interleave_r) t = cur_r;
    else begin
      i = pick(rd_list, cur_r == null || cur_r.beat_idx == 0);
      if (i < 0) begin
        vif.rvalid <= 1'b0;
        cur_r = null;
        return;
      end
      t = rd_list[i];
      if (cur_r != null && cur_r.beat_idx != 0 && t != cur_r) n_interleaved++;
    end
    cur_r = t;
    vif.rid    <= t.id;
    vif.rdata  <= t.rdata[t.beat_idx];
    vif.rresp  <= t.rresp[t.beat_idx];
    vif.rlast  <= (t.beat_idx == t.len);
    vif.rvalid <= 1'b1;
    if (pois_vif != null)
      pois_vif.rpoison <= (t.beat_idx < t.rpois.size()) ? t.rpois[t.beat_idx] : 2'b00;
  endtask

  protected task drive_b();
    int i = pick(b_list, 1'b1);
    if (i < 0) begin
      vif.bvalid <= 1'b0;
      cur_b = null;
      return;
    end
    cur_b = b_list[i];
    vif.bid    <= cur_b.id;
    vif.bresp  <= cur_b.bresp;
    vif.bvalid <= 1'b1;
  endtask

  protected function void remove(ref bsn_axi_txn list[$], input bsn_axi_txn t);
    foreach (list[i])
    if (list[i] == t) begin
      list.delete(i);
      return;
    end
  endfunction

  protected task step();
    bit r_busy;
    bit b_busy;
    if (cif.rst === 1'b1) begin
      reset_seen = 1'b1;
      flush();
      idle();
      return;
    end
    // Idle until the port's first reset.
    if (!reset_seen) return;
    cyc++;
    // Handshakes of the edge.
    if (vif.arvalid && vif.arready) accept_ar();
    if (vif.awvalid && vif.awready) accept_aw();
    if (vif.wvalid && vif.wready) begin
      if (aw_list.size() != 0) accept_w_beat(vif.wdata, vif.wstrb);
      else begin
        early_data.push_back(vif.wdata);
        early_strb.push_back(vif.wstrb);
      end
    end
    r_busy = (cur_r != null) && vif.rvalid && !vif.rready;
    if (cur_r != null && vif.rvalid && vif.rready) begin
      cur_r.beat_idx++;
      if (cur_r.beat_idx > cur_r.len) begin
        remove(rd_list, cur_r);
        cur_r = null;
      end
      r_gap = knobs.tim.gap();
    end
    b_busy = (cur_b != null) && vif.bvalid && !vif.bready;
    if (cur_b != null && vif.bvalid && vif.bready) begin
      remove(b_list, cur_b);
      cur_b = null;
      b_gap = knobs.tim.gap();
    end
    // READY of the next cycle (all low while the knobs hold them).
    if (knobs.ready_hold != 0) begin
      knobs.ready_hold--;
      vif.arready <= 1'b0;
      vif.awready <= 1'b0;
      vif.wready  <= 1'b0;
    end else begin
      vif.arready <= (rd_list.size() < knobs.max_rd_out) && knobs.tim.ready(ar_stall);
      vif.awready <= (aw_list.size() + b_list.size() < knobs.max_wr_out) && knobs.tim.ready(
          aw_stall
      );
      vif.wready <= (aw_list.size() != 0 || knobs.w_before_aw) && knobs.tim.ready(w_stall);
    end
    // Responses: hold a VALID that waits for READY, else pick the next beat.
    if (!r_busy) begin
      if (r_gap != 0) begin
        r_gap--;
        vif.rvalid <= 1'b0;
        if (cur_r != null && cur_r.beat_idx == 0) cur_r = null;
      end else drive_r();
    end
    if (!b_busy) begin
      if (b_gap != 0) begin
        b_gap--;
        vif.bvalid <= 1'b0;
      end else drive_b();
    end
  endtask
endclass
