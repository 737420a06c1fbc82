// Bring-up harness of the initiator NI for one configuration (ini_ni_smoke).
//
// Function: one bsn_ini_ni with its AXI manager/scoreboard (ini_ni_smoke_mgr) and its response
// loop (ini_ni_smoke_tgt), and the two tests of the smoke list: "directed" (zero-load latency,
// single and split bursts, narrow, unaligned, WRAP and FIXED bursts, same-ID reads answered out
// of order, decode errors, tracker-full and reorder-full stalls) and "random" (random
// transactions with random gaps, ready and credit delays). done rises when the test has ended;
// errors counts the failures of all checkers.
// Latency: the AR/AW to head-flit latency is measured at zero load and printed as MEASURE lines.
// Handshakes: none.
module ini_ni_smoke_harness #(
    parameter string                               NAME           = "cfg",
    parameter int unsigned                         MESH_X         = 4,
    parameter int unsigned                         X              = 0,
    parameter int unsigned                         Y              = 0,
    parameter int unsigned                         FLIT_W         = 128,
    parameter int unsigned                         VC_DEPTH       = 4,
    parameter int unsigned                         AXI_ID_W       = 8,
    parameter int unsigned                         ROB_ENTRIES    = 64,
    parameter int unsigned                         ID_TRK_ENTRIES = 16,
    parameter int unsigned                         INI_INDEX      = 0,
    parameter int unsigned                         NUM_REGIONS    = 2,
    parameter bsn_pkg::region_t  [NUM_REGIONS-1:0] REGION_TABLE   = '0,
    parameter int unsigned                         NUM_MEM        = 4,
    parameter bsn_pkg::node_id_t [    NUM_MEM-1:0] MEM_NODES      = '0
) (
    input  logic        clk,
    input  logic        rst,
    input  longint      cycle,
    input  string       test,
    output bit          done,
    output int unsigned errors
);
  import bsn_pkg::*;

  localparam int unsigned MaxSize = $clog2(FLIT_W / 8);
  localparam int unsigned NumIds = 1 << AXI_ID_W;

  bsn_axi_if #(
      .ADDR_W(ADDR_W),
      .DATA_W(FLIT_W),
      .ID_W  (AXI_ID_W)
  ) axi ();
  bsn_link_if #(.FLIT_W(FLIT_W)) req_link ();
  bsn_link_if #(.FLIT_W(FLIT_W)) rsp_link ();

  logic          decerr_valid;
  decerr_event_t decerr_info;

  bsn_ini_ni #(
      .MESH_X        (MESH_X),
      .X             (X),
      .Y             (Y),
      .FLIT_W        (FLIT_W),
      .VC_DEPTH      (VC_DEPTH),
      .AXI_ID_W      (AXI_ID_W),
      .ROB_ENTRIES   (ROB_ENTRIES),
      .ID_TRK_ENTRIES(ID_TRK_ENTRIES),
      .INI_INDEX     (INI_INDEX),
      .NUM_REGIONS   (NUM_REGIONS),
      .REGION_TABLE  (REGION_TABLE),
      .NUM_MEM       (NUM_MEM),
      .MEM_NODES     (MEM_NODES)
  ) u_dut (
      .clk         (clk),
      .rst         (rst),
      .axi         (axi),
      .net_out     (req_link),
      .net_in      (rsp_link),
      .decerr_valid(decerr_valid),
      .decerr_info (decerr_info)
  );

  int unsigned crd_delay_max;
  int unsigned rsp_delay_max;
  bit          rsp_shuffle;
  bit          rsp_hold;
  int unsigned gap_max;
  int unsigned ready_pct;
  int unsigned tgt_errors;
  int unsigned mgr_errors;
  int unsigned own_errors;
  int unsigned pkts_rx;
  int unsigned outstanding;
  longint      last_ar_cycle;
  longint      last_aw_cycle;

  ini_ni_smoke_tgt #(
      .FLIT_W     (FLIT_W),
      .VC_DEPTH   (VC_DEPTH),
      .MESH_X     (MESH_X),
      .X          (X),
      .Y          (Y),
      .NUM_REGIONS(NUM_REGIONS),
      .REGIONS    (REGION_TABLE),
      .NUM_MEM    (NUM_MEM),
      .MEM_NODES  (MEM_NODES)
  ) u_tgt (
      .clk          (clk),
      .rst          (rst),
      .cycle        (cycle),
      .req          (req_link),
      .rsp          (rsp_link),
      .crd_delay_max(crd_delay_max),
      .rsp_delay_max(rsp_delay_max),
      .rsp_shuffle  (rsp_shuffle),
      .rsp_hold     (rsp_hold),
      .errors       (tgt_errors),
      .pkts_rx      (pkts_rx)
  );

  ini_ni_smoke_mgr #(
      .FLIT_W     (FLIT_W),
      .AXI_ID_W   (AXI_ID_W),
      .INI_INDEX  (INI_INDEX),
      .NUM_REGIONS(NUM_REGIONS),
      .REGIONS    (REGION_TABLE)
  ) u_mgr (
      .clk          (clk),
      .rst          (rst),
      .cycle        (cycle),
      .axi          (axi),
      .decerr_valid (decerr_valid),
      .decerr_info  (decerr_info),
      .gap_max      (gap_max),
      .ready_pct    (ready_pct),
      .errors       (mgr_errors),
      .outstanding  (outstanding),
      .last_ar_cycle(last_ar_cycle),
      .last_aw_cycle(last_aw_cycle)
  );

  assign errors = tgt_errors + mgr_errors + own_errors;

  task automatic err(string msg);
    $display("ERROR %s cycle %0d: %s", NAME, cycle, msg);
    own_errors++;
  endtask

  // Address helpers: region r at offset ofs; an unmapped address.
  function automatic longint unsigned reg_addr(int r, longint unsigned ofs);
    return longint'(REGION_TABLE[r].base) + ofs;
  endfunction

  function automatic longint unsigned unmapped_addr(longint unsigned ofs);
    longint unsigned a;
    a = 64'hF0_0000_0000 + ofs;
    if (u_mgr.is_mapped(a)) $fatal(1, "test address table: unmapped address hits a region");
    return a;
  endfunction

  task automatic settle();
    u_mgr.wait_idle();
  endtask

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

  // One random transaction in the write area (one 4 KB page per write, page index pg) or
  // in the read-only area.
  task automatic rand_txn(bit is_write, int unsigned pg, int r);
    int unsigned     size;
    int unsigned     len;
    int unsigned     max_beats;
    axi_burst_e      burst;
    longint unsigned ofs;
    int unsigned     id;
    int unsigned     qos;
    bit              lock;
    size = $urandom_range(MaxSize, 0);
    qos  = $urandom_range(15, 0);
    id   = $urandom_range((NumIds > ID_TRK_ENTRIES + 4) ? ID_TRK_ENTRIES + 4 : NumIds - 1, 0);
    lock = 0;
    case ($urandom_range(
        9, 0
    ))
      0: begin
        burst = BURST_WRAP;
        len   = (2 << $urandom_range(3, 0)) - 1;
      end
      1: begin
        burst = BURST_FIXED;
        len   = $urandom_range(15, 0);
      end
      default: begin
        burst     = BURST_INCR;
        max_beats = 4096 >> size;
        if (max_beats > 256) max_beats = 256;
        len = ($urandom_range(3, 0) == 0) ? $urandom_range(max_beats - 1, 0) :
            $urandom_range(20, 0);
        if ($urandom_range(9, 0) == 0 && len < 16) lock = 1;
      end
    endcase
    // start offset inside the page so that the burst does not cross it
    if (burst == BURST_INCR) begin
      longint unsigned span;
      span = longint'(len + 1) << size;
      ofs  = $urandom_range(4096 - int'(span), 0);
      if ($urandom_range(1, 0) == 1) ofs = (ofs >> size) << size;
    end else begin
      longint unsigned span;
      span = longint'(len + 1) << size;
      ofs  = ($urandom_range(4095, 0) >> size) << size;
      if (burst == BURST_WRAP) begin
        if (ofs + span > 4096) ofs = 0;
      end
    end
    if (r < 0) begin
      if (is_write) u_mgr.write(id, unmapped_addr(64'h1000 * pg + ofs), len, size, burst, qos);
      else u_mgr.read(id, unmapped_addr(64'h1000 * pg + ofs), len, size, burst, qos);
    end else if (is_write) begin
      u_mgr.write(id, reg_addr(r, 64'h1000 * pg + ofs), len, size, burst, qos, lock);
    end else begin
      u_mgr.read(id, reg_addr(r, 64'h10_0000 + 64'h1000 * pg + ofs), len, size, burst, qos, lock);
    end
  endtask

  task automatic run_random();
    crd_delay_max = 3;
    rsp_delay_max = 30;
    rsp_shuffle   = 1;
    rsp_hold      = 0;
    for (int round = 0; round < 6; round++) begin
      int unsigned pages  [$];
      int          regions[$];
      gap_max   = (round % 3 == 0) ? 0 : 4;
      ready_pct = (round % 2 == 0) ? 100 : 60;
      // writes (one page each) with concurrent reads of the read-only area
      for (int i = 0; i < 40; i++) begin
        int r;
        r = (NUM_REGIONS > 1 && $urandom_range(3, 0) == 0) ? 1 : 0;
        if ($urandom_range(15, 0) == 0) r = -1;
        pages.push_back(round * 40 + i);
        regions.push_back(r);
        rand_txn(1, round * 40 + i, r);
        rand_txn(0, $urandom_range(255, 0), (NUM_REGIONS > 1 && $urandom_range(1, 0)) ? 1 : 0);
      end
      settle();
      // read back every written page in full
      for (int i = 0; i < pages.size(); i++) begin
        if (regions[i] >= 0) begin
          u_mgr.read($urandom_range(NumIds - 1, 0), reg_addr(regions[i], 64'h1000 * pages[i]),
                     (4096 >> MaxSize) > 256 ? 255 : (4096 >> MaxSize) - 1, MaxSize);
        end
      end
      settle();
      $display("%s random round %0d done at cycle %0d, %0d errors", NAME, round, cycle, errors);
    end
  endtask

  initial begin
    done          = 0;
    own_errors    = 0;
    crd_delay_max = 0;
    rsp_delay_max = 0;
    rsp_shuffle   = 0;
    rsp_hold      = 0;
    gap_max       = 0;
    ready_pct     = 100;
    @(negedge rst);
    repeat (5) @(posedge clk);
    if (test == "directed") run_directed();
    else if (test == "random") run_random();
    else err($sformatf("unknown test %s", test));
    settle();
    u_mgr.check_final();
    repeat (20) @(posedge clk);
    done = 1;
  end

endmodule
