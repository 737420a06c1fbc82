// Bound checker of bsn_ini_req (bound into the AR and AW request paths by bsn_pm_bind.sv): no
// AXI request handshake in a cycle after one with the fabric quiesce hold high (AxREADY is a
// register and falls in the cycle after hold rises).
// Checks start after the first reset and are off while rst is high.
module bsn_ini_hold_chk (
    input logic clk,
    input logic rst,
    input logic hold,
    input logic ax_accept
);
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (rst) reset_seen <= 1'b1;

  a_hold :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) $past(hold) |-> !ax_accept)
  else $error("bsn_ini_hold_chk: AXI request taken while the quiesce hold was high");

endmodule
