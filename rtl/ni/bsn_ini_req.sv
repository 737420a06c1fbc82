// Request path of one direction of the initiator NI (instantiated for AR and for AW).
//
// Function: takes AXI address requests into a two-entry input buffer, decodes the address,
// looks the ID up in the direction's ID tracker, splits INCR bursts into parts of at most
// MAX_PKT_BEATS beats, and offers one part per cycle of the offered entry for reorder-slot
// allocation with its request header (tag = the offered slot, stream = the tracker entry). Reads
// (IS_WRITE 0): a younger entry of another ID is offered while the older waits for a tracker
// entry or for its VC's queue; writes stay in AW order. Part k carries the address of beat 16k;
// only the page offset changes (a burst never crosses 4 KB): a registered 12-bit add per entry.
// Latency: a request accepted at edge t0 offers its first part in cycle t0..t0+1 when it is the
// only entry; each further part one cycle after its predecessor was granted.
// Handshakes: ax_valid/ax_ready (AXI; ax_ready is one register: not both entries held and no hold).
// alloc_req is high when a part can be allocated (tracker entry available, queue space); the part
// is taken in a cycle with alloc_gnt, which the allocator raises only with alloc_req. pkt_* are
// valid with alloc_req. The ID tracker counts all parts of a request at its first part.
// AXI5 atomics (writes with AWATOP): offered only when the ID is outstanding in neither
// direction; one that returns R is two parts, the R slot (counted in the other direction's
// tracker through the cross port) and the packet (type PKT_ATOMIC_REQ, rtag = the R slot).
// Multicast window (doc/units/mcast.rst; only with INV_NODE_MASK non-zero): a hit takes
// precedence over the regions; a read, a refused write (format) or an empty group is a local
// error of its own kind; any other write is one multicast part with its group's set and B count.
module bsn_ini_req #(
    parameter int unsigned                            MESH_X         = 4,
    parameter int unsigned                            AXI_ID_W       = 8,
    parameter int unsigned                            ROB_ENTRIES    = 64,
    parameter int unsigned                            ID_TRK_ENTRIES = 16,
    parameter bit                                     IS_WRITE       = 1'b0,
    parameter int unsigned                            NUM_REGIONS    = 2,
    parameter bsn_pkg::region_t     [NUM_REGIONS-1:0] REGION_TABLE   = '0,
    parameter int unsigned                            NUM_MEM        = 4,
    parameter bsn_pkg::node_id_t    [    NUM_MEM-1:0] MEM_NODES      = '0,
    // Multicast window base and the nodes with an invalidation port (none: no window)
    parameter bsn_pkg::addr_t                         MCAST_BASE     = '0,
    parameter bsn_pkg::mcast_mask_t                   INV_NODE_MASK  = '0,
    parameter int unsigned                            VC_DEPTH       = 4,
    // AXI data width (the flit width)
    parameter int unsigned                            FLIT_W         = 128,
    parameter int unsigned                            SLOT_W         = $clog2(ROB_ENTRIES),
    parameter int unsigned                            STREAM_IDX_W   = $clog2(ID_TRK_ENTRIES)
) (
    // Clock and synchronous reset
    input logic clk,
    input logic rst,
    // This node's coordinates (straps, constant)
    input bsn_pkg::coord_t node_x,
    input bsn_pkg::coord_t node_y,
    // Applied node-bypass fault configuration (static while traffic flows)
    input bsn_pkg::byp_cfg_t fault_cfg,
    // Multicast group sets (noc_clk register copy, static between writes to a group)
    input bsn_pkg::mcast_mask_t [bsn_pkg::MCAST_GROUPS-1:0] mcast_mask,
    // A node-bypass fault map is in use: a multicast write is sent as unicast copies
    input logic fault_map_any,
    // AXI address channel (AR or AW)
    input logic ax_valid,
    output logic ax_ready,
    input logic [AXI_ID_W-1:0] ax_id,
    input bsn_pkg::addr_t ax_addr,
    input logic [7:0] ax_len,
    input logic [2:0] ax_size,
    input logic [1:0] ax_burst,
    input logic ax_lock,
    input logic [3:0] ax_cache,
    input logic [2:0] ax_prot,
    input logic [3:0] ax_qos,
    input logic [5:0] ax_atop,  // AWATOP (reads: zero)
    output logic ax_accept,  // AXI handshake in this cycle
    // Space in the queue a part enters, per request VC class (normal, high)
    input logic [1:0] q_full,
    // Slot allocation
    output logic alloc_req,
    input logic alloc_gnt,
    input logic [SLOT_W-1:0] alloc_slot,  // offered reorder slot (the tag)
    input bsn_pkg::gen_t alloc_gen,  // its generation (txn.gen)
    // Part descriptor, valid with alloc_req
    output bsn_pkg::req_hdr_t pkt_hdr,
    output logic [AXI_ID_W-1:0] pkt_id,
    output logic pkt_vc_class,  // 0: VC_REQ_NORMAL, 1: VC_REQ_HIGH
    output logic pkt_decerr,  // local error: no network traffic
    output logic pkt_refused,  // refused exclusive (SLVERR)
    output logic pkt_first,  // first part of the request
    output logic pkt_last,  // last part of the request
    output logic pkt_rslot,  // R slot of an atomic (no packet)
    output logic [bsn_pkg::ERR_KIND_W-1:0] pkt_err_kind,  // kind of a local error
    output logic pkt_mc,  // multicast write part
    output bsn_pkg::mcast_mask_t pkt_mc_set,  // its destination set
    output logic pkt_unroll,  // multicast sent as unicast copies
    output logic [4:0] pkt_bcnt,  // B responses to gather
    // Cross lookup in the other direction's ID tracker (atomics): the offered request's ID, and
    // this direction's input buffer, against which that tracker registers its compares
    output logic [AXI_ID_W-1:0] x_id,
    output logic x_sel,  // input entry x_id comes from
    output logic [AXI_ID_W-1:0] x_buf_id_0,
    output logic [AXI_ID_W-1:0] x_buf_id_1,
    output logic [1:0] x_buf_we,
    output logic [AXI_ID_W-1:0] x_buf_wr_id,
    input logic x_hit,
    input logic x_amo,  // x_hit entry binds this request
    input logic x_free,
    input logic [STREAM_IDX_W-1:0] x_idx,
    output logic x_alloc,
    output logic x_class,
    // Cross port of this direction's ID tracker, served for the other direction
    input logic [AXI_ID_W-1:0] xs_id,
    input logic xs_sel,
    input logic [AXI_ID_W-1:0] xs_buf_id_0,
    input logic [AXI_ID_W-1:0] xs_buf_id_1,
    input logic [1:0] xs_buf_we,
    input logic [AXI_ID_W-1:0] xs_buf_wr_id,
    output logic xs_hit,
    output logic xs_amo,  // xs_hit entry is an atomic's
    output logic xs_amo_r,  // of an atomic that returns R
    output logic xs_free,
    output logic [STREAM_IDX_W-1:0] xs_idx,
    input logic xs_alloc,
    input logic xs_class,
    // Retirement of a reorder slot of this direction
    input logic retire_valid,
    input logic [STREAM_IDX_W-1:0] retire_stream,
    // Fabric quiesce: no new request is taken from the cycle after hold rises; input buffer
    // empty (for the drain)
    input logic hold = 1'b0,
    output logic buf_empty
);
  import bsn_pkg::*;

  if (ROB_ENTRIES < 2 || ROB_ENTRIES > (1 << TAG_W)) begin : g_bad_rob
    $error("bsn_ini_req: ROB_ENTRIES must be between 2 and 2**TAG_W");
  end
  if (ID_TRK_ENTRIES < 2 || ID_TRK_ENTRIES > (1 << STREAM_W)) begin : g_bad_trk
    $error("bsn_ini_req: ID_TRK_ENTRIES must be between 2 and 2**STREAM_W");
  end
  if (AXI_ID_W < 1 || AXI_ID_W > ERR_ID_W) begin : g_bad_id_w
    $error("bsn_ini_req: AXI_ID_W must be between 1 and ERR_ID_W");
  end
  if (AXI_ID_W > AXI_ID_MAX_W) begin : g_bad_id_hdr
    $error("bsn_ini_req: AXI_ID_W must fit the header's axi_id field (AXI_ID_MAX_W)");
  end

  localparam int unsigned PageOfsW = 12;  // AXI bursts never cross a 4 KB page
  localparam int unsigned PartIdxW = 4;  // up to 16 parts of 16 beats (AxLEN[7:4])
  localparam logic [PageOfsW-1:0] PartStepBase = PageOfsW'(MAX_PKT_BEATS);  // beats per part

  // Address request as held in the input FIFO.
  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    addr_t               addr;
    logic [7:0]          len;
    logic [2:0]          size;
    logic [1:0]          burst;
    logic                lock;
    logic [3:0]          cache;
    logic [2:0]          prot;
    logic [3:0]          qos;
    logic                excl_bad;    // exclusive that the burst splitter would split
    logic [5:0]          atop;
    logic                mc_win;      // address in the multicast window
    logic                mc_fmt_bad;  // window write refused for its format (SLVERR)
  } ax_t;

  // -----------------------------------------------------------------------------------------
  // Multicast window (from the AXI address, registered with the request)
  // -----------------------------------------------------------------------------------------
  localparam bit McastOn = (INV_NODE_MASK != '0);
  localparam int unsigned SlotBytes = 1 << MCAST_SLOT_LOG2;
  localparam int unsigned McLenMax = VC_DEPTH - 2;  // AxLEN limit: VC_DEPTH-1 beats
  localparam logic [2:0] FlitSize = 3'($clog2(FLIT_W / 8));  // AxSIZE of a flit-width beat

  if (McastOn && (VC_DEPTH < 2 || McLenMax >= (1 << MCAST_LEN_W))) begin : g_bad_mc_depth
    $error("bsn_ini_req: the multicast limit VC_DEPTH-1 beats does not fit the header's len");
  end
  if (FLIT_W != 64 && FLIT_W != 128) begin : g_bad_flit_w
    $error("bsn_ini_req: FLIT_W must be 64 or 128");
  end
  if (MCAST_MASK_W != 16) begin : g_bad_mc_mask
    $error("bsn_ini_req: the B count tree is written for a 16-node destination set");
  end
  if (McastOn && MCAST_BASE[MCAST_SLOT_LOG2+MCAST_GROUP_W-1:0] != '0) begin : g_bad_mc_base
    $error("bsn_ini_req: MCAST_BASE is not aligned to the window");
  end
  for (genvar r = 0; r < NUM_REGIONS; r++) begin : g_mc_region
    localparam int unsigned WinLog2 = MCAST_SLOT_LOG2 + MCAST_GROUP_W;
    localparam int unsigned RegLog2 = int'(REGION_TABLE[r].size_log2);
    localparam int unsigned BigLog2 = (RegLog2 > WinLog2) ? RegLog2 : WinLog2;
    localparam logic [63:0] BigMask = ~((64'd1 << BigLog2) - 64'd1);
    if (McastOn && (((64'(MCAST_BASE) ^ 64'(REGION_TABLE[r].base)) & BigMask) == '0))
    begin : g_bad_mc_overlap
      $error("bsn_ini_req: the multicast window overlaps an address region");
    end
  end

  logic                       ax_mc_win;
  logic                       ax_mc_fmt_bad;
  logic [  MCAST_SLOT_LOG2:0] ax_slot_ofs;  // slot offset aligned to the beat size
  logic [MCAST_SLOT_LOG2+1:0] ax_slot_end;

  assign ax_mc_win = McastOn && (ax_addr[ADDR_W-1:MCAST_SLOT_LOG2+MCAST_GROUP_W] ==
                                 MCAST_BASE[ADDR_W-1:MCAST_SLOT_LOG2+MCAST_GROUP_W]);
  assign ax_slot_ofs = {1'b0, ax_addr[MCAST_SLOT_LOG2-1:0]} &
                       ~(((MCAST_SLOT_LOG2 + 1)'(1) << ax_size) - (MCAST_SLOT_LOG2 + 1)'(1));
  // Past its slot: the aligned offset plus (len + 1) beats of 2 ** size bytes beyond the slot,
  // computed for the lengths within the limit (a longer one is refused anyway).
  assign ax_slot_end = (MCAST_SLOT_LOG2 + 2)'(ax_slot_ofs) +
                       ((MCAST_SLOT_LOG2 + 2)'({1'b0, ax_len[MCAST_LEN_W-1:0]} + 3'd1) << ax_size);
  // A narrow burst of more than one beat is refused: the multicast header carries no size, so
  // its beats would be written at flit-width steps at the invalidation ports.
  assign ax_mc_fmt_bad = IS_WRITE && ((ax_len > 8'(McLenMax)) ||
                                      (ax_burst != BURST_INCR && ax_len != '0) ||
                                      (ax_size != FlitSize && ax_len != '0) ||
                                      (ax_slot_end > (MCAST_SLOT_LOG2 + 2)'(SlotBytes)) ||
                                      ax_lock || (ax_atop != '0));

  // -----------------------------------------------------------------------------------------
  // Input buffer: two entries with an age order and a registered offered entry
  // -----------------------------------------------------------------------------------------
  // Only the offered entry (ofs_q) can be allocated, so the allocation path starts at a two-way
  // multiplexer of registers, like the read port of a two-entry FIFO. The pop (the grant of the
  // last part, late in the cycle) clears a valid flag only; entry data registers are written by
  // the AXI handshake alone.
  ax_t        ax_in;
  ax_t        cur;
  logic       cur_valid;
  logic       cur_pop;
  ax_t  [1:0] ent_q;
  logic [1:0] ent_vld_q;
  logic [1:0] ent_vld_d;
  logic       old_q;  // older held entry (the held one when only one is held)
  logic       old_d;
  logic       ofs_q;  // offered entry
  logic       ofs_d;
  logic       ready_q;  // not both entries held, no quiesce hold
  logic       push;
  logic       push_idx;
  logic       young_next;
  logic       young_diff_id;
  logic       older_waits;
  logic       young_goes_on;
  logic       part_last;

  assign ax_in = '{
          id: ax_id,
          addr: ax_addr,
          len: ax_len,
          size: ax_size,
          burst: ax_burst,
          lock: ax_lock,
          cache: ax_cache,
          prot: ax_prot,
          qos: ax_qos,
          // An exclusive is carried only as one packet: more than MAX_PKT_BEATS beats would be
          // split, so it is refused (answered SLVERR) instead.
          excl_bad:
          ax_lock
          && (
          ax_len[7:4] != '0
          ),
          atop: IS_WRITE ? ax_atop : 6'd0,
          mc_win: ax_mc_win,
          mc_fmt_bad: ax_mc_fmt_bad
      };

  // AxREADY is one register: both entries free of a request taken in this cycle, and no quiesce
  // hold (which therefore takes effect in the next cycle). It resets low, so no request is taken
  // while the entry valid flags are held in reset; it rises after the first edge with rst low.
  assign ax_ready = ready_q;
  assign buf_empty = (ent_vld_q == '0);
  assign ax_accept = ax_valid && ax_ready;
  assign push = ax_accept;
  // An empty buffer takes the request into the offered entry, so a lone request is offered at
  // once; otherwise it takes the free entry.
  assign push_idx = (ent_vld_q == 2'b00) ? ofs_q : !ent_vld_q[1];
  assign cur = ent_q[ofs_q];
  assign cur_valid = ent_vld_q[ofs_q];

  always_comb begin
    ent_vld_d = ent_vld_q;
    if (cur_pop) begin
      ent_vld_d[ofs_q] = 1'b0;
    end
    if (push) begin
      ent_vld_d[push_idx] = 1'b1;
    end
  end

  // Age order: the older entry stays older until it is taken; then the other one, if held.
  always_comb begin
    old_d = old_q;
    if (ent_vld_q[old_q] && !(cur_pop && ofs_q == old_q)) begin
      old_d = old_q;
    end else if (ent_vld_q[!old_q] && !(cur_pop && ofs_q == !old_q)) begin
      old_d = !old_q;
    end else if (push) begin
      old_d = push_idx;
    end
  end

  // Offered entry. A waiting older read lets a younger read of another ID be offered; the
  // younger stays offered only while it is granted and has parts left. A younger of the same ID
  // never passes, so same-ID requests are allocated in AXI order.
  assign older_waits = cur_valid && (ofs_q == old_q) && !alloc_req;
  assign young_next = ent_vld_q[!old_q] || (push && push_idx == !old_q);
  assign young_diff_id = ent_vld_q[!old_q] ? (ent_q[!old_q].id != ent_q[old_q].id) :
                                             (ax_id != ent_q[old_q].id);
  assign young_goes_on = (ofs_q != old_q) && alloc_gnt && !part_last;

  always_comb begin
    ofs_d = old_d;
    if (!IS_WRITE && older_waits && young_next && young_diff_id) begin
      ofs_d = !old_q;
    end else if (!IS_WRITE && young_goes_on) begin
      ofs_d = ofs_q;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      ent_vld_q <= '0;
      old_q     <= 1'b0;
      ofs_q     <= 1'b0;
      ready_q   <= 1'b0;
    end else begin
      ent_vld_q <= ent_vld_d;
      old_q     <= old_d;
      ofs_q     <= ofs_d;
      ready_q   <= !(&ent_vld_d) && !hold;
    end
  end

  for (genvar e = 0; e < 2; e++) begin : g_ent
    always_ff @(posedge clk) begin
      if (push && (push_idx == 1'(e))) begin
        ent_q[e] <= ax_in;
      end
    end
  end

  // -----------------------------------------------------------------------------------------
  // Decode (combinational; registered with the header in the injection queue)
  // -----------------------------------------------------------------------------------------
  logic   dec_hit;
  coord_t dec_x;
  coord_t dec_y;
  port_e  dec_route;

  bsn_ini_decode #(
      .MESH_X      (MESH_X),
      .NUM_REGIONS (NUM_REGIONS),
      .REGION_TABLE(REGION_TABLE),
      .NUM_MEM     (NUM_MEM),
      .MEM_NODES   (MEM_NODES)
  ) u_decode (
      .node_x   (node_x),
      .node_y   (node_y),
      .fault_cfg(fault_cfg),
      .addr     (cur.addr),
      .hit      (dec_hit),
      .dst_x    (dec_x),
      .dst_y    (dec_y),
      .route    (dec_route)
  );

  // Multicast group of a window address: its destination set from the noc_clk copy of the
  // masks, taken in this decode cycle (the masks are registers, the group comes from the entry).
  mcast_mask_t       mc_set;
  logic              mc_empty;
  logic              mc_err;
  logic        [4:0] mc_count;

  assign mc_set   = mcast_mask[cur.addr[MCAST_SLOT_LOG2+:MCAST_GROUP_W]] & INV_NODE_MASK;
  assign mc_empty = (mc_set == '0);
  // A read in the window, a write refused for its format, or an empty group.
  assign mc_err   = cur.mc_win && (!IS_WRITE || cur.mc_fmt_bad || mc_empty);

  // Popcount as a balanced tree of adds (pairs, then nibbles, then bytes, then the halves).
  logic [7:0][1:0] mc_cnt2;
  logic [3:0][2:0] mc_cnt4;
  logic [1:0][3:0] mc_cnt8;

  for (genvar k = 0; k < 8; k++) begin : g_mc_cnt2
    assign mc_cnt2[k] = 2'(mc_set[2*k]) + 2'(mc_set[2*k+1]);
  end
  for (genvar k = 0; k < 4; k++) begin : g_mc_cnt4
    assign mc_cnt4[k] = 3'(mc_cnt2[2*k]) + 3'(mc_cnt2[2*k+1]);
  end
  for (genvar k = 0; k < 2; k++) begin : g_mc_cnt8
    assign mc_cnt8[k] = 4'(mc_cnt4[2*k]) + 4'(mc_cnt4[2*k+1]);
  end
  assign mc_count = 5'(mc_cnt8[0]) + 5'(mc_cnt8[1]);

  // -----------------------------------------------------------------------------------------
  // Burst splitting
  // -----------------------------------------------------------------------------------------
  // Split state per entry, so that an entry waiting between parts keeps its place.
  logic  [          1:0][PartIdxW-1:0] ent_part_q;  // index of the entry's next part
  logic  [          1:0][PageOfsW-1:0] ent_ofs_q;  // page offset of that part when it is not part 0
  logic  [ PartIdxW-1:0]               part_q;  // of the offered entry
  logic  [ PartIdxW-1:0]               part_d;
  logic  [ PageOfsW-1:0]               next_ofs_q;
  logic  [ PageOfsW-1:0]               next_ofs_d;
  logic  [ PageOfsW-1:0]               aligned_ofs;
  logic  [ PageOfsW-1:0]               part_step;
  logic  [ PageOfsW-1:0]               ofs_base;
  logic  [PKT_LEN_W-1:0]               part_len;
  addr_t                               part_addr;

  // Atomics: AtomicStore is one part; an atomic that returns R (AWATOP[5]) is two, part 0 the
  // R slot (alloc_len = its R beats - 1: Load and Swap AWLEN, Compare AWLEN >> 1), part 1 the
  // packet. Atomics are at most 16 beats (AXI: at most 32 bytes), never split.
  logic                                cur_amo;
  logic                                cur_amo_r;
  logic                                rslot;
  logic                                own_first;

  assign cur_amo    = (cur.atop != '0);
  assign cur_amo_r  = cur.atop[5];
  assign part_q     = ent_part_q[ofs_q];
  assign next_ofs_q = ent_ofs_q[ofs_q];
  assign rslot      = cur_amo_r && (part_q == '0);
  assign own_first  = cur_amo_r ? (part_q == PartIdxW'(1)) : (part_q == '0);
  assign part_last  = cur_amo ? (rslot ? 1'b0 : 1'b1) : (part_q == cur.len[7:4]);

  always_comb begin
    if (rslot) begin
      part_len = (cur.atop == ATOP_COMPARE) ? (cur.len[3:0] >> 1) : cur.len[3:0];
    end else if (cur_amo || part_last) begin
      part_len = cur.len[3:0];
    end else begin
      part_len = PKT_LEN_W'(MAX_PKT_BEATS - 1);
    end
  end

  // Beat 16k of an INCR burst is at aligned(addr, size) + 16k * 2^size.
  assign aligned_ofs = cur.addr[PageOfsW-1:0] & ~((PageOfsW'(1) << cur.size) - PageOfsW'(1));
  assign part_step   = PartStepBase << cur.size;
  assign ofs_base    = (part_q == '0) ? aligned_ofs : next_ofs_q;
  assign next_ofs_d  = ofs_base + part_step;

  always_comb begin
    part_addr = cur.addr;
    if (part_q != '0 && cur.burst == BURST_INCR && !cur_amo) begin
      part_addr[PageOfsW-1:0] = next_ofs_q;
    end
  end

  assign part_d = part_last ? '0 : part_q + PartIdxW'(1);

  for (genvar e = 0; e < 2; e++) begin : g_split
    always_ff @(posedge clk) begin
      if (rst) begin
        ent_part_q[e] <= '0;
      end else if (alloc_gnt && (ofs_q == 1'(e))) begin
        ent_part_q[e] <= part_d;
      end
    end

    always_ff @(posedge clk) begin
      if (alloc_gnt && (ofs_q == 1'(e))) begin
        ent_ofs_q[e] <= next_ofs_d;
      end
    end
  end

  // The request leaves the input buffer with its last part.
  assign cur_pop = alloc_gnt && part_last;

  // -----------------------------------------------------------------------------------------
  // ID tracker
  // -----------------------------------------------------------------------------------------
  logic                    trk_ok;
  logic                    trk_hit;
  logic [STREAM_IDX_W-1:0] trk_idx;
  logic                    trk_class;
  logic                    trk_amo;
  logic                    qos_class;

  // QoS level = AxQOS[3:2]; levels 2 and 3 form the high class. While a fault map is applied a
  // new ID takes VC 0 whatever its level (every request starts on layer 0).
  assign qos_class = cur.qos[3];

  // The entry counts every part of a request from the allocation of its first part: allocated
  // slots (at most ROB_ENTRIES) plus the parts still to come (at most 15).
  logic       trk_alloc;
  logic [4:0] trk_alloc_cnt;
  // The tracker registers its ID compares per input entry, from the input buffer's writes.
  logic [1:0] buf_we;

  assign buf_we[0]     = push && !push_idx;
  assign buf_we[1]     = push && push_idx;

  assign trk_alloc     = alloc_gnt && own_first;
  assign trk_alloc_cnt = cur_amo ? 5'd1 : {1'b0, cur.len[7:4]} + 5'd1;

  bsn_ini_id_trk #(
      .ENTRIES (ID_TRK_ENTRIES),
      .ID_W    (AXI_ID_W),
      .MAX_OUTS(ROB_ENTRIES + MAX_PKT_BEATS - 1),
      .IDX_W   (STREAM_IDX_W)
  ) u_id_trk (
      .clk          (clk),
      .rst          (rst),
      .lk_id        (cur.id),
      .lk_class     (qos_class && !fault_cfg.on),
      .lk_ok        (trk_ok),
      .lk_hit       (trk_hit),
      .lk_idx       (trk_idx),
      .lk_vc_class  (trk_class),
      .lk_amo       (trk_amo),
      .lk_sel       (ofs_q),
      .buf_id_0     (ent_q[0].id),
      .buf_id_1     (ent_q[1].id),
      .buf_we       (buf_we),
      .buf_wr_id    (ax_id),
      .alloc_valid  (trk_alloc),
      .alloc_cnt    (trk_alloc_cnt),
      .alloc_amo    (cur_amo),
      .alloc_amo_r  (cur_amo_r),
      .xl_id        (xs_id),
      .xl_sel       (xs_sel),
      .xbuf_id_0    (xs_buf_id_0),
      .xbuf_id_1    (xs_buf_id_1),
      .xbuf_we      (xs_buf_we),
      .xbuf_wr_id   (xs_buf_wr_id),
      .xl_hit       (xs_hit),
      .xl_amo       (xs_amo),
      .xl_amo_r     (xs_amo_r),
      .xl_free      (xs_free),
      .xl_idx       (xs_idx),
      .xa_valid     (xs_alloc),
      .xa_class     (xs_class),
      .retire_valid (retire_valid),
      .retire_stream(retire_stream)
  );

  // -----------------------------------------------------------------------------------------
  // Allocation request: an unmapped read needs no queue entry, every write needs one (its W
  // beats are drained through the write queue).
  // -----------------------------------------------------------------------------------------
  logic needs_queue;
  logic amo_wait;
  logic held;

  // Unique ID of an atomic: its first part waits while the ID is outstanding in this direction
  // (a tracker hit) or in the other (the cross lookup), and while the other direction has no
  // free entry for its R slot. Any request whose ID hits an entry held by an atomic waits until
  // that entry drains, in this direction's tracker or in the other's (x_amo: the atomic's R slot
  // for a write, the W slot of an atomic that returns R for a read), so a later request of the
  // ID completes after both responses of the atomic. The atomic's own W part is not held by its
  // entries.
  assign amo_wait = cur_amo && (part_q == '0) && (trk_hit || x_hit || (cur_amo_r && !x_free));
  assign held = ((trk_hit && trk_amo) || (x_hit && x_amo)) && !(cur_amo && part_q != '0);
  // A refused exclusive read needs no queue entry either, but it is not taken out here: the
  // allocation request is on the timing path from the decode, and it only waits for a queue
  // entry that it then leaves unused.
  assign needs_queue = (IS_WRITE || dec_hit) && !rslot;
  assign alloc_req   = cur_valid && trk_ok && !(needs_queue && q_full[trk_class]) && !amo_wait
                       && !held;
  assign x_id = cur.id;
  assign x_sel = ofs_q;
  assign x_buf_id_0 = ent_q[0].id;
  assign x_buf_id_1 = ent_q[1].id;
  assign x_buf_we = buf_we;
  assign x_buf_wr_id = ax_id;
  assign x_alloc = alloc_gnt && rslot;
  assign x_class = qos_class;

  // R slot of an atomic and its generation, carried in the packet header (rtag, rtag gen) of
  // its second part.
  logic          [1:0][SLOT_W-1:0] ent_rtag_q;
  bsn_pkg::gen_t [1:0]             ent_rgen_q;

  for (genvar e = 0; e < 2; e++) begin : g_rtag
    always_ff @(posedge clk) begin
      if (alloc_gnt && rslot && (ofs_q == 1'(e))) begin
        ent_rtag_q[e] <= alloc_slot;
        ent_rgen_q[e] <= alloc_gen;
      end
    end
  end

  // -----------------------------------------------------------------------------------------
  // Header of the part
  // -----------------------------------------------------------------------------------------
  always_comb begin
    pkt_hdr = '0;
    pkt_hdr.rt.pkt_type = !IS_WRITE ? PKT_RD_REQ : cur_amo ? PKT_ATOMIC_REQ :
                          pkt_mc ? PKT_MCAST_INV : PKT_WR_REQ;
    pkt_hdr.rt.vnet = VNET_REQ;
    pkt_hdr.rt.qos = cur.qos[3:2];
    pkt_hdr.rt.route = dec_route;
    pkt_hdr.rt.dst_x = dec_x;
    pkt_hdr.rt.dst_y = dec_y;
    pkt_hdr.rt.src_x = node_x;
    pkt_hdr.rt.src_y = node_y;
    pkt_hdr.rt.mcast = pkt_mc;
    pkt_hdr.rt.hpar = 1'b0;
    pkt_hdr.txn.tag[SLOT_W-1:0] = alloc_slot;
    pkt_hdr.txn.gen = alloc_gen;
    pkt_hdr.txn.stream[STREAM_IDX_W-1:0] = rslot ? x_idx : trk_idx;
    pkt_hdr.addr = part_addr;
    pkt_hdr.len = part_len;
    pkt_hdr.size = cur.size;
    pkt_hdr.burst = axi_burst_e'(cur.burst);
    pkt_hdr.cache = cur.cache;
    pkt_hdr.prot = cur.prot;
    pkt_hdr.lock = cur.lock;
    // The initiator's own AXI ID, in every request: the exclusive-thread identity with the
    // source node (the target NI ignores it for ordinary requests).
    pkt_hdr.axi_id = AXI_ID_MAX_W'(cur.id);
    pkt_hdr.axqos = cur.qos;
    pkt_hdr.atop = cur.atop;
    pkt_hdr.rsvd[SLOT_W-1:0] = cur_amo_r ? ent_rtag_q[ofs_q] : '0;
    pkt_hdr.rsvd[RTAG_GEN_LSB+:GEN_W] = cur_amo_r ? ent_rgen_q[ofs_q] : '0;
  end

  assign pkt_id       = cur.id;
  assign pkt_vc_class = trk_class;
  // A refused exclusive is answered locally like an unmapped request, with SLVERR; an unmapped
  // one is a decode error whatever its shape. The multicast window takes precedence (it lies
  // outside every region): its read and empty-group errors are DECERR, its format refusals
  // SLVERR.
  assign pkt_decerr   = cur.mc_win ? mc_err : (!dec_hit || cur.excl_bad);
  assign pkt_refused  = cur.mc_win ? (IS_WRITE && cur.mc_fmt_bad) : (dec_hit && cur.excl_bad);
  assign pkt_mc       = cur.mc_win && !mc_err;
  assign pkt_mc_set   = mc_set;
  assign pkt_unroll   = fault_map_any;
  assign pkt_bcnt     = pkt_mc ? mc_count : 5'd1;

  always_comb begin
    if (!cur.mc_win) begin
      pkt_err_kind = cur.excl_bad && dec_hit ? ERR_KIND_EXCL : ERR_KIND_DECERR;
    end else if (!IS_WRITE) begin
      pkt_err_kind = ERR_KIND_MCAST_RD;
    end else if (cur.mc_fmt_bad) begin
      pkt_err_kind = ERR_KIND_MCAST_FMT;
    end else begin
      pkt_err_kind = ERR_KIND_MCAST_EMPTY;
    end
  end
  assign pkt_first = (part_q == '0);
  assign pkt_last  = part_last || cur_amo;
  assign pkt_rslot = rslot;

  // trk_hit is used by the bound checker only (a new entry versus a pinned one).
  logic unused_trk_hit;
  assign unused_trk_hit = trk_hit;

endmodule
