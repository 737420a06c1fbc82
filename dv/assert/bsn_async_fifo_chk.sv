// Bound checker of bsn_async_fifo (bound into every instance by bsn_common_bind.sv).
//
// Write side (wr_clk): no write accepted when the array holds DEPTH entries, the array never
// holds more than DEPTH entries, the write gray pointer changes by at most one bit per cycle.
// Read side (rd_clk): the array is read only when it holds an entry, rd_valid and rd_data hold
// while rd_valid is high and rd_ready low, the read gray pointer changes by at most one bit per
// cycle, and every word read is the oldest word written and not yet read (reference queue
// filled on wr_clk, emptied on rd_clk). Occupancy is taken from the binary pointers of both
// domains, which the simulation may read directly. Checks start after the first reset of both
// sides and are off while either reset is high.
module bsn_async_fifo_chk #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 8
) (
    input logic                   wr_clk,
    input logic                   wr_rst,
    input logic                   wr_valid,
    input logic                   wr_ready,
    input logic [      WIDTH-1:0] wr_data,
    input logic                   rd_clk,
    input logic                   rd_rst,
    input logic                   rd_valid,
    input logic                   rd_ready,
    input logic [      WIDTH-1:0] rd_data,
    // Internal pointers and read fetch of the cell
    input logic [$clog2(DEPTH):0] wr_bin_q,
    input logic [$clog2(DEPTH):0] wr_gray_q,
    input logic [$clog2(DEPTH):0] rd_bin_q,
    input logic [$clog2(DEPTH):0] rd_gray_q,
    input logic                   rd_fetch
);

  localparam int unsigned PtrW = $clog2(DEPTH) + 1;

  bit               wr_reset_seen;
  bit               rd_reset_seen;
  logic [ PtrW-1:0] array_count;
  logic [WIDTH-1:0] ref_queue     [$];
  logic [WIDTH-1:0] ref_head;
  bit               ref_empty;

  initial begin
    wr_reset_seen = 1'b0;
    rd_reset_seen = 1'b0;
  end

  always_comb begin
    array_count = wr_bin_q - rd_bin_q;
    ref_empty   = (ref_queue.size() == 0);
    ref_head    = ref_empty ? '0 : ref_queue[0];
  end

  always @(posedge wr_clk) begin
    if (wr_rst) begin
      wr_reset_seen <= 1'b1;
      ref_queue.delete();
    end else if (wr_valid && wr_ready) begin
      ref_queue.push_back(wr_data);
    end
  end

  always @(posedge rd_clk) begin
    if (rd_rst) begin
      rd_reset_seen <= 1'b1;
    end else if (rd_valid && rd_ready && !ref_empty) begin
      void'(ref_queue.pop_front());
    end
  end

  a_no_write_full :
  assert property (@(posedge wr_clk) disable iff (wr_rst || rd_rst || !wr_reset_seen ||
      !rd_reset_seen) wr_valid && wr_ready |-> array_count < PtrW'(DEPTH))
  else $error("bsn_async_fifo_chk: write accepted while full");
  a_count_range :
  assert property (@(posedge wr_clk) disable iff (wr_rst || rd_rst || !wr_reset_seen ||
      !rd_reset_seen) array_count <= PtrW'(DEPTH))
  else $error("bsn_async_fifo_chk: array holds more than DEPTH entries");
  a_wr_gray :
  assert property (@(posedge wr_clk) disable iff (wr_rst || rd_rst || !wr_reset_seen ||
      !rd_reset_seen) $countones(
      wr_gray_q ^ $past(wr_gray_q)
  ) <= 1)
  else $error("bsn_async_fifo_chk: write gray pointer changed by more than one bit");
  a_no_read_empty :
  assert property (@(posedge rd_clk) disable iff (wr_rst || rd_rst || !wr_reset_seen ||
      !rd_reset_seen) rd_fetch |-> array_count != '0)
  else $error("bsn_async_fifo_chk: array read while empty");
  a_rd_hold :
  assert property (@(posedge rd_clk) disable iff (wr_rst || rd_rst || !wr_reset_seen ||
      !rd_reset_seen) rd_valid && !rd_ready |=> rd_valid && $stable(
      rd_data
  ))
  else $error("bsn_async_fifo_chk: read side changed while stalled");
  a_rd_gray :
  assert property (@(posedge rd_clk) disable iff (wr_rst || rd_rst || !wr_reset_seen ||
      !rd_reset_seen) $countones(
      rd_gray_q ^ $past(rd_gray_q)
  ) <= 1)
  else $error("bsn_async_fifo_chk: read gray pointer changed by more than one bit");
  a_rd_data :
  assert property (@(posedge rd_clk) disable iff (wr_rst || rd_rst || !wr_reset_seen ||
      !rd_reset_seen) rd_valid |-> !ref_empty && (rd_data == ref_head))
  else $error("bsn_async_fifo_chk: read word is not the oldest word written");

endmodule
