// bsn_tgt_amo: atomic unit of the target NI, on the AXI manager bus between the tracker, write
// data buffer and response path (internal port) and the subordinate (external port).
// Function: ordinary AR, AW and W pass through multiplexers, R and B as wires. An internal AW with
// AWATOP takes one of SLOTS slots with its W beats (a route FIFO steers each internal W burst in
// internal AW order). In intake order each atomic issues one external read (ARID = its tracker
// entry) once its page (addr[39:12]) is free of earlier atomics and every ordinary external write
// has its B; the R beat goes on as the atomic's R (consumed for AtomicStore) and through
// bsn_tgt_amo_alu; the new value is written with the atomic's own AWID (WSTRB 0 when nothing is
// to change), and its B goes on as the atomic's B. From intake to that B, internal AR and AW to
// the page wait. An external AW or AR, once presented, keeps its source until its handshake.
// Latency: internal AW (last W beat in) to external ARVALID 2 cycles; external R handshake to
// the write's AWVALID 5 (capture, A1, A2, A3, write queue); the unit's AR and AW win their
// multiplexers. Throughput: one ALU operation per cycle, SLOTS atomics in flight.
// Handshakes: AXI valid/ready on both ports; W bursts follow AW order on each port.
// Poison: RPOISON and an ordinary write's WPOISON pass; the unit's write is poisoned on every
// granule when any W beat of the atomic or any beat of its read was poisoned.
module bsn_tgt_amo #(
    parameter int unsigned DATA_W      = 128,
    parameter int unsigned TGT_ID_W    = 8,
    parameter int unsigned TRK_ENTRIES = 32,
    parameter int unsigned SLOTS       = 4,
    parameter int unsigned IDX_W       = $clog2(TRK_ENTRIES)
) (
    // Clock and synchronous reset
    input logic                      clk,
    input logic                      rst,
    // Internal port (tracker, write data buffer, response path) and the AW's tracker entry
          bsn_axi_if.sub             int_axi,
    input logic          [IDX_W-1:0] int_aw_idx,
    // External port toward the subordinate
          bsn_axi_if.mgr             ext_axi
);
  import bsn_pkg::*;

  localparam int unsigned DataB = DATA_W / 8;
  localparam int unsigned LaneW = $clog2(DataB);
  localparam int unsigned SlotW = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int unsigned PageLsb = 12;  // bursts never cross 4 KB
  localparam int unsigned PageW = ADDR_W - PageLsb;
  localparam int unsigned RouteDepth = 8;
  localparam int unsigned WsrcDepth = 4;
  localparam int unsigned OwCntW = $clog2(TRK_ENTRIES + 1) + 1;
  localparam int unsigned PoisonW = bsn_ras_pkg::grans(DATA_W);

  if (DATA_W != 64 && DATA_W != 128) begin : g_bad_w
    $error("bsn_tgt_amo: DATA_W must be 64 or 128");
  end
  if (SLOTS < 2 || SLOTS > 8) begin : g_bad_slots
    $error("bsn_tgt_amo: SLOTS must be 2 to 8");
  end
  if (IDX_W > TGT_ID_W) begin : g_bad_idx
    $error("bsn_tgt_amo: the tracker entry (ARID) does not fit TGT_ID_W");
  end

  typedef enum logic [2:0] {
    S_IDLE  = 3'd0,  // free
    S_WDATA = 3'd1,  // taking its W beats
    S_READY = 3'd2,  // waiting to issue its read
    S_RD    = 3'd3,  // read issued, waiting for R
    S_ALU   = 3'd4,  // in the ALU pipeline
    S_WR    = 3'd5,  // result ready, waiting to issue its write
    S_B     = 3'd6   // write issued, waiting for B
  } slot_st_e;

  typedef logic [SlotW-1:0] slot_t;
  typedef logic [PageW-1:0] page_t;

  // ---------------------------------------------------------------------------------------------
  // Slot state
  // ---------------------------------------------------------------------------------------------
  slot_st_e [SLOTS-1:0] st_q;
  slot_st_e [SLOTS-1:0] st_d;
  logic [SLOTS-1:0][IDX_W-1:0] idx_q;
  logic [SLOTS-1:0][TGT_ID_W-1:0] awid_q;
  addr_t [SLOTS-1:0] addr_q;
  logic [SLOTS-1:0][5:0] atop_q;
  logic [SLOTS-1:0][3:0] cache_q;
  logic [SLOTS-1:0][2:0] prot_q;
  logic [SLOTS-1:0][3:0] qos_q;
  logic [SLOTS-1:0] bad_q;  // outside the unit's limits: SLVERR, no change
  logic [SLOTS-1:0] two_q;  // outbound data of two full beats
  logic [SLOTS-1:0][2:0] vlog_q;  // log2 of the value's bytes
  logic [SLOTS-1:0][7:0] rlen_q;  // R beats - 1 of the read
  logic [SLOTS-1:0][2:0] rsize_q;  // ARSIZE and AWSIZE of the unit's accesses
  logic [SLOTS-1:0][7:0] wcnt_q;  // W beats taken
  logic [SLOTS-1:0][2*DATA_W-1:0] cont_q;  // outbound data, lower address in the low half
  logic [SLOTS-1:0][DATA_W-1:0] res_q;  // new value on the lanes of the address
  logic [SLOTS-1:0][DataB-1:0] strb_q;
  logic [SLOTS-1:0] pois_q;  // an operand or the old value was poisoned

  // ---------------------------------------------------------------------------------------------
  // Intake of internal AWs: atomics into a free slot, others toward the external AW
  // ---------------------------------------------------------------------------------------------
  logic in_amo;
  logic [SLOTS-1:0] free_vec;
  slot_t free_slot;
  logic have_free;
  logic route_full;
  logic route_empty;
  logic route_unit;  // head: the current internal W burst goes to the unit
  slot_t route_slot;
  logic intake;
  logic int_aw_hs;
  logic int_w_hs;
  logic wsrc_full;
  logic wsrc_empty;
  logic wsrc_unit;  // head: the current external W burst is the unit's
  slot_t wsrc_slot;
  logic [$clog2(RouteDepth+1)-1:0] unused_route_count;
  logic [$clog2(WsrcDepth+1)-1:0] unused_wsrc_count;

  assign in_amo = (int_axi.awatop != '0);

  always_comb begin
    free_vec  = '0;
    free_slot = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (st_q[s] == S_IDLE) begin
        free_slot = slot_t'(s);
      end
    end
    for (int s = 0; s < SLOTS; s++) begin
      free_vec[s] = (st_q[s] == S_IDLE);
    end
  end

  assign have_free = (free_vec != '0);

  // Page hold: internal requests to the page of an atomic in flight wait.
  logic aw_held;
  logic ar_held;

  always_comb begin
    aw_held = 1'b0;
    ar_held = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      if (st_q[s] != S_IDLE && addr_q[s][ADDR_W-1:PageLsb] == int_axi.awaddr[ADDR_W-1:PageLsb])
      begin
        aw_held = 1'b1;
      end
      if (st_q[s] != S_IDLE && addr_q[s][ADDR_W-1:PageLsb] == int_axi.araddr[ADDR_W-1:PageLsb])
      begin
        ar_held = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Read issue in intake order
  // ---------------------------------------------------------------------------------------------
  logic rdq_empty;
  logic rdq_full;
  slot_t rdq_head;
  logic rd_req;  // the head atomic may issue its read
  logic drain_block;  // the head waits to read: no new ordinary write goes out
  logic page_busy;
  logic [OwCntW-1:0] ow_cnt_q;  // ordinary external writes without their B
  logic [$clog2(SLOTS+1)-1:0] unused_rdq_count;

  always_comb begin
    page_busy = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_t'(s) != rdq_head && st_q[s] inside {S_RD, S_ALU, S_WR, S_B} &&
          addr_q[s][ADDR_W-1:PageLsb] == addr_q[rdq_head][ADDR_W-1:PageLsb]) begin
        page_busy = 1'b1;
      end
    end
  end

  // External AW and AR multiplexers: a presented request keeps its source until the handshake.
  logic                        aw_lock_q;
  logic                        aw_src_unit_q;
  logic                        ar_lock_q;
  logic                        ar_src_unit_q;
  logic                        aw_sel_unit;
  logic                        aw_sel_int;
  logic                        ar_sel_unit;
  logic                        ar_sel_int;
  logic                        unit_aw_req;
  logic                        int_aw_pass_ok;
  logic                        int_ar_pass_ok;
  logic                        ext_aw_hs;
  logic                        ext_ar_hs;
  logic                        wq_empty;
  logic                        wq_full;
  slot_t                       wq_head;
  logic  [$clog2(SLOTS+1)-1:0] unused_wq_count;

  assign drain_block = !rdq_empty && (st_q[rdq_head] == S_READY);
  assign rd_req      = !rdq_empty && (st_q[rdq_head] == S_READY) && !page_busy &&
                       (ow_cnt_q == '0) && !(aw_lock_q && !aw_src_unit_q);
  assign unit_aw_req = !wq_empty;

  assign int_aw_pass_ok = int_axi.awvalid && !in_amo && !aw_held && !drain_block &&
                          !route_full && !wsrc_full;
  assign int_ar_pass_ok = int_axi.arvalid && !ar_held;

  assign aw_sel_unit = aw_lock_q ? aw_src_unit_q : unit_aw_req && !wsrc_full;
  assign aw_sel_int = aw_lock_q ? !aw_src_unit_q : !(unit_aw_req && !wsrc_full) && int_aw_pass_ok;
  assign ar_sel_unit = ar_lock_q ? ar_src_unit_q : rd_req;
  assign ar_sel_int = ar_lock_q ? !ar_src_unit_q : !rd_req && int_ar_pass_ok;

  assign ext_aw_hs = ext_axi.awvalid && ext_axi.awready;
  assign ext_ar_hs = ext_axi.arvalid && ext_axi.arready;

  always_ff @(posedge clk) begin
    if (rst) begin
      aw_lock_q     <= 1'b0;
      aw_src_unit_q <= 1'b0;
      ar_lock_q     <= 1'b0;
      ar_src_unit_q <= 1'b0;
    end else begin
      aw_lock_q     <= ext_axi.awvalid && !ext_axi.awready;
      aw_src_unit_q <= aw_sel_unit;
      ar_lock_q     <= ext_axi.arvalid && !ext_axi.arready;
      ar_src_unit_q <= ar_sel_unit;
    end
  end

  // External AW
  assign ext_axi.awvalid = aw_sel_unit || (aw_sel_int && int_axi.awvalid);
  assign ext_axi.awid = aw_sel_unit ? awid_q[wq_head] : int_axi.awid;
  assign ext_axi.awaddr = aw_sel_unit ? addr_q[wq_head] : int_axi.awaddr;
  assign ext_axi.awlen = aw_sel_unit ? 8'd0 : int_axi.awlen;
  assign ext_axi.awsize = aw_sel_unit ? rsize_q[wq_head] : int_axi.awsize;
  assign ext_axi.awburst = aw_sel_unit ? BURST_INCR : int_axi.awburst;
  assign ext_axi.awlock = aw_sel_unit ? 1'b0 : int_axi.awlock;
  assign ext_axi.awcache = aw_sel_unit ? cache_q[wq_head] : int_axi.awcache;
  assign ext_axi.awprot = aw_sel_unit ? prot_q[wq_head] : int_axi.awprot;
  assign ext_axi.awqos = aw_sel_unit ? qos_q[wq_head] : int_axi.awqos;
  assign ext_axi.awatop = '0;

  // Internal AW ready: an atomic needs a free slot and route FIFO room; an ordinary AW needs the
  // external AW.
  assign int_axi.awready = in_amo ? (have_free && !route_full) :
                                    (aw_sel_int && ext_axi.awready && !route_full && !wsrc_full);
  assign int_aw_hs = int_axi.awvalid && int_axi.awready;
  assign intake = int_aw_hs && in_amo;

  // External AR
  assign ext_axi.arvalid = ar_sel_unit || (ar_sel_int && int_axi.arvalid);
  assign ext_axi.arid = ar_sel_unit ? TGT_ID_W'(idx_q[rdq_head]) : int_axi.arid;
  assign ext_axi.araddr = ar_sel_unit ? addr_q[rdq_head] : int_axi.araddr;
  assign ext_axi.arlen = ar_sel_unit ? rlen_q[rdq_head] : int_axi.arlen;
  assign ext_axi.arsize = ar_sel_unit ? rsize_q[rdq_head] : int_axi.arsize;
  assign ext_axi.arburst = ar_sel_unit ? BURST_INCR : int_axi.arburst;
  assign ext_axi.arlock = ar_sel_unit ? 1'b0 : int_axi.arlock;
  assign ext_axi.arcache = ar_sel_unit ? cache_q[rdq_head] : int_axi.arcache;
  assign ext_axi.arprot = ar_sel_unit ? prot_q[rdq_head] : int_axi.arprot;
  assign ext_axi.arqos = ar_sel_unit ? qos_q[rdq_head] : int_axi.arqos;
  assign int_axi.arready = ar_sel_int && ext_axi.arready;

  bsn_fifo #(
      .WIDTH(SlotW),
      .DEPTH(SLOTS)
  ) u_rdq (
      .clk      (clk),
      .rst      (rst),
      .push     (intake),
      .push_data(free_slot),
      .full     (rdq_full),
      .pop      (ext_ar_hs && ar_sel_unit),
      .pop_data (rdq_head),
      .empty    (rdq_empty),
      .count    (unused_rdq_count)
  );

  // ---------------------------------------------------------------------------------------------
  // W: internal bursts steered in internal AW order; external bursts in external AW order
  // ---------------------------------------------------------------------------------------------
  bsn_fifo #(
      .WIDTH(1 + SlotW),
      .DEPTH(RouteDepth)
  ) u_route (
      .clk      (clk),
      .rst      (rst),
      .push     (int_aw_hs),
      .push_data({in_amo, free_slot}),
      .full     (route_full),
      .pop      (int_w_hs && int_axi.wlast),
      .pop_data ({route_unit, route_slot}),
      .empty    (route_empty),
      .count    (unused_route_count)
  );

  bsn_fifo #(
      .WIDTH(1 + SlotW),
      .DEPTH(WsrcDepth)
  ) u_wsrc (
      .clk      (clk),
      .rst      (rst),
      .push     (ext_aw_hs),
      .push_data({aw_sel_unit, wq_head}),
      .full     (wsrc_full),
      .pop      (ext_axi.wvalid && ext_axi.wready && ext_axi.wlast),
      .pop_data ({wsrc_unit, wsrc_slot}),
      .empty    (wsrc_empty),
      .count    (unused_wsrc_count)
  );

  logic int_w_out;  // the current internal W burst goes out now

  assign int_w_out       = !route_empty && !route_unit && !wsrc_empty && !wsrc_unit;
  assign int_axi.wready  = !route_empty && (route_unit || (int_w_out && ext_axi.wready));
  assign int_w_hs        = int_axi.wvalid && int_axi.wready;

  assign ext_axi.wvalid  = !wsrc_empty && (wsrc_unit || (int_w_out && int_axi.wvalid));
  assign ext_axi.wdata   = wsrc_unit ? res_q[wsrc_slot] : int_axi.wdata;
  assign ext_axi.wstrb   = wsrc_unit ? strb_q[wsrc_slot] : int_axi.wstrb;
  assign ext_axi.wpoison = wsrc_unit ? {PoisonW{pois_q[wsrc_slot]}} : int_axi.wpoison;
  assign ext_axi.wlast   = wsrc_unit ? 1'b1 : int_axi.wlast;

  // ---------------------------------------------------------------------------------------------
  // R: wires, except the unit's reads (RID = tracker entry of an atomic waiting for its R)
  // ---------------------------------------------------------------------------------------------
  logic  [SLOTS-1:0] r_hit_vec;
  logic              r_hit;
  slot_t             r_slot;
  logic              r_drop;
  logic              r_bad;
  logic              ext_r_hs;

  always_comb begin
    r_hit_vec = '0;
    r_slot    = '0;
    for (int s = 0; s < SLOTS; s++) begin
      r_hit_vec[s] = (st_q[s] == S_RD) && (ext_axi.rid == TGT_ID_W'(idx_q[s]));
      if (r_hit_vec[s]) begin
        r_slot = r_slot | slot_t'(s);
      end
    end
  end

  assign r_hit           = (r_hit_vec != '0);
  // AtomicStore returns no R; its read is consumed here.
  assign r_drop          = r_hit && (atop_q[r_slot][5:4] == 2'b01);
  assign r_bad           = r_hit && bad_q[r_slot];

  assign int_axi.rvalid  = ext_axi.rvalid && !r_drop;
  assign int_axi.rid     = ext_axi.rid;
  assign int_axi.rdata   = ext_axi.rdata;
  assign int_axi.rresp   = r_bad ? RESP_SLVERR : ext_axi.rresp;
  assign int_axi.rlast   = ext_axi.rlast;
  assign int_axi.rpoison = ext_axi.rpoison;
  assign ext_axi.rready  = r_drop || int_axi.rready;
  assign ext_r_hs        = ext_axi.rvalid && ext_axi.rready;

  // Capture of the old value (last R beat of the unit's read), the ALU's input register.
  logic               cap_valid_q;
  slot_t              cap_slot_q;
  logic  [DATA_W-1:0] cap_data_q;
  logic               cap_err_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      cap_valid_q <= 1'b0;
    end else begin
      cap_valid_q <= ext_r_hs && r_hit && ext_axi.rlast;
    end
  end

  always_ff @(posedge clk) begin
    if (ext_r_hs && r_hit && ext_axi.rlast) begin
      cap_slot_q <= r_slot;
      cap_data_q <= ext_axi.rdata;
      cap_err_q  <= ext_axi.rresp[1];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // ALU
  // ---------------------------------------------------------------------------------------------
  logic               alu_valid;
  slot_t              alu_slot;
  logic  [DATA_W-1:0] alu_data;
  logic  [ DataB-1:0] alu_strb;
  logic  [   LaneW:0] cap_coff;

  // Operand offset in the container: the value's lane offset, or the half that holds the
  // address when the outbound data are two full beats.
  assign cap_coff = two_q[cap_slot_q] ?
      ((LaneW + 1)'(addr_q[cap_slot_q][LaneW]) << LaneW) :
      (LaneW + 1)'(addr_q[cap_slot_q][LaneW-1:0]);

  bsn_tgt_amo_alu #(
      .DATA_W(DATA_W),
      .TAG_W (SlotW)
  ) u_alu (
      .clk      (clk),
      .rst      (rst),
      .in_valid (cap_valid_q),
      .in_tag   (cap_slot_q),
      .in_atop  (atop_q[cap_slot_q]),
      .in_vlog  (vlog_q[cap_slot_q]),
      .in_off   (addr_q[cap_slot_q][LaneW-1:0]),
      .in_coff  (cap_coff),
      .in_cont  (cont_q[cap_slot_q]),
      .in_old   (cap_data_q),
      .in_err   (cap_err_q || bad_q[cap_slot_q]),
      .out_valid(alu_valid),
      .out_tag  (alu_slot),
      .out_data (alu_data),
      .out_strb (alu_strb)
  );

  // Write queue: slots with their result, in ALU order.
  bsn_fifo #(
      .WIDTH(SlotW),
      .DEPTH(SLOTS)
  ) u_wq (
      .clk      (clk),
      .rst      (rst),
      .push     (alu_valid),
      .push_data(alu_slot),
      .full     (wq_full),
      .pop      (ext_aw_hs && aw_sel_unit),
      .pop_data (wq_head),
      .empty    (wq_empty),
      .count    (unused_wq_count)
  );

  // ---------------------------------------------------------------------------------------------
  // B: wires; the B of a unit write frees its slot, any other counts an ordinary write done
  // ---------------------------------------------------------------------------------------------
  logic [SLOTS-1:0] b_hit_vec;
  logic             b_hit;
  logic             b_bad;
  logic             ext_b_hs;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      b_hit_vec[s] = (st_q[s] == S_B) && (ext_axi.bid == awid_q[s]);
    end
  end

  assign b_hit          = (b_hit_vec != '0);
  assign b_bad          = ((b_hit_vec & bad_q) != '0);

  assign int_axi.bvalid = ext_axi.bvalid;
  assign int_axi.bid    = ext_axi.bid;
  assign int_axi.bresp  = b_bad ? RESP_SLVERR : ext_axi.bresp;
  assign ext_axi.bready = int_axi.bready;
  assign ext_b_hs       = ext_axi.bvalid && ext_axi.bready;

  always_ff @(posedge clk) begin
    if (rst) begin
      ow_cnt_q <= '0;
    end else begin
      ow_cnt_q <= ow_cnt_q + OwCntW'(ext_aw_hs && !aw_sel_unit) - OwCntW'(ext_b_hs && !b_hit);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Slot state transitions
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    st_d = st_q;
    for (int s = 0; s < SLOTS; s++) begin
      case (st_q[s])
        S_IDLE:  if (intake && free_slot == slot_t'(s)) st_d[s] = S_WDATA;
        S_WDATA: begin
          if (int_w_hs && route_unit && route_slot == slot_t'(s) && int_axi.wlast) begin
            st_d[s] = S_READY;
          end
        end
        S_READY: if (ext_ar_hs && ar_sel_unit && rdq_head == slot_t'(s)) st_d[s] = S_RD;
        S_RD:    if (ext_r_hs && r_hit_vec[s] && ext_axi.rlast) st_d[s] = S_ALU;
        S_ALU:   if (alu_valid && alu_slot == slot_t'(s)) st_d[s] = S_WR;
        S_WR:    if (ext_aw_hs && aw_sel_unit && wq_head == slot_t'(s)) st_d[s] = S_B;
        S_B:     if (ext_b_hs && b_hit_vec[s]) st_d[s] = S_IDLE;
        default: st_d[s] = S_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      st_q <= {SLOTS{S_IDLE}};
    end else begin
      st_q <= st_d;
    end
  end

  // Intake fields: the AW, its limits and the geometry of its value.
  logic       amo_cmp;
  logic       amo_rw1;  // Store, Load or Swap
  logic       amo_ok;
  logic       amo_two;
  logic [2:0] amo_vlog;
  logic [7:0] amo_rlen;
  logic [7:0] aw_len;
  logic [2:0] aw_size;

  assign aw_len  = int_axi.awlen;
  assign aw_size = int_axi.awsize;
  assign amo_cmp = (int_axi.awatop == ATOP_COMPARE);
  assign amo_rw1 = (int_axi.awatop[5:4] != 2'b11) || (int_axi.awatop == ATOP_SWAP);

  always_comb begin
    amo_ok   = 1'b0;
    amo_two  = 1'b0;
    amo_vlog = aw_size;
    if (amo_rw1) begin
      // Store, Load, Swap: one transfer of 1 to 8 bytes.
      amo_ok = (aw_len == 8'd0) && (aw_size <= 3'd3);
    end else if (amo_cmp) begin
      // Compare: one transfer of 2 bytes or more, or two transfers of at most the data width.
      if (aw_len == 8'd0) begin
        amo_ok   = (aw_size != 3'd0) && (aw_size <= 3'(LaneW));
        amo_vlog = aw_size - 3'd1;
      end else if (aw_len == 8'd1) begin
        amo_ok  = (aw_size <= 3'(LaneW));
        amo_two = (aw_size == 3'(LaneW));
      end
    end
  end

  // R beats - 1 that the initiator reserved: Load and Swap as the AW, Compare half of it.
  assign amo_rlen = amo_cmp ? (aw_len >> 1) : aw_len;

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    always_ff @(posedge clk) begin
      if (intake && free_slot == slot_t'(s)) begin
        idx_q[s]   <= int_aw_idx;
        awid_q[s]  <= int_axi.awid;
        addr_q[s]  <= int_axi.awaddr;
        atop_q[s]  <= int_axi.awatop;
        cache_q[s] <= int_axi.awcache;
        prot_q[s]  <= int_axi.awprot;
        qos_q[s]   <= int_axi.awqos;
        bad_q[s]   <= !amo_ok;
        two_q[s]   <= amo_two;
        vlog_q[s]  <= amo_vlog;
        rlen_q[s]  <= amo_ok ? 8'd0 : amo_rlen;
        rsize_q[s] <= amo_ok ? amo_vlog : aw_size;
      end
    end

    // Outbound data: each W beat into the half of the container that its address selects,
    // byte by byte under its strobes; cleared at intake.
    always_ff @(posedge clk) begin
      if (intake && free_slot == slot_t'(s)) begin
        cont_q[s] <= '0;
        wcnt_q[s] <= '0;
      end else if (int_w_hs && route_unit && route_slot == slot_t'(s)) begin
        wcnt_q[s] <= wcnt_q[s] + 8'd1;
        for (int b = 0; b < DataB; b++) begin
          if (int_axi.wstrb[b]) begin
            if (two_q[s] && (addr_q[s][LaneW] ^ wcnt_q[s][0])) begin
              cont_q[s][DATA_W+8*b+:8] <= int_axi.wdata[8*b+:8];
            end else begin
              cont_q[s][8*b+:8] <= int_axi.wdata[8*b+:8];
            end
          end
        end
      end
    end

    // Poison of the unit's write: cleared at intake, set by a poisoned W beat of the atomic or a
    // poisoned beat of its read.
    always_ff @(posedge clk) begin
      if (intake && free_slot == slot_t'(s)) begin
        pois_q[s] <= 1'b0;
      end else if ((int_w_hs && route_unit && route_slot == slot_t'(s) &&
                    int_axi.wpoison != '0) ||
                   (ext_r_hs && r_hit_vec[s] && ext_axi.rpoison != '0)) begin
        pois_q[s] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (alu_valid && alu_slot == slot_t'(s)) begin
        res_q[s]  <= alu_data;
        strb_q[s] <= alu_strb;
      end
    end
  end

  // The FIFOs of slot indices cannot overflow (at most SLOTS entries each); their full flags are
  // for the bound checker.
  logic unused_full;
  assign unused_full = ^{rdq_full, wq_full};

endmodule
