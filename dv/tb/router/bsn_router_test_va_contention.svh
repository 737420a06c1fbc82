// va_contention: several input VCs request output VCs of the same output port in the same cycle.
// Each round injects one packet per legal input of one output port in the same cycle, all on
// the VC class of the round: responses on the adaptive VC 3 (candidates VC 2 and VC 3 of the
// port, the case that the centralized priority manager coordinates), requests half on VC 0 and
// half on VC 1, or a mix of escape and adaptive responses. With both output VCs of the virtual
// network free, allocation must find the matching of two winners: heads on both output VCs
// leave within VA_WINDOW cycles of the first head, and the output stays busy (at least
// MIN_UTIL of the cycles from the first head to the last tail, credits returned at once, scaled
// down when VC_DEPTH is below the 3-cycle credit loop of a router output). All
// packets of a round have one QoS level, so switch allocation alternates between the two
// allocated VCs instead of ranking one above the other.
class bsn_router_test_va_contention extends bsn_router_test;
  localparam int VA_WINDOW = 2;
  localparam real MIN_UTIL = 0.85;
  int unsigned rounds      = 40;
  longint      both_used;
  longint      window_max;

  function new(bsn_router_env env);
    super.new(env);
  endfunction

  virtual task run();
    port_e       o;
    port_e       ins       [        $];
    int unsigned dst       [NUM_PORTS];
    int unsigned best;
    real         util_need;
    best = 0;
    for (int c = 0; c < NUM_PORTS; c++) begin
      port_e cand[$];
      for (int i = 0; i < NUM_PORTS; i++) begin
        int unsigned d[$];
        // Destinations whose only productive port is c, so that adaptive responses contend there.
        env.dsts_to_vc(port_e'(i), port_e'(c), VC_RSP_ADAPTIVE, d);
        if (d.size() != 0) cand.push_back(port_e'(i));
      end
      if (cand.size() > best) begin
        best = cand.size();
        o    = port_e'(c);
        ins  = cand;
      end
    end
    // One VC alone sustains VC_DEPTH flits per credit loop of 3 cycles here (output register,
    // credit from the receiver in the next cycle, usable in the cycle it arrives, two cycles to
    // the output register again); two VCs share the output.
    util_need = MIN_UTIL * ((env.vc_depth >= 3) ? 1.0 : real'(env.vc_depth) / 3.0);
    $display("va_contention: output %s with %0d inputs", o.name(), ins.size());
    env.set_rcv_delay(0, 0);
    window_max = 0;
    for (int r = 0; r < rounds; r++) begin
      bsn_link_pkt pk         [      $];
      vc_t         vcs        [      $];
      int unsigned nflits;
      longint      first_head;
      longint      last_tail;
      longint      head_at    [NUM_VCS];
      longint      w;
      int unsigned kind;
      int unsigned qos;
      kind   = r % 3;
      qos    = $urandom_range(3);
      nflits = 0;
      foreach (ins[j]) begin
        int unsigned d [$];
        vc_t         v;
        case (kind)
          0: v = VC_RSP_ADAPTIVE;
          1: v = (j % 2 == 0) ? VC_REQ_NORMAL : VC_REQ_HIGH;
          default: v = (j == 0) ? VC_RSP_ESCAPE : VC_RSP_ADAPTIVE;
        endcase
        env.dsts_to_vc(ins[j], o, v, d);
        pk.push_back(
            env.make_pkt(
            ins[j], d[$urandom_range(d.size()-1)], v, $urandom_range(env.vc_depth + 2, 2), qos));
        nflits += pk[$].nflits();
      end
      foreach (pk[j]) env.drv[ins[j]].push(pk[j]);
      env.drain(2000);
      env.wait_cycles(4);
      first_head = -1;
      last_tail  = -1;
      for (int v = 0; v < NUM_VCS; v++) head_at[v] = -1;
      foreach (pk[j]) begin
        if (first_head < 0 || pk[j].arr_cycle < first_head) first_head = pk[j].arr_cycle;
        if (pk[j].arr_tail_cycle > last_tail) last_tail = pk[j].arr_tail_cycle;
        if (head_at[pk[j].arr_vc] < 0 || pk[j].arr_cycle < head_at[pk[j].arr_vc]) begin
          head_at[pk[j].arr_vc] = pk[j].arr_cycle;
        end
      end
      // Both output VCs of the round's virtual network.
      begin
        int unsigned vn;
        longint      a;
        longint      b;
        vn = (kind == 1) ? 0 : 1;
        a  = head_at[vn*2];
        b  = head_at[vn*2+1];
        if (ins.size() >= 2) begin
          if (a < 0 || b < 0) begin
            string lst;
            lst = "";
            foreach (pk[j]) begin
              lst = {
                lst,
                $sformatf(
                    " [%s VC %0d -> VC %0d, head in %0d out %0d, %0d flits]",
                    port_name(
                        pk[j].inj_link
                    ),
                    pk[j].vc,
                    pk[j].arr_vc,
                    pk[j].inj_cycle,
                    pk[j].arr_cycle,
                    pk[j].nflits()
                )
              };
            end
            tb_error($sformatf(
                     "va_contention round %0d: only one output VC of vnet %0d used:%s", r, vn, lst
                     ));
          end else begin
            w = (a > b) ? a - b : b - a;
            if (w > window_max) window_max = w;
            if (w > VA_WINDOW) begin
              tb_error($sformatf(
                       "va_contention round %0d: heads on VC %0d and %0d %0d cycles %s",
                       r,
                       vn * 2,
                       vn * 2 + 1,
                       w,
                       "apart"
                       ));
            end else begin
              both_used++;
            end
          end
        end
      end
      if (real'(nflits) / real'(last_tail - first_head + 1) < util_need) begin
        tb_error($sformatf(
                 "va_contention round %0d: %0d flits in %0d cycles at the output",
                 r,
                 nflits,
                 last_tail - first_head + 1
                 ));
      end
    end
    env.check_idle_credits();
    $display("va_contention: %0d rounds with both output VCs allocated within %0d cycles",
             both_used, window_max);
  endtask
endclass
