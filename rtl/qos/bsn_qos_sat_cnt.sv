// bsn_qos_sat_cnt: one saturating counter of the QoS regulator with its saturation flag.
// Function: adds inc when inc_en; a sum that reaches 2**CNT_W - 1 leaves the counter at all
// ones and sets sat, which stays set. clear sets the counter and the flag to zero (it wins over
// an increment in the same cycle).
// Timing: the sum and the saturation test (carry out of cnt + inc + 1) are two adders side by
// side on registered operands; the caller registers inc and inc_en.
// Latency: one cycle. Handshakes: none.
module bsn_qos_sat_cnt #(
    parameter int unsigned CNT_W = 32,
    parameter int unsigned INC_W = 16
) (
    // Clock and synchronous reset
    input  logic             clk,
    input  logic             rst,
    // Increment and clear
    input  logic             inc_en,
    input  logic [INC_W-1:0] inc,
    input  logic             clear,
    // Counter and saturation flag
    output logic [CNT_W-1:0] cnt_q,
    output logic             sat_q
);

  if (INC_W > CNT_W) begin : g_bad_inc_w
    $error("bsn_qos_sat_cnt: INC_W must not exceed CNT_W");
  end

  logic [CNT_W-1:0] sum;
  logic [  CNT_W:0] reach_sum;
  logic             reach_max;

  assign sum       = cnt_q + CNT_W'(inc);
  // cnt + inc >= 2**CNT_W - 1 exactly when cnt + inc + 1 carries out.
  assign reach_sum = {1'b0, cnt_q} + (CNT_W + 1)'(inc) + (CNT_W + 1)'(1);
  assign reach_max = reach_sum[CNT_W];

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      cnt_q <= '0;
      sat_q <= 1'b0;
    end else if (inc_en) begin
      cnt_q <= reach_max ? '1 : sum;
      sat_q <= sat_q || reach_max;
    end
  end

endmodule
