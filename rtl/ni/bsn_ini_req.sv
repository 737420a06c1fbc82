// Request path of one direction of the initiator NI (instantiated for AR and for AW).
//
// Function: takes AXI address requests into a two-entry input FIFO, decodes the address,
// looks the ID up in the direction's ID tracker, splits INCR bursts into parts of at most
// MAX_PKT_BEATS beats, and offers one part per cycle for reorder-slot allocation together with
// its request header (tag = the offered slot, stream = the tracker entry). Part 0 carries the
// address as issued, part k the address of beat 16k; only the page offset (bits [11:0]) changes,
// since a burst never crosses 4 KB, so the increment is a registered 12-bit add.
// Latency: a request accepted at edge t0 offers its first part in cycle t0..t0+1; each further
// part one cycle after its predecessor was granted.
// Handshakes: ax_valid/ax_ready (AXI; ax_ready is the FIFO's registered full flag, inverted).
// alloc_req is high when a part can be allocated (tracker entry available, queue space); the part
// is taken in a cycle with alloc_gnt, which the allocator raises only with alloc_req. pkt_* are
// valid with alloc_req. The ID tracker counts all parts of a request at its first part.
module bsn_ini_req #(
    parameter int unsigned                         MESH_X         = 4,
    parameter int unsigned                         X              = 0,
    parameter int unsigned                         Y              = 0,
    parameter int unsigned                         AXI_ID_W       = 8,
    parameter int unsigned                         ROB_ENTRIES    = 64,
    parameter int unsigned                         ID_TRK_ENTRIES = 16,
    parameter bit                                  IS_WRITE       = 1'b0,
    parameter int unsigned                         NUM_REGIONS    = 2,
    parameter bsn_pkg::region_t  [NUM_REGIONS-1:0] REGION_TABLE   = '0,
    parameter int unsigned                         NUM_MEM        = 4,
    parameter bsn_pkg::node_id_t [    NUM_MEM-1:0] MEM_NODES      = '0,
    parameter int unsigned                         SLOT_W         = $clog2(ROB_ENTRIES),
    parameter int unsigned                         STREAM_IDX_W   = $clog2(ID_TRK_ENTRIES)
) (
    // Clock and synchronous reset
    input  logic                                 clk,
    input  logic                                 rst,
    // AXI address channel (AR or AW)
    input  logic                                 ax_valid,
    output logic                                 ax_ready,
    input  logic              [    AXI_ID_W-1:0] ax_id,
    input  bsn_pkg::addr_t                       ax_addr,
    input  logic              [             7:0] ax_len,
    input  logic              [             2:0] ax_size,
    input  logic              [             1:0] ax_burst,
    input  logic                                 ax_lock,
    input  logic              [             3:0] ax_cache,
    input  logic              [             2:0] ax_prot,
    input  logic              [             3:0] ax_qos,
    output logic                                 ax_accept,     // AXI handshake in this cycle
    // Space in the queue a part enters, per request VC class (normal, high)
    input  logic              [             1:0] q_full,
    // Slot allocation
    output logic                                 alloc_req,
    input  logic                                 alloc_gnt,
    input  logic              [      SLOT_W-1:0] alloc_slot,    // offered reorder slot (the tag)
    // Part descriptor, valid with alloc_req
    output bsn_pkg::req_hdr_t                    pkt_hdr,
    output logic              [    AXI_ID_W-1:0] pkt_id,
    output logic                                 pkt_vc_class,  // 0: VC_REQ_NORMAL, 1: VC_REQ_HIGH
    output logic                                 pkt_decerr,    // unmapped: no network traffic
    output logic                                 pkt_first,     // first part of the request
    output logic                                 pkt_last,      // last part of the request
    // Retirement of a reorder slot of this direction
    input  logic                                 retire_valid,
    input  logic              [STREAM_IDX_W-1:0] retire_stream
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
  } ax_t;

  localparam int unsigned AxW = $bits(ax_t);

  // -----------------------------------------------------------------------------------------
  // Input FIFO (registered ax_ready)
  // -----------------------------------------------------------------------------------------
  ax_t  ax_in;
  ax_t  cur;
  logic cur_valid;
  logic cur_pop;

  assign ax_in = '{
          id: ax_id,
          addr: ax_addr,
          len: ax_len,
          size: ax_size,
          burst: ax_burst,
          lock: ax_lock,
          cache: ax_cache,
          prot: ax_prot,
          qos: ax_qos
      };

  // A two-entry FIFO rather than a register slice: the pop (the grant of the last part, late in
  // the cycle) moves a read pointer only, and no request register has its enable on that path.
  logic                   in_full;
  logic                   in_empty;
  logic [$clog2(2+1)-1:0] unused_in_count;

  bsn_fifo #(
      .WIDTH(AxW),
      .DEPTH(2)
  ) u_in_fifo (
      .clk      (clk),
      .rst      (rst),
      .push     (ax_valid && !in_full),
      .push_data(ax_in),
      .full     (in_full),
      .pop      (cur_pop),
      .pop_data (cur),
      .empty    (in_empty),
      .count    (unused_in_count)
  );

  assign ax_ready  = !in_full;
  assign cur_valid = !in_empty;
  assign ax_accept = ax_valid && ax_ready;

  // -----------------------------------------------------------------------------------------
  // Decode (combinational; registered with the header in the injection queue)
  // -----------------------------------------------------------------------------------------
  logic   dec_hit;
  coord_t dec_x;
  coord_t dec_y;
  port_e  dec_route;

  bsn_ini_decode #(
      .MESH_X      (MESH_X),
      .X           (X),
      .Y           (Y),
      .NUM_REGIONS (NUM_REGIONS),
      .REGION_TABLE(REGION_TABLE),
      .NUM_MEM     (NUM_MEM),
      .MEM_NODES   (MEM_NODES)
  ) u_decode (
      .addr (cur.addr),
      .hit  (dec_hit),
      .dst_x(dec_x),
      .dst_y(dec_y),
      .route(dec_route)
  );

  // -----------------------------------------------------------------------------------------
  // Burst splitting
  // -----------------------------------------------------------------------------------------
  logic  [ PartIdxW-1:0] part_q;  // index of the part offered now
  logic  [ PartIdxW-1:0] part_d;
  logic  [ PageOfsW-1:0] next_ofs_q;  // page offset of part part_q when part_q > 0
  logic  [ PageOfsW-1:0] next_ofs_d;
  logic  [ PageOfsW-1:0] aligned_ofs;
  logic  [ PageOfsW-1:0] part_step;
  logic  [ PageOfsW-1:0] ofs_base;
  logic                  part_last;
  logic  [PKT_LEN_W-1:0] part_len;
  addr_t                 part_addr;

  assign part_last   = (part_q == cur.len[7:4]);
  assign part_len    = part_last ? cur.len[3:0] : PKT_LEN_W'(MAX_PKT_BEATS - 1);

  // Beat 16k of an INCR burst is at aligned(addr, size) + 16k * 2^size.
  assign aligned_ofs = cur.addr[PageOfsW-1:0] & ~((PageOfsW'(1) << cur.size) - PageOfsW'(1));
  assign part_step   = PartStepBase << cur.size;
  assign ofs_base    = (part_q == '0) ? aligned_ofs : next_ofs_q;
  assign next_ofs_d  = ofs_base + part_step;

  always_comb begin
    part_addr = cur.addr;
    if (part_q != '0 && cur.burst == BURST_INCR) begin
      part_addr[PageOfsW-1:0] = next_ofs_q;
    end
  end

  always_comb begin
    part_d = part_q;
    if (alloc_gnt) begin
      part_d = part_last ? '0 : part_q + PartIdxW'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      part_q <= '0;
    end else begin
      part_q <= part_d;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_gnt) begin
      next_ofs_q <= next_ofs_d;
    end
  end

  // The request leaves the input FIFO with its last part.
  assign cur_pop = alloc_gnt && part_last;

  // -----------------------------------------------------------------------------------------
  // ID tracker
  // -----------------------------------------------------------------------------------------
  logic                    trk_ok;
  logic                    trk_hit;
  logic [STREAM_IDX_W-1:0] trk_idx;
  logic                    trk_class;
  logic                    qos_class;

  // QoS level = AxQOS[3:2]; levels 2 and 3 form the high class.
  assign qos_class = cur.qos[3];

  // The entry counts every part of a request from the allocation of its first part: allocated
  // slots (at most ROB_ENTRIES) plus the parts still to come (at most 15).
  logic       trk_alloc;
  logic [4:0] trk_alloc_cnt;

  assign trk_alloc     = alloc_gnt && (part_q == '0);
  assign trk_alloc_cnt = {1'b0, cur.len[7:4]} + 5'd1;

  bsn_ini_id_trk #(
      .ENTRIES (ID_TRK_ENTRIES),
      .ID_W    (AXI_ID_W),
      .MAX_OUTS(ROB_ENTRIES + MAX_PKT_BEATS - 1),
      .IDX_W   (STREAM_IDX_W)
  ) u_id_trk (
      .clk          (clk),
      .rst          (rst),
      .lk_id        (cur.id),
      .lk_class     (qos_class),
      .lk_ok        (trk_ok),
      .lk_hit       (trk_hit),
      .lk_idx       (trk_idx),
      .lk_vc_class  (trk_class),
      .alloc_valid  (trk_alloc),
      .alloc_cnt    (trk_alloc_cnt),
      .retire_valid (retire_valid),
      .retire_stream(retire_stream)
  );

  // -----------------------------------------------------------------------------------------
  // Allocation request: an unmapped read needs no queue entry, every write needs one (its W
  // beats are drained through the write queue).
  // -----------------------------------------------------------------------------------------
  logic needs_queue;

  assign needs_queue = IS_WRITE || dec_hit;
  assign alloc_req   = cur_valid && trk_ok && !(needs_queue && q_full[trk_class]);

  // -----------------------------------------------------------------------------------------
  // Header of the part
  // -----------------------------------------------------------------------------------------
  always_comb begin
    pkt_hdr                              = '0;
    pkt_hdr.rt.pkt_type                  = IS_WRITE ? PKT_WR_REQ : PKT_RD_REQ;
    pkt_hdr.rt.vnet                      = VNET_REQ;
    pkt_hdr.rt.qos                       = cur.qos[3:2];
    pkt_hdr.rt.route                     = dec_route;
    pkt_hdr.rt.dst_x                     = dec_x;
    pkt_hdr.rt.dst_y                     = dec_y;
    pkt_hdr.rt.src_x                     = coord_t'(X);
    pkt_hdr.rt.src_y                     = coord_t'(Y);
    pkt_hdr.rt.mcast                     = 1'b0;
    pkt_hdr.rt.poison                    = 1'b0;
    pkt_hdr.txn.tag[SLOT_W-1:0]          = alloc_slot;
    pkt_hdr.txn.stream[STREAM_IDX_W-1:0] = trk_idx;
    pkt_hdr.addr                         = part_addr;
    pkt_hdr.len                          = part_len;
    pkt_hdr.size                         = cur.size;
    pkt_hdr.burst                        = axi_burst_e'(cur.burst);
    pkt_hdr.cache                        = cur.cache;
    pkt_hdr.prot                         = cur.prot;
    pkt_hdr.lock                         = cur.lock;
    pkt_hdr.axqos                        = cur.qos;
  end

  assign pkt_id       = cur.id;
  assign pkt_vc_class = trk_class;
  assign pkt_decerr   = !dec_hit;
  assign pkt_first    = (part_q == '0);
  assign pkt_last     = part_last;

  // trk_hit is used by the bound checker only (a new entry versus a pinned one).
  logic unused_trk_hit;
  assign unused_trk_hit = trk_hit;

endmodule
