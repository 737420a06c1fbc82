// Bound checker of bsn_qos_sat_cnt (bound into every instance by bsn_qos_sat_cnt_bind.sv).
//
// Cell: cnt_q and sat_q equal a reference counter (zero at reset or clear; with inc_en, the sum
// of the count and inc limited to 2**CNT_W - 1, computed one bit wider; a sticky flag set when
// the limit is reached); sat_q is high exactly when cnt_q is all ones; without reset or clear
// the count never falls. Checks start after the first reset and are off while rst is high.
module bsn_qos_sat_cnt_chk #(
    parameter int unsigned CNT_W = 32,
    parameter int unsigned INC_W = 16
) (
    input logic             clk,
    input logic             rst,
    input logic             inc_en,
    input logic [INC_W-1:0] inc,
    input logic             clear,
    input logic [CNT_W-1:0] cnt_q,
    input logic             sat_q
);

  localparam logic [CNT_W:0] CountMax = {1'b0, {CNT_W{1'b1}}};

  bit               reset_seen;
  logic [  CNT_W:0] ref_sum;
  logic [CNT_W-1:0] ref_cnt;
  logic             ref_sat;

  initial reset_seen = 1'b0;

  always_comb begin
    ref_sum = {1'b0, ref_cnt} + {{(CNT_W + 1 - INC_W) {1'b0}}, inc};
  end

  always @(posedge clk) begin
    if (rst) begin
      reset_seen <= 1'b1;
    end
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

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst || !reset_seen); a_cnt_ref :
  assert property (cnt_q == ref_cnt)
  else $error("bsn_qos_sat_cnt_chk: count differs from the saturating reference");
  a_sat_ref :
  assert property (sat_q == ref_sat)
  else $error("bsn_qos_sat_cnt_chk: saturation flag differs from the reference");
  a_sat_max :
  assert property (sat_q == (cnt_q == '1))
  else $error("bsn_qos_sat_cnt_chk: saturation flag inconsistent with an all-ones count");
  a_no_fall :
  assert property (!clear |-> ##1 cnt_q >= $past(cnt_q))
  else $error("bsn_qos_sat_cnt_chk: count fell without clear");

endmodule
