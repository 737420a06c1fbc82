// bsn_rob_tb_sb: independent model of the reorder buffer's outputs, from the specification.
// Per AXI ID and direction it keeps the transactions in allocation order (the order of their
// first parts); every R beat must be the next beat of the oldest open read of its ID, with the
// data and RRESP that the network model sent (rdata 0 and DECERR for a local DECERR part), RLAST
// exactly on the last beat of the transaction, and not before the beat reached the unit. Every B
// must be the oldest write of its ID, after all its parts completed, with the merge of their
// codes (DECERR > SLVERR > OKAY, EXOKAY only if all parts EXOKAY). Per direction and stream the
// allocated slots retire in order: R one cycle after the handshake of the slot's last beat, the
// last part of a write one cycle after its B, other write parts after their response. The free
// map gives the expected offer in every cycle: the lowest free slot, valid while one is free,
// a slot busy from the cycle after its allocation and free from the cycle after its retirement.
// R interleaving: after a beat that is not RLAST, a beat of another ID may only follow when the
// open burst's next beat is missing; this is checked where the timing allows a safe bound.
class bsn_rob_tb_sb;
  bsn_rob_tb_cfg cfg;
  bsn_rob_tb_txn rq[MAX_IDS][$];
  bsn_rob_tb_txn bq[MAX_IDS][$];
  bsn_rob_tb_part sq[NUM_DIRS][MAX_STREAMS][$];
  bsn_rob_tb_part slot_part[MAX_ENTRIES];
  bsn_rob_tb_part slot_prev[MAX_ENTRIES];  // last part that retired from each slot
  bsn_rob_tb_part exp_ret_r;  // slot whose last beat was handed over this cycle
  bsn_rob_tb_part exp_ret_b;  // last part of the write whose B was handed over this cycle
  bsn_rob_tb_txn last_r_txn;  // transaction of the previous R beat
  int unsigned rready_run = 0;  // consecutive cycles with rready high, this one included
  int unsigned open_txns = 0;
  int unsigned busy_slots = 0;

  // Statistics
  longint r_beats = 0;
  longint b_resps = 0;
  longint r_txns = 0;
  longint retires_r = 0;
  longint retires_b = 0;
  longint allocs = 0;
  longint interleaves = 0;
  longint interleaves_checked = 0;
  longint b_code_cnt[4];
  longint r_code_cnt[4];
  longint max_busy = 0;
  longint last_progress = 0;  // cycle of the last allocation, handshake or retirement
  longint both_retires = 0;  // cycles with retire_r and retire_b
  longint alloc_two_frees = 0;  // cycles with an allocation and both retire pulses

  function new(bsn_rob_tb_cfg cfg);
    this.cfg = cfg;
    flush();
  endfunction

  // Forget everything (reset of the unit).
  function void flush();
    foreach (rq[i]) rq[i].delete();
    foreach (bq[i]) bq[i].delete();
    for (int d = 0; d < NUM_DIRS; d++) for (int s = 0; s < MAX_STREAMS; s++) sq[d][s].delete();
    foreach (slot_part[i]) slot_part[i] = null;
    foreach (slot_prev[i]) slot_prev[i] = null;
    exp_ret_r  = null;
    exp_ret_b  = null;
    last_r_txn = null;
    open_txns  = 0;
    busy_slots = 0;
  endfunction

  function data_t flit_mask();
    return (cfg.flit_w >= MAX_FLIT_W) ? '1 : ((data_t'(1) << cfg.flit_w) - 1);
  endfunction

  // Offer of cycle c, from the free map after the events of the cycles before c.
  function void check_offer(const ref rob_smp_t s, input longint c);
    bit          exp_valid;
    int unsigned exp_slot;
    exp_valid = 1'b0;
    exp_slot  = 0;
    for (int unsigned i = 0; i < cfg.entries; i++) begin
      if (slot_part[i] == null) begin
        exp_valid = 1'b1;
        exp_slot  = i;
        break;
      end
    end
    if (s.free_valid && s.free_slot < MAX_ENTRIES && slot_prev[s.free_slot] != null) begin
      if (slot_prev[s.free_slot].reoffer_cycle < 0) slot_prev[s.free_slot].reoffer_cycle = c;
    end
    if (s.free_valid != exp_valid) begin
      tb_error($sformatf(
               "free_valid = %0d, expected %0d (%0d of %0d slots busy)",
               s.free_valid,
               exp_valid,
               busy_slots,
               cfg.entries
               ), "offer_valid");
    end else if (exp_valid && s.free_slot != exp_slot) begin
      if (slot_part[s.free_slot] != null) begin
        tb_error($sformatf(
                 "free_slot = %0d is busy (%s); lowest free slot is %0d",
                 s.free_slot,
                 slot_part[s.free_slot].name(),
                 exp_slot
                 ), "offer_busy");
      end else begin
        tb_error($sformatf(
                 "free_slot = %0d, expected the lowest free slot %0d", s.free_slot, exp_slot),
                 "offer_lowest");
      end
    end
  endfunction

  function void on_alloc(bsn_rob_tb_part p, longint c);
    if (slot_part[p.slot] != null) begin
      tb_error(
          $sformatf(
          "slot %0d allocated for %s while busy with %s", p.slot, p.name(), slot_part[p.slot].name()
          ), "alloc_busy");
    end else begin
      busy_slots++;
    end
    slot_part[p.slot] = p;
    p.alloc_cycle     = c;
    sq[p.write][p.stream].push_back(p);
    if (p.idx == 0) begin
      if (p.write) bq[p.id].push_back(p.txn);
      else rq[p.id].push_back(p.txn);
      open_txns++;
    end
    allocs++;
    if (busy_slots > max_busy) max_busy = busy_slots;
    last_progress = c;
  endfunction

  function void on_lerr(bsn_rob_tb_part p, longint c);
    if (p.done_cycle >= 0) tb_error($sformatf("second completion of %s", p.name()));
    p.done_cycle = c;
  endfunction

  function void free_part(bsn_rob_tb_part p, longint c);
    p.retired         = 1'b1;
    p.retire_cycle    = c;
    slot_prev[p.slot] = p;
    if (slot_part[p.slot] == p) begin
      slot_part[p.slot] = null;
      busy_slots--;
    end
    last_progress = c;
  endfunction

  // Retire pulses of cycle c against the handshakes of cycle c-1.
  function void check_retire(const ref rob_smp_t s, input longint c);
    bsn_rob_tb_part p;
    if (s.retire_r_valid && s.retire_b_valid) begin
      both_retires++;
      if (s.alloc_valid) alloc_two_frees++;
    end
    if (s.retire_r_valid) begin
      retires_r++;
      if (s.retire_r_stream >= cfg.streams || sq[DIR_R][s.retire_r_stream].size() == 0) begin
        tb_error($sformatf(
                 "retire_r of R stream %0d, which has no outstanding slot", s.retire_r_stream),
                 "retire_r_spurious");
      end else begin
        p = sq[DIR_R][s.retire_r_stream].pop_front();
        if (p != exp_ret_r) begin
          tb_error($sformatf(
                   "retire_r of %s: %0d of %0d beats handed over, last handshake in cycle %0d (%s)",
                   p.name(),
                   p.released,
                   p.beats(),
                   p.last_hs_cycle,
                   "expected one cycle after the handshake of the slot's last beat"
                   ), "retire_r");
        end
        free_part(p, c);
      end
    end
    if (exp_ret_r != null && !(s.retire_r_valid && exp_ret_r.retired)) begin
      tb_error($sformatf(
               "no retire_r of %s in the cycle after its last beat's handshake", exp_ret_r.name()),
               "retire_r_missing");
    end
    exp_ret_r = null;
    if (s.retire_b_valid) begin
      retires_b++;
      if (s.retire_b_stream >= cfg.streams || sq[DIR_B][s.retire_b_stream].size() == 0) begin
        tb_error($sformatf(
                 "retire_b of B stream %0d, which has no outstanding slot", s.retire_b_stream),
                 "retire_b_spurious");
      end else begin
        p = sq[DIR_B][s.retire_b_stream].pop_front();
        if (p.last && p != exp_ret_b) begin
          tb_error($sformatf(
                   "retire_b of %s, the last part, with its B in cycle %0d (%s)",
                   p.name(),
                   p.txn.b_cycle,
                   "expected one cycle after the B handshake"
                   ), "retire_b_last");
        end else if (!p.last && (p.done_cycle < 0 || p.done_cycle >= c)) begin
          tb_error($sformatf(
                   "retire_b of %s before its response (response cycle %0d)", p.name(), p.done_cycle
                   ), "retire_b_early");
        end
        free_part(p, c);
      end
    end
    if (exp_ret_b != null && !(s.retire_b_valid && exp_ret_b.retired)) begin
      tb_error($sformatf("no retire_b of %s in the cycle after its B handshake", exp_ret_b.name()),
               "retire_b_missing");
    end
    exp_ret_b = null;
  endfunction

  function void check_r(const ref rob_smp_t s, input longint c);
    bsn_rob_tb_txn  t;
    bsn_rob_tb_part p;
    int unsigned    b;
    int unsigned    k;
    bit             exp_last;
    data_t          m;
    rready_run = s.rready ? rready_run + 1 : 0;
    if (!s.rvalid) return;
    if (s.rid < MAX_IDS && rq[s.rid].size() > 0) begin
      t = rq[s.rid][0];
      if (t.first_rvalid_cycle < 0 && t.rel_beats == 0) t.first_rvalid_cycle = c;
    end
    if (!s.rready) return;
    r_beats++;
    r_code_cnt[s.rresp]++;
    last_progress = c;
    if (s.rid >= MAX_IDS || rq[s.rid].size() == 0) begin
      tb_error($sformatf("R beat of ID %0d with no outstanding read of that ID", s.rid), "r_noid");
      return;
    end
    t = rq[s.rid][0];
    b = t.rel_beats;
    p = t.part_of_beat(b);
    if (p == null || p.slot < 0) begin
      tb_error($sformatf("R beat %0d of %s before its part was allocated", b, t.name()),
               "r_unalloc");
      return;
    end
    k = b - p.ofs;
    if (p.avail_cycle(k) < 0) begin
      tb_error($sformatf("R beat %0d (beat %0d of %s) handed over before it arrived", b, k, p.name()
               ), "r_early");
    end else if (p.avail_cycle(k) >= c) begin
      tb_error($sformatf(
               "R beat %0d (beat %0d of %s) on R in its arrival cycle %0d",
               b,
               k,
               p.name(),
               p.avail_cycle(
                   k
               )
               ), "r_early");
    end
    m = flit_mask();
    if ((s.rdata & m) != (p.exp_data(k) & m)) begin
      tb_error($sformatf(
               "RDATA of beat %0d of %s (beat %0d of %s): got %h, expected %h",
               b,
               t.name(),
               k,
               p.name(),
               s.rdata & m,
               p.exp_data(
                   k
               ) & m
               ), "r_data");
    end
    if (s.rresp != p.exp_rresp(k)) begin
      tb_error($sformatf(
               "RRESP of beat %0d of %s: got %s, expected %s",
               b,
               t.name(),
               resp_name(
                   s.rresp
               ),
               resp_name(
                   p.exp_rresp(k)
               )
               ), "r_resp");
    end
    exp_last = (b == t.nbeats - 1);
    if (s.rlast != exp_last) begin
      tb_error($sformatf("RLAST = %0d on beat %0d of %s (%0d beats)", s.rlast, b, t.name(), t.nbeats
               ), "r_last");
    end
    check_interleave(t, c);
    p.r_cycle[k] = c;
    p.released++;
    if (p.released == p.beats()) begin
      p.last_hs_cycle = c;
      exp_ret_r       = p;
    end
    t.rel_beats++;
    if (t.rel_beats == t.nbeats) begin
      t.done = 1'b1;
      void'(rq[s.rid].pop_front());
      open_txns--;
      r_txns++;
    end
    last_r_txn = t;
  endfunction

  // A beat of transaction t follows a beat of an open burst of another ID. This is allowed only
  // when the open burst's next beat is missing. Where rready was high for the last ten cycles,
  // the release decision of this beat lies within the last six cycles (R output queue of four),
  // so a next beat that reached the unit ten or more cycles ago was ready at that decision.
  function void check_interleave(bsn_rob_tb_txn t, longint c);
    bsn_rob_tb_txn  o;
    bsn_rob_tb_part q;
    int unsigned    nb;
    longint         a;
    o = last_r_txn;
    if (o == null || o == t || o.done) return;
    interleaves++;
    if (!cfg.check_interleave || rready_run < 10) return;
    interleaves_checked++;
    nb = o.rel_beats;
    q  = o.part_of_beat(nb);
    if (q == null || q.slot < 0) return;
    a = q.avail_cycle(nb - q.ofs);
    if (a >= 0 && a <= c - 10) begin
      tb_error($sformatf(
               {
                 "R beat of %s interleaved into open burst %s, whose next beat %0d ",
                 "arrived in cycle %0d (rready high for %0d cycles)"
               },
               t.name(),
               o.name(),
               nb,
               a,
               rready_run
               ), "r_interleave");
    end
  endfunction

  function void check_b(const ref rob_smp_t s, input longint c);
    bsn_rob_tb_txn       t;
    bit            [1:0] exp;
    bit                  complete;
    if (!s.bvalid) return;
    if (s.bid < MAX_IDS && bq[s.bid].size() > 0) begin
      t = bq[s.bid][0];
      if (t.first_bvalid_cycle < 0) t.first_bvalid_cycle = c;
    end
    if (!s.bready) return;
    b_resps++;
    last_progress = c;
    if (s.bid >= MAX_IDS || bq[s.bid].size() == 0) begin
      tb_error($sformatf("B of ID %0d with no outstanding write of that ID", s.bid), "b_noid");
      return;
    end
    t        = bq[s.bid].pop_front();
    complete = t.all_allocated();
    exp      = RESP_EXOKAY;
    foreach (t.parts[i]) begin
      if (t.parts[i].done_cycle < 0 || t.parts[i].done_cycle >= c) complete = 1'b0;
      exp = resp_merge(axi_resp_e'(exp), axi_resp_e'(t.parts[i].exp_wresp()));
    end
    if (!complete) begin
      tb_error($sformatf("B of %s before all its parts completed", t.name()), "b_early");
    end
    if (s.bresp != exp) begin
      tb_error($sformatf(
               "BRESP of %s: got %s, expected %s (merged over its parts)",
               t.name(),
               resp_name(
                   s.bresp
               ),
               resp_name(
                   exp
               )
               ), "b_resp");
    end
    b_code_cnt[exp]++;
    t.b_cycle = c;
    t.done    = 1'b1;
    open_txns--;
    exp_ret_b = t.parts[t.parts.size()-1];
  endfunction

  function bit all_done();
    return open_txns == 0 && busy_slots == 0 && exp_ret_r == null && exp_ret_b == null;
  endfunction

  // What is still outstanding, for a hang or end-of-test report.
  function void report_outstanding();
    int unsigned n;
    n = 0;
    for (int unsigned i = 0; i < cfg.entries; i++) begin
      if (slot_part[i] != null && n < 12) begin
        bsn_rob_tb_part p;
        p = slot_part[i];
        $display("INFO  busy: %s allocated in cycle %0d, %0d beats handed over, done %0d",
                 p.name(), p.alloc_cycle, p.released, p.done_cycle);
        n++;
      end
    end
  endfunction

  function void final_check();
    if (open_txns != 0) tb_error($sformatf("%0d transactions never completed", open_txns));
    if (busy_slots != 0) tb_error($sformatf("%0d slots never retired", busy_slots));
    for (int d = 0; d < NUM_DIRS; d++) begin
      for (int s = 0; s < MAX_STREAMS; s++) begin
        if (sq[d][s].size() != 0) begin
          tb_error(
              $sformatf(
              "%s stream %0d: %0d slots never retired", (d == DIR_R) ? "R" : "B", s, sq[d][s].size()
              ));
        end
      end
    end
    if (!all_done()) report_outstanding();
  endfunction

  function void print_stats();
    $display(
        "INFO  scoreboard: %0d allocations, %0d read bursts, %0d R beats, %0d B, %0d/%0d retired",
        allocs, r_txns, r_beats, b_resps, retires_r, retires_b);
    $display("INFO  scoreboard: R interleaves %0d (%0d under the rule check), most slots busy %0d",
             interleaves, interleaves_checked, max_busy);
    $display(
        "INFO  scoreboard: %0d cycles with retire_r and retire_b, %0d of them with an allocation",
        both_retires, alloc_two_frees);
    $display("INFO  scoreboard: merged BRESP OKAY %0d EXOKAY %0d SLVERR %0d DECERR %0d",
             b_code_cnt[0], b_code_cnt[1], b_code_cnt[2], b_code_cnt[3]);
    $display("INFO  scoreboard: RRESP OKAY %0d EXOKAY %0d SLVERR %0d DECERR %0d", r_code_cnt[0],
             r_code_cnt[1], r_code_cnt[2], r_code_cnt[3]);
  endfunction
endclass
