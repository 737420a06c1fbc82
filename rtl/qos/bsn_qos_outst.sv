// bsn_qos_outst: outstanding-transaction counter of one direction of the QoS regulator.
// Function: counts transactions from the address handshake on dn (inc) to their end, the last R
// beat or the B handshake on up (dec), and compares the count with the applied limit; a limit
// of zero admits always. The count is kept across commits.
// Timing: outst_ok is a register-to-register compare of the count with the limit; an increment
// and a decrement in one cycle cancel; inc and dec only select among the count and its two
// neighbours, formed from the register.
// Latency: the count includes a handshake from the next cycle on. Handshakes: none.
module bsn_qos_outst
  import bsn_qos_pkg::*;
#(
    parameter int unsigned CNT_W = QOS_OUTST_W + 2
) (
    // Clock and synchronous reset (agent domain)
    input  logic                   clk,
    input  logic                   rst,
    // Transaction start (address handshake on dn) and end (RLAST or B handshake on up)
    input  logic                   inc,
    input  logic                   dec,
    // Applied limit (0: none) and the admission term
    input  logic [QOS_OUTST_W-1:0] max_outst,
    output logic                   outst_ok,
    // Count, for the checker
    output logic [      CNT_W-1:0] cnt_q
);

  if (CNT_W <= QOS_OUTST_W) begin : g_bad_cnt_w
    $error("bsn_qos_outst: CNT_W must exceed the limit's width (the count runs past it unlimited)");
  end

  logic [CNT_W-1:0] cnt_d;
  (* keep *)logic [CNT_W-1:0] cnt_up;
  (* keep *)logic [CNT_W-1:0] cnt_down;
  logic             step_up;
  logic             step_down;

  // inc and dec arrive late (the address handshake, the RLAST lookup), so both neighbours of
  // the count are formed from the register alone and the steps select among them. The two sums
  // are kept as nets of their own (synthesis attribute keep): otherwise synthesis merges them
  // into one adder whose operand the steps select, putting the carry chain after them.
  assign cnt_up = cnt_q + CNT_W'(1);
  assign cnt_down = cnt_q - CNT_W'(1);
  assign step_up = inc && !dec;
  assign step_down = dec && !inc;
  assign cnt_d     = ({CNT_W{step_up}} & cnt_up) | ({CNT_W{step_down}} & cnt_down)
                     | ({CNT_W{!step_up && !step_down}} & cnt_q);

  always_ff @(posedge clk) begin
    if (rst) begin
      cnt_q <= '0;
    end else begin
      cnt_q <= cnt_d;
    end
  end

  assign outst_ok = (max_outst == '0) || (cnt_q < CNT_W'(max_outst));

endmodule
