// bsn_link_reg: register stage of one link between two routers.
// Function: every forward field of the flit is registered once (valid reset, the others loaded
// only with valid). The credit return passes back without a register: it already leaves the
// downstream input unit from its credit return register, and it enters the upstream output unit's
// credit counter register, so the backward path is register to register across the link.
// Latency: one cycle forward, none backward. With the credit not registered again on the link,
// a credit is usable 4 cycles after its flit was in the upstream output register, and one VC of
// VC_DEPTH flits carries VC_DEPTH / 6 flits per cycle between two routers.
// Handshakes: none beyond the link's (valid only; credit valid only).
module bsn_link_reg (
    // Clock and synchronous reset
    input logic          clk,
    input logic          rst,
    // Upstream side: flits in from a router's output, credits back to it
          bsn_link_if.rx up,
    // Downstream side: flits out to a router's input, credits in from it
          bsn_link_if.tx down
);

  logic valid_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= up.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (up.valid) begin
      down.ftype  <= up.ftype;
      down.vc     <= up.vc;
      down.data   <= up.data;
      down.side   <= up.side;
      down.dpar   <= up.dpar;
      down.poison <= up.poison;
    end
  end

  assign down.valid   = valid_q;
  assign up.crd_valid = down.crd_valid;
  assign up.crd_vc    = down.crd_vc;

endmodule
