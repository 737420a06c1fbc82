// bsn_link_rcv: receiver of one link (the NI side of a router output, or a downstream router's
// input buffer). Function: models one VC buffer of vc_depth flits per VC and returns one credit
// per cycle at most, for the oldest flit of a VC whose release time has come (VCs served round
// robin). A flit received in cycle t (seen at the edge that ends t) is released at the earliest
// in cycle t + 1 + delay, delay drawn from delay_min..delay_max per flit. Backpressure: a random
// stall (probability stall_pct per cycle, 1..stall_max cycles) withholds all credits; hold
// withholds all credits and vc_hold those of chosen VCs until cleared. A flit that arrives on a
// full VC buffer is an overflow error. idle_noise drives a random credit VC while crd_valid is
// low. Reset empties the buffers.
class bsn_link_rcv;
  string                           name;
  int                              link_id;
  bsn_link_port_base               port;
  int unsigned                     vc_depth;

  longint                          rel          [NUM_VCS] [$];

  int unsigned                     delay_min                   = 0;
  int unsigned                     delay_max                   = 0;
  int unsigned                     stall_pct                   = 0;
  int unsigned                     stall_max                   = 8;
  bit                              hold                        = 1'b0;
  bit                [NUM_VCS-1:0] vc_hold                     = '0;
  bit                              idle_noise                  = 1'b1;

  int unsigned                     stall_left;
  int unsigned                     rr;
  longint unsigned                 flits_rcvd;
  longint unsigned                 flits_rcvd_vc[NUM_VCS];
  longint unsigned                 credits_sent [NUM_VCS];

  function new(string name, int link_id, bsn_link_port_base port, int unsigned vc_depth);
    this.name     = name;
    this.link_id  = link_id;
    this.port     = port;
    this.vc_depth = vc_depth;
  endfunction

  function void set_delay(int unsigned dmin, int unsigned dmax);
    delay_min = dmin;
    delay_max = dmax;
  endfunction

  function void set_stall(int unsigned pct, int unsigned len_max);
    stall_pct = pct;
    stall_max = len_max;
  endfunction

  function int unsigned occupancy(int v);
    return rel[v].size();
  endfunction

  function void flush();
    for (int v = 0; v < NUM_VCS; v++) rel[v].delete();
    stall_left = 0;
  endfunction

  function void tick(bit rst, longint cycle);
    bit         valid;
    link_flit_t f;
    int         pick;

    if (rst) begin
      flush();
      port.put_credit(1'b0, idle_vc());
      return;
    end
    port.get_flit(valid, f);
    if (valid) begin
      flits_rcvd++;
      flits_rcvd_vc[f.vc]++;
      if (rel[f.vc].size() >= vc_depth) begin
        tb_error($sformatf("%s: flit on VC %0d overflows its %0d-flit buffer", name, f.vc, vc_depth
                 ));
      end
      rel[f.vc].push_back(cycle + longint'($urandom_range(delay_max, delay_min)));
    end
    if (stall_left != 0) begin
      stall_left--;
    end else if (stall_pct != 0 && $urandom_range(99) < stall_pct) begin
      stall_left = $urandom_range(stall_max, 1);
    end
    pick = -1;
    if (!hold && stall_left == 0) begin
      for (int i = 0; i < NUM_VCS; i++) begin
        int v;
        v = (rr + i) % NUM_VCS;
        if (pick < 0 && rel[v].size() != 0 && rel[v][0] <= cycle && !vc_hold[v]) pick = v;
      end
    end
    if (pick >= 0) begin
      void'(rel[pick].pop_front());
      credits_sent[pick]++;
      rr = (pick + 1) % NUM_VCS;
      port.put_credit(1'b1, vc_t'(pick));
    end else begin
      port.put_credit(1'b0, idle_vc());
    end
  endfunction

  function vc_t idle_vc();
    return idle_noise ? vc_t'($urandom_range(NUM_VCS - 1)) : vc_t'(0);
  endfunction
endclass
