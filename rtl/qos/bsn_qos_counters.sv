// bsn_qos_counters: byte and stall counters of the QoS regulator, with their saturation flags,
// the clear epoch and the escalation event count.
// Function: rd_bytes/wr_bytes add the bytes of each address handshake on dn; rd_stall/wr_stall
// count the cycles in which a request of that direction was held by the regulator. All four
// saturate at 2**QOS_CNT_W - 1 and set their flag. clear zeroes the four counters and flags and
// increments clear_epoch; urg_events counts escalations (both directions), wrapping.
// Timing: the handshake bytes arrive registered from the gates (hs_q, hs_bytes_q); the held
// flags are registered here first, so every counter adder starts at a flop.
// Latency: a handshake or held cycle shows in the counters two cycles later at the latest.
// Handshakes: none.
module bsn_qos_counters
  import bsn_qos_pkg::*;
(
    // Clock and synchronous reset (agent domain)
    input  logic                           clk,
    input  logic                           rst,
    // Read and write address handshakes of the previous cycle, with their bytes
    input  logic                           rd_hs_q,
    input  logic     [QOS_REQ_BYTES_W-1:0] rd_hs_bytes_q,
    input  logic                           wr_hs_q,
    input  logic     [QOS_REQ_BYTES_W-1:0] wr_hs_bytes_q,
    // Requests held by the regulator this cycle
    input  logic                           rd_held,
    input  logic                           wr_held,
    // Escalation events this cycle
    input  logic                           rd_urg_event,
    input  logic                           wr_urg_event,
    // Counter clear (one cycle)
    input  logic                           clear,
    // Counters, flags and counts for the status snapshot
    output qos_cnt_t                       cnt,
    output logic     [                3:0] sat,
    output logic     [    QOS_EPOCH_W-1:0] clear_epoch,
    output logic     [  QOS_URG_EVT_W-1:0] urg_events
);

  logic                     rd_held_q;
  logic                     wr_held_q;
  logic [  QOS_EPOCH_W-1:0] clear_epoch_q;
  logic [QOS_URG_EVT_W-1:0] urg_events_q;
  logic [QOS_URG_EVT_W-1:0] urg_events_d;

  always_ff @(posedge clk) begin
    if (rst) begin
      rd_held_q <= 1'b0;
      wr_held_q <= 1'b0;
    end else begin
      rd_held_q <= rd_held;
      wr_held_q <= wr_held;
    end
  end

  bsn_qos_sat_cnt #(
      .CNT_W(QOS_CNT_W),
      .INC_W(QOS_REQ_BYTES_W)
  ) u_rd_bytes (
      .clk   (clk),
      .rst   (rst),
      .inc_en(rd_hs_q),
      .inc   (rd_hs_bytes_q),
      .clear (clear),
      .cnt_q (cnt.rd_bytes),
      .sat_q (sat[QOS_SAT_RD_BYTES])
  );

  bsn_qos_sat_cnt #(
      .CNT_W(QOS_CNT_W),
      .INC_W(QOS_REQ_BYTES_W)
  ) u_wr_bytes (
      .clk   (clk),
      .rst   (rst),
      .inc_en(wr_hs_q),
      .inc   (wr_hs_bytes_q),
      .clear (clear),
      .cnt_q (cnt.wr_bytes),
      .sat_q (sat[QOS_SAT_WR_BYTES])
  );

  bsn_qos_sat_cnt #(
      .CNT_W(QOS_CNT_W),
      .INC_W(1)
  ) u_rd_stall (
      .clk   (clk),
      .rst   (rst),
      .inc_en(rd_held_q),
      .inc   (1'b1),
      .clear (clear),
      .cnt_q (cnt.rd_stall),
      .sat_q (sat[QOS_SAT_RD_STALL])
  );

  bsn_qos_sat_cnt #(
      .CNT_W(QOS_CNT_W),
      .INC_W(1)
  ) u_wr_stall (
      .clk   (clk),
      .rst   (rst),
      .inc_en(wr_held_q),
      .inc   (1'b1),
      .clear (clear),
      .cnt_q (cnt.wr_stall),
      .sat_q (sat[QOS_SAT_WR_STALL])
  );

  // Both directions may escalate in one cycle.
  assign urg_events_d = urg_events_q + QOS_URG_EVT_W'(rd_urg_event) + QOS_URG_EVT_W'(wr_urg_event);

  always_ff @(posedge clk) begin
    if (rst) begin
      clear_epoch_q <= '0;
      urg_events_q  <= '0;
    end else begin
      if (clear) begin
        clear_epoch_q <= clear_epoch_q + QOS_EPOCH_W'(1);
      end
      urg_events_q <= urg_events_d;
    end
  end

  assign clear_epoch = clear_epoch_q;
  assign urg_events  = urg_events_q;

endmodule
