// Handshake bundle synchronizer for multi-bit configuration and status.
//
// Function: carries one WIDTH-bit word from the src_clk domain to the dst_clk domain with a
// four-phase request/acknowledge handshake. The word is captured in a source register when
// src_valid && src_ready and held stable until the handshake completes; the request and the
// acknowledge cross through bsn_sync_2ff, the data bus does not cross a synchronizer.
// Latency: dst_valid rises SYNC_STAGES + 1 dst_clk edges after the source capture (plus up to
// one of sampling uncertainty); the source is ready again after the four-phase cycle, which
// takes 4 * SYNC_STAGES + 3 edges with equal clocks.
// Handshakes: src_ready is low while a transfer is in flight (request high, or acknowledge not
// yet returned low). dst_valid is a one-cycle pulse in the cycle that dst_data shows the new word;
// dst_data holds it until the next transfer.
// Ordering: the destination captures the word in the same dst_clk edge that raises the
// acknowledge, so the source never releases the word before it is captured; the word has been
// stable for at least SYNC_STAGES dst_clk cycles when it is sampled.
// Reset: src_rst and dst_rst asserted together, held for SYNC_STAGES + 2 cycles of the slower
// clock. dst_data is unknown until the first transfer.
module bsn_hs_sync #(
    parameter int unsigned WIDTH       = 8,
    parameter int unsigned SYNC_STAGES = 2
) (
    // Source side (src_clk domain)
    input  logic             src_clk,
    input  logic             src_rst,
    input  logic             src_valid,
    output logic             src_ready,
    input  logic [WIDTH-1:0] src_data,
    // Destination side (dst_clk domain)
    input  logic             dst_clk,
    input  logic             dst_rst,
    output logic             dst_valid,
    output logic [WIDTH-1:0] dst_data
);

  if (WIDTH < 1) begin : g_bad_width
    $error("bsn_hs_sync: WIDTH must be at least 1");
  end
  if (SYNC_STAGES < 2) begin : g_bad_sync_stages
    $error("bsn_hs_sync: SYNC_STAGES must be at least 2");
  end

  // Source domain registers and signals.
  logic             src_req_q;
  logic             src_req_d;
  logic [WIDTH-1:0] src_data_q;
  logic             src_ack_sync;
  logic             src_fire;

  // Destination domain registers and signals.
  logic             dst_req_sync;
  logic             dst_ack_q;
  logic             dst_req_rise;
  logic             dst_valid_q;
  logic [WIDTH-1:0] dst_data_q;

  // ---------------------------------------------------------------------------------------------
  // Source domain
  // ---------------------------------------------------------------------------------------------
  // Idle only when both the request and the returned acknowledge are low.
  assign src_ready = !src_req_q && !src_ack_sync;
  assign src_fire  = src_valid && src_ready;

  always_comb begin
    src_req_d = src_req_q;
    if (src_fire) begin
      src_req_d = 1'b1;
    end else if (src_ack_sync) begin
      src_req_d = 1'b0;
    end
  end

  always_ff @(posedge src_clk) begin
    if (src_rst) begin
      src_req_q <= 1'b0;
    end else begin
      src_req_q <= src_req_d;
    end
  end

  always_ff @(posedge src_clk) begin
    if (src_fire) begin
      src_data_q <= src_data;
    end
  end

  bsn_sync_2ff #(
      .WIDTH      (1),
      .STAGES     (SYNC_STAGES),
      .RESET_VALUE(1'b0)
  ) u_ack_sync (
      .clk(src_clk),
      .rst(src_rst),
      .d  (dst_ack_q),
      .q  (src_ack_sync)
  );

  // ---------------------------------------------------------------------------------------------
  // Destination domain
  // ---------------------------------------------------------------------------------------------
  bsn_sync_2ff #(
      .WIDTH      (1),
      .STAGES     (SYNC_STAGES),
      .RESET_VALUE(1'b0)
  ) u_req_sync (
      .clk(dst_clk),
      .rst(dst_rst),
      .d  (src_req_q),
      .q  (dst_req_sync)
  );

  // dst_ack_q follows the synchronized request one cycle later; it doubles as the edge detector.
  assign dst_req_rise = dst_req_sync && !dst_ack_q;

  always_ff @(posedge dst_clk) begin
    if (dst_rst) begin
      dst_ack_q   <= 1'b0;
      dst_valid_q <= 1'b0;
    end else begin
      dst_ack_q   <= dst_req_sync;
      dst_valid_q <= dst_req_rise;
    end
  end

  // The source register has been stable since before the request rose.
  always_ff @(posedge dst_clk) begin
    if (dst_req_rise) begin
      dst_data_q <= src_data_q;
    end
  end

  assign dst_valid = dst_valid_q;
  assign dst_data  = dst_data_q;

endmodule
