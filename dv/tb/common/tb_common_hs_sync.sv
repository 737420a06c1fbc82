// Test hs_sync: bsn_hs_sync (WIDTH 16, SYNC_STAGES 2) at two clock ratios.
//
// Ratios (source : destination clock frequency): 100 MHz : 400 MHz (a register setting into an
// agent domain) and 625 MHz : 100 MHz (status into the register domain); the destination clock
// starts 300 ps late so that edges do not coincide. For each ratio the clocks stop, both resets
// are asserted together for 8 cycles of the slower clock, then the source offers random words:
// src_valid at random, src_data random in every cycle (a word is only captured on
// src_valid && src_ready). Checked from the specification: every accepted word arrives once and
// in order (queue model), dst_valid is a one-cycle pulse, dst_data changes only with dst_valid
// and is held between transfers, dst_valid rises after SYNC_STAGES + 1 destination edges after
// the source handshake (plus at most one edge of sampling uncertainty), and src_ready is low from
// the handshake until the word has been delivered.
module tb_common_hs_sync (
    input  logic        run,    // start the test
    output logic        done,   // test finished
    output int unsigned errors  // number of failed checks
);

  localparam int unsigned Width = 16;
  localparam int unsigned SyncStages = 2;
  localparam int unsigned NumRatios = 2;
  localparam int unsigned SrcHalf[NumRatios] = '{5000, 800};
  localparam int unsigned DstHalf[NumRatios] = '{1250, 5000};
  localparam int unsigned DstOffset = 300;
  localparam int unsigned WordsPerRatio = 1500;

  typedef struct {
    logic [Width-1:0] data;
    bit               started;
    int unsigned      first_edge;
  } pending_t;

  logic                    src_clk;
  logic                    dst_clk;
  logic                    src_rst;
  logic                    dst_rst;
  logic                    src_valid;
  logic                    src_ready;
  logic        [Width-1:0] src_data;
  logic                    dst_valid;
  logic        [Width-1:0] dst_data;
  bit                      clk_run;
  int unsigned             src_half;
  int unsigned             dst_half;
  bit                      traffic_on;
  int unsigned             valid_pct;
  int unsigned             words_sent;
  int unsigned             words_recv;
  pending_t                model      [$];

  bsn_hs_sync #(
      .WIDTH      (Width),
      .SYNC_STAGES(SyncStages)
  ) u_dut (
      .src_clk  (src_clk),
      .src_rst  (src_rst),
      .src_valid(src_valid),
      .src_ready(src_ready),
      .src_data (src_data),
      .dst_clk  (dst_clk),
      .dst_rst  (dst_rst),
      .dst_valid(dst_valid),
      .dst_data (dst_data)
  );

  function automatic void fail(string msg);
    errors++;
    $display("[%0t] ERROR hs_sync: %s", $time, msg);
  endfunction

  initial begin : p_src_clk
    src_clk = 1'b0;
    forever begin
      wait (clk_run);
      while (clk_run) begin
        #(src_half) src_clk = 1'b1;
        #(src_half) src_clk = 1'b0;
      end
    end
  end

  initial begin : p_dst_clk
    dst_clk = 1'b0;
    forever begin
      wait (clk_run);
      #(DstOffset);
      while (clk_run) begin
        #(dst_half) dst_clk = 1'b1;
        #(dst_half) dst_clk = 1'b0;
      end
    end
  end

  // Source driver and model input (src_clk).
  initial begin : p_src
    src_valid  = 1'b0;
    src_data   = '0;
    words_sent = 0;
    forever begin
      @(posedge src_clk);
      if (src_rst === 1'b1) begin
        src_valid <= 1'b0;
        continue;
      end
      if (src_valid && src_ready) begin
        model.push_back('{data: src_data, started: 1'b0, first_edge: 0});
        words_sent++;
      end else if (src_ready === 1'b1 && model.size() != 0) begin
        fail("src_ready high while a word is in flight");
      end
      src_valid <= traffic_on && (words_sent < WordsPerRatio) && ($urandom_range(99) < valid_pct);
      src_data  <= Width'($urandom);
    end
  end

  // Destination checker (dst_clk).
  initial begin : p_dst
    logic        [Width-1:0] held;
    bit                      have_held;
    logic                    prev_valid;
    int unsigned             edge_idx;
    int unsigned             latency;

    words_recv = 0;
    edge_idx   = 0;
    have_held  = 1'b0;
    prev_valid = 1'b0;
    held       = '0;
    forever begin
      @(posedge dst_clk);
      edge_idx++;
      if (dst_rst === 1'b1) begin
        prev_valid = 1'b0;
        continue;
      end
      // The words handshaken before this edge start their count with it.
      foreach (model[i]) begin
        if (!model[i].started) begin
          model[i].started    = 1'b1;
          model[i].first_edge = edge_idx;
        end
      end
      if (dst_valid === 1'b1) begin
        if (prev_valid) fail("dst_valid high for two cycles");
        if (model.size() == 0) fail($sformatf("dst_valid with %h, no word sent", dst_data));
        else begin
          if (dst_data !== model[0].data)
            fail($sformatf("dst_data=%h, expected %h", dst_data, model[0].data));
          // dst_valid seen before this edge rose after the previous one.
          latency = edge_idx - 1 - model[0].first_edge + 1;
          if (latency < SyncStages + 1 || latency > SyncStages + 2)
            fail($sformatf(
                 "dst_valid after %0d destination edges, expected %0d (+1)", latency, SyncStages + 1
                 ));
          void'(model.pop_front());
        end
        words_recv++;
        held      = dst_data;
        have_held = 1'b1;
      end else if (dst_valid !== 1'b0) fail("dst_valid unknown");
      else if (have_held && dst_data !== held) fail("dst_data changed without dst_valid");
      prev_valid = dst_valid;
    end
  end

  // Sequencer.
  initial begin : p_seq
    int unsigned slow_half;
    done       = 1'b0;
    errors     = 0;
    clk_run    = 1'b0;
    traffic_on = 1'b0;
    valid_pct  = 50;
    src_rst    = 1'b1;
    dst_rst    = 1'b1;
    src_half   = 1000;
    dst_half   = 1000;
    wait (run === 1'b1);
    for (int r = 0; r < NumRatios; r++) begin
      clk_run = 1'b0;
      #(40000);
      src_rst    = 1'b1;
      dst_rst    = 1'b1;
      src_half   = SrcHalf[r];
      dst_half   = DstHalf[r];
      slow_half  = (SrcHalf[r] > DstHalf[r]) ? SrcHalf[r] : DstHalf[r];
      words_sent = 0;
      words_recv = 0;
      clk_run    = 1'b1;
      #(2 * slow_half * 8 + DstOffset);
      fork
        begin
          @(posedge src_clk);
          src_rst <= 1'b0;
        end
        begin
          @(posedge dst_clk);
          dst_rst <= 1'b0;
        end
      join
      traffic_on = 1'b1;
      for (int m = 0; m < 6; m++) begin
        valid_pct = (m % 3 == 0) ? 100 : $urandom_range(5, 100);
        wait (words_sent >= (m + 1) * WordsPerRatio / 6);
      end
      wait (words_sent == WordsPerRatio);
      traffic_on = 1'b0;
      #(2 * slow_half * 20);
      if (words_recv != WordsPerRatio || model.size() != 0)
        fail($sformatf("%0d of %0d words delivered", words_recv, WordsPerRatio));
      $display("hs_sync ratio %0d: %0d words delivered (src %0d ps, dst %0d ps)", r, words_recv,
               2 * SrcHalf[r], 2 * DstHalf[r]);
    end
    done = 1'b1;
  end

endmodule
