// Credit counter for one downstream buffer.
//
// Function: counts the free entries of a downstream buffer of DEPTH entries. dec takes a credit
// (a flit was sent), inc returns one (the downstream buffer freed an entry). The count resets to
// DEPTH.
// Latency: count and avail change on the clk edge after dec or inc. avail is a flop output
// (registered from the next count), so it can drive allocation logic directly.
// Handshakes: dec is illegal when count is 0; inc is illegal when count is DEPTH and dec is low.
// dec and inc in the same cycle leave the count unchanged, which covers a credit that returns in
// the cycle a flit is sent on an empty counter. Illegal use is reported by the bound checker,
// not corrected here.
module bsn_credit_cnt #(
    parameter int unsigned DEPTH = 4
) (
    // Clock and synchronous reset (count returns to DEPTH)
    input  logic                       clk,
    input  logic                       rst,
    // Credit taken (flit sent) and credit returned
    input  logic                       dec,
    input  logic                       inc,
    // Free downstream entries
    output logic [$clog2(DEPTH+1)-1:0] count,
    // At least one credit (count != 0)
    output logic                       avail
);

  if (DEPTH < 1) begin : g_bad_depth
    $error("bsn_credit_cnt: DEPTH must be at least 1");
  end

  localparam int unsigned CountW = $clog2(DEPTH + 1);
  localparam logic [CountW-1:0] CountReset = CountW'(DEPTH);

  logic [CountW-1:0] count_q;
  logic [CountW-1:0] count_d;
  logic              avail_q;

  always_comb begin
    count_d = count_q;
    if (dec && !inc) begin
      count_d = count_q - CountW'(1);
    end else if (inc && !dec) begin
      count_d = count_q + CountW'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      count_q <= CountReset;
      avail_q <= 1'b1;
    end else begin
      count_q <= count_d;
      avail_q <= (count_d != '0);
    end
  end

  assign count = count_q;
  assign avail = avail_q;

endmodule
