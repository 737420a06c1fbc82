// bsn_cong_ref: reference model of one congestion monitor, written from the router
// specification (section "Adaptive response routing", congestion monitor).
// Per VC a queue of the timestamps of the flits that took a credit; a returned credit pops the
// oldest one and gives the interval (timestamp - stamp) mod 2**CONG_TS_W, saturated at
// 2**CONG_W - 1; a return on an empty queue gives none. The port keeps its last CONG_WINDOW
// intervals in return order; after reset they are zero. The value seen in cycle t is
// max(0, (sum of the window of the returns up to cycle t-3) >> 3 - base of cycle t-1), and zero
// in the cycle after a reset cycle. The model is stepped once per cycle with that cycle's inputs
// and answers the value expected in the next cycle. It is written from these statements, not
// from any pipeline structure.
class bsn_cong_ref;
  typedef struct {
    longint      cycle;
    int unsigned ival;
  } ret_t;

  int unsigned     vc_depth;
  int unsigned     stamps            [NUM_VCS] [$];
  ret_t            rets              [      $];
  // Statistics of the stimulus that reached the model (for the tests' coverage checks).
  longint unsigned n_ret;
  longint unsigned n_ret_empty;
  longint unsigned n_sat;
  longint unsigned n_take_ret_same;
  longint unsigned n_take_ret_full;
  longint unsigned n_out_of_order;
  longint unsigned n_full;
  longint unsigned n_resets;
  longint unsigned n_reset_in_flight;
  longint          last_ret_cycle                   = -100;
  longint unsigned take_seq          [NUM_VCS] [$];
  longint unsigned seq;

  function new(int unsigned vc_depth);
    this.vc_depth = vc_depth;
    clear();
  endfunction

  function void clear();
    for (int v = 0; v < NUM_VCS; v++) begin
      stamps[v].delete();
      take_seq[v].delete();
    end
    rets.delete();
  endfunction

  function int unsigned outstanding(int v);
    return stamps[v].size();
  endfunction

  // The interval the specification defines for a credit returned at timestamp ts_ret for a flit
  // stamped at ts_take.
  static function int unsigned interval(int unsigned ts_ret, int unsigned ts_take);
    int unsigned d;
    d = (ts_ret + (1 << CONG_TS_W) - ts_take) % (1 << CONG_TS_W);
    return (d > (1 << CONG_W) - 1) ? (1 << CONG_W) - 1 : d;
  endfunction

  // One cycle of inputs; returns the value expected in the next cycle.
  function int unsigned step(longint cycle, bit rst, int unsigned ts, bit [NUM_VCS-1:0] take,
                             bit [NUM_VCS-1:0] ret, int unsigned base);
    int unsigned sum;
    int unsigned n;
    int unsigned avg;
    if (rst) begin
      n_resets++;
      if (cycle - last_ret_cycle <= 3) n_reset_in_flight++;
      clear();
      return 0;
    end
    // Returns first: a credit returned in the cycle of a take pops a stamp taken earlier.
    for (int v = 0; v < NUM_VCS; v++) begin
      if (!ret[v]) continue;
      if (stamps[v].size() == 0) begin
        n_ret_empty++;
        continue;
      end
      begin
        ret_t            r;
        int unsigned     st;
        longint unsigned sq;
        st = stamps[v].pop_front();
        sq = take_seq[v].pop_front();
        // A credit of an older flit of another VC is still out: returned out of VC order.
        for (int u = 0; u < NUM_VCS; u++) begin
          if (u != v && take_seq[u].size() != 0 && take_seq[u][0] < sq) begin
            n_out_of_order++;
            break;
          end
        end
        r.cycle = cycle;
        r.ival  = interval(ts, st);
        if ((ts + (1 << CONG_TS_W) - st) % (1 << CONG_TS_W) > (1 << CONG_W) - 1) n_sat++;
        if (take[v]) begin
          n_take_ret_same++;
          if (stamps[v].size() + 1 == vc_depth) n_take_ret_full++;
        end
        rets.push_back(r);
        n_ret++;
        last_ret_cycle = cycle;
      end
    end
    for (int v = 0; v < NUM_VCS; v++) begin
      if (!take[v]) continue;
      if (stamps[v].size() >= vc_depth) begin
        tb_error(
            $sformatf(
            "cong_ref: stimulus takes a credit of VC %0d with %0d outstanding", v, stamps[v].size()
            ));
      end
      stamps[v].push_back(ts);
      take_seq[v].push_back(seq++);
      if (stamps[v].size() == vc_depth) n_full++;
    end
    while (rets.size() > CONG_WINDOW + 4) void'(rets.pop_front());
    // Window of the value of cycle+1: returns up to cycle-2, the last CONG_WINDOW of them.
    sum = 0;
    n   = 0;
    for (int i = rets.size() - 1; i >= 0 && n < CONG_WINDOW; i--) begin
      if (rets[i].cycle <= cycle - 2) begin
        sum += rets[i].ival;
        n++;
      end
    end
    avg = sum >> CONG_WINDOW_LOG2;
    return (avg > base) ? avg - base : 0;
  endfunction
endclass
