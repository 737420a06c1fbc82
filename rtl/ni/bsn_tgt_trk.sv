// bsn_tgt_trk: request tracker and AR/AW issue of the target NI.
// Function: TRK_ENTRIES entries in flops. An accepted packet takes the lowest free entry; the low
// class may take one only while more than HI_RESERVED are free and its count is below lo_cap
// (0 = no cap). Reads are issued with ARID = entry index; writes with AWID = {0, source node id,
// stream}. Writes of one AWID form a chain (head = oldest outstanding, tail = youngest, next
// index per entry): a B is matched against the chain heads by AWID. An exclusive (lock) waits in
// the exclusive stage (bsn_tgt_excl), which gives its ID, AxLOCK and outcome; a write that is not
// issued passes the AW skid buffer marked drop. A B with an exclusive-range ID (entry ID) frees
// its entry directly. Entry fields are written in the cycle after acceptance (exclusives: after
// their resolution) from a registered allocation record; AR and AW leave through skid buffers.
// Latency: acc_valid in cycle t gives ARVALID or AWVALID in t+1 (skid buffer); exclusives in
// t+3 at the earliest. Entry flags are registered; lookups are combinational from the flops.
// Handshakes: acc_valid only while the entry flag of its class and ar_ready / aw_ready are high.
// r_take / b_take consume the looked-up entry; r_last frees a read entry with its last beat.
// drop_go takes a dropped write from the AW skid output (drop_valid, drop_idx).
// An AXI5 atomic is a write entry that, for Load, Swap and Compare, also expects an R (tag =
// rtag): it frees when both responses are taken. Pass-through (AMO_UNIT 0): AWID = AMO_ID_BASE +
// entry index, AWATOP out; with the atomic unit the AW keeps AWID {source node, stream}.
module bsn_tgt_trk
  import bsn_pkg::*;
  import bsn_tgt_pkg::*;
