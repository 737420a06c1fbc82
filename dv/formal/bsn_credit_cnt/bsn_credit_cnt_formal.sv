// Formal wrapper of bsn_credit_cnt.
//
// Free inputs: rst, dec, inc; rst is assumed high in the first cycle and the use is assumed
// legal (no dec at count 0, no inc at count DEPTH without dec). Properties: count equals a
// reference count kept here (DEPTH at reset, minus dec, plus inc), count stays within 0..DEPTH,
// and avail == (count != 0).
module bsn_credit_cnt_formal #(
    parameter int unsigned DEPTH = 3
) (
    input logic clk,
    input logic rst,
    input logic dec,
    input logic inc
);

  localparam int unsigned CountW = $clog2(DEPTH + 1);

  logic [CountW-1:0] count;
  logic              avail;

  bsn_credit_cnt #(
      .DEPTH(DEPTH)
  ) u_dut (
      .clk  (clk),
      .rst  (rst),
      .dec  (dec),
      .inc  (inc),
      .count(count),
      .avail(avail)
  );

  logic              f_past_valid = 1'b0;
  logic [CountW-1:0] ref_count;

  always_ff @(posedge clk) begin
    f_past_valid <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      ref_count <= CountW'(DEPTH);
    end else begin
      ref_count <= ref_count - CountW'(dec) + CountW'(inc);
    end
  end

  always_comb begin
    if (!f_past_valid) begin
      assume (rst);
    end
    if (!rst) begin
      assume (!(dec && (count == '0)));
      assume (!(inc && !dec && (count == CountW'(DEPTH))));
    end
    if (f_past_valid) begin
      assert (count == ref_count);
      assert (count <= CountW'(DEPTH));
      assert (avail == (count != '0));
    end
  end

endmodule
