// Formal wrapper of bsn_async_fifo, both clocks free (multiclock: any order and ratio of edges,
// including simultaneous ones). The synchronizer flops are plain registers here: metastability is
// not modelled, only the pointer protocol.
//
// Free inputs: wr_clk, rd_clk, rst (drives wr_rst and rd_rst), wr_valid, wr_data, rd_ready,
// track. rst is assumed high until each clock has had an edge with rst high, and low after that
// (one reset, held across both domains as the cell requires). Checks start after that reset.
// Interface references kept here: words accepted on the write side, words delivered on the read
// side. Properties: the write binary pointer equals the words accepted; the read binary pointer
// equals the words delivered plus the output register's word; the array never holds more than
// DEPTH words (write minus read pointer); a write is accepted only with fewer than DEPTH words in
// the array; the array is read only when it holds a word; each gray pointer register is the gray
// code of its binary pointer and changes by at most one bit per edge of its clock; rd_valid and
// rd_data hold while rd_valid is high and rd_ready low. Integrity and order: the word accepted in
// a write with track high is tracked by its pointer; the read that fetches that pointer must
// load it into the output register, and it must be on rd_data until it is delivered.
// Lemmas (they let the proof close sooner): each synchronizer stage holds the gray code of a
// pointer that lags its source by at most DEPTH, more so further from the source; with full low
// the write side sees fewer than DEPTH words, with empty low the read side sees a word; the
// tracked word sits in the array at its pointer until it is read.
// Reset: wr_ready is low in every write-side cycle after a wr_clk edge with rst high (in reset
// and in the first write-side cycle after it), so no write is taken while the pointer is held.
module bsn_async_fifo_formal #(
    parameter int unsigned WIDTH       = 1,
    parameter int unsigned DEPTH       = 4,
    parameter int unsigned SYNC_STAGES = 2
) (
    input logic             wr_clk,
    input logic             rd_clk,
    input logic             rst,
    input logic             wr_valid,
    input logic [WIDTH-1:0] wr_data,
    input logic             rd_ready,
    input logic             track
);

  localparam int unsigned PtrW = $clog2(DEPTH) + 1;

  typedef logic [PtrW-1:0] ptr_t;

  logic             wr_ready;
  logic             rd_valid;
  logic [WIDTH-1:0] rd_data;

  bsn_async_fifo #(
      .WIDTH      (WIDTH),
      .DEPTH      (DEPTH),
      .SYNC_STAGES(SYNC_STAGES)
  ) u_dut (
      .wr_clk  (wr_clk),
      .wr_rst  (rst),
      .wr_valid(wr_valid),
      .wr_ready(wr_ready),
      .wr_data (wr_data),
      .rd_clk  (rd_clk),
      .rd_rst  (rst),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_data (rd_data)
  );

  function automatic bit onehot0(input ptr_t vec);
    return (vec & (vec - PtrW'(1))) == '0;
  endfunction

  function automatic ptr_t bin_to_gray(input ptr_t bin);
    return bin ^ (bin >> 1);
  endfunction

  function automatic ptr_t gray_to_bin(input ptr_t gray);
    ptr_t bin;
    bin[PtrW-1] = gray[PtrW-1];
    for (int i = PtrW - 2; i >= 0; i--) begin
      bin[i] = bin[i+1] ^ gray[i];
    end
    return bin;
  endfunction

  // Internal pointers of the cell (read by hierarchical reference).
  ptr_t wr_bin;
  ptr_t wr_gray;
  ptr_t rd_bin;
  ptr_t rd_gray;
  logic rd_fetch;
  ptr_t array_count;

  assign wr_bin      = u_dut.wr_bin_q;
  assign wr_gray     = u_dut.wr_gray_q;
  assign rd_bin      = u_dut.rd_bin_q;
  assign rd_gray     = u_dut.rd_gray_q;
  assign rd_fetch    = u_dut.rd_fetch;
  assign array_count = wr_bin - rd_bin;

  logic             wr_rst_done = 1'b0;
  logic             wr_rst_q = 1'b0;  // rst at the previous wr_clk edge
  logic             rd_rst_done = 1'b0;
  logic             checking;
  logic             wr_fire;
  logic             rd_fire;
  ptr_t             ref_wr_cnt;
  ptr_t             ref_rd_cnt;
  logic             wr_gray_prev_valid;
  ptr_t             wr_gray_prev;
  logic             rd_gray_prev_valid;
  ptr_t             rd_gray_prev;
  logic             stall_q;
  logic [WIDTH-1:0] stall_data_q;
  logic             trk_armed;
  ptr_t             trk_ptr;
  logic [WIDTH-1:0] trk_data;
  logic             trk_done;
  logic             trk_out;

  assign checking = wr_rst_done && rd_rst_done && !rst;
  assign wr_fire  = wr_valid && wr_ready;
  assign rd_fire  = rd_valid && rd_ready;

  // Write domain references.
  always_ff @(posedge wr_clk) begin
    wr_rst_q <= rst;
  end

  always_ff @(posedge wr_clk) begin
    if (rst) begin
      wr_rst_done        <= 1'b1;
      ref_wr_cnt         <= '0;
      wr_gray_prev_valid <= 1'b0;
      trk_armed          <= 1'b0;
    end else begin
      ref_wr_cnt         <= ref_wr_cnt + PtrW'(wr_fire);
      wr_gray_prev_valid <= 1'b1;
      wr_gray_prev       <= wr_gray;
      if (wr_fire && track && !trk_armed) begin
        trk_armed <= 1'b1;
        trk_ptr   <= wr_bin;
        trk_data  <= wr_data;
      end
    end
  end

  // Read domain references.
  always_ff @(posedge rd_clk) begin
    if (rst) begin
      rd_rst_done        <= 1'b1;
      ref_rd_cnt         <= '0;
      rd_gray_prev_valid <= 1'b0;
      stall_q            <= 1'b0;
      trk_done           <= 1'b0;
      trk_out            <= 1'b0;
    end else begin
      ref_rd_cnt         <= ref_rd_cnt + PtrW'(rd_fire);
      rd_gray_prev_valid <= 1'b1;
      rd_gray_prev       <= rd_gray;
      stall_q            <= rd_valid && !rd_ready;
      stall_data_q       <= rd_data;
      if (trk_armed && !trk_done && rd_fetch && (rd_bin == trk_ptr)) begin
        trk_done <= 1'b1;
        trk_out  <= 1'b1;
      end else if (rd_fire) begin
        trk_out <= 1'b0;
      end
    end
  end

  always_comb begin
    if (!(wr_rst_done && rd_rst_done)) begin
      assume (rst);
    end else begin
      assume (!rst);
    end
    if (wr_rst_q) begin
      assert (!wr_ready);
    end
    if (checking) begin
      // Full seen by the write side, after writes, while the read side sees empty: both flags are
      // conservative, so this is reachable (covered by the cover task), not a fault. (Full from
      // reset, before any write, does not count.)
      cover (u_dut.wr_full_q && u_dut.rd_empty_q && (ref_wr_cnt != '0));
      assert (wr_bin == ref_wr_cnt);
      assert (rd_bin == ref_rd_cnt + PtrW'(rd_valid));
      assert (array_count <= PtrW'(DEPTH));
      if (wr_fire) begin
        assert (array_count < PtrW'(DEPTH));
      end
      if (rd_fetch) begin
        assert (array_count != '0);
      end
      assert (wr_gray == bin_to_gray(wr_bin));
      assert (rd_gray == bin_to_gray(rd_bin));
      if (wr_gray_prev_valid) begin
        assert (onehot0(wr_gray ^ wr_gray_prev));
      end
      if (rd_gray_prev_valid) begin
        assert (onehot0(rd_gray ^ rd_gray_prev));
      end
      if (stall_q) begin
        assert (rd_valid && (rd_data == stall_data_q));
      end
      if (trk_out) begin
        assert (rd_valid && (rd_data == trk_data));
      end
      // Lemmas: each synchronizer stage holds a gray pointer that lags its source, stages further
      // from the source lag more, and the registered flags are conservative for the last stage.
      for (int s = 0; s < SYNC_STAGES; s++) begin
        assert ((wr_bin - gray_to_bin(u_dut.u_rd_ptr_sync.sync_q[s])) <= PtrW'(DEPTH));
        assert ((gray_to_bin(u_dut.u_wr_ptr_sync.sync_q[s]) - rd_bin) <= array_count);
        if (s == 0) begin
          assert ((wr_bin - gray_to_bin(u_dut.u_rd_ptr_sync.sync_q[s])) >= array_count);
        end else begin
          assert ((wr_bin - gray_to_bin(
              u_dut.u_rd_ptr_sync.sync_q[s]
          )) >= (wr_bin - gray_to_bin(
              u_dut.u_rd_ptr_sync.sync_q[s-1]
          )));
          assert ((gray_to_bin(
              u_dut.u_wr_ptr_sync.sync_q[s]
          ) - rd_bin) <= (gray_to_bin(
              u_dut.u_wr_ptr_sync.sync_q[s-1]
          ) - rd_bin));
        end
      end
      if (!u_dut.wr_full_q) begin
        assert ((wr_bin - gray_to_bin(u_dut.rd_gray_wr_sync)) < PtrW'(DEPTH));
      end
      if (!u_dut.rd_empty_q) begin
        assert (u_dut.wr_gray_rd_sync != rd_gray);
      end
      if (trk_armed && !trk_done) begin
        assert ((trk_ptr - rd_bin) < array_count);
        assert (u_dut.mem_q[trk_ptr[PtrW-2:0]] == trk_data);
      end
    end
  end

endmodule
