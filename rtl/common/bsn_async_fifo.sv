// Asynchronous FIFO with gray-coded pointers.
//
// Function: carries WIDTH-bit entries from the wr_clk domain to the rd_clk domain. DEPTH entries
// in a flop array written on wr_clk, plus one output register on rd_clk.
// Latency: rd_valid rises SYNC_STAGES + 2 rd_clk edges after the write edge (the pointer
// crossing, the empty flag, the output register; plus up to one edge of sampling uncertainty).
// Full rate: one transfer per cycle on each side while the other keeps up, given DEPTH of at
// least the pointer round trip (about 2 * SYNC_STAGES + 3 cycles).
// Handshakes: valid/ready on both sides (a transfer when both are high). wr_ready is the
// registered not-full flag; rd_valid and rd_data are flops, stable while rd_ready is low.
// Crossing: each side keeps a binary pointer (array address) and its gray code in a register;
// only the gray registers cross, through bsn_sync_2ff. Full compares the next write gray pointer
// with the synchronized read pointer (two MSBs inverted), empty compares the next read gray
// pointer with the synchronized write pointer; both flags are registered. The array read mux
// (wr_clk flops selected by the rd_clk pointer) ends in the rd_clk output register; the entry it
// selects was written at least SYNC_STAGES rd_clk cycles earlier. Constrain that path, and the
// gray pointers into the synchronizers, with a maximum delay of one period of the faster clock.
// Reset: wr_rst and rd_rst asserted together for SYNC_STAGES + 2 cycles of the slower clock
// empty the FIFO. Full resets high: wr_ready is low in wr_rst and rises after the first wr_clk
// edge with wr_rst low (a word written while rd_rst is still held is kept).
module bsn_async_fifo #(
    parameter int unsigned WIDTH       = 8,
    parameter int unsigned DEPTH       = 8,
    parameter int unsigned SYNC_STAGES = 2
) (
    // Write side (wr_clk domain)
    input  logic             wr_clk,
    input  logic             wr_rst,
    input  logic             wr_valid,
    output logic             wr_ready,
    input  logic [WIDTH-1:0] wr_data,
    // Read side (rd_clk domain)
    input  logic             rd_clk,
    input  logic             rd_rst,
    output logic             rd_valid,
    input  logic             rd_ready,
    output logic [WIDTH-1:0] rd_data
);

  if (WIDTH < 1) begin : g_bad_width
    $error("bsn_async_fifo: WIDTH must be at least 1");
  end
  if ((DEPTH < 4) || ((DEPTH & (DEPTH - 1)) != 0)) begin : g_bad_depth
    $error("bsn_async_fifo: DEPTH must be a power of two and at least 4");
  end
  if (SYNC_STAGES < 2) begin : g_bad_sync_stages
    $error("bsn_async_fifo: SYNC_STAGES must be at least 2");
  end

  // Pointers carry one bit more than the array address, to tell full from empty.
  localparam int unsigned AddrW = $clog2(DEPTH);
  localparam int unsigned PtrW = AddrW + 1;

  typedef logic [PtrW-1:0] ptr_t;

  function automatic ptr_t bin_to_gray(input ptr_t bin);
    return bin ^ (bin >> 1);
  endfunction

  // Write domain registers and signals (the array is written on wr_clk).
  logic [WIDTH-1:0] mem_q           [DEPTH];
  ptr_t             wr_bin_q;
  ptr_t             wr_bin_d;
  ptr_t             wr_gray_q;
  ptr_t             wr_gray_d;
  ptr_t             rd_gray_wr_sync;
  ptr_t             rd_gray_full;
  logic             wr_full_q;
  logic             wr_fire;

  // Read domain registers and signals.
  ptr_t             rd_bin_q;
  ptr_t             rd_bin_d;
  ptr_t             rd_gray_q;
  ptr_t             rd_gray_d;
  ptr_t             wr_gray_rd_sync;
  logic             rd_empty_q;
  logic             rd_fetch;
  logic             out_valid_q;
  logic             out_valid_d;
  logic [WIDTH-1:0] out_data_q;

  // ---------------------------------------------------------------------------------------------
  // Write domain
  // ---------------------------------------------------------------------------------------------
  assign wr_fire      = wr_valid && !wr_full_q;
  assign wr_bin_d     = wr_bin_q + PtrW'(wr_fire);
  assign wr_gray_d    = bin_to_gray(wr_bin_d);
  // The write pointer is a full lap ahead of the read pointer: in gray code the two MSBs differ
  // and the remaining bits are equal.
  assign rd_gray_full = {~rd_gray_wr_sync[PtrW-1-:2], rd_gray_wr_sync[PtrW-3:0]};

  always_ff @(posedge wr_clk) begin
    if (wr_rst) begin
      wr_bin_q  <= '0;
      wr_gray_q <= '0;
      wr_full_q <= 1'b1;
    end else begin
      wr_bin_q  <= wr_bin_d;
      wr_gray_q <= wr_gray_d;
      wr_full_q <= (wr_gray_d == rd_gray_full);
    end
  end

  always_ff @(posedge wr_clk) begin
    if (wr_fire) begin
      mem_q[wr_bin_q[AddrW-1:0]] <= wr_data;
    end
  end

  bsn_sync_2ff #(
      .WIDTH      (PtrW),
      .STAGES     (SYNC_STAGES),
      .RESET_VALUE('0)
  ) u_rd_ptr_sync (
      .clk(wr_clk),
      .rst(wr_rst),
      .d  (rd_gray_q),
      .q  (rd_gray_wr_sync)
  );

  assign wr_ready  = !wr_full_q;

  // ---------------------------------------------------------------------------------------------
  // Read domain
  // ---------------------------------------------------------------------------------------------
  // Load the output register from the array when it is empty or being read.
  assign rd_fetch  = !rd_empty_q && (!out_valid_q || rd_ready);
  assign rd_bin_d  = rd_bin_q + PtrW'(rd_fetch);
  assign rd_gray_d = bin_to_gray(rd_bin_d);

  always_comb begin
    out_valid_d = out_valid_q;
    if (rd_fetch) begin
      out_valid_d = 1'b1;
    end else if (rd_ready) begin
      out_valid_d = 1'b0;
    end
  end

  always_ff @(posedge rd_clk) begin
    if (rd_rst) begin
      rd_bin_q    <= '0;
      rd_gray_q   <= '0;
      rd_empty_q  <= 1'b1;
      out_valid_q <= 1'b0;
    end else begin
      rd_bin_q    <= rd_bin_d;
      rd_gray_q   <= rd_gray_d;
      rd_empty_q  <= (rd_gray_d == wr_gray_rd_sync);
      out_valid_q <= out_valid_d;
    end
  end

  always_ff @(posedge rd_clk) begin
    if (rd_fetch) begin
      out_data_q <= mem_q[rd_bin_q[AddrW-1:0]];
    end
  end

  bsn_sync_2ff #(
      .WIDTH      (PtrW),
      .STAGES     (SYNC_STAGES),
      .RESET_VALUE('0)
  ) u_wr_ptr_sync (
      .clk(rd_clk),
      .rst(rd_rst),
      .d  (wr_gray_q),
      .q  (wr_gray_rd_sync)
  );

  assign rd_valid = out_valid_q;
  assign rd_data  = out_data_q;

endmodule
