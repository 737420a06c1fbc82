// Formal wrapper of bsn_fifo.
//
// Free inputs: rst, push, push_data, pop, track; rst is assumed high in the first cycle, and the
// use is assumed legal (no push while full without pop, no pop while empty). Properties: count
// equals accepted pushes minus pops (a reference counter kept here), count never exceeds DEPTH,
// full == (count == DEPTH), empty == (count == 0). Data order and integrity: the push in a cycle
// with track high (while no entry is tracked) is tracked with the number of entries ahead of it;
// each pop decrements that number, and the pop that finds it at zero must return the tracked
// data. As the tracked push is arbitrary, every entry leaves in order and unchanged.
module bsn_fifo_formal #(
    parameter int unsigned WIDTH = 4,
    parameter int unsigned DEPTH = 3
) (
    input logic             clk,
    input logic             rst,
    input logic             push,
    input logic [WIDTH-1:0] push_data,
    input logic             pop,
    input logic             track
);

  localparam int unsigned CountW = $clog2(DEPTH + 1);

  logic              full;
  logic              empty;
  logic [ WIDTH-1:0] pop_data;
  logic [CountW-1:0] count;

  bsn_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk      (clk),
      .rst      (rst),
      .push     (push),
      .push_data(push_data),
      .full     (full),
      .pop      (pop),
      .pop_data (pop_data),
      .empty    (empty),
      .count    (count)
  );

  logic              f_past_valid = 1'b0;
  logic [CountW-1:0] ref_count;
  logic              trk_valid;
  logic [ WIDTH-1:0] trk_data;
  logic [CountW-1:0] trk_ahead;

  always_ff @(posedge clk) begin
    f_past_valid <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      ref_count <= '0;
    end else begin
      ref_count <= ref_count + CountW'(push) - CountW'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      trk_valid <= 1'b0;
    end else if (!trk_valid) begin
      if (push && track) begin
        trk_valid <= 1'b1;
        trk_data  <= push_data;
        trk_ahead <= ref_count - CountW'(pop);
      end
    end else if (pop) begin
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
    if (!rst) begin
      assume (!(push && full && !pop));
      assume (!(pop && empty));
    end
    if (f_past_valid) begin
      assert (count == ref_count);
      assert (count <= CountW'(DEPTH));
      assert (full == (count == CountW'(DEPTH)));
      assert (empty == (count == '0));
      if (trk_valid) begin
        assert (trk_ahead < count);
      end
      if (trk_valid && pop && (trk_ahead == '0)) begin
        assert (pop_data == trk_data);
      end
    end
  end

endmodule
