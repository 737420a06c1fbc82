// Test async_fifo: bsn_async_fifo at several write:read clock-frequency ratios.
//
// Two instances share the clocks: DEPTH 8 with SYNC_STAGES 2 (the setting of the adapter
// crossings), and DEPTH 4 with SYNC_STAGES 3. For each ratio (625:400, 400:625, 1:1 with the
// read clock 37 % of a period behind, 7:3 and 3:7, written as write:read frequencies) the clocks
// are stopped, both resets asserted together and held for 12 cycles of the slower clock, then:
// - random phase: the writer holds wr_valid and wr_data until accepted and sends numbered words;
//   both sides stall at random. Every word read is compared with a queue model filled on wr_clk
//   (order, no loss, no duplicate, data intact); after the drain the model must be empty.
// - rate phase: wr_valid and rd_ready always high; over a window of the slower clock, transfers
//   per slower-clock cycle are printed as MEASURE async_fifo_rate_<ratio>=<x> per slow cycle and
//   must be at least 0.95 for the DEPTH 8 instance (the specification states one per cycle of
//   the slower clock at DEPTH 8, SYNC_STAGES 2). The DEPTH 4 rate is printed for information.
module tb_common_async_fifo (
    input  logic        run,    // start the test
    output logic        done,   // test finished
    output int unsigned errors  // number of failed checks
);

  localparam int unsigned Width = 32;
  localparam int unsigned NumCfg = 2;
  localparam int unsigned Depths[NumCfg] = '{8, 4};
  localparam int unsigned Stages[NumCfg] = '{2, 3};
  localparam int unsigned NumRatios = 5;
  localparam int unsigned WordsPerRatio = 4000;
  localparam int unsigned RateWarmup = 100;
  localparam int unsigned RateWindow = 2000;
  localparam real MinRate = 0.95;
  localparam int unsigned ResetSlowCycles = 12;

  // Ratio table: write and read half periods (ps), read-clock start offset (ps), name.
  localparam int unsigned WrHalf[NumRatios] = '{800, 1250, 1000, 750, 1750};
  localparam int unsigned RdHalf[NumRatios] = '{1250, 800, 1000, 1750, 750};
  localparam int unsigned RdOffset[NumRatios] = '{0, 0, 740, 0, 0};

  logic wr_clk;
  logic rd_clk;
  logic wr_rst;
  logic rd_rst;
  bit clk_run;
  int unsigned wr_half;
  int unsigned rd_half;
  int unsigned rd_offset;
  string ratio_name[NumRatios];

  // Traffic control shared by the driver processes of both instances.
  bit traffic_on;  // random phase: writers send
  bit rate_mode;  // both sides always ready
  int unsigned wr_pct;
  int unsigned rd_pct;
  logic [NumCfg-1:0] cfg_idle;
  int unsigned cfg_errors[NumCfg];
  int unsigned wr_count[NumCfg];  // transfers on the write side
  int unsigned rd_count[NumCfg];  // transfers on the read side
  int unsigned words_sent[NumCfg];
  int unsigned words_recv[NumCfg];

  always_comb begin
    errors = 0;
    for (int i = 0; i < NumCfg; i++) errors += cfg_errors[i];
  end

  // Clocks that can be stopped and restarted with new periods and a phase offset.
  initial begin : p_wr_clk
    wr_clk = 1'b0;
    forever begin
      wait (clk_run);
      while (clk_run) begin
        #(wr_half) wr_clk = 1'b1;
        #(wr_half) wr_clk = 1'b0;
      end
    end
  end

  initial begin : p_rd_clk
    rd_clk = 1'b0;
    forever begin
      wait (clk_run);
      #(rd_offset);
      while (clk_run) begin
        #(rd_half) rd_clk = 1'b1;
        #(rd_half) rd_clk = 1'b0;
      end
    end
  end

  for (genvar g = 0; g < NumCfg; g++) begin : g_cfg
    localparam int unsigned Depth = Depths[g];

    logic             wr_valid;
    logic             wr_ready;
    logic [Width-1:0] wr_data;
    logic             rd_valid;
    logic             rd_ready;
    logic [Width-1:0] rd_data;
    logic [Width-1:0] model    [$];

    bsn_async_fifo #(
        .WIDTH      (Width),
        .DEPTH      (Depth),
        .SYNC_STAGES(Stages[g])
    ) u_dut (
        .wr_clk  (wr_clk),
        .wr_rst  (wr_rst),
        .wr_valid(wr_valid),
        .wr_ready(wr_ready),
        .wr_data (wr_data),
        .rd_clk  (rd_clk),
        .rd_rst  (rd_rst),
        .rd_valid(rd_valid),
        .rd_ready(rd_ready),
        .rd_data (rd_data)
    );

    function automatic void fail(string msg);
      cfg_errors[g]++;
      $display("[%0t] ERROR async_fifo DEPTH=%0d: %s", $time, Depth, msg);
    endfunction

    // Word n carries its number in the low half and a hash of it in the high half.
    function automatic logic [Width-1:0] word(int unsigned n);
      logic [15:0] h;
      h = 16'(n * 40503 + 12345) ^ 16'(g * 4099);
      return {h, 16'(n)};
    endfunction

    // Writer (wr_clk): numbered words, wr_valid held until accepted.
    initial begin : p_writer
      wr_valid      = 1'b0;
      wr_data       = '0;
      cfg_errors[g] = 0;
      words_sent[g] = 0;
      forever begin
        @(posedge wr_clk);
        if (wr_rst === 1'b1) begin
          wr_valid <= 1'b0;
          continue;
        end
        if (wr_valid && wr_ready) begin
          model.push_back(wr_data);
          words_sent[g]++;
          wr_count[g]++;
        end
        if (!(wr_valid && !wr_ready)) begin
          if (rate_mode) begin
            wr_valid <= 1'b1;
            wr_data  <= word(words_sent[g]);
          end else if (traffic_on && words_sent[g] < WordsPerRatio) begin
            wr_valid <= ($urandom_range(99) < wr_pct);
            wr_data  <= word(words_sent[g]);
          end else wr_valid <= 1'b0;
        end
      end
    end

    // Reader (rd_clk): checks each word against the model.
    initial begin : p_reader
      rd_ready      = 1'b0;
      words_recv[g] = 0;
      forever begin
        @(posedge rd_clk);
        if (rd_rst === 1'b1) begin
          rd_ready <= 1'b0;
          continue;
        end
        if (rd_valid && rd_ready) begin
          rd_count[g]++;
          if (model.size() == 0) fail($sformatf("word %h read, none written", rd_data));
          else begin
            if (rd_data !== model[0])
              fail($sformatf("read %h, expected %h (word %0d)", rd_data, model[0], words_recv[g]));
            void'(model.pop_front());
          end
          words_recv[g]++;
        end
        rd_ready <= rate_mode ? 1'b1 : ($urandom_range(99) < rd_pct);
      end
    end

    assign cfg_idle[g] = (model.size() == 0) && !wr_valid && !rd_valid;
  end

  // Sequencer: ratio by ratio.
  initial begin : p_seq
    int unsigned slow_half;
    bit          wr_slow;
    real         rate;

    ratio_name = '{"625_400", "400_625", "1_1_phase", "7_3", "3_7"};
    done       = 1'b0;
    clk_run    = 1'b0;
    traffic_on = 1'b0;
    rate_mode  = 1'b0;
    wr_pct     = 50;
    rd_pct     = 50;
    wr_rst     = 1'b1;
    rd_rst     = 1'b1;
    wr_half    = 1000;
    rd_half    = 1000;
    rd_offset  = 0;
    wait (run === 1'b1);
    for (int r = 0; r < NumRatios; r++) begin
      // Stop the clocks, assert both resets together, restart at the new ratio.
      clk_run = 1'b0;
      #(20000);
      wr_rst    = 1'b1;
      rd_rst    = 1'b1;
      wr_half   = WrHalf[r];
      rd_half   = RdHalf[r];
      rd_offset = RdOffset[r];
      wr_slow   = (WrHalf[r] >= RdHalf[r]);
      slow_half = wr_slow ? WrHalf[r] : RdHalf[r];
      for (int g = 0; g < NumCfg; g++) begin
        words_sent[g] = 0;
        words_recv[g] = 0;
      end
      clk_run = 1'b1;
      #(2 * slow_half * ResetSlowCycles);
      fork
        begin
          @(posedge wr_clk);
          wr_rst <= 1'b0;
        end
        begin
          @(posedge rd_clk);
          rd_rst <= 1'b0;
        end
      join
      // Random phase: several stall mixes, then drain.
      traffic_on = 1'b1;
      for (int m = 0; m < 8; m++) begin
        wr_pct = (m % 4 == 0) ? 100 : $urandom_range(20, 100);
        rd_pct = (m % 4 == 1) ? 100 : $urandom_range(20, 100);
        #(2 * slow_half * (WordsPerRatio / 4));
      end
      wait (words_sent[0] == WordsPerRatio && words_sent[1] == WordsPerRatio);
      rd_pct = 100;
      wait (cfg_idle == '1);
      traffic_on = 1'b0;
      for (int g = 0; g < NumCfg; g++) begin
        if (words_recv[g] != WordsPerRatio)
          $display(
              "[%0t] ERROR async_fifo ratio %s: %0d of %0d words received",
              $time,
              ratio_name[r],
              words_recv[g],
              WordsPerRatio
          );
        if (words_recv[g] != WordsPerRatio) cfg_errors[g]++;
      end
      // Rate phase: both sides always ready.
      rate_mode = 1'b1;
      #(2 * slow_half * RateWarmup);
      if (wr_slow) @(posedge wr_clk);
      else @(posedge rd_clk);
      for (int g = 0; g < NumCfg; g++) begin
        wr_count[g] = 0;
        rd_count[g] = 0;
      end
      repeat (RateWindow) begin
        if (wr_slow) @(posedge wr_clk);
        else @(posedge rd_clk);
      end
      for (int g = 0; g < NumCfg; g++) begin
        rate = real'(wr_slow ? wr_count[g] : rd_count[g]) / real'(RateWindow);
        if (g == 0) begin
          $display("MEASURE async_fifo_rate_%s=%0.3f per slow cycle", ratio_name[r], rate);
          if (rate < MinRate) begin
            $display("[%0t] ERROR async_fifo ratio %s: rate %0.3f below %0.2f", $time,
                     ratio_name[r], rate, MinRate);
            cfg_errors[g]++;
          end
        end else begin
          $display("async_fifo DEPTH=%0d SYNC_STAGES=%0d ratio %s: %0.3f per slow cycle",
                   Depths[g], Stages[g], ratio_name[r], rate);
        end
      end
      rate_mode = 1'b0;
      wait (cfg_idle == '1);
      $display("async_fifo ratio %s: %0d words checked per instance", ratio_name[r], WordsPerRatio);
    end
    done = 1'b1;
  end

endmodule
