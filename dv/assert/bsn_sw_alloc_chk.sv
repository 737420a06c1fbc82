// Bound checker of bsn_sw_alloc (bound into every router's switch allocator by
// bsn_router_bind.sv), written from the router specification, section "Switch allocator".
//
// Cooperation priority of the first stage: in every cycle the favoured output ports of the input
// ports are a permutation of the output ports (each input port favours exactly one output port,
// and no two input ports favour the same one). In the cycle after a reset cycle input port i
// favours output port i; in every other cycle input port i favours the output port that input
// port i-1 favoured in the cycle before (port order L, N, E, S, W, wrapping), so the assignment
// rotates one position per cycle.
// The previous cycle's favoured ports and reset are kept in the checker's own registers, so no
// property needs |=>, ##1 or $past. Checks start after the first reset and are off while rst is
// high.
module bsn_sw_alloc_chk
  import bsn_pkg::*;
(
    input logic                 clk,
    input logic                 rst,
    // Favoured output port of each input port (one-hot), index port_e
    input logic [NUM_PORTS-1:0] fav[NUM_PORTS]
);

  bit                   reset_seen;
  bit                   rst_last;
  logic [NUM_PORTS-1:0] fav_last   [NUM_PORTS];
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
    rst_last <= rst;
    fav_last <= fav;
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst || !reset_seen);

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_in
    localparam int unsigned Prev = (i + NUM_PORTS - 1) % NUM_PORTS;
    localparam logic [NUM_PORTS-1:0] ResetFav = NUM_PORTS'(1) << i;

    a_fav_onehot :
    assert property ($onehot(fav[i]))
    else $error("bsn_sw_alloc_chk: input port %0d favours %b, not one output port", i, fav[i]);

    a_fav_after_reset :
    assert property (rst_last |-> (fav[i] == ResetFav))
    else
      $error(
          "bsn_sw_alloc_chk: after reset input port %0d favours %b, not output port %0d",
          i,
          fav[i],
          i
      );

    a_fav_rotate :
    assert property (!rst_last |-> (fav[i] == fav_last[Prev]))
    else
      $error(
          "bsn_sw_alloc_chk: input port %0d favours %b, input port %0d favoured %b a cycle before",
          i,
          fav[i],
          Prev,
          fav_last[Prev]
      );

    for (genvar j = i + 1; j < NUM_PORTS; j++) begin : g_other
      a_fav_distinct :
      assert property ((fav[i] & fav[j]) == '0)
      else $error("bsn_sw_alloc_chk: input ports %0d and %0d favour the same output port", i, j);
    end
  end

endmodule
