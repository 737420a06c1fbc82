// bsn_router_smoke_tb: bring-up test of bsn_mesh (test "smoke").
// Function: an NI model per node injects packets on local_in with its own credit counters and
// returns a credit one cycle after every flit it takes from local_out. Phase 1: single packets at
// zero load between chosen node pairs; the head latency must be 4 * hops + 3 cycles. Phase 2: one
// stream of 5-flit packets on one VC across the mesh; its flit rate is reported. Phase 3: random
// traffic from every node. Every packet must arrive once, at its destination, with every flit
// unchanged except the head's route field (PORT_L at ejection) and its hpar (regenerated for
// that route: routers correct it), on an allowed VC (requests on
// their own VC, a response on VC 2 on VC 2, on VC 3 on VC 2 or 3), and the packets of a request
// stream in order. Expected values come from the packets as built by the test.
// Test "route_filter" (error-protection document, handling of a bad header): from every node,
// packets whose first route field names a port that the source router does not build (values
// 5-7, or a port at the mesh edge), with the routing parity kept even or left odd, among random
// traffic from every node: each arrives once at its destination (the route filter takes the XY
// port), unchanged but for the route field, its hpar keeping the parity it was sent with; the
// header events (HDR_RTR) number one per router on the XY path of every odd-parity packet and
// none else; the other traffic as in phase 3.
// Latency: not applicable. Handshakes: credit-based links (bsn_link_if).
module bsn_router_smoke_tb
  import bsn_pkg::*;
  import bsn_router_smoke_pkg::*;
