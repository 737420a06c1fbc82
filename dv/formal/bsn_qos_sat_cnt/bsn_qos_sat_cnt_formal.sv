// Formal wrapper of bsn_qos_sat_cnt.
//
// Free inputs: rst, inc_en, inc, clear; rst is assumed high in the first cycle. A reference
// counter kept here from the specification (zero at reset or clear; with inc_en, the sum of the
// count and inc, limited to 2**CNT_W - 1, computed one bit wider; a sticky flag set when the
// limit is reached) gives the expected values. Properties: cnt_q and sat_q equal the reference;
// sat_q is high exactly when cnt_q is all ones; without reset or clear the count never falls.
module bsn_qos_sat_cnt_formal #(
    parameter int unsigned CNT_W = 8,
    parameter int unsigned INC_W = 4
) (
    input logic             clk,
    input logic             rst,
    input logic             inc_en,
    input logic [INC_W-1:0] inc,
    input logic             clear
);

  localparam logic [CNT_W:0] CountMax = {1'b0, {CNT_W{1'b1}}};

  logic [CNT_W-1:0] cnt_q;
  logic             sat_q;

  bsn_qos_sat_cnt #(
      .CNT_W(CNT_W),
      .INC_W(INC_W)
  ) u_dut (
      .clk   (clk),
      .rst   (rst),
      .inc_en(inc_en),
      .inc   (inc),
      .clear (clear),
      .cnt_q (cnt_q),
      .sat_q (sat_q)
  );

  logic             f_past_valid = 1'b0;
  logic [  CNT_W:0] ref_sum;
  logic [CNT_W-1:0] ref_cnt;
  logic             ref_sat;
  logic             hold_q;
  logic [CNT_W-1:0] prev_cnt_q;

  always_ff @(posedge clk) begin
    f_past_valid <= 1'b1;
  end

  assign ref_sum = {1'b0, ref_cnt} + {{(CNT_W + 1 - INC_W) {1'b0}}, inc};

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      ref_cnt <= '0;
      ref_sat <= 1'b0;
    end else if (inc_en) begin
      if (ref_sum >= CountMax) begin
        ref_cnt <= '1;
        ref_sat <= 1'b1;
      end else begin
        ref_cnt <= ref_sum[CNT_W-1:0];
      end
    end
  end

  // Count of the previous cycle, and whether that cycle had neither reset nor clear.
  always_ff @(posedge clk) begin
    hold_q     <= !rst && !clear;
    prev_cnt_q <= cnt_q;
  end

  always_comb begin
    if (!f_past_valid) begin
      assume (rst);
    end
    if (f_past_valid && !rst) begin
      assert (cnt_q == ref_cnt);
      assert (sat_q == ref_sat);
      assert (sat_q == (cnt_q == '1));
      if (hold_q) begin
        assert (cnt_q >= prev_cnt_q);
      end
    end
  end

endmodule