#(
    parameter int unsigned MESH_X       = 4,
    parameter int unsigned MESH_Y       = 4,
    parameter int unsigned TGT_ID_W     = 8,
    parameter int unsigned TRK_ENTRIES  = 32,
    parameter int unsigned HI_RESERVED  = 4,
    parameter bit          EXCL_MON     = 1'b0,
    parameter int unsigned EXCL_ENTRIES = 8,
    parameter bit          AMO_UNIT     = 1'b0   // 1: atomics go to the target NI's atomic unit
) (
    // Clock and synchronous reset
    input  logic                                clk,
    input  logic                                rst,
    // This node's coordinates (straps, constant)
    input  coord_t                              node_x,
    input  coord_t                              node_y,
    // Applied node-bypass fault configuration (static while traffic flows)
    input  byp_cfg_t                            fault_cfg,
    // Low-class outstanding cap (register block, noc_clk); 0 = no cap
    input  logic      [                    7:0] lo_cap,
    // Entry availability per class and skid room, toward the ejection
    output logic                                hi_entry_ok,
    output logic                                lo_entry_ok,
    output logic                                ar_ready,
    output logic                                aw_ready,
    // Accepted request packet
    input  logic                                acc_valid,
    input  logic                                acc_hi,
    input  logic                                acc_write,
    input  req_hdr_t                            acc_hdr,
    // R lookup by ARID (direct), beat taken, last beat taken (frees the entry)
    input  logic      [$clog2(TRK_ENTRIES)-1:0] r_idx,
    output rsp_info_t                           r_info,
    output logic      [         BEAT_OFS_W-1:0] r_beats,
    input  logic                                r_take,
    input  logic                                r_last,
    // B lookup by AWID (oldest outstanding write of that AWID), B taken (frees the entry)
    input  logic      [           TGT_ID_W-1:0] b_id,
    output logic                                b_hit,
    output rsp_info_t                           b_info,
    input  logic                                b_take,
    // AXI AR channel (manager)
    output logic      [           TGT_ID_W-1:0] arid,
    output addr_t                               araddr,
    output logic      [                    7:0] arlen,
    output logic      [                    2:0] arsize,
    output logic      [                    1:0] arburst,
    output logic                                arlock,
    output logic      [                    3:0] arcache,
    output logic      [                    2:0] arprot,
    output logic      [                    3:0] arqos,
    output logic                                arvalid,
    input  logic                                arready,
    // AXI AW channel (manager)
    output logic      [           TGT_ID_W-1:0] awid,
    output addr_t                               awaddr,
    output logic      [                    7:0] awlen,
    output logic      [                    2:0] awsize,
    output logic      [                    1:0] awburst,
    output logic                                awlock,
    output logic      [                    3:0] awcache,
    output logic      [                    2:0] awprot,
    output logic      [                    3:0] awqos,
    output logic      [                    5:0] awatop,
    // Tracker entry of the AW (atomic unit)
    output logic      [$clog2(TRK_ENTRIES)-1:0] aw_idx,
    output logic                                awvalid,
    input  logic                                awready,
    // Dropped write at the AW skid output (not issued; its W burst is drained, B answered OKAY)
    output logic                                drop_valid,
    output logic      [$clog2(TRK_ENTRIES)-1:0] drop_idx,
    input  logic                                drop_go,
    // Tracker entry of each exclusive slot's outstanding exclusive (slot ID translation)
    output logic      [$clog2(TRK_ENTRIES)-1:0] slot_idx   [EXCL_ENTRIES]
);

  localparam int unsigned IdxW = $clog2(TRK_ENTRIES);
  localparam int unsigned CntW = $clog2(TRK_ENTRIES + 1);
  // The top ID bit marks the exclusive range; ordinary AWIDs are {0, source node, stream}.
  localparam int unsigned SrcIdW = TGT_ID_W - 1 - STREAM_W;
  localparam int unsigned CmpW = (CntW > 8) ? CntW : 8;  // lo_cap compare width
  localparam logic [CntW-1:0] CntAll = CntW'(TRK_ENTRIES);
  localparam logic [CntW-1:0] CntReserved = CntW'(HI_RESERVED);
  // Pass-through atomics: {1, 0, 1, entry}, apart from every ordinary ID ({0, ...}), the
  // exclusive slot IDs ({1, 0, 0, slot}) and the entry IDs ({1, 1, entry}); a B with it names
  // its entry directly, as an entry ID does.
  localparam logic [TGT_ID_W-1:0] AmoIdBase = (TGT_ID_W'(1) << (TGT_ID_W - 1)) |
                                              (TGT_ID_W'(1) << (TGT_ID_W - 3));

  if (TRK_ENTRIES < 2) begin : g_bad_entries
    $error("bsn_tgt_trk: TRK_ENTRIES must be at least 2");
  end
  if (IdxW > TGT_ID_W - 2) begin : g_bad_arid
    $error("bsn_tgt_trk: the entry index does not fit TGT_ID_W - 2 bits (entry IDs)");
  end
  if (HI_RESERVED < 1 || HI_RESERVED >= TRK_ENTRIES) begin : g_bad_reserved
    $error("bsn_tgt_trk: HI_RESERVED must be in 1 .. TRK_ENTRIES-1");
  end
  if (STREAM_W + 1 >= TGT_ID_W) begin : g_bad_awid_stream
    $error("bsn_tgt_trk: AWID {source node, stream} does not fit TGT_ID_W");
  end else if (MESH_X * MESH_Y > (1 << SrcIdW)) begin : g_bad_awid
    $error("bsn_tgt_trk: source node id of the AWID does not fit TGT_ID_W - STREAM_W bits");
  end
  if (!AMO_UNIT && (IdxW > TGT_ID_W - 3)) begin : g_bad_amo_id
    $error(
        "bsn_tgt_trk: the entry index does not fit the pass-through atomic IDs {1, 0, 1, entry}"
    );
  end

  // AR and AW skid buffer payload
  typedef struct packed {
    logic [TGT_ID_W-1:0] id;
    addr_t               addr;
    logic [7:0]          len;
    logic [2:0]          size;
    logic [1:0]          burst;
    logic                lock;
    logic [3:0]          cache;
    logic [2:0]          prot;
    logic [3:0]          qos;
    logic                drop;   // write not issued: drained at the skid output
    logic [5:0]          atop;
    logic [IdxW-1:0]     idx;
  } ax_t;

  // Allocation record, written into the entry in the cycle after acceptance
  typedef struct packed {
    logic [IdxW-1:0]     idx;
    logic                write;
    logic                chain;  // write that joins the ordering chain of its AWID
    logic                hi;
    rsp_info_t           info;
    logic [TGT_ID_W-1:0] awid;
    logic                rpend;  // an R is expected (read, or atomic Load, Swap, Compare)
    logic [RTAG_W-1:0]   rtag;   // {gen, tag} of the read response
  } alloc_rec_t;

  // Free vector and counts
  logic       [TRK_ENTRIES-1:0] free_q;
  logic       [TRK_ENTRIES-1:0] free_d;
  logic       [       CntW-1:0] free_cnt_q;
  logic       [       CntW-1:0] free_cnt_d;
  logic       [       CntW-1:0] lo_cnt_q;
  logic       [       CntW-1:0] lo_cnt_d;
  logic                         hi_ok_q;
  logic                         lo_room_q;
  logic                         lo_cap_ok_q;
  logic       [       IdxW-1:0] alloc_idx_w;
  logic                         alloc;
  // Allocation record
  logic                         rec_valid_q;
  alloc_rec_t                   rec_q;
  alloc_rec_t                   rec_d;
  logic       [   TGT_ID_W-1:0] acc_awid;
  node_id_t                     acc_src_node;
  // Entry table (flops)
  rsp_info_t                    ent_info_q                 [TRK_ENTRIES];
  logic       [TRK_ENTRIES-1:0] ent_hi_q;
  logic       [TRK_ENTRIES-1:0] ent_head_q;
  logic       [TRK_ENTRIES-1:0] ent_tail_q;
  logic       [   TGT_ID_W-1:0] ent_awid_q                 [TRK_ENTRIES];
  logic       [       IdxW-1:0] ent_next_q                 [TRK_ENTRIES];
  logic       [ BEAT_OFS_W-1:0] ent_beats_q                [TRK_ENTRIES];
  logic       [     RTAG_W-1:0] ent_rtag_q                 [TRK_ENTRIES];
  logic       [TRK_ENTRIES-1:0] ent_rpend_q;  // R expected
  logic       [TRK_ENTRIES-1:0] ent_bpend_q;  // B expected
  logic       [TRK_ENTRIES-1:0] free_now;
  logic                         r_frees;
  logic                         b_frees;
  logic                         acc_amo;
  logic       [   TGT_ID_W-1:0] acc_aw_id;
  // Lookups and frees
  logic       [TRK_ENTRIES-1:0] b_match;
  logic       [       IdxW-1:0] b_next_idx;
  logic                         b_has_next;
  logic                         rec_write;
  logic       [TRK_ENTRIES-1:0] ent_head_d;
  logic       [TRK_ENTRIES-1:0] ent_tail_d;
  logic       [TRK_ENTRIES-1:0] r_free_oh;
  logic       [TRK_ENTRIES-1:0] b_free_oh;
  logic       [TRK_ENTRIES-1:0] tail_match;
  logic                         rec_appends;
  logic                         r_free;
  logic                         b_free;
  logic                         r_free_lo;
  logic                         b_free_lo;
  // Skid buffers
  ax_t                          ar_in;
  ax_t                          aw_in;
  ax_t                          ar_out;
  ax_t                          aw_out;
  logic                         aw_skid_valid;
  logic                         aw_skid_pop;
  // Exclusive stage
  logic                         acc_excl;
  logic                         xs_busy;
  logic                         xs_pt_wr_busy;
  logic                         xs_res;
  logic                         xs_write;
  logic                         xs_excl_id;
  logic       [   TGT_ID_W-1:0] xs_id;
  logic                         xs_lock;
  logic                         xs_drop;
  logic                         xs_chain;
  logic                         xs_exok;
  ax_t                          xs_ax_q;
  ax_t                          xs_ax;
  logic                         ar_skid_ready;
  logic                         aw_skid_ready;
  logic       [TRK_ENTRIES-1:0] ent_free_oh;
  logic       [       CntW-1:0] wr_cnt_q;
  logic       [       CntW-1:0] wr_cnt_d;
  logic                         wr_none_q;
  logic                         b_direct;
  logic                         unused_acc_hdr;
  node_id_t                     unused_src_node;
  logic                         unused_ar_amo;

  // ---------------------------------------------------------------------------------------------
  // Allocation: lowest free entry (priority encoder over the free vector flops)
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    alloc_idx_w = '0;
    for (int i = TRK_ENTRIES - 1; i >= 0; i--) begin
      if (free_q[i]) begin
        alloc_idx_w = IdxW'(i);
      end
    end
  end

  assign alloc  = acc_valid;
  assign r_free = r_take && r_last;
  assign b_free = b_take && b_hit;

  // The B match vector is one-hot (one head per AWID), so it is the free vector of the B
  // directly, without the encode and decode of its index.
  always_comb begin
    r_free_oh        = '0;
    r_free_oh[r_idx] = r_free;
  end

  assign b_free_oh = b_take ? b_match : '0;

  // An entry frees with its last expected response: an atomic that expects R and B frees with
  // the later of the two, or once when both are taken in one cycle (counted by the R then).
  always_comb begin
    for (int i = 0; i < TRK_ENTRIES; i++) begin
      free_now[i] = (r_free_oh[i] && !(ent_bpend_q[i] && !b_free_oh[i])) ||
                    (b_free_oh[i] && !(ent_rpend_q[i] && !r_free_oh[i]));
    end
  end

  assign r_frees = r_free && !(ent_bpend_q[r_idx] && !b_free_oh[r_idx]);
  assign b_frees = b_free && ((b_match & ent_rpend_q & ~r_free_oh) == '0) &&
                   ((b_match & r_free_oh) == '0);

  always_comb begin
    free_d = (free_q | free_now);
    if (alloc) begin
      free_d[alloc_idx_w] = 1'b0;
    end
  end

  assign r_free_lo = r_frees && !ent_hi_q[r_idx];
  // One-hot select of the class of the B's entry, not through its encoded index.
  assign b_free_lo = b_frees && ((b_match & ~ent_hi_q) != '0);

  always_comb begin
    free_cnt_d = free_cnt_q + CntW'(r_frees) + CntW'(b_frees) - CntW'(alloc);
  end

  always_comb begin
    lo_cnt_d = lo_cnt_q + CntW'(alloc && !acc_hi) - CntW'(r_free_lo) - CntW'(b_free_lo);
  end

  // Expected responses per entry, set from the allocation record.
  always_ff @(posedge clk) begin
    if (rst) begin
      ent_rpend_q <= '0;
      ent_bpend_q <= '0;
    end else begin
      ent_rpend_q <= ent_rpend_q & ~r_free_oh;
      ent_bpend_q <= ent_bpend_q & ~b_free_oh;
      if (rec_valid_q) begin
        ent_rpend_q[rec_q.idx] <= rec_q.rpend;
        ent_bpend_q[rec_q.idx] <= rec_q.write;
      end
    end
  end

  // Class flags registered from the next counts, so acceptance sees flops only. lo_cap is
  // sampled one cycle late, which only delays the effect of a new cap by a cycle.
  always_ff @(posedge clk) begin
    if (rst) begin
      free_q      <= '1;
      free_cnt_q  <= CntAll;
      lo_cnt_q    <= '0;
      hi_ok_q     <= 1'b1;
      lo_room_q   <= 1'b1;
      lo_cap_ok_q <= 1'b0;
    end else begin
      free_q      <= free_d;
      free_cnt_q  <= free_cnt_d;
      lo_cnt_q    <= lo_cnt_d;
      hi_ok_q     <= (free_cnt_d != '0);
      lo_room_q   <= (free_cnt_d > CntReserved);
      lo_cap_ok_q <= (lo_cap == '0) || (CmpW'(lo_cnt_d) < CmpW'(lo_cap));
    end
  end

  assign hi_entry_ok = hi_ok_q;
  assign lo_entry_ok = lo_room_q && lo_cap_ok_q;

  // ---------------------------------------------------------------------------------------------
  // Allocation record: response fields and AWID of the accepted packet
  // ---------------------------------------------------------------------------------------------
  // Source node id = src_y * MESH_X + src_x: a multiply by a constant.
  assign acc_src_node = node_id_t'(acc_hdr.rt.src_y) * node_id_t'(MESH_X) +
                        node_id_t'(acc_hdr.rt.src_x);
  assign acc_awid = {1'b0, SrcIdW'(acc_src_node), acc_hdr.txn.stream};
  assign acc_amo = acc_write && (acc_hdr.rt.pkt_type == PKT_ATOMIC_REQ);
  // AWID issued and chained: pass-through atomics get their own ID range.
  assign acc_aw_id = (acc_amo && !AMO_UNIT) ? (AmoIdBase | TGT_ID_W'(alloc_idx_w)) : acc_awid;

  always_comb begin
    rec_d.idx = alloc_idx_w;
    rec_d.write = acc_write;
    rec_d.hi = acc_hi;
    rec_d.info.src_x = acc_hdr.rt.src_x;
    rec_d.info.src_y = acc_hdr.rt.src_y;
    rec_d.info.route =
        bsn_byp_pkg::first_hop_route(node_x, node_y, acc_hdr.rt.src_x, acc_hdr.rt.src_y, fault_cfg);
    rec_d.info.tag = acc_hdr.txn.tag;
    rec_d.info.gen = acc_hdr.txn.gen;
    rec_d.info.stream = acc_hdr.txn.stream;
    rec_d.info.qos = acc_hdr.rt.qos;
    rec_d.info.exok = 1'b0;
    rec_d.chain = acc_write;
    rec_d.awid = acc_aw_id;
    rec_d.rpend = !acc_write || (acc_amo && acc_hdr.atop[5]);
    rec_d.rtag = acc_write ? acc_hdr.rsvd[RTAG_W-1:0] : {acc_hdr.txn.gen, acc_hdr.txn.tag};
  end

  // The record of an exclusive is written when the exclusive stage resolves it (no acceptance
  // meanwhile, so the record register still holds it), with its chain membership and flags.
  always_ff @(posedge clk) begin
    if (rst) begin
      rec_valid_q <= 1'b0;
    end else begin
      rec_valid_q <= (alloc && !acc_excl) || xs_res;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc) begin
      rec_q <= rec_d;
    end else if (xs_res) begin
      rec_q.chain     <= xs_chain;
      rec_q.info.exok <= xs_exok;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Write ordering chains. The record appends after the tail of its AWID; a tail that frees in
  // this cycle (its B is taken) does not count, so the record then becomes the head itself.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int i = 0; i < TRK_ENTRIES; i++) begin
      tail_match[i] = ent_tail_q[i] && (ent_awid_q[i] == rec_q.awid) && !b_free_oh[i];
    end
  end

  assign rec_write   = rec_valid_q && rec_q.write && rec_q.chain;
  assign rec_appends = rec_write && (tail_match != '0);

  // B lookup: parallel compare against the chain heads (at most one head per AWID). The match
  // vector is one-hot; the entry's fields and its successor are AND-OR selected with it, so no
  // index is encoded on this path.
  // A B with an exclusive-range ID carries the entry index (entry ID, translated from a slot ID
  // ahead of the B skid buffer, or a local B): it names its entry directly.
  assign b_direct    = b_id[TGT_ID_W-1];

  always_comb begin
    for (int i = 0; i < TRK_ENTRIES; i++) begin
      if (b_direct) begin
        b_match[i] = !free_q[i] && (b_id[IdxW-1:0] == IdxW'(i));
      end else begin
        b_match[i] = ent_head_q[i] && (ent_awid_q[i] == b_id);
      end
    end
  end

  always_comb begin
    b_info     = '0;
    b_next_idx = '0;
    for (int i = 0; i < TRK_ENTRIES; i++) begin
      b_info     = rsp_info_t'(b_info | (b_match[i] ? ent_info_q[i] : '0));
      b_next_idx = b_next_idx | (b_match[i] ? ent_next_q[i] : '0);
    end
  end

  assign b_hit      = (b_match != '0);
  // A B that names its entry directly (entry ID) belongs to no chain: no successor.
  assign b_has_next = !b_direct && ((b_match & ~ent_tail_q) != '0);
  // R lookup: the entry's fields with the tag of its read response (rtag for an atomic).
  always_comb begin
    r_info     = ent_info_q[r_idx];
    r_info.tag = ent_rtag_q[r_idx][TAG_W-1:0];
    r_info.gen = ent_rtag_q[r_idx][RTAG_GEN_LSB+:GEN_W];
  end
  assign r_beats = ent_beats_q[r_idx];

  // Head and tail flags. A freed write passes the head to its successor; an appended record
  // takes the tail from its predecessor. The successor of the freed entry is never the record
  // (its link is written in this same cycle), so the two head updates touch different entries.
  always_comb begin
    ent_head_d = ent_head_q & ~b_free_oh;
    ent_tail_d = ent_tail_q & ~b_free_oh;
    if (b_take && b_has_next) begin
      ent_head_d[b_next_idx] = 1'b1;
    end
    if (rec_write) begin
      ent_tail_d            = ent_tail_d & ~tail_match;
      ent_head_d[rec_q.idx] = !rec_appends;
      ent_tail_d[rec_q.idx] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      ent_head_q <= '0;
      ent_tail_q <= '0;
    end else begin
      ent_head_q <= ent_head_d;
      ent_tail_q <= ent_tail_d;
    end
  end

  // Entry fields: datapath, written from the record; next link written on append.
  always_ff @(posedge clk) begin
    if (rec_valid_q) begin
      ent_info_q[rec_q.idx] <= rec_q.info;
      ent_hi_q[rec_q.idx]   <= rec_q.hi;
      ent_awid_q[rec_q.idx] <= rec_q.awid;
      ent_rtag_q[rec_q.idx] <= rec_q.rtag;
    end
    for (int i = 0; i < TRK_ENTRIES; i++) begin
      if (rec_write && tail_match[i]) begin
        ent_next_q[i] <= rec_q.idx;
      end
    end
  end

  // R beats returned per entry: the beat offset of the next response packet of that read.
  always_ff @(posedge clk) begin
    if (rec_valid_q) begin
      ent_beats_q[rec_q.idx] <= '0;
    end
    if (r_take) begin
      ent_beats_q[r_idx] <= ent_beats_q[r_idx] + BEAT_OFS_W'(1);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // AR and AW issue through skid buffers (registered valid, payload and ready)
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    ar_in.id    = TGT_ID_W'(alloc_idx_w);
    ar_in.addr  = acc_hdr.addr;
    ar_in.len   = 8'(acc_hdr.len);
    ar_in.size  = acc_hdr.size;
    ar_in.burst = acc_hdr.burst;
    ar_in.lock  = acc_hdr.lock;
    ar_in.cache = acc_hdr.cache;
    ar_in.prot  = acc_hdr.prot;
    ar_in.qos   = acc_hdr.axqos;
    ar_in.drop  = 1'b0;
    ar_in.atop  = '0;
    ar_in.idx   = alloc_idx_w;
    aw_in       = ar_in;
    aw_in.id    = acc_aw_id;
    aw_in.atop  = acc_amo ? acc_hdr.atop : '0;
  end

  // ---------------------------------------------------------------------------------------------
  // Exclusive stage: an accepted exclusive waits here for its ID and outcome; no packet is
  // accepted meanwhile, and none while a pass-through exclusive write is outstanding (writes).
  // ---------------------------------------------------------------------------------------------
  assign acc_excl    = acc_valid && acc_hdr.lock;
  assign ent_free_oh = r_free_oh | b_free_oh;

  // Write entries whose record is written (issued or dropped, not yet answered).
  always_comb begin
    wr_cnt_d = wr_cnt_q + CntW'(rec_valid_q && rec_q.write) - CntW'(b_free);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      wr_cnt_q  <= '0;
      wr_none_q <= 1'b1;
    end else begin
      wr_cnt_q  <= wr_cnt_d;
      wr_none_q <= (wr_cnt_d == '0);
    end
  end

  always_ff @(posedge clk) begin
    if (acc_excl) begin
      xs_ax_q <= acc_write ? aw_in : ar_in;
    end
  end

  always_comb begin
    xs_ax      = xs_ax_q;
    xs_ax.lock = xs_lock;
    xs_ax.drop = xs_drop;
    if (xs_excl_id) begin
      xs_ax.id = xs_id;
    end
  end

  bsn_tgt_excl #(
      .EXCL_MON    (EXCL_MON),
      .EXCL_ENTRIES(EXCL_ENTRIES),
      .TRK_ENTRIES (TRK_ENTRIES),
      .TGT_ID_W    (TGT_ID_W)
  ) u_excl (
      .clk        (clk),
      .rst        (rst),
      .acc_valid  (acc_valid),
      .acc_write  (acc_write),
      .acc_hdr    (acc_hdr),
      .acc_idx    (alloc_idx_w),
      .ent_free_oh(ent_free_oh),
      .wr_none    (wr_none_q),
      .ar_room    (ar_skid_ready),
      .aw_room    (aw_skid_ready),
      .stage_busy (xs_busy),
      .pt_wr_busy (xs_pt_wr_busy),
      .res_valid  (xs_res),
      .res_write  (xs_write),
      .res_excl_id(xs_excl_id),
      .res_id     (xs_id),
      .res_lock   (xs_lock),
      .res_drop   (xs_drop),
      .res_chain  (xs_chain),
      .res_exok   (xs_exok),
      .slot_idx   (slot_idx)
  );

  assign ar_ready = ar_skid_ready && !xs_busy;
  assign aw_ready = aw_skid_ready && !xs_busy && !xs_pt_wr_busy;

  bsn_skid_buf #(
      .WIDTH($bits(ax_t))
  ) u_ar_skid (
      .clk      (clk),
      .rst      (rst),
      .in_valid ((acc_valid && !acc_write && !acc_excl) || (xs_res && !xs_write)),
      .in_ready (ar_skid_ready),
      .in_data  (xs_res ? xs_ax : ar_in),
      .out_valid(arvalid),
      .out_ready(arready),
      .out_data (ar_out)
  );

  bsn_skid_buf #(
      .WIDTH($bits(ax_t))
  ) u_aw_skid (
      .clk      (clk),
      .rst      (rst),
      .in_valid ((acc_valid && acc_write && !acc_excl) || (xs_res && xs_write)),
      .in_ready (aw_skid_ready),
      .in_data  (xs_res ? xs_ax : aw_in),
      .out_valid(aw_skid_valid),
      .out_ready(aw_skid_pop),
      .out_data (aw_out)
  );

  // A dropped write leaves the skid output without an AW handshake, when drop_go allows.
  assign awvalid = aw_skid_valid && !aw_out.drop;
  assign aw_skid_pop = aw_out.drop ? drop_go : awready;
  assign drop_valid = aw_skid_valid && aw_out.drop;
  assign drop_idx = aw_out.id[IdxW-1:0];

  assign arid = ar_out.id;
  assign araddr = ar_out.addr;
  assign arlen = ar_out.len;
  assign arsize = ar_out.size;
  assign arburst = ar_out.burst;
  assign arlock = ar_out.lock;
  assign arcache = ar_out.cache;
  assign arprot = ar_out.prot;
  assign arqos = ar_out.qos;
  assign awid = aw_out.id;
  assign awaddr = aw_out.addr;
  assign awlen = aw_out.len;
  assign awsize = aw_out.size;
  assign awburst = aw_out.burst;
  assign awlock = aw_out.lock;
  assign awcache = aw_out.cache;
  assign awprot = aw_out.prot;
  assign awqos = aw_out.qos;
  assign awatop = aw_out.atop;
  assign aw_idx = aw_out.idx;

  // Header fields the tracker does not use (routing of the request, reserved bits), and node id
  // bits above the AWID's source field (zero in the shipped configurations; checker).
  assign unused_acc_hdr  = ^{acc_hdr.rsvd, acc_hdr.rt.vnet, acc_hdr.rt.pkt_type, acc_hdr.rt.dst_x,
                            acc_hdr.rt.dst_y, acc_hdr.rt.route, acc_hdr.rt.mcast,
                            acc_hdr.rt.hpar, acc_hdr.txn.rsvd, acc_hdr.txn.tpar,
                            ar_out.drop};
  assign unused_src_node = acc_src_node;
  // AR carries no AWATOP and needs no entry sideband (ARID is the entry index).
  assign unused_ar_amo = ^{ar_out.atop, ar_out.idx};

endmodule
