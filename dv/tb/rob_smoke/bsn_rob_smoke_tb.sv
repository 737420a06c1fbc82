// Designer's bring-up bench of bsn_rob (the unit testbench is dv/tb/rob/).
//
// The bench plays the request path (allocates the parts of read and write transactions, issues
// lerr for local DECERR writes) and the network (a target model that answers every allocated
// slot with response packets after a random delay, reads split into up to three packets at
// random beat offsets, on random response VCs, sent out of order and interleaved flit by flit
// between the VCs, within the credits it holds). Expected R beats and B responses come from a
// per-ID reference queue built at allocation from the specification's rules (per-stream order,
// one RLAST per transaction, merged B, DECERR data zero), never from the design.
// Tests (+test=): smoke_latency (one read at zero load: head flit to first R beat), smoke_stream
// (eight 16-beat reads of one stream, the first answered last: R beats per cycle from the RAM),
// smoke_random (random traffic with R and B backpressure), smoke_reset (reset in the middle of
// random traffic, then random traffic again). TEST PASSED or TEST FAILED, with a cycle watchdog
// from time zero (the stimulus waits for free slots, so a stall ends in cycles there too).
module bsn_rob_smoke_tb;
  import bsn_pkg::*;

  parameter int unsigned ENTRIES = 64;
  parameter int unsigned FLIT_W = 128;
  parameter int unsigned ID_W = 8;
  parameter int unsigned STREAMS = 16;

  localparam int unsigned SlotW = $clog2(ENTRIES);
  localparam int unsigned StreamW = $clog2(STREAMS);
  localparam int unsigned NumIds = 1 << ID_W;
  localparam int unsigned VcDepth = 4;
  localparam int unsigned MaxFlits = MAX_PKT_BEATS + 1;
  localparam int unsigned WatchdogCycles = 400000;

  typedef struct packed {
    flit_type_e        ftype;
    logic [FLIT_W-1:0] data;
    logic [1:0]        resp;
  } flit_t;

  typedef struct {
    int unsigned vc;
    int unsigned nflits;
    longint      release_cycle;
    flit_t       flits[MaxFlits];
  } packet_t;

  typedef struct packed {
    logic [FLIT_W-1:0] data;
    logic [1:0]        resp;
    logic              last;
  } r_exp_t;

  typedef struct packed {
    logic               write;
    logic [StreamW-1:0] stream;
    logic [3:0]         len;
    logic               last;
    logic               decerr;
    logic [1:0]         wresp;
  } part_t;

  logic              clk;
  logic              rst;
  logic [  ID_W-1:0] rid;
  logic [FLIT_W-1:0] rdata;
  logic [       1:0] rresp;
  logic              rlast;
  logic              rvalid;
  logic              rready;
  logic [  ID_W-1:0] bid;
  logic [       1:0] bresp;
  logic              bvalid;
  logic              bready;

  bsn_rob_if #(
      .ENTRIES(ENTRIES),
      .ID_W   (ID_W),
      .STREAMS(STREAMS)
  ) slot_if ();

  bsn_link_if #(.FLIT_W(FLIT_W)) link_if ();

  // The bench runs without the response timeout: the taking of a part's W beats only decides
  // when an expired write completes, so the bench reports none.
  assign slot_if.wtaken_valid = 1'b0;
  assign slot_if.wtaken_slot  = '0;

  bsn_rob #(
      .ENTRIES(ENTRIES),
      .FLIT_W (FLIT_W),
      .ID_W   (ID_W),
      .STREAMS(STREAMS)
  ) u_dut (
      .clk   (clk),
      .rst   (rst),
      .slot  (slot_if),
      .net_in(link_if),
      .rid   (rid),
      .rdata (rdata),
      .rresp (rresp),
      .rlast (rlast),
      .rvalid(rvalid),
      .rready(rready),
      .bid   (bid),
      .bresp (bresp),
      .bvalid(bvalid),
      .bready(bready)
  );

  // Test state
  bit                     split_rsp;
  string                  test_name;
  int unsigned            num_txns;
  int unsigned            ready_pct;
  int unsigned            max_delay;
  longint                 cycle;
  int                     errors;
  bit                     running;
  int unsigned            txns_generated;
  // Request path model
  part_t                  part_q             [      $];
  int unsigned            outstanding        [      2] [STREAMS];
  logic        [     1:0] wr_acc             [STREAMS];
  int unsigned            lerr_slots         [      $];
  longint                 lerr_cycle         [      $];
  // Network model
  packet_t                pool               [      $];
  packet_t                cur_pkt            [      2];
  bit                     cur_busy           [      2];
  int unsigned            cur_pos            [      2];
  int unsigned            credits            [      2];
  longint                 hold_cycle         [ENTRIES];
  // Reference queues per AXI ID
  r_exp_t                 r_exp              [ NumIds] [      $];
  logic        [     1:0] b_exp              [ NumIds] [      $];
  // Measurements
  longint                 first_head_cycle;
  longint                 first_rvalid_cycle;
  longint                 first_r_cycle;
  longint                 last_r_cycle;
  int unsigned            r_beats;
  int unsigned            n_bypass;
  int unsigned            n_ram;
  int unsigned            n_full;
  int unsigned            n_interleave;
  logic        [ID_W-1:0] prev_rid;
  bit                     in_burst;

  function automatic logic [ID_W-1:0] id_of(input bit write, input int unsigned stream);
    return ID_W'((stream * 2 + (write ? 1 : 0)) * 5 + 3);
  endfunction

  // Merge of split-write responses, written from the specification: DECERR > SLVERR > OKAY,
  // EXOKAY only if every part returned EXOKAY.
  function automatic logic [1:0] ref_merge(input logic [1:0] a, input logic [1:0] b);
    if ((a == 2'b11) || (b == 2'b11)) return 2'b11;
    if ((a == 2'b10) || (b == 2'b10)) return 2'b10;
    if ((a == 2'b01) && (b == 2'b01)) return 2'b01;
    return 2'b00;
  endfunction

  function automatic logic [FLIT_W-1:0] rand_data();
    logic [FLIT_W-1:0] d;
    for (int unsigned i = 0; i < FLIT_W; i += 32) begin
      d[i+:32] = $urandom();
    end
    return d;
  endfunction

  function automatic logic [1:0] rand_resp();
    int unsigned r;
    r = $urandom_range(0, 19);
    if (r == 0) return 2'b10;
    if (r == 1) return 2'b01;
    return 2'b00;
  endfunction

  // One transaction: its parts in order, all of one stream and direction.
  task automatic gen_txn(input bit write, input int unsigned stream, input int unsigned nparts,
                         input int unsigned len, input bit decerr);
    part_t p;
    for (int unsigned k = 0; k < nparts; k++) begin
      p.write  = write;
      p.stream = StreamW'(stream);
      p.len    = (len > 15) ? 4'($urandom_range(0, 15)) : 4'(len);
      p.last   = (k == nparts - 1);
      p.decerr = decerr;
      p.wresp  = decerr ? 2'b11 : rand_resp();
      part_q.push_back(p);
    end
    txns_generated++;
  endtask

  // Response packets of one allocated slot.
  task automatic make_response(input int unsigned slot, input gen_t gen, input part_t p,
                               input longint rel);
    packet_t     pk;
    rsp_hdr_t    hdr;
    int unsigned beats;
    int unsigned ofs;
    int unsigned n;
    r_exp_t      e;
    beats          = int'(p.len) + 1;
    hdr            = '0;
    hdr.txn.tag    = TAG_W'(slot);
    hdr.txn.gen    = gen;
    hdr.txn.stream = STREAM_W'(p.stream);
    hdr.rt.vnet    = VNET_RSP;
    if (p.write) begin
      hdr.rt.pkt_type   = PKT_WR_RSP;
      hdr.resp          = axi_resp_e'(p.wresp);
      pk.vc             = $urandom_range(2, 3);
      pk.nflits         = 1;
      pk.release_cycle  = rel;
      pk.flits[0].ftype = FLIT_HEAD_TAIL;
      pk.flits[0].data  = FLIT_W'(hdr[RSP_HDR_USED_W-1:0]);
      pk.flits[0].resp  = '0;
      pool.push_back(pk);
      return;
    end
    ofs = 0;
    while (ofs < beats) begin
      n = $urandom_range(1, beats - ofs);
      if (!split_rsp || ($urandom_range(0, 2) != 0)) n = beats - ofs;
      hdr.rt.pkt_type   = PKT_RD_RSP;
      hdr.beat_ofs      = BEAT_OFS_W'(ofs);
      pk.vc             = $urandom_range(2, 3);
      pk.nflits         = n + 1;
      pk.release_cycle  = rel + longint'($urandom_range(0, 3));
      pk.flits[0].ftype = FLIT_HEAD;
      pk.flits[0].data  = FLIT_W'(hdr[RSP_HDR_USED_W-1:0]);
      pk.flits[0].resp  = '0;
      for (int unsigned b = 0; b < n; b++) begin
        pk.flits[b+1].ftype = (b == n - 1) ? FLIT_TAIL : FLIT_BODY;
        pk.flits[b+1].data  = rand_data();
        pk.flits[b+1].resp  = rand_resp();
      end
      pool.push_back(pk);
      ofs += n;
    end
  endtask

  // Expected R beats are recorded when the packets are made, in beat order of the slot.
  task automatic expect_read(input int unsigned first_pkt, input part_t p);
    r_exp_t            e;
    logic   [ID_W-1:0] id;
    id = id_of(1'b0, p.stream);
    if (p.decerr) begin
      for (int unsigned b = 0; b <= p.len; b++) begin
        e.data = '0;
        e.resp = 2'b11;
        e.last = p.last && (b == p.len);
        r_exp[id].push_back(e);
      end
      return;
    end
    for (int unsigned i = first_pkt; i < pool.size(); i++) begin
      for (int unsigned f = 1; f < pool[i].nflits; f++) begin
        e.data = pool[i].flits[f].data;
        e.resp = pool[i].flits[f].resp;
        e.last = p.last && (pool[i].flits[f].ftype == FLIT_TAIL) && (i == pool.size() - 1);
        r_exp[id].push_back(e);
      end
    end
  endtask

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ---------------------------------------------------------------------------------------------
  // Drivers (negative edge): allocation, lerr, network flits, ready signals
  // ---------------------------------------------------------------------------------------------
  always @(negedge clk) begin
    slot_if.alloc_valid <= 1'b0;
    slot_if.lerr_valid  <= 1'b0;
    link_if.valid       <= 1'b0;
    if (running) begin
      rready <= ($urandom_range(0, 99) < ready_pct);
      bready <= ($urandom_range(0, 99) < ready_pct);
      // Allocation of the next part when a slot is offered
      if ((part_q.size() != 0) && slot_if.free_valid && ($urandom_range(0, 3) != 0)) begin
        slot_if.alloc_valid  <= 1'b1;
        slot_if.alloc_write  <= part_q[0].write;
        slot_if.alloc_id     <= id_of(part_q[0].write, part_q[0].stream);
        slot_if.alloc_stream <= part_q[0].stream;
        slot_if.alloc_len    <= part_q[0].len;
        slot_if.alloc_last   <= part_q[0].last;
        slot_if.alloc_decerr <= part_q[0].decerr;
        slot_if.alloc_slverr <= 1'b0;  // local errors of this bench are decode errors
        slot_if.alloc_bcnt   <= 5'd1;  // one response per write slot
      end
      // Local DECERR write completion
      if ((lerr_slots.size() != 0) && (lerr_cycle[0] <= cycle)) begin
        slot_if.lerr_valid <= 1'b1;
        slot_if.lerr_slot  <= SlotW'(lerr_slots[0]);
        void'(lerr_slots.pop_front());
        void'(lerr_cycle.pop_front());
      end
      // Network: start packets on idle VCs (any released packet of that VC, out of order)
      for (int unsigned v = 0; v < 2; v++) begin
        if (!cur_busy[v]) begin
          int unsigned cands[$];
          cands.delete();
          for (int unsigned i = 0; i < pool.size(); i++) begin
            if ((pool[i].vc == v + 2) && (pool[i].release_cycle <= cycle)) cands.push_back(i);
          end
          if (cands.size() != 0) begin
            int unsigned pick;
            pick        = cands[$urandom_range(0, cands.size()-1)];
            cur_pkt[v]  = pool[pick];
            cur_busy[v] = 1'b1;
            cur_pos[v]  = 0;
            pool.delete(pick);
          end
        end
      end
      // One flit per cycle, from a VC with a packet and a credit
      begin
        int unsigned vsel;
        bit          ok   [2];
        for (int unsigned v = 0; v < 2; v++) ok[v] = cur_busy[v] && (credits[v] != 0);
        vsel = (ok[0] && ok[1]) ? $urandom_range(0, 1) : (ok[1] ? 1 : 0);
        if (ok[vsel] && ($urandom_range(0, 7) != 0 || test_name != "smoke_random")) begin
          link_if.valid <= 1'b1;
          link_if.vc    <= vc_t'(vsel + 2);
          link_if.ftype <= cur_pkt[vsel].flits[cur_pos[vsel]].ftype;
          link_if.data  <= cur_pkt[vsel].flits[cur_pos[vsel]].data;
          link_if.side  <= (FLIT_W / 8)'(cur_pkt[vsel].flits[cur_pos[vsel]].resp);
          if ((cur_pos[vsel] == 0) && (first_head_cycle < 0)) first_head_cycle = cycle;
          credits[vsel]--;
          cur_pos[vsel]++;
          if (cur_pos[vsel] == cur_pkt[vsel].nflits) cur_busy[vsel] = 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Monitors (positive edge)
  // ---------------------------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
    end
    if (!rst && running) begin
      // Credits
      if (link_if.crd_valid) begin
        if ((link_if.crd_vc < 2) || (credits[link_if.crd_vc-2] >= VcDepth)) begin
          $display("ERROR: credit on VC %0d beyond its depth", link_if.crd_vc);
          errors++;
        end else begin
          credits[link_if.crd_vc-2]++;
        end
      end
      // Allocation: record the expectation and make the response
      if (slot_if.alloc_valid && slot_if.free_valid) begin
        part_t       p;
        int unsigned first;
        int unsigned s;
        p = part_q.pop_front();
        s = slot_if.free_slot;
        outstanding[p.write][p.stream]++;
        first = pool.size();
        if (!p.decerr) begin
          make_response(s, slot_if.free_gen, p, cycle + 1 + hold_cycle[s] + longint'($urandom_range(
                        0, max_delay)));
        end else if (p.write) begin
          lerr_slots.push_back(s);
          lerr_cycle.push_back(cycle + 1 + longint'($urandom_range(0, max_delay)));
        end
        if (!p.write) begin
          expect_read(first, p);
        end else begin
          wr_acc[p.stream] = ref_merge(wr_acc[p.stream], p.wresp);
          if (p.last) begin
            b_exp[id_of(1'b1, p.stream)].push_back(wr_acc[p.stream]);
            wr_acc[p.stream] = 2'b01;
          end
        end
      end
      // Activity counters (bring-up information only)
      if (u_dut.u_rel_r.issue_byp) n_bypass++;
      if (u_dut.u_rel_r.issue_ram) n_ram++;
      if (!slot_if.free_valid) n_full++;
      // R channel
      if (rvalid && (first_rvalid_cycle < 0)) first_rvalid_cycle = cycle;
      if (rvalid && rready) begin
        if (in_burst && (rid != prev_rid)) n_interleave++;
        in_burst = !rlast;
        prev_rid = rid;
      end
      if (rvalid && rready) begin
        if (r_exp[rid].size() == 0) begin
          $display("ERROR: R beat for ID %0h not expected", rid);
          errors++;
        end else begin
          r_exp_t e;
          e = r_exp[rid].pop_front();
          if ((e.data != rdata) || (e.resp != rresp) || (e.last != rlast)) begin
            $display("ERROR: R ID %0h: got resp %0d last %0d data %h, expected %0d %0d %h", rid,
                     rresp, rlast, rdata, e.resp, e.last, e.data);
            errors++;
          end
        end
        if (r_beats == 0) first_r_cycle = cycle;
        last_r_cycle = cycle;
        r_beats++;
      end
      // B channel
      if (bvalid && bready) begin
        if (b_exp[bid].size() == 0) begin
          $display("ERROR: B for ID %0h not expected", bid);
          errors++;
        end else begin
          logic [1:0] e;
          e = b_exp[bid].pop_front();
          if (e != bresp) begin
            $display("ERROR: B ID %0h: got %0d, expected %0d", bid, bresp, e);
            errors++;
          end
        end
      end
      // Retirement counts per stream and direction
      if (slot_if.retire_r_valid) begin
        if (outstanding[0][slot_if.retire_r_stream] == 0) begin
          $display("ERROR: retire_r of stream %0d with nothing outstanding",
                   slot_if.retire_r_stream);
          errors++;
        end else begin
          outstanding[0][slot_if.retire_r_stream]--;
        end
      end
      if (slot_if.retire_b_valid) begin
        if (outstanding[1][slot_if.retire_b_stream] == 0) begin
          $display("ERROR: retire_b of stream %0d with nothing outstanding",
                   slot_if.retire_b_stream);
          errors++;
        end else begin
          outstanding[1][slot_if.retire_b_stream]--;
        end
      end
    end
  end

  function automatic bit all_done();
    if ((part_q.size() != 0) || (pool.size() != 0) || cur_busy[0] || cur_busy[1]) return 1'b0;
    if (lerr_slots.size() != 0) return 1'b0;
    for (int unsigned i = 0; i < NumIds; i++) begin
      if ((r_exp[i].size() != 0) || (b_exp[i].size() != 0)) return 1'b0;
    end
    for (int unsigned s = 0; s < STREAMS; s++) begin
      if ((outstanding[0][s] != 0) || (outstanding[1][s] != 0)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Test sequences
  // ---------------------------------------------------------------------------------------------
  // Empty the models, as a reset of the request path and of the network does.
  task automatic reset_models();
    part_q.delete();
    pool.delete();
    lerr_slots.delete();
    lerr_cycle.delete();
    for (int unsigned i = 0; i < NumIds; i++) begin
      r_exp[i].delete();
      b_exp[i].delete();
    end
    for (int unsigned s = 0; s < STREAMS; s++) begin
      wr_acc[s]         = 2'b01;
      outstanding[0][s] = 0;
      outstanding[1][s] = 0;
    end
    for (int unsigned v = 0; v < 2; v++) begin
      credits[v]  = VcDepth;
      cur_busy[v] = 1'b0;
    end
  endtask

  task automatic run_random();
    for (int unsigned t = 0; t < num_txns; t++) begin
      bit write;
      bit decerr;
      write  = $urandom_range(0, 1);
      decerr = ($urandom_range(0, 15) == 0);
      gen_txn(write, $urandom_range(0, STREAMS - 1), $urandom_range(1, 3), 16, decerr);
      while (part_q.size() > 8) @(posedge clk);
    end
  endtask

  // Cycle watchdog over the whole test from time zero, the stimulus included: a sequence that
  // waits for the design (a free slot before the next transaction) ends here in cycles too.
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("ERROR: watchdog: not complete after %0d cycles", WatchdogCycles);
    $display("TEST FAILED");
    $finish;
  end

  initial begin
    bit done;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke_random";
    if (!$value$plusargs("txns=%d", num_txns)) num_txns = 2000;
    ready_pct          = 100;
    max_delay          = 0;
    errors             = 0;
    running            = 1'b0;
    txns_generated     = 0;
    first_head_cycle   = -1;
    first_rvalid_cycle = -1;
    r_beats            = 0;
    n_bypass           = 0;
    n_ram              = 0;
    n_full             = 0;
    n_interleave       = 0;
    in_burst           = 1'b0;
    for (int unsigned e = 0; e < ENTRIES; e++) hold_cycle[e] = 0;
    for (int unsigned s = 0; s < STREAMS; s++) begin
      wr_acc[s]         = 2'b01;
      outstanding[0][s] = 0;
      outstanding[1][s] = 0;
    end
    for (int unsigned v = 0; v < 2; v++) begin
      credits[v]  = VcDepth;
      cur_busy[v] = 1'b0;
    end
    slot_if.alloc_valid = 1'b0;
    slot_if.lerr_valid  = 1'b0;
    link_if.valid       = 1'b0;
    rready              = 1'b1;
    bready              = 1'b1;
    rst                 = 1'b1;
    repeat (5) @(posedge clk);
    rst = 1'b0;
    @(posedge clk);
    running = 1'b1;
    case (test_name)
      "smoke_latency": begin
        gen_txn(1'b0, 0, 1, 3, 1'b0);
      end
      "smoke_stream": begin
        // Slot 0 answers last, so the other seven are in the RAM when the head arrives.
        hold_cycle[0] = 300;
        for (int unsigned t = 0; t < 8; t++) gen_txn(1'b0, 1, 1, 15, 1'b0);
      end
      "smoke_random": begin
        if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 70;
        if (!$value$plusargs("delay=%d", max_delay)) max_delay = 40;
        split_rsp = 1'b1;
        run_random();
      end
      "smoke_reset": begin
        ready_pct = 70;
        max_delay = 40;
        split_rsp = 1'b1;
        run_random();
        // Traffic in flight: responses queued, beats in the buffer, R and B stalled.
        @(negedge clk);
        running = 1'b0;
        rst     = 1'b1;
        repeat (4) @(posedge clk);
        @(negedge clk);
        reset_models();
        slot_if.alloc_valid = 1'b0;
        slot_if.lerr_valid  = 1'b0;
        link_if.valid       = 1'b0;
        rst                 = 1'b0;
        @(posedge clk);
        running = 1'b1;
        run_random();
      end
      default: begin
        $display("ERROR: unknown test %s", test_name);
        errors++;
      end
    endcase
    done = 1'b0;
    while (!all_done()) @(posedge clk);
    done = 1'b1;
    repeat (5) @(posedge clk);
    if (!slot_if.free_valid) begin
      $display("ERROR: no free slot after completion");
      errors++;
    end
    if (test_name == "smoke_latency") begin
      // Both are cycle numbers: the cycle in which the head flit was on net_in and the cycle in
      // which rvalid was first high.
      $display("MEASURE rob_head_to_first_r_cycles=%0d", first_rvalid_cycle - first_head_cycle);
      if (first_rvalid_cycle - first_head_cycle > 3) begin
        $display("ERROR: latency above the budget of 3 cycles");
        errors++;
      end
    end
    if (test_name == "smoke_stream") begin
      $display("MEASURE rob_r_stream_beats=%0d cycles=%0d", r_beats,
               last_r_cycle - first_r_cycle + 1);
      // One idle cycle is allowed where the stream changes from the bypass to the RAM.
      if (last_r_cycle - first_r_cycle + 1 > longint'(r_beats) + 1) begin
        $display("ERROR: R stream below one beat per cycle");
        errors++;
      end
    end
    $display("INFO: R beats %0d (bypass %0d, RAM %0d), cycles with no free slot %0d, %0s %0d",
             r_beats, n_bypass, n_ram, n_full, "R bursts interleaved", n_interleave);
    if (done && (errors == 0)) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
