// bsn_tgt_wdb: write data buffer and W issue of the target NI.
// Function: BEATS beats (WDB_BEATS in the target NI) of {poison, dpar, WSTRB, WDATA} (the data
// protection bits of each beat are stored with it and leave on wprot); a bsn_ram_1r1w when the
// array exceeds 4,096 bits, flops with the same registered read otherwise. An accepted write
// reserves len + 1 consecutive slots (circular, in acceptance order = AW order); the VC it arrived
// on keeps the write pointer of its packet, so the beats of two writes on the two request VCs may
// arrive interleaved. A beat-valid bit and a WLAST bit per slot are flops. W issue reads the slot
// at the read pointer when its beat has arrived and the AW of its write has been handshaken, frees
// the slot, and pushes the read word into a three-entry W output FIFO that drives the W channel.
// Latency: a beat written in cycle t can be read in t+1 and is on WVALID in t+3 at the earliest
// (read, RAM output, FIFO). The free count changes on the clock edge after a reservation or read.
// Handshakes: rsv_valid only while free >= rsv_len + 1 (the ejection checks it). W follows AXI4:
// WVALID stays with stable data until WREADY. The FIFO never overflows: a read is issued only when
// the FIFO has room for it and for the read in flight.
module bsn_tgt_wdb
  import bsn_pkg::*;
  import bsn_tgt_pkg::*;
