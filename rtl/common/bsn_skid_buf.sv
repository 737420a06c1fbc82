// Two-entry register slice (skid buffer) with valid/ready on both sides.
//
// Function: cuts the combinational paths of valid, ready and data between the two sides. The
// output register holds the entry offered downstream; the skid register catches the one entry
// that arrives in the cycle after out_ready falls, because in_ready is registered and is seen
// low upstream only one cycle later.
// Latency: one cycle from in_valid && in_ready to out_valid; full throughput (one transfer per
// cycle) while out_ready stays high.
// Handshakes: a transfer happens on each side when valid and ready are both high. out_valid and
// out_data stay stable while out_valid is high and out_ready is low. in_ready and out_valid are
// flop outputs.
// Reset: synchronous; both entries empty, in_ready low, so that nothing is taken while the
// registers that would keep it are held; in_ready rises in the cycle after the first edge with
// rst low. Data registers are not reset.
module bsn_skid_buf #(
    parameter int unsigned WIDTH = 8
) (
    // Clock and synchronous reset
    input  logic             clk,
    input  logic             rst,
    // Upstream side
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    // Downstream side
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  if (WIDTH < 1) begin : g_bad_width
    $error("bsn_skid_buf: WIDTH must be at least 1");
  end

  logic             out_valid_q;
  logic             out_valid_d;
  logic [WIDTH-1:0] out_data_q;
  logic             skid_valid_q;
  logic             skid_valid_d;
  logic [WIDTH-1:0] skid_data_q;
  logic             in_ready_q;
  logic             in_fire;
  logic             out_free;
  logic             load_out_from_in;
  logic             load_out_from_skid;
  logic             load_skid;

  // Out of reset, in_ready_q is high exactly when the skid register is empty (it is loaded with
  // the skid register's next value inverted); in reset and in the cycle after, it is low.
  assign in_fire            = in_valid && in_ready_q;
  // The output register can take a new entry when it is empty or is being drained.
  assign out_free           = !out_valid_q || out_ready;
  assign load_out_from_skid = skid_valid_q && out_ready;
  assign load_out_from_in   = in_fire && out_free;
  assign load_skid          = in_fire && !out_free;

  always_comb begin
    out_valid_d = out_valid_q;
    if (skid_valid_q) begin
      // The skid entry is older than anything upstream; the output stays valid.
      out_valid_d = 1'b1;
    end else if (out_free) begin
      out_valid_d = in_fire;
    end
  end

  always_comb begin
    skid_valid_d = skid_valid_q;
    if (load_out_from_skid) begin
      skid_valid_d = 1'b0;
    end else if (load_skid) begin
      skid_valid_d = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
      in_ready_q   <= 1'b0;
    end else begin
      out_valid_q  <= out_valid_d;
      skid_valid_q <= skid_valid_d;
      in_ready_q   <= !skid_valid_d;
    end
  end

  always_ff @(posedge clk) begin
    if (load_out_from_skid) begin
      out_data_q <= skid_data_q;
    end else if (load_out_from_in) begin
      out_data_q <= in_data;
    end
  end

  always_ff @(posedge clk) begin
    if (load_skid) begin
      skid_data_q <= in_data;
    end
  end

  assign in_ready  = in_ready_q;
  assign out_valid = out_valid_q;
  assign out_data  = out_data_q;

endmodule
