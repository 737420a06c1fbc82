// deadlock_cycle: the race of every adaptive response VC of a cycle of channel dependencies
// full at the same time. Around a 2 x 2 square of routers (the whole edge-pair mesh; the square
// at (1,1) of server-mesh) each corner node sends long adaptive responses to the opposite
// corner, whose two minimal paths are the two halves of the square, so each packet holds the
// VC 3 of its first link and requests the next link of the square: the clockwise and reverse
// cycles of channel dependencies of VC 3; before them each sends a long escape and then a long
// adaptive packet to the next corner clockwise, which fill VC 2 and VC 3 of the clockwise links
// behind the stalled ejections. The ejections of the four corner nodes stall (receivers hold
// every credit) until the probe sees one cycle's four VC 3 buffers full at once (or STALL_MAX
// cycles pass), then STALL_AFTER more cycles, then they are released. Checks: a
// cycle was full at the same time; while it was, no VC 3 flit moved on its links (only escape
// VCs could); after the release everything drains, with the deadlock watchdog on, within
// DRAIN_MAX cycles; the scoreboard, per-hop and selection checks hold throughout.
class bsn_mesh_test_deadlock_cycle extends bsn_mesh_test;
  localparam int unsigned STALL_MAX = 3000;
  localparam int unsigned STALL_AFTER = 300;
  localparam int unsigned DRAIN_MAX = 20000;
  int unsigned pkts_per_node = 12;

  function new(bsn_mesh_env env);
    super.new(env);
  endfunction

  virtual task run();
    bsn_link_hop_chk    hc;
    bsn_mesh_ring_probe pr;
    int unsigned        x0;
    int unsigned        y0;
    int unsigned        c  [4];
    int unsigned        opp[4];
    longint             t0;
    x0 = (env.mesh_x >= 4) ? 1 : 0;
    y0 = (env.mesh_y >= 4) ? 1 : 0;
    c = '{env.node(x0, y0), env.node(x0 + 1, y0), env.node(x0 + 1, y0 + 1), env.node(x0, y0 + 1)};
    opp = '{c[2], c[3], c[0], c[1]};
    pr = new(x0, y0, env.vc_depth);
    hc = bsn_link_hop_chk::get();
    hc.record_paths = 1'b1;
    $display("deadlock_cycle: square at (%0d,%0d), nodes %0d %0d %0d %0d", x0, y0, c[0], c[1],
             c[2], c[3]);
    env.deadlock_check = 1'b0;
    foreach (c[i]) env.rcv[c[i]].hold = 1'b1;
    // First, per corner, a long escape packet and then a long adaptive packet to the next corner
    // clockwise: the escape one holds VC 2 of the clockwise link, so the adaptive one takes its
    // VC 3, and both stall at the ejection with the link buffers full. Then the diagonal packets,
    // which make the dependencies between the links.
    foreach (c[i]) begin
      env.drv[c[i]].push(env.make_pkt(c[i], c[(i+1)%4], VC_RSP_ESCAPE, 4 * env.vc_depth, 0));
    end
    env.wait_cycles(20);
    foreach (c[i]) begin
      env.drv[c[i]].push(env.make_pkt(c[i], c[(i+1)%4], VC_RSP_ADAPTIVE, 4 * env.vc_depth, 0));
    end
    env.wait_cycles(20);
    foreach (c[i]) begin
      for (int unsigned k = 0; k < pkts_per_node; k++) begin
        env.drv[c[i]].push(env.make_pkt(
                           c[i], opp[i], VC_RSP_ADAPTIVE, 2 * env.vc_depth + 3, $urandom_range(3)));
      end
    end
    t0 = env.cycle;
    while (!pr.any_full() && env.cycle - t0 < STALL_MAX) begin
      env.wait_cycles(1);
      #0.01;
      pr.sample(env.cycle);
    end
    for (int unsigned k = 0; k < STALL_AFTER; k++) begin
      env.wait_cycles(1);
      #0.01;
      pr.sample(env.cycle);
    end
    $display("deadlock_cycle: first full in cycle %0d; releasing the ejections in cycle %0d",
             pr.first_full, env.cycle);
    foreach (c[i]) env.rcv[c[i]].hold = 1'b0;
    env.deadlock_check = 1'b1;
    t0                 = env.cycle;
    while ((env.queued() != 0 || env.sb.outstanding() != 0) && env.cycle - t0 < DRAIN_MAX) begin
      env.wait_cycles(1);
      #0.01;
      pr.sample(env.cycle);
    end
    $display("deadlock_cycle: %s", pr.sprint());
    $display("MEASURE deadlock_cycle_drain=%0d cycles after the release", env.cycle - t0);
    if (pr.first_full < 0) tb_error("deadlock_cycle: no cycle of VC 3 links was ever full");
    if (pr.moved_full[0][VC_RSP_ADAPTIVE] + pr.moved_full[1][VC_RSP_ADAPTIVE] != 0) begin
      tb_error("deadlock_cycle: a VC 3 flit moved on a full cycle of VC 3 links");
    end
    env.drain(DRAIN_MAX);
    env.check_idle_credits();
  endtask
endclass
