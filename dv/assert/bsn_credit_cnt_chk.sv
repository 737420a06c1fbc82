// Bound checker of bsn_credit_cnt (bound into every instance by bsn_common_bind.sv).
//
// Use: no dec at count 0, no inc at count DEPTH without dec.
// Cell: count equals the reference count (DEPTH at reset, minus dec, plus inc), count within
// 0..DEPTH, avail == (count != 0). Checks start after the first reset and are off while rst is
// high.
module bsn_credit_cnt_chk #(
    parameter int unsigned DEPTH = 4
) (
    input logic                       clk,
    input logic                       rst,
    input logic                       dec,
    input logic                       inc,
    input logic [$clog2(DEPTH+1)-1:0] count,
    input logic                       avail
);

  localparam int unsigned CountW = $clog2(DEPTH + 1);

  bit                reset_seen;
  logic [CountW-1:0] ref_count;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (rst) begin
      reset_seen <= 1'b1;
      ref_count  <= CountW'(DEPTH);
    end else begin
      ref_count <= ref_count - CountW'(dec) + CountW'(inc);
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst || !reset_seen); a_no_underflow :
  assert property (dec |-> count != '0)
  else $error("bsn_credit_cnt_chk: dec with no credit");
  a_no_overflow :
  assert property (inc && !dec |-> count != CountW'(DEPTH))
  else $error("bsn_credit_cnt_chk: inc with all credits present");
  a_count_range :
  assert property (count <= CountW'(DEPTH))
  else $error("bsn_credit_cnt_chk: count above DEPTH");
  a_count_ref :
  assert property (count == ref_count)
  else $error("bsn_credit_cnt_chk: count differs from DEPTH - dec + inc");
  a_avail :
  assert property (avail == (count != '0))
  else $error("bsn_credit_cnt_chk: avail inconsistent with count");

endmodule
