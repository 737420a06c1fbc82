// bsn_mesh_pm: the clock-gating side of the mesh bench, written from the router document's
// clock-gating section. (1) The NI transmitter of every local input link: hold is the
// registered sleep_req and masks the driver's credits (nothing is sent while it is high);
// sleep_ack rises in the cycle after a cycle with sleep_req and hold high and no flit in the
// NI's output register in that cycle nor in the one before, and falls in the cycle after
// sleep_req falls; wake is high in the cycle after a cycle with sleep_req high and a flit ready.
// (2) The bench's own accounting of every router, sampled in the middle of each cycle: no flit
// on any input link and no credit on any output link in a cycle whose clock edge is gated (the
// flit or credit would be lost); no flit on a link whose sleep_ack is high; no credit returned
// by, or arriving at, a router in REQ or SLEEP; the gated cycles seen (ungated edges without a
// gated edge) and the SLEEP cycles equal the router's counter, all counted from the last reset.
// (3) Coverage of the handshake phases in which flits arrive and wakes rise (hits below),
// printed and required by the tests that aim at them.
// Latency: none. Handshakes: the NI side of bsn_pm_if on each local input link.
class bsn_mesh_pm;
  // Controller states (router document, clock-gating section).
  localparam int PM_RUN = 0;
  localparam int PM_REQ = 1;
  localparam int PM_SLEEP = 2;
  localparam int PM_RELEASE = 3;

  // Coverage hits.
  typedef enum int {
    BIN_RUN_IDLE,  // flit arrives in RUN after at least one idle cycle (before the request)
    BIN_REQ_NOACK,  // flit arrives in REQ before any acknowledgement
    BIN_AFTER_ACK,  // flit arrives in REQ or RELEASE with some, not all, acknowledgements high
    BIN_RELEASE,  // flit arrives in RELEASE (during the wake)
    BIN_WAKE_SLEEP,  // a wake rises while the router is gated
    BIN_WAKE_REQ,  // a wake rises while the request is pending
    BIN_WAKE2_SAME,  // two or more wakes rise in one cycle while gated
    BIN_WAKE2_ADJ,  // a wake rises in the cycle after another link's wake rose
    BIN_CRD_BEFORE_REQ,  // the router's last credit returned within T + 2 cycles before its request
    BIN_CRD_NBR_REQ,  // a credit returns to a router while a receiver behind another of its
                      // output ports requests sleep or sleeps
    BIN_N
  } pm_bin_e;

  int unsigned n_nodes;
  bsn_link_drv drv[];
  int unsigned idle_time;  // the programmed idle time, 0: gating off
  // NI transmitter registers per node.
  bit hold_q[];
  bit ack_q[];
  bit wake_q[];
  bit out1_q[];  // flit in the output register in the last cycle
  bit sent_q[];  // and in the cycle before
  // Accounting per node, from the end of the last reset.
  longint unsigned clk_edges;
  longint unsigned gated_edges[];  // ungated edges without a gated edge
  bit gclk_seen[];
  longint unsigned sleep_cycles[];
  longint unsigned dut_cnt[];  // the router's gated-cycle counter, last sample
  longint unsigned n_wakeups[];  // SLEEP to RELEASE transitions
  bit asleep[];
  longint unsigned hits[BIN_N];
  int state_p[];
  logic [4:0] wake_p[];
  bit wake_rose_p[];
  longint last_crd[];
  longint cycle;
  int unsigned errors;

  function new(int unsigned n_nodes);
    this.n_nodes = n_nodes;
    drv          = new[n_nodes];
    hold_q       = new[n_nodes];
    ack_q        = new[n_nodes];
    wake_q       = new[n_nodes];
    sent_q       = new[n_nodes];
    out1_q       = new[n_nodes];
    gated_edges  = new[n_nodes];
    gclk_seen    = new[n_nodes];
    sleep_cycles = new[n_nodes];
    dut_cnt      = new[n_nodes];
    n_wakeups    = new[n_nodes];
    asleep       = new[n_nodes];
    state_p      = new[n_nodes];
    wake_p       = new[n_nodes];
    wake_rose_p  = new[n_nodes];
    last_crd     = new[n_nodes];
  endfunction

  protected function void err(string msg);
    errors++;
    tb_error($sformatf("pm: %s", msg));
  endfunction

  // ---- NI transmitter: before the drivers' tick (values of the cycle before this edge) ----
  // The flit the driver sends at this edge was committed in the previous cycle, under the hold
  // of that cycle; the flit it sent at the last edge is in the output register now.
  function void ni_pre(int unsigned n, bit rst, output bit want);
    want           = drv[n].flit_ready();
    out1_q[n]      = drv[n].sent && !rst;
    drv[n].pm_hold = hold_q[n] && !rst;
  endfunction

  // After the drivers' tick: the registers of the next cycle.
  function void ni_post(int unsigned n, bit rst, bit sleep_req, bit want, output bit ack,
                        output bit wake);
    if (rst) begin
      hold_q[n] = 1'b0;
      ack_q[n]  = 1'b0;
      wake_q[n] = 1'b0;
      sent_q[n] = 1'b0;
    end else begin
      ack_q[n]  = sleep_req && hold_q[n] && !out1_q[n] && !sent_q[n];
      wake_q[n] = sleep_req && want;
      hold_q[n] = sleep_req;
      sent_q[n] = out1_q[n];
    end
    ack  = ack_q[n];
    wake = wake_q[n];
  endfunction

  // ---- Accounting (middle of each cycle) ----
  // A rising edge of router n's gated clock (its flag is taken at the next mid-cycle sample).
  function void gclk_edge(int unsigned n);
    gclk_seen[n] = 1'b1;
  endfunction

  // One router in one cycle: clock enable, controller state and idle count, per port (index =
  // port_e) the input link's valid and credit, the sleep_ack and wake it receives, the output
  // link's credit, the built ports, the counter.
  function void observe(int unsigned n, bit rst, bit en, int state, int unsigned idle_cnt,
                        logic [4:0] in_valid, logic [4:0] in_crd, logic [4:0] in_ack,
                        logic [4:0] in_wake, logic [4:0] out_crd, logic [4:0] out_sreq,
                        logic [4:0] built, longint unsigned cnt);
    logic        [4:0] rose;
    int unsigned       nack;
    int unsigned       nbuilt;
    int unsigned       nrose;
    dut_cnt[n] = cnt;
    asleep[n]  = (state == PM_SLEEP) && !rst;
    if (rst) begin
      // Every count starts at the end of a reset (the router's counter resets to zero).
      if (n == 0) clk_edges = 0;
      gated_edges[n]  = 0;
      gclk_seen[n]    = 1'b0;
      sleep_cycles[n] = 0;
      n_wakeups[n]    = 0;
      state_p[n]      = PM_RUN;
      wake_p[n]       = '0;
      wake_rose_p[n]  = 1'b0;
      return;
    end
    // The rising edge that began this cycle: ungated always, gated unless the router was gated.
    if (n == 0) begin
      clk_edges++;
      cycle++;
    end
    if (!gclk_seen[n]) gated_edges[n]++;
    gclk_seen[n] = 1'b0;
    if (state == PM_SLEEP) sleep_cycles[n]++;
    if (state_p[n] == PM_SLEEP && state == PM_RELEASE) n_wakeups[n]++;
    if (!en && ((in_valid & built) != 0)) begin
      err($sformatf(
          "router %0d: flit on input links %b in a gated cycle (lost)", n, in_valid & built));
    end
    if (!en && ((out_crd & built) != 0)) begin
      err($sformatf(
          "router %0d: credit on output links %b in a gated cycle (lost)", n, out_crd & built));
    end
    if ((in_valid & in_ack & built) != 0) begin
      err($sformatf(
          "router %0d: flit on input links %b whose sleep_ack is high", n, in_valid & in_ack & built
          ));
    end
    if ((state == PM_REQ || state == PM_SLEEP) && ((in_crd & built) != 0)) begin
      err($sformatf(
          "router %0d: returns a credit on input links %b in state %0d", n, in_crd & built, state));
    end
    if ((state == PM_REQ || state == PM_SLEEP) && ((out_crd & built) != 0)) begin
      err($sformatf(
          "router %0d: a credit arrives on output links %b in state %0d", n, out_crd & built, state
          ));
    end
    // Coverage.
    nack   = $countones(in_ack & built);
    nbuilt = $countones(built);
    if ((in_valid & built) != 0) begin
      if (state == PM_RUN && idle_cnt != 0) hits[BIN_RUN_IDLE]++;
      if (state == PM_REQ && nack == 0) hits[BIN_REQ_NOACK]++;
      if ((state == PM_REQ || state == PM_RELEASE) && nack != 0 && nack < nbuilt)
        hits[BIN_AFTER_ACK]++;
      if (state == PM_RELEASE) hits[BIN_RELEASE]++;
    end
    rose  = in_wake & ~wake_p[n] & built;
    nrose = $countones(rose);
    if (nrose != 0 && state == PM_SLEEP) hits[BIN_WAKE_SLEEP]++;
    if (nrose != 0 && state == PM_REQ) hits[BIN_WAKE_REQ]++;
    if (nrose >= 2 && state == PM_SLEEP) hits[BIN_WAKE2_SAME]++;
    if (nrose != 0 && wake_rose_p[n] && (rose & wake_p[n]) == 0 &&
        (state == PM_SLEEP || state == PM_RELEASE))
      hits[BIN_WAKE2_ADJ]++;
    if ((out_crd & out_sreq & built) != 0) begin
      err($sformatf(
          "router %0d: credit on output links %b from a receiver that requests sleep",
          n,
          out_crd & out_sreq & built
          ));
    end
    if ((out_crd & ~out_sreq & built) != 0 && (out_sreq & built) != 0) hits[BIN_CRD_NBR_REQ]++;
    if ((out_crd & built) != 0) last_crd[n] = cycle;
    if (state_p[n] == PM_RUN && state == PM_REQ && last_crd[n] > 0 &&
        cycle - last_crd[n] <= longint'(idle_time) + 2)
      hits[BIN_CRD_BEFORE_REQ]++;
    wake_rose_p[n] = (nrose != 0);
    wake_p[n]      = in_wake;
    state_p[n]     = state;
  endfunction

  // Bench-observed gated cycles of router n in the window.
  function longint unsigned gated_seen(int unsigned n);
    return gated_edges[n];
  endfunction

  function longint unsigned gated_counted(int unsigned n);
    return dut_cnt[n];
  endfunction

  // Gated cycles of all routers seen by the bench since the last reset (for a window's share).
  function longint unsigned gated_total();
    longint unsigned tot = 0;
    foreach (gated_edges[n]) tot += gated_seen(n);
    return tot;
  endfunction

  // Every router's counter against the gated edges and SLEEP cycles the bench saw since the last
  // reset (exact only while every router runs: call it with gating off and every router awake);
  // returns the share of gated router cycles since the reset.
  function real check_counts(string what);
    longint unsigned tot = 0;
    foreach (gated_edges[n]) begin
      if (gated_counted(n) != gated_seen(n) || sleep_cycles[n] != gated_seen(n)) begin
        err($sformatf(
            {
              "%s: router %0d counted %0d gated cycles; the bench saw %0d gated edges, ",
              "%0d SLEEP cycles"
            },
            what,
            n,
            gated_counted(
                n
            ),
            gated_seen(
                n
            ),
            sleep_cycles[n]
            ));
      end
      tot += gated_seen(n);
    end
    return (clk_edges == 0) ? 0.0 : real'(tot) / real'(clk_edges * n_nodes);
  endfunction

  function string bin_name(int b);
    pm_bin_e e;
    e = pm_bin_e'(b);
    return e.name();
  endfunction

  function void report();
    for (int b = 0; b < BIN_N; b++) begin
      $display("pm coverage: %-20s %0d", bin_name(b), hits[b]);
    end
  endfunction

  // Fails on every named bin that was not reached.
  function void require(pm_bin_e list[$]);
    foreach (list[i]) begin
      if (hits[list[i]] == 0) err($sformatf("handshake phase not reached: %s", list[i].name()));
    end
  endfunction

  function bit all_asleep();
    foreach (asleep[n]) if (!asleep[n]) return 1'b0;
    return 1'b1;
  endfunction

  function longint unsigned wakeups();
    longint unsigned w = 0;
    foreach (n_wakeups[n]) w += n_wakeups[n];
    return w;
  endfunction
endclass
