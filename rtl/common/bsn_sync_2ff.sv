// Multi-flop synchronizer for single-bit levels or gray-coded buses.
//
// Function: samples d, which may change asynchronously to clk, through STAGES flops in series;
// the first flop may go metastable and the following ones give it a full cycle each to resolve.
// Latency: STAGES clk cycles (plus up to one cycle of sampling uncertainty).
// Handshakes: none. Only a level that stays stable for longer than one clk period, or a bus on
// which at most one bit changes between samples (gray code), may pass; a binary bus must not.
// Reset: synchronous, all stages load RESET_VALUE.
// Implementation: this is the technology wrapper of the synchronizer; a library with a dedicated
// synchronizer cell replaces the flop chain here, and the synthesis constraints keep the chain
// together (no retiming, minimum routing between stages).
module bsn_sync_2ff #(
    parameter int unsigned             WIDTH       = 1,
    parameter int unsigned             STAGES      = 2,
    parameter logic        [WIDTH-1:0] RESET_VALUE = '0
) (
    // Clock and reset of the destination domain
    input  logic             clk,
    input  logic             rst,
    // Asynchronous input and synchronized output
    input  logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q
);

  if (WIDTH < 1) begin : g_bad_width
    $error("bsn_sync_2ff: WIDTH must be at least 1");
  end
  if (STAGES < 2) begin : g_bad_stages
    $error("bsn_sync_2ff: STAGES must be at least 2");
  end

  logic [WIDTH-1:0] sync_q[STAGES];

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int unsigned i = 0; i < STAGES; i++) begin
        sync_q[i] <= RESET_VALUE;
      end
    end else begin
      sync_q[0] <= d;
      for (int unsigned i = 1; i < STAGES; i++) begin
        sync_q[i] <= sync_q[i-1];
      end
    end
  end

  assign q = sync_q[STAGES-1];

endmodule