#(
    parameter  int unsigned FLIT_W = 128,
    // Beats of the buffer: a power of two, at most WDB_BEATS (the free count's range)
    parameter  int unsigned BEATS  = WDB_BEATS,
    // Granules (64 bits) of a flit: one data parity and one poison bit each
    localparam int unsigned PAR_N  = bsn_ras_pkg::grans(FLIT_W)
) (
    // Clock and synchronous reset
    input  logic                 clk,
    input  logic                 rst,
    // Reservation of len + 1 slots for an accepted write on the given VC
    input  logic                 rsv_valid,
    input  logic                 rsv_hi,
    input  logic [PKT_LEN_W-1:0] rsv_len,
    output logic [WDB_CNT_W-1:0] free,
    // W beat of an accepted write, written at its VC's pointer
    input  logic                 beat_valid,
    input  logic                 beat_hi,
    input  logic                 beat_last,
    input  logic [   FLIT_W-1:0] beat_data,
    input  logic [ FLIT_W/8-1:0] beat_strb,
    input  logic [  2*PAR_N-1:0] beat_prot,
    // AW handshake on the AXI port (the W burst of that write may start)
    input  logic                 aw_done,
    // AXI W channel (manager)
    output logic [   FLIT_W-1:0] wdata,
    output logic [ FLIT_W/8-1:0] wstrb,
    output logic [  2*PAR_N-1:0] wprot,       // {poison, dpar} of the W beat
    output logic                 wlast,
    output logic                 wvalid,
    input  logic                 wready
);

  localparam int unsigned StrbW = FLIT_W / 8;
  localparam int unsigned ProtW = 2 * bsn_ras_pkg::grans(FLIT_W);
  localparam int unsigned WordW = ProtW + StrbW + FLIT_W;
  localparam int unsigned OutW = 1 + WordW;
  localparam int unsigned OutDepth = 3;
  localparam int unsigned OutCntW = $clog2(OutDepth + 1);
  // AWs handshaken whose W burst is not yet read out: at most one per write in the buffer.
  localparam int unsigned PendW = $clog2(BEATS + 2);
  localparam int unsigned NumReqVcs = 2;
  localparam int unsigned PtrW = $clog2(BEATS);

  if ((BEATS < 2) || (BEATS > WDB_BEATS) || ((1 << PtrW) != BEATS)) begin : g_bad_beats
    $error("bsn_tgt_wdb: BEATS must be a power of two from 2 to WDB_BEATS");
  end

  logic [     PtrW-1:0] alloc_ptr_q;
  logic [     PtrW-1:0] alloc_ptr_d;
  logic [     PtrW-1:0] wr_ptr_q        [NumReqVcs];
  logic [     PtrW-1:0] wr_addr;
  logic [     PtrW-1:0] rd_ptr_q;
  logic [WDB_CNT_W-1:0] free_q;
  logic [WDB_CNT_W-1:0] free_d;
  logic [    BEATS-1:0] beat_vld_q;
  logic [    BEATS-1:0] beat_vld_d;
  logic [    BEATS-1:0] beat_last_q;
  logic [    PendW-1:0] aw_pend_q;
  logic [    PendW-1:0] aw_pend_d;
  logic                 rd_go;
  logic                 rd_is_last;
  logic                 rd_inflight_q;
  logic                 rd_last_q;
  logic [    WordW-1:0] rd_word;
  logic [  OutCntW-1:0] out_count;
  logic                 out_empty;
  logic [     OutW-1:0] out_word;
  logic                 unused_out_full;

  // ---------------------------------------------------------------------------------------------
  // Reservation and write pointers
  // ---------------------------------------------------------------------------------------------
  // The buffer has a power-of-two size, so the pointers wrap by overflow.
  assign alloc_ptr_d = alloc_ptr_q + PtrW'(rsv_len) + PtrW'(1);
  assign wr_addr     = beat_hi ? wr_ptr_q[1] : wr_ptr_q[0];

  always_ff @(posedge clk) begin
    if (rst) begin
      alloc_ptr_q <= '0;
      wr_ptr_q[0] <= '0;
      wr_ptr_q[1] <= '0;
    end else begin
      if (rsv_valid) begin
        alloc_ptr_q <= alloc_ptr_d;
      end
      // A VC's reservation and its beats are in different cycles (one ejected flit per cycle).
      if (rsv_valid && !rsv_hi) begin
        wr_ptr_q[0] <= alloc_ptr_q;
      end else if (beat_valid && !beat_hi) begin
        wr_ptr_q[0] <= wr_ptr_q[0] + PtrW'(1);
      end
      if (rsv_valid && rsv_hi) begin
        wr_ptr_q[1] <= alloc_ptr_q;
      end else if (beat_valid && beat_hi) begin
        wr_ptr_q[1] <= wr_ptr_q[1] + PtrW'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Beat-valid and WLAST flags, free count, AW-done count
  // ---------------------------------------------------------------------------------------------
  // A write targets a reserved slot that has no valid beat; a read targets a valid one. The two
  // never meet on one slot, so the RAM never sees a read and a write of one address together.
  always_comb begin
    beat_vld_d = beat_vld_q;
    if (beat_valid) begin
      beat_vld_d[wr_addr] = 1'b1;
    end
    if (rd_go) begin
      beat_vld_d[rd_ptr_q] = 1'b0;
    end
  end

  always_comb begin
    free_d = free_q + WDB_CNT_W'(rd_go);
    if (rsv_valid) begin
      free_d = free_d - WDB_CNT_W'(rsv_len) - WDB_CNT_W'(1);
    end
  end

  assign rd_is_last = beat_last_q[rd_ptr_q];

  always_comb begin
    aw_pend_d = aw_pend_q + PendW'(aw_done) - PendW'(rd_go && rd_is_last);
  end

  // Read the next beat in AW order when it has arrived, its AW is done, and the output FIFO has
  // room for it and for the read in flight.
  assign rd_go = beat_vld_q[rd_ptr_q] && (aw_pend_q != '0) &&
                 ((out_count + OutCntW'(rd_inflight_q)) < OutCntW'(OutDepth));

  always_ff @(posedge clk) begin
    if (rst) begin
      rd_ptr_q      <= '0;
      free_q        <= WDB_CNT_W'(BEATS);
      beat_vld_q    <= '0;
      aw_pend_q     <= '0;
      rd_inflight_q <= 1'b0;
    end else begin
      if (rd_go) begin
        rd_ptr_q <= rd_ptr_q + PtrW'(1);
      end
      free_q        <= free_d;
      beat_vld_q    <= beat_vld_d;
      aw_pend_q     <= aw_pend_d;
      rd_inflight_q <= rd_go;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      beat_last_q[wr_addr] <= beat_last;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_go) begin
      rd_last_q <= rd_is_last;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Beat storage: RAM wrapper above FLOP_ARRAY_MAX_BITS, flops otherwise; both read in one cycle
  // ---------------------------------------------------------------------------------------------
  if (WordW * BEATS > FLOP_ARRAY_MAX_BITS) begin : g_ram
    bsn_ram_1r1w #(
        .WIDTH(WordW),
        .DEPTH(BEATS)
    ) u_ram (
        .clk    (clk),
        .wr_en  (beat_valid),
        .wr_addr(wr_addr),
        .wr_data({beat_prot, beat_strb, beat_data}),
        .rd_en  (rd_go),
        .rd_addr(rd_ptr_q),
        .rd_data(rd_word)
    );
  end else begin : g_flops
    logic [WordW-1:0] mem_q     [BEATS];
    logic [WordW-1:0] rd_word_q;

    always_ff @(posedge clk) begin
      if (beat_valid) begin
        mem_q[wr_addr] <= {beat_prot, beat_strb, beat_data};
      end
    end

    always_ff @(posedge clk) begin
      if (rd_go) begin
        rd_word_q <= mem_q[rd_ptr_q];
      end
    end

    assign rd_word = rd_word_q;
  end

  // ---------------------------------------------------------------------------------------------
  // W output FIFO
  // ---------------------------------------------------------------------------------------------
  bsn_fifo #(
      .WIDTH(OutW),
      .DEPTH(OutDepth)
  ) u_wout (
      .clk      (clk),
      .rst      (rst),
      .push     (rd_inflight_q),
      .push_data({rd_last_q, rd_word}),
      .full     (unused_out_full),
      .pop      (wvalid && wready),
      .pop_data (out_word),
      .empty    (out_empty),
      .count    (out_count)
  );

  assign wvalid = !out_empty;
  // WLAST is gated with WVALID: the FIFO's data are not reset, and WLAST must be known from reset.
  assign wlast  = !out_empty && out_word[OutW-1];
  assign wprot  = out_word[WordW-1-:ProtW];
  assign wstrb  = out_word[FLIT_W+:StrbW];
  assign wdata  = out_word[FLIT_W-1:0];
  assign free   = free_q;

endmodule
