// bsn_rob_tb_req_drv: the request side of the initiator NI as the slot interface contract
// describes it. Per direction an ID tracker of STREAMS slots (one AXI ID per tracker slot while
// it has outstanding packets; a tracker slot is reusable once all its packets retired, as seen
// on retire_r / retire_b); a transaction is admitted in arrival order per direction when its ID
// has a tracker slot or a free one exists. Its parts take consecutive slots of its stream; up to
// max_active transactions per direction (on different streams) allocate at the same time, one
// packet per cycle at most. alloc_valid is alloc_req && free_valid, so the offered slot is taken
// in the cycle it is offered. alloc_len of a write is random (the unit ignores it). A local
// DECERR write part gets lerr_valid after a random delay, one per cycle at most.
class bsn_rob_tb_req_drv;
  bsn_rob_tb_cfg cfg;
  bsn_rob_tb_port_base port;
  bsn_rob_tb_sb sb;
  bsn_rob_tb_net net;
  bsn_rob_tb_txn wait_q[NUM_DIRS][$];  // not yet admitted
  bsn_rob_tb_txn active[$];  // admitted, parts left to allocate
  int unsigned trk_id[NUM_DIRS][MAX_STREAMS];
  int unsigned trk_cnt[NUM_DIRS][MAX_STREAMS];  // allocated, not retired packets
  bit trk_open[NUM_DIRS][MAX_STREAMS];  // a transaction is allocating
  bsn_rob_tb_part req_part;  // part requested in the next cycle
  bsn_rob_tb_part lerr_q[$];  // local DECERR writes waiting for lerr_valid
  bsn_rob_tb_part lerr_part;  // lerr_valid driven in the next cycle
  bit enable = 1'b1;  // 0: no new allocation (tests)
  bit free_valid_seen;
  // Statistics
  longint allocs = 0;
  longint req_cycles = 0;  // cycles with alloc_req
  longint full_stalls = 0;  // cycles with alloc_req and free_valid low
  longint trk_stalls = 0;  // cycles the oldest transaction waited for a tracker slot

  function new(bsn_rob_tb_cfg cfg, bsn_rob_tb_port_base port, bsn_rob_tb_sb sb, bsn_rob_tb_net net);
    this.cfg  = cfg;
    this.port = port;
    this.sb   = sb;
    this.net  = net;
    flush();
  endfunction

  function void flush();
    for (int d = 0; d < NUM_DIRS; d++) begin
      wait_q[d].delete();
      for (int s = 0; s < MAX_STREAMS; s++) begin
        trk_cnt[d][s]  = 0;
        trk_open[d][s] = 1'b0;
      end
    end
    active.delete();
    lerr_q.delete();
    req_part  = null;
    lerr_part = null;
  endfunction

  function void push(bsn_rob_tb_txn t);
    wait_q[t.write].push_back(t);
  endfunction

  function bit idle();
    return wait_q[0].size() == 0 && wait_q[1].size() == 0 && active.size() == 0 &&
        lerr_q.size() == 0 && req_part == null && lerr_part == null;
  endfunction

  function int unsigned pending();
    return wait_q[0].size() + wait_q[1].size() + active.size();
  endfunction

  // Tracker slot for transaction t, or -1 when it must wait.
  function int find_stream(bsn_rob_tb_txn t);
    int unsigned d;
    d = t.write;
    for (int s = 0; s < cfg.streams; s++) begin
      if ((trk_cnt[d][s] > 0 || trk_open[d][s]) && trk_id[d][s] == t.id) begin
        return trk_open[d][s] ? -1 : s;
      end
    end
    for (int s = 0; s < cfg.streams; s++) begin
      if (trk_cnt[d][s] == 0 && !trk_open[d][s]) return s;
    end
    return -1;
  endfunction

  function void admit();
    int          s;
    int unsigned n;
    for (int d = 0; d < NUM_DIRS; d++) begin
      n = 0;
      foreach (active[i]) if (active[i].write == d) n++;
      while (wait_q[d].size() > 0 && n < cfg.max_active) begin
        s = find_stream(wait_q[d][0]);
        if (s < 0) begin
          trk_stalls++;
          break;
        end
        wait_q[d][0].stream = s;
        foreach (wait_q[d][0].parts[i]) wait_q[d][0].parts[i].stream = s;
        trk_id[d][s]   = wait_q[d][0].id;
        trk_open[d][s] = 1'b1;
        active.push_back(wait_q[d].pop_front());
        n++;
      end
    end
  endfunction

  function void on_retire(int unsigned d, int unsigned s);
    if (s >= cfg.streams || trk_cnt[d][s] == 0) begin
      tb_error($sformatf(
               "retire on %s stream %0d with no outstanding packet in the ID tracker",
               (d == DIR_R) ? "R" : "B",
               s
               ), "trk_retire");
      return;
    end
    trk_cnt[d][s]--;
  endfunction

  // Events of cycle c: allocation, lerr_valid, retirements.
  function void observe(const ref rob_smp_t s, input longint c);
    bsn_rob_tb_part p;
    bsn_rob_tb_txn  t;
    if (s.alloc_valid != (s.alloc_req && s.free_valid)) begin
      tb_error("alloc_valid differs from alloc_req && free_valid");
    end
    if (req_part != null) begin
      req_cycles++;
      if (!s.free_valid) full_stalls++;
    end
    if (req_part != null && s.alloc_valid) begin
      p             = req_part;
      t             = p.txn;
      p.slot        = s.free_slot;
      p.gen         = s.free_gen;
      p.alloc_cycle = c;
      sb.on_alloc(p, c);
      net.on_alloc(p, c);
      trk_cnt[p.write][p.stream]++;
      allocs++;
      if (p.decerr && p.write) begin
        p.lerr_due = c + longint'($urandom_range(cfg.lerr_delay_max, 1));
        lerr_q.push_back(p);
      end
      t.next_part++;
      if (t.all_allocated()) begin
        trk_open[t.write][t.stream] = 1'b0;
        foreach (active[i]) begin
          if (active[i] == t) begin
            active.delete(i);
            break;
          end
        end
      end
      req_part = null;
    end
    if (lerr_part != null) begin
      if (!s.lerr_valid || s.lerr_slot != lerr_part.slot) tb_error("lerr_valid not as driven");
      sb.on_lerr(lerr_part, c);
      lerr_part = null;
    end
    if (s.retire_r_valid) on_retire(DIR_R, s.retire_r_stream);
    if (s.retire_b_valid) on_retire(DIR_B, s.retire_b_stream);
  endfunction

  // Requests of cycle c + 1.
  function void drive(longint c);
    bsn_rob_tb_part p;
    int             best;
    admit();
    // A request that was not taken (no free slot) stays; a new one is chosen otherwise.
    if (req_part == null && enable && active.size() > 0 && !chance(cfg.alloc_gap_pct)) begin
      bsn_rob_tb_txn t;
      t        = active[$urandom_range(active.size()-1, 0)];
      req_part = t.parts[t.next_part];
    end
    p = req_part;
    if (p != null) begin
      // A read slot ignores the B count: it is random there.
      port.put_alloc(1'b1, p.write, p.id, p.stream, p.write ? $urandom_range(15, 0) : p.len, p.last,
                     p.decerr, p.write ? p.bcnt : $urandom_range(31, 0));
    end else begin
      port.put_alloc(1'b0, 1'($urandom()), $urandom(), $urandom(), $urandom(), 1'($urandom()),
                     1'($urandom()), $urandom_range(31, 0));
    end
    // lerr_valid for the waiting part whose delay is over, the oldest due first.
    best = -1;
    foreach (lerr_q[i]) begin
      if (lerr_q[i].lerr_due <= c + 1 && (best < 0 || lerr_q[i].lerr_due < lerr_q[best].lerr_due))
      begin
        best = i;
      end
    end
    if (best >= 0) begin
      lerr_part = lerr_q[best];
      lerr_q.delete(best);
      port.put_lerr(1'b1, lerr_part.slot);
    end else begin
      port.put_lerr(1'b0, $urandom());
    end
  endfunction
endclass
