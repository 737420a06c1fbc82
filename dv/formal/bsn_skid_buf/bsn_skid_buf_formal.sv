// Formal wrapper of bsn_skid_buf.
//
// Free inputs: rst, in_valid, in_data, out_ready, track; rst is assumed high in the first cycle.
// A reference count (words accepted upstream minus words delivered downstream) is kept here.
// Properties: out_valid and out_data hold while out_valid is high and out_ready low; at most two
// words are held; in_ready is low in every cycle after an edge with rst high (in reset and in the
// first cycle after it), and otherwise only with two words held; out_valid is high exactly when a
// word is held; the words held are out_valid plus (not in_ready) outside the first cycle after
// reset. Order, loss and duplication: the word accepted in a cycle with track high (while no
// word is tracked) is tracked with the number of words ahead of it; each delivery decrements that
// number, the tracked word stays held until it leaves (lemma: number ahead below the count), and
// whenever it is at the head with out_valid high, out_data must equal it. As the tracked word is
// arbitrary, every word leaves once, in order and unchanged.
module bsn_skid_buf_formal #(
    parameter int unsigned WIDTH = 4
) (
    input logic             clk,
    input logic             rst,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_ready,
    input logic             track
);

  localparam int unsigned CountW = 2;

  logic             in_ready;
  logic             out_valid;
  logic [WIDTH-1:0] out_data;

  bsn_skid_buf #(
      .WIDTH(WIDTH)
  ) u_dut (
      .clk      (clk),
      .rst      (rst),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
  );

  logic              f_past_valid = 1'b0;
  logic              f_rst_q = 1'b0;  // rst at the previous edge
  logic              in_fire;
  logic              out_fire;
  logic [CountW-1:0] ref_count;
  logic              stall_q;
  logic [ WIDTH-1:0] stall_data_q;
  logic              trk_valid;
  logic [ WIDTH-1:0] trk_data;
  logic [CountW-1:0] trk_ahead;

  assign in_fire  = in_valid && in_ready;
  assign out_fire = out_valid && out_ready;

  always_ff @(posedge clk) begin
    f_past_valid <= 1'b1;
    f_rst_q      <= rst;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      ref_count <= '0;
    end else begin
      ref_count <= ref_count + CountW'(in_fire) - CountW'(out_fire);
    end
  end

  // Output stalled in the previous cycle (outside reset), with the word it offered.
  always_ff @(posedge clk) begin
    stall_q      <= !rst && out_valid && !out_ready;
    stall_data_q <= out_data;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      trk_valid <= 1'b0;
    end else if (!trk_valid) begin
      if (in_fire && track) begin
        trk_valid <= 1'b1;
        trk_data  <= in_data;
        trk_ahead <= ref_count - CountW'(out_fire);
      end
    end else if (out_fire) begin
      if (trk_ahead == '0) begin
        trk_valid <= 1'b0;
      end else begin
        trk_ahead <= trk_ahead - CountW'(1);
      end
    end
  end

  always_comb begin
    if (!f_past_valid) begin
      assume (rst);
    end
    if (f_rst_q) begin
      assert (!in_ready);
    end
    if (f_past_valid && !rst) begin
      if (stall_q) begin
        assert (out_valid && (out_data == stall_data_q));
      end
      assert (ref_count <= CountW'(2));
      assert (in_ready || f_rst_q || (ref_count == CountW'(2)));
      assert (out_valid == (ref_count != '0));
      assert (ref_count == CountW'(out_valid) + CountW'(!in_ready && !f_rst_q));
      if (trk_valid) begin
        assert (trk_ahead < ref_count);
      end
      if (trk_valid && out_valid && (trk_ahead == '0)) begin
        assert (out_data == trk_data);
      end
    end
  end

endmodule
