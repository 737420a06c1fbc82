// Multicast unrolling of the initiator NI (while a node-bypass fault map is in use): the beat
// buffer and the copy sequence of the multicast write part at the head of the write queue.
// Function: the part's W beats (at most VC_DEPTH-1) are taken from the W FIFO into the
// multicast beat buffer (flops), then the injection stage sends one unicast PKT_WR_REQ per
// destination of the part's set, in ascending node order, each with the beats replayed from the
// buffer. The copy header is the part's header with the destination node's coordinates, the
// fault-aware first-hop route, packet type PKT_WR_REQ, address = slot offset << MCAST_OFS_LSB,
// size = flit width, INCR; the transaction fields (tag, gen, stream) are the part's, so every
// copy's B is gathered in the part's reorder slot.
// Latency: one beat loaded per cycle while the part is at the head; the header of a copy is
// registered (with its protection bits) one cycle after the destination set it is built from
// is current, so consecutive copies are one idle cycle apart.
// Handshakes: load_pop pops the W FIFO (only with w_beat_valid); copy_done (the tail of a copy
// sent) and part_pop (the last copy's tail) come from the injection stage's sequencer.
module bsn_ini_mc_unroll #(
    parameter int unsigned MESH_X   = 4,
    parameter int unsigned FLIT_W   = 128,
    parameter int unsigned VC_DEPTH = 4,
    parameter int unsigned BEAT_W   = FLIT_W  // W beat as held in the W FIFO (with protection)
) (
    // Clock and synchronous reset
    input  logic                                          clk,
    input  logic                                          rst,
    // Applied node-bypass fault configuration (static while traffic flows)
    input  bsn_pkg::byp_cfg_t                             fault_cfg,
    // Head of the write queue: an unrolled multicast part, its header, set and beats - 1
    input  logic                                          head_valid,
    input  bsn_pkg::req_hdr_t                             head_hdr,
    input  bsn_pkg::mcast_mask_t                          head_set,
    // W FIFO read side
    input  logic                                          w_beat_valid,
    input  logic                 [            BEAT_W-1:0] w_beat,
    output logic                                          load_pop,
    // Copy sequence
    output logic                                          loaded,        // every beat in the buffer
    output logic                                          cp_ok,         // cp_hdr is current
    output logic                 [    bsn_pkg::HDR_W-1:0] cp_hdr,        // protected copy header
    output logic                                          last_copy,     // current copy is the last
    input  logic                                          copy_done,
    input  logic                                          part_pop,
    // Replayed beat of the current copy
    input  logic                 [bsn_pkg::PKT_LEN_W-1:0] beat_idx,
    output logic                 [            BEAT_W-1:0] beat_out
);
  import bsn_pkg::*;

  localparam int unsigned McBeats = VC_DEPTH - 1;
  localparam int unsigned SizeFlit = $clog2(FLIT_W / 8);

  if (VC_DEPTH < 2) begin : g_bad_depth
    $error("bsn_ini_mc_unroll: VC_DEPTH must be at least 2");
  end
  if (McBeats > (1 << MCAST_LEN_W)) begin : g_bad_len
    $error("bsn_ini_mc_unroll: VC_DEPTH-1 beats do not fit the multicast header's len");
  end

  // -----------------------------------------------------------------------------------------
  // Beat buffer
  // -----------------------------------------------------------------------------------------
  logic [  McBeats-1:0][BEAT_W-1:0] buf_q;
  logic [PKT_LEN_W-1:0]             load_cnt_q;
  logic                             loaded_q;
  logic                             load_last;

  assign load_pop  = head_valid && !loaded_q && w_beat_valid;
  assign load_last = (load_cnt_q == head_hdr.len);

  always_ff @(posedge clk) begin
    if (rst) begin
      load_cnt_q <= '0;
      loaded_q   <= 1'b0;
    end else if (part_pop) begin
      load_cnt_q <= '0;
      loaded_q   <= 1'b0;
    end else if (load_pop) begin
      load_cnt_q <= load_cnt_q + PKT_LEN_W'(1);
      loaded_q   <= load_last;
    end
  end

  for (genvar b = 0; b < McBeats; b++) begin : g_buf
    always_ff @(posedge clk) begin
      if (load_pop && (load_cnt_q == PKT_LEN_W'(b))) begin
        buf_q[b] <= w_beat;
      end
    end
  end

  assign loaded = loaded_q;

  if (McBeats > 1) begin : g_sel
    assign beat_out = buf_q[beat_idx[$clog2(McBeats)-1:0]];
  end else begin : g_one
    assign beat_out = buf_q[0];
  end

  logic unused_beat_idx;
  assign unused_beat_idx = ^beat_idx;

  // -----------------------------------------------------------------------------------------
  // Destinations: those sent, the remaining ones, the current one (lowest remaining node)
  // -----------------------------------------------------------------------------------------
  mcast_mask_t sent_q;
  mcast_mask_t remain;
  mcast_mask_t cur_oh;

  assign remain    = head_set & ~sent_q;
  assign cur_oh    = remain & (~remain + mcast_mask_t'(1));
  assign last_copy = (remain & ~cur_oh) == '0;

  always_ff @(posedge clk) begin
    if (rst || part_pop) begin
      sent_q <= '0;
    end else if (copy_done) begin
      sent_q <= sent_q | cur_oh;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Copy header, registered from the current destination
  // -----------------------------------------------------------------------------------------
  req_hdr_t                cp_next;
  coord_t                  cp_x;
  coord_t                  cp_y;
  logic        [HDR_W-1:0] cp_hdr_q;
  mcast_mask_t             cp_remain_q;  // the remaining set cp_hdr_q was built from
  logic                    cp_valid_q;

  // Coordinates of the current destination: an AND-OR of the node constants.
  always_comb begin
    cp_x = '0;
    cp_y = '0;
    for (int unsigned n = 0; n < MCAST_MASK_W; n++) begin
      cp_x = cp_x | ({COORD_W{cur_oh[n]}} & coord_t'(n % MESH_X));
      cp_y = cp_y | ({COORD_W{cur_oh[n]}} & coord_t'(n / MESH_X));
    end
  end

  always_comb begin
    cp_next = head_hdr;
    cp_next.rt.pkt_type = PKT_WR_REQ;
    cp_next.rt.mcast = 1'b0;
    cp_next.rt.dst_x = cp_x;
    cp_next.rt.dst_y = cp_y;
    cp_next.rt.route =
        bsn_byp_pkg::first_hop_route(head_hdr.rt.src_x, head_hdr.rt.src_y, cp_x, cp_y, fault_cfg);
    cp_next.addr = '0;
    cp_next.addr[MCAST_OFS_LSB+:MCAST_OFS_W] = head_hdr.addr[MCAST_OFS_LSB+:MCAST_OFS_W];
    cp_next.size = 3'(SizeFlit);
    cp_next.burst = BURST_INCR;
    cp_next.cache = '0;
    cp_next.prot = '0;
    cp_next.lock = 1'b0;
    cp_next.atop = '0;
    cp_next.rsvd = '0;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      cp_valid_q <= 1'b0;
    end else begin
      cp_valid_q <= head_valid && !part_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (head_valid) begin
      cp_hdr_q    <= bsn_ras_pkg::hdr_protect(cp_next, 1'b0);
      cp_remain_q <= remain;
    end
  end

  // Current once built from this cycle's remaining set (a copy's end changes it).
  assign cp_ok  = cp_valid_q && (cp_remain_q == remain);
  assign cp_hdr = cp_hdr_q;

endmodule
