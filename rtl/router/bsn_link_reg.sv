// bsn_link_reg: register stage of one link between two routers.
// Function: every forward field of the flit is registered once (valid reset, the others loaded
// only with valid), and the credit return is registered once in the opposite direction
// (crd_valid reset, crd_vc loaded only with crd_valid).
// Latency: one cycle forward, one cycle backward.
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
  logic crd_valid_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      valid_q     <= 1'b0;
      crd_valid_q <= 1'b0;
    end else begin
      valid_q     <= up.valid;
      crd_valid_q <= down.crd_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (up.valid) begin
      down.ftype <= up.ftype;
      down.vc    <= up.vc;
      down.data  <= up.data;
      down.side  <= up.side;
    end
  end

  always_ff @(posedge clk) begin
    if (down.crd_valid) begin
      up.crd_vc <= down.crd_vc;
    end
  end

  assign down.valid   = valid_q;
  assign up.crd_valid = crd_valid_q;

endmodule