#(
    // Defaults: server-mesh; the edge-pair build overrides them.
    parameter int unsigned MESH_X   = 4,
    parameter int unsigned MESH_Y   = 4,
    parameter int unsigned FLIT_W   = 128,
    parameter int unsigned VC_DEPTH = 4
);

  localparam int unsigned NumNodes = MESH_X * MESH_Y;
  localparam int unsigned LastNode = NumNodes - 1;
  localparam int unsigned Watchdog = 200000;

  typedef bsn_router_smoke_packet#(FLIT_W) pkt_t;

  logic        clk;
  logic        rst;
  int unsigned cycle;
  int unsigned errors;

  // +trace: waveform dump (in a build with tracing enabled).
  initial begin
    if ($test$plusargs("trace")) begin
      $dumpfile("router_smoke.fst");
      $dumpvars(0, bsn_router_smoke_tb);
    end
  end

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  cong_t [NumNodes-1:0][NUM_PORTS-1:0] cong_value;
  bsn_link_if #(.FLIT_W(FLIT_W)) local_in[NumNodes] ();
  bsn_link_if #(.FLIT_W(FLIT_W)) local_out[NumNodes] ();

  // Header error events of every router input (HDR_RTR), counted per cycle.
  logic        [NumNodes-1:0][NUM_PORTS-1:0] hdr_err;
  vc_t         [NumNodes-1:0][NUM_PORTS-1:0] hdr_err_vc;
  int unsigned                               hdr_events;

  bsn_mesh #(
      .MESH_X  (MESH_X),
      .MESH_Y  (MESH_Y),
      .FLIT_W  (FLIT_W),
      .VC_DEPTH(VC_DEPTH)
  ) u_dut (
      .clk       (clk),
      .rst       (rst),
      .cong_base (cong_t'(CONG_BASE_RESET)),
      .cong_value(cong_value),
      .local_in  (local_in),
      .local_out (local_out),
      .hpar_en   (1'b1),
      .hdr_err   (hdr_err),
      .hdr_err_vc(hdr_err_vc)
  );

  always @(posedge clk) begin
    if (rst) hdr_events <= 0;
    else hdr_events <= hdr_events + $countones(hdr_err);
  end

  // -------------------------------------------------------------------------------------------
  // Packets: waiting per source, outstanding by id, stream order per (src, dst, vc)
  // -------------------------------------------------------------------------------------------
  pkt_t        inj_q         [NumNodes]     [      $];
  pkt_t        outstanding   [int unsigned];
  int unsigned next_seq      [int unsigned];
  int unsigned last_seq_rx   [int unsigned];
  pkt_t        rx_pkt        [NumNodes]     [NUM_VCS];
  int unsigned rx_idx        [NumNodes]     [NUM_VCS];
  int unsigned delivered;
  int unsigned next_id;
  int unsigned last_latency;
  int unsigned rx_flits_node [NumNodes];
  int unsigned rx_first_cycle[NumNodes];
  int unsigned rx_last_cycle [NumNodes];

  function automatic int unsigned hops(int unsigned s, int unsigned d);
    int sx = int'(s % MESH_X);
    int sy = int'(s / MESH_X);
    int dx = int'(d % MESH_X);
    int dy = int'(d / MESH_X);
    return int'((sx > dx ? sx - dx : dx - sx) + (sy > dy ? sy - dy : dy - sy));
  endfunction

  function automatic void add_packet(int unsigned src, int unsigned dst, int unsigned vc,
                                     int unsigned len, int unsigned qos, int unsigned at);
    pkt_t        p;
    int unsigned key;
    p           = new(next_id, src, dst, vc, len, qos, MESH_X);
    p.inject_at = at;
    key         = (src << 16) | (dst << 8) | vc;
    if (!next_seq.exists(key)) next_seq[key] = 0;
    p.seq = next_seq[key];
    next_seq[key] += 1;
    outstanding[next_id] = p;
    inj_q[src].push_back(p);
    next_id += 1;
  endfunction

  function automatic void fail(string msg);
    errors += 1;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  // Check of one flit taken from local_out[n] during cycle rx_cycle.
  function automatic void check_flit(int unsigned n, int unsigned vc, flit_type_e ftype,
                                     logic [FLIT_W-1:0] data, logic [FLIT_W/8-1:0] side,
                                     int unsigned rx_cycle);
    pkt_t                     p;
    int unsigned              id;
    logic        [FLIT_W-1:0] exp_data;
    route_hdr_t               hdr;
    int unsigned              key;
    id = data[FLIT_W-1-:32];
    if (flit_is_head(ftype)) begin
      if (rx_pkt[n][vc] != null) fail($sformatf("node %0d vc %0d: head inside a packet", n, vc));
      if (!outstanding.exists(id)) begin
        fail($sformatf("node %0d: unknown packet id %0d", n, id));
        return;
      end
      p = outstanding[id];
      if (p.dst != n) fail($sformatf("packet %0d for node %0d arrived at %0d", id, p.dst, n));
      if ((p.vc < 2 && vc != p.vc) || (p.vc == 2 && vc != 2) || (p.vc == 3 && vc < 2)) begin
        fail($sformatf("packet %0d sent on vc %0d arrived on vc %0d", id, p.vc, vc));
      end
      hdr = route_hdr_t'(data[ROUTE_HDR_W-1:0]);
      if (hdr.route != PORT_L) fail($sformatf("packet %0d: route %0d at ejection", id, hdr.route));
      rx_pkt[n][vc] = p;
      rx_idx[n][vc] = 0;
      last_latency  = rx_cycle - p.sent_at;
      if (p.vc < 2) begin
        key = (p.src << 16) | (p.dst << 8) | p.vc;
        if (last_seq_rx.exists(key) && (p.seq != last_seq_rx[key] + 1)) begin
          fail($sformatf("stream %0h: packet seq %0d after %0d", key, p.seq, last_seq_rx[key]));
        end
        last_seq_rx[key] = p.seq;
      end
    end
    p = rx_pkt[n][vc];
    if (p == null) begin
      fail($sformatf("node %0d vc %0d: flit outside a packet", n, vc));
      return;
    end
    exp_data = p.data[rx_idx[n][vc]];
    if (flit_is_head(ftype)) begin
      hdr                       = route_hdr_t'(exp_data[ROUTE_HDR_W-1:0]);
      hdr.route                 = PORT_L;
      // Every router corrects hpar for its route rewrite (error-protection document): a head
      // sent with odd routing parity arrives with odd parity.
      hdr.hpar                  = (^hdr[ROUTE_HDR_W-2:0]) ^ p.bad_par;
      exp_data[ROUTE_HDR_W-1:0] = hdr;
    end
    if (ftype != p.ftype(rx_idx[n][vc])) fail($sformatf("packet %0d: flit type", p.id));
    if (data != exp_data) fail($sformatf("packet %0d flit %0d: payload", p.id, rx_idx[n][vc]));
    if (side != p.side[rx_idx[n][vc]]) fail($sformatf("packet %0d: sideband", p.id));
    rx_idx[n][vc] += 1;
    if (rx_flits_node[n] == 0) rx_first_cycle[n] = rx_cycle;
    rx_last_cycle[n] = rx_cycle;
    rx_flits_node[n] += 1;
    if (flit_is_tail(ftype)) begin
      if (rx_idx[n][vc] != p.len)
        fail($sformatf("packet %0d: tail at flit %0d", p.id, rx_idx[n][vc]));
      outstanding.delete(p.id);
      rx_pkt[n][vc] = null;
      delivered += 1;
    end
  endfunction

  // -------------------------------------------------------------------------------------------
  // NI model per node: injection with credits, ejection with a credit one cycle later
  // -------------------------------------------------------------------------------------------
  for (genvar n = 0; n < NumNodes; n++) begin : g_ni
    int unsigned credits[NUM_VCS];
    pkt_t        cur;
    int unsigned idx;

    always @(posedge clk) begin
      if (rst) begin
        local_in[n].valid      <= 1'b0;
        local_out[n].crd_valid <= 1'b0;
        for (int v = 0; v < NUM_VCS; v++) credits[v] = VC_DEPTH;
        cur = null;
        idx = 0;
      end else begin
        if (local_in[n].crd_valid) begin
          credits[local_in[n].crd_vc] += 1;
          if (credits[local_in[n].crd_vc] > VC_DEPTH)
            fail($sformatf("node %0d: credit overflow", n));
        end
        // Ejection: the flit that was on local_out during the last cycle.
        local_out[n].crd_valid <= local_out[n].valid;
        local_out[n].crd_vc    <= local_out[n].vc;
        if (local_out[n].valid) begin
          check_flit(n, local_out[n].vc, local_out[n].ftype, local_out[n].data, local_out[n].side,
                     cycle - 1);
        end
        // Injection: one flit per cycle, one packet at a time.
        local_in[n].valid <= 1'b0;
        if ((cur == null) && (inj_q[n].size() > 0) && (inj_q[n][0].inject_at <= cycle)) begin
          cur = inj_q[n].pop_front();
          idx = 0;
        end
        if ((cur != null) && (credits[cur.vc] > 0)) begin
          local_in[n].valid <= 1'b1;
          local_in[n].ftype <= cur.ftype(idx);
          local_in[n].vc    <= vc_t'(cur.vc);
          local_in[n].data  <= cur.data[idx];
          local_in[n].side  <= cur.side[idx];
          credits[cur.vc] -= 1;
          if (idx == 0) cur.sent_at = cycle;
          idx += 1;
          if (idx == cur.len) cur = null;
        end
      end
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $display("ERROR: watchdog at cycle %0d, %0d packets outstanding", cycle, outstanding.size());
      $display("TEST FAILED");
      $finish;
    end
  end

  task automatic wait_idle();
    while (outstanding.size() != 0) @(posedge clk);
    repeat (10) @(posedge clk);
  endtask

  // Port p exists at the router of node n.
  function automatic bit port_at(int unsigned n, port_e p);
    int unsigned x = n % MESH_X;
    int unsigned y = n / MESH_X;
    case (p)
      PORT_L:  return 1'b1;
      PORT_N:  return y + 1 < MESH_Y;
      PORT_E:  return x + 1 < MESH_X;
      PORT_S:  return y > 0;
      PORT_W:  return x > 0;
      default: return 1'b0;
    endcase
  endfunction

  task automatic route_filter();
    int unsigned n_bad = 0;
    int unsigned exp_events = 0;
    // Random traffic from every node around the corrupted packets.
    for (int unsigned s = 0; s < NumNodes; s++) begin
      for (int unsigned i = 0; i < 40; i++) begin
        add_packet(s, $urandom_range(NumNodes - 1), $urandom_range(NUM_VCS - 1), $urandom_range(5, 1
                   ), $urandom_range(3), cycle + $urandom_range(1500));
      end
    end
    for (int unsigned s = 0; s < NumNodes; s++) begin
      for (int r = 1; r < 8; r++) begin
        if (r < NUM_PORTS && port_at(s, port_e'(r))) continue;
        for (int unsigned odd = 0; odd < 2; odd++) begin
          int unsigned d = $urandom_range(NumNodes - 1);
          add_packet(s, d, $urandom_range(NUM_VCS - 1), $urandom_range(5, 1), $urandom_range(3),
                     cycle + $urandom_range(1500));
          inj_q[s][$].set_bad_route(port_e'(r), 1'(odd));
          n_bad++;
          if (odd != 0) exp_events += hops(s, d) + 1;
        end
      end
    end
    wait_idle();
    repeat (5) @(posedge clk);
    $display("MEASURE route_filter: %0d packets with a route naming no port, %0d delivered in all",
             n_bad, delivered);
    if (hdr_events != exp_events) begin
      fail($sformatf(
           "%0d HDR_RTR events, expected %0d (one per router of every odd-parity path)",
           hdr_events,
           exp_events
           ));
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
  endtask

  // -------------------------------------------------------------------------------------------
  // Test
  // -------------------------------------------------------------------------------------------
  initial begin
    string       test;
    int unsigned pairs      [][2];
    int unsigned num_random;
    int unsigned expected;
    if (!$value$plusargs("test=%s", test)) test = "smoke";
    errors    = 0;
    cycle     = 0;
    next_id   = 1;
    delivered = 0;
    rst       = 1'b1;
    repeat (5) @(posedge clk);
    rst = 1'b0;
    repeat (2) @(posedge clk);
    if (test == "route_filter") begin
      route_filter();
      $finish;
    end

    // Phase 1: zero-load head latency.
    pairs = '{
        '{0, 0},
        '{0, 1},
        '{0, LastNode},
        '{LastNode, 0},
        '{1, NumNodes - MESH_X},
        '{NumNodes - MESH_X, 1},
        '{LastNode, LastNode},
        '{MESH_X - 1, NumNodes - MESH_X}
    };
    foreach (pairs[i]) begin
      for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
        add_packet(pairs[i][0], pairs[i][1], vc, 1 + (vc % 3), vc % 4, cycle);
        wait_idle();
        expected = 4 * hops(pairs[i][0], pairs[i][1]) + 3;
        if (last_latency != expected) begin
          fail($sformatf(
               "zero-load latency %0d -> %0d: %0d cycles, expected %0d",
               pairs[i][0],
               pairs[i][1],
               last_latency,
               expected
               ));
        end
      end
    end
    $display("MEASURE zero_load_latency_corner_to_corner = %0d cycles over %0d hops", last_latency,
             hops(MESH_X - 1, NumNodes - MESH_X));

    // Phase 2: one stream of 5-flit packets on one VC across the mesh.
    rx_flits_node[LastNode] = 0;
    for (int i = 0; i < 40; i++) add_packet(0, LastNode, 0, 5, 0, cycle);
    wait_idle();
    $display(
        "MEASURE single_vc_stream_rate = %0.3f flits/cycle",
        real'(rx_flits_node[LastNode] - 1) / real'(rx_last_cycle[LastNode] - rx_first_cycle[LastNode]));

    // Phase 3: random traffic from every node.
    num_random = 150;
    for (int unsigned s = 0; s < NumNodes; s++) begin
      for (int unsigned i = 0; i < num_random; i++) begin
        add_packet(s, $urandom_range(NumNodes - 1), $urandom_range(NUM_VCS - 1), $urandom_range(5, 1
                   ), $urandom_range(3), cycle + $urandom_range(2000));
      end
    end
    wait_idle();
    $display("MEASURE random_packets_delivered = %0d", delivered);

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

endmodule
