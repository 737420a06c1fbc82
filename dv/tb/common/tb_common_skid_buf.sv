// Test skid_buf: bsn_skid_buf (WIDTH 16) against a two-entry queue model.
//
// The upstream driver holds in_valid and in_data until the transfer (valid/ready rules) and
// sends a numbered sequence; the downstream side drives out_ready at random. Phases vary the
// valid and ready densities. Checked every cycle, from the specification (two entries, one cycle
// of latency, registered in_ready and out_valid): out_valid is high exactly when the buffer holds
// a word, in_ready is low exactly when it holds two, out_data is the oldest word (order, no loss,
// no duplicate), out_valid and out_data stable while stalled. Throughput phase: with in_valid
// and out_ready always high, one transfer per cycle on both sides over a 1000-cycle window.
module tb_common_skid_buf (
    input  logic        clk,    // test clock
    input  logic        run,    // start the test
    output logic        done,   // test finished
    output int unsigned errors  // number of failed checks
);

  localparam int unsigned Width = 16;
  localparam int unsigned Depth = 2;
  localparam int unsigned Phases = 60;
  localparam int unsigned PhaseCycles = 500;
  localparam int unsigned RateWindow = 1000;

  logic             rst;
  logic             in_valid;
  logic             in_ready;
  logic [Width-1:0] in_data;
  logic             out_valid;
  logic             out_ready;
  logic [Width-1:0] out_data;

  bsn_skid_buf #(
      .WIDTH(Width)
  ) u_dut (
      .clk      (clk),
      .rst      (rst),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
  );

  function automatic void fail(string msg);
    errors++;
    $display("[%0t] ERROR skid_buf: %s", $time, msg);
  endfunction

  initial begin : p_test
    logic        [Width-1:0] model         [$];
    logic        [Width-1:0] seq;
    logic        [Width-1:0] prev_out_data;
    logic                    prev_stall;
    int unsigned             valid_pct;
    int unsigned             ready_pct;
    int unsigned             n_in;
    int unsigned             n_out;
    int unsigned             n_sent;
    bit                      rate_phase;
    bit                      counting;
    int unsigned             win;

    done          = 1'b0;
    errors        = 0;
    rst           = 1'b1;
    in_valid      = 1'b0;
    in_data       = '0;
    out_ready     = 1'b0;
    seq           = '0;
    prev_stall    = 1'b0;
    prev_out_data = '0;
    n_sent        = 0;
    wait (run === 1'b1);
    repeat (3) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);
    for (int unsigned ph = 0; ph <= Phases; ph++) begin
      rate_phase = (ph == Phases) || (ph % 10 == 5);
      case ($urandom_range(
          3
      ))
        0: begin
          valid_pct = 95;
          ready_pct = 30;
        end
        1: begin
          valid_pct = 30;
          ready_pct = 95;
        end
        2: begin
          valid_pct = 100;
          ready_pct = 50;
        end
        default: begin
          valid_pct = $urandom_range(10, 100);
          ready_pct = $urandom_range(10, 100);
        end
      endcase
      if (rate_phase) begin
        valid_pct = 100;
        ready_pct = 100;
      end
      n_in     = 0;
      n_out    = 0;
      counting = 1'b0;
      win      = 0;
      for (int unsigned cyc = 0; cyc < PhaseCycles + (rate_phase ? RateWindow : 0); cyc++) begin
        @(posedge clk);
        // Outputs before this edge against the model.
        if (out_valid !== (model.size() != 0))
          fail($sformatf("out_valid=%b with %0d words held", out_valid, model.size()));
        if (in_ready !== (model.size() < Depth))
          fail($sformatf("in_ready=%b with %0d words held", in_ready, model.size()));
        if (model.size() != 0 && out_data !== model[0])
          fail($sformatf("out_data=%h, expected %h", out_data, model[0]));
        if (prev_stall && (out_valid !== 1'b1 || out_data !== prev_out_data))
          fail("out_valid or out_data changed while stalled");
        // Transfers at this edge.
        if (counting) begin
          win++;
          if (in_valid && in_ready) n_in++;
          if (out_valid && out_ready) n_out++;
        end
        if (out_valid && out_ready) void'(model.pop_front());
        if (in_valid && in_ready) begin
          model.push_back(in_data);
          seq = seq + 1'b1;
          n_sent++;
        end
        prev_stall    = out_valid && !out_ready;
        prev_out_data = out_data;
        if (rate_phase && cyc == PhaseCycles - 1) counting = 1'b1;
        // Next drive: in_valid, once high, holds until accepted.
        if (!(in_valid && !in_ready)) begin
          in_valid <= ($urandom_range(99) < valid_pct);
          in_data  <= seq;
        end
        out_ready <= ($urandom_range(99) < ready_pct);
      end
      if (rate_phase) begin
        if (n_in != RateWindow || n_out != RateWindow)
          fail($sformatf("throughput: %0d in and %0d out transfers in %0d cycles", n_in, n_out, win
               ));
        else $display("skid_buf: %0d transfers in %0d cycles on each side", n_in, win);
      end
    end
    // Drain and check that nothing is left behind.
    in_valid  <= 1'b0;
    out_ready <= 1'b1;
    repeat (4) @(posedge clk);
    if (out_valid !== 1'b0) fail("buffer not empty after drain");
    $display("skid_buf: %0d words transferred", n_sent);
    done = 1'b1;
  end

endmodule
