// Test "directed" of ini_ni_smoke, included in ini_ni_smoke_harness: zero-load AR and AW to
// head-flit latency, W and AR throughput at zero load, single and split bursts, narrow and
// unaligned INCR, WRAP and FIXED, same-ID reads answered out of order, decode errors, and the
// tracker-full and reorder-full stalls.

// Zero-load latency, AR or AW accepted to head flit on the link. The target model samples a
// flit at the edge after the one that loads the NI's output register, hence the -1.
task automatic measure_latency(bit is_write);
  int unsigned n0;
  longint      ax_cycle;
  settle();
  repeat (10) @(posedge clk);
  n0 = u_tgt.log_q.size();
  if (is_write) u_mgr.write(1, reg_addr(0, 64'h100), 0, MaxSize);
  else u_mgr.read(1, reg_addr(0, 64'h100), 0, MaxSize);
  settle();
  if (u_tgt.log_q.size() != n0 + 1) begin
    err("latency probe: no request packet");
  end else begin
    longint lat;
    ax_cycle = is_write ? last_aw_cycle : last_ar_cycle;
    lat      = u_tgt.log_q[n0].cycle - ax_cycle - 1;
    $display("MEASURE ini_ni %s %s_to_head_flit_cycles=%0d", NAME, is_write ? "aw" : "ar", lat);
    if (lat != 2)
      err($sformatf("%s to head flit: %0d cycles, budget 2", is_write ? "AW" : "AR", lat));
  end
endtask

// Stall check: with responses held, issue more than the limit and count injected packets.
task automatic stall_check(string what, int unsigned issue_n, int unsigned len, bit distinct_ids,
                           int unsigned expect_pkts);
  int unsigned n0;
  settle();
  n0       = u_tgt.log_q.size();
  rsp_hold = 1;
  for (int unsigned i = 0; i < issue_n; i++) begin
    u_mgr.read(distinct_ids ? i : 3, reg_addr(0, 64'h4_0000 + 64'h1000 * i), len, MaxSize);
  end
  repeat (400) @(posedge clk);
  if (pkts_rx - n0 != expect_pkts)
    err($sformatf(
        "%s: %0d packets injected while stalled, expected %0d", what, pkts_rx - n0, expect_pkts));
  else $display("%s %s: stalled after %0d packets as specified", NAME, what, expect_pkts);
  rsp_hold = 0;
  settle();
endtask

// Throughput at zero load: W beats per cycle over back-to-back 16-part writes, and AR
// handshakes per cycle over back-to-back single-beat reads.
task automatic measure_throughput();
  longint      w0;
  longint      c0;
  longint      c1;
  longint      n;
  real         rate;
  int unsigned beats;
  beats = ((4096 >> MaxSize) > 256) ? 256 : (4096 >> MaxSize);
  settle();
  w0 = w_hs_cnt;
  for (int i = 0; i < 4; i++) begin
    u_mgr.write(2, reg_addr(0, 64'h9_0000 + 64'h1000 * i), beats - 1, MaxSize);
  end
  while (w_hs_cnt == w0) @(posedge clk);
  c0 = cycle;
  while (w_hs_cnt - w0 < 4 * beats) @(posedge clk);
  c1   = cycle;
  rate = real'(4 * beats - 1) / real'(c1 - c0);
  $display("MEASURE ini_ni %s w_beats_per_cycle=%0.3f (%0d beats in %0d cycles)", NAME, rate,
           4 * beats, c1 - c0);
  // One header flit per 16 beats shares the link: 16/17 at full rate. The response loop
  // returns credits within 3 cycles, so VC_DEPTH >= 3 sustains it.
  if (VC_DEPTH >= 3 && rate < 0.9) err($sformatf("W throughput %0.3f below 0.9", rate));
  settle();
  n = ar_hs_cnt;
  for (int i = 0; i < 32; i++) u_mgr.read(3, reg_addr(0, 64'hA_0000 + 64'h10 * i), 0, MaxSize);
  while (ar_hs_cnt == n) @(posedge clk);
  c0 = cycle;
  while (ar_hs_cnt - n < 32) @(posedge clk);
  c1   = cycle;
  rate = real'(31) / real'(c1 - c0);
  $display("MEASURE ini_ni %s ar_per_cycle=%0.3f (32 single-beat reads in %0d cycles)", NAME, rate,
           c1 - c0);
  settle();
endtask

task automatic run_directed();
  longint unsigned a;
  crd_delay_max = 0;
  rsp_delay_max = 0;
  rsp_shuffle   = 0;
  rsp_hold      = 0;
  gap_max       = 0;
  ready_pct     = 100;
  measure_latency(0);
  measure_latency(1);
  measure_throughput();
  // Single full-width beats and one 16-beat INCR
  u_mgr.write(2, reg_addr(0, 64'h2000), 0, MaxSize);
  u_mgr.write(2, reg_addr(0, 64'h3000), 15, MaxSize);
  settle();
  u_mgr.read(2, reg_addr(0, 64'h2000), 0, MaxSize);
  u_mgr.read(2, reg_addr(0, 64'h3000), 15, MaxSize);
  settle();
  // 256-beat INCR at full size (16 parts, one 4 KB page at 128 bits)
  a = reg_addr(0, 64'h1_0000);
  u_mgr.write(4, a, (4096 >> MaxSize) > 256 ? 255 : (4096 >> MaxSize) - 1, MaxSize);
  settle();
  u_mgr.read(4, a, (4096 >> MaxSize) > 256 ? 255 : (4096 >> MaxSize) - 1, MaxSize);
  settle();
  // Narrow, unaligned INCR of 40 beats (3 parts) and a 17-beat INCR (2 parts)
  u_mgr.write(5, reg_addr(0, 64'h2_0003), 39, 1);
  u_mgr.write(6, reg_addr(0, 64'h2_1008), 16, MaxSize - 1);
  settle();
  u_mgr.read(7, reg_addr(0, 64'h2_0003), 39, 1);
  u_mgr.read(7, reg_addr(0, 64'h2_1008), 16, MaxSize - 1);
  u_mgr.read(7, reg_addr(0, 64'h2_0001), 40, 0);
  settle();
  // WRAP and FIXED
  u_mgr.write(8, reg_addr(0, 64'h3_0020), 7, MaxSize, BURST_WRAP);
  u_mgr.write(8, reg_addr(0, 64'h3_1000), 3, MaxSize, BURST_FIXED);
  settle();
  u_mgr.read(9, reg_addr(0, 64'h3_0000), 15, MaxSize);
  u_mgr.read(9, reg_addr(0, 64'h3_0020), 7, MaxSize, BURST_WRAP);
  u_mgr.read(9, reg_addr(0, 64'h3_1000), 3, MaxSize, BURST_FIXED);
  settle();
  // Same-ID reads over several pages (different targets when interleaved), answered in random
  // order with delays: the reorder buffer must restore the order.
  rsp_shuffle   = 1;
  rsp_delay_max = 20;
  for (int i = 0; i < 24; i++)
    u_mgr.read(10, reg_addr(0, 64'h5_0000 + 64'h1000 * i), i % 20, MaxSize, BURST_INCR,
               (i % 2) * 8);
  for (int i = 0; i < 8; i++) u_mgr.write(11, reg_addr(0, 64'h8_0000 + 64'h1000 * i), i, MaxSize);
  settle();
  rsp_shuffle   = 0;
  rsp_delay_max = 0;
  // Decode errors: short and split reads, short and split writes, mixed with mapped traffic
  u_mgr.read(12, unmapped_addr(64'h0), 3, MaxSize);
  u_mgr.read(12, reg_addr(0, 64'h100), 0, MaxSize);
  u_mgr.read(12, unmapped_addr(64'h1000), 40, MaxSize);
  u_mgr.write(13, unmapped_addr(64'h2000), 0, MaxSize);
  u_mgr.write(13, reg_addr(0, 64'h7_0000), 5, MaxSize);
  u_mgr.write(13, unmapped_addr(64'h3000), 20, MaxSize);
  u_mgr.write(14, unmapped_addr(64'h4000), 47, MaxSize);
  settle();
  u_mgr.read(13, reg_addr(0, 64'h7_0000), 5, MaxSize);
  settle();
  // A new ID with the tracker full stalls AR; a full reorder buffer stalls AR.
  stall_check("tracker full", ID_TRK_ENTRIES + 3, 0, 1, ID_TRK_ENTRIES);
  stall_check("reorder buffer full", ROB_ENTRIES / 16 + 1, 255, 0, ROB_ENTRIES);
endtask
