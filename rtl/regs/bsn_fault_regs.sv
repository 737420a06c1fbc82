// bsn_fault_regs: the register block's part for node bypass (FAULT_MAP, FAULT_STATUS, 0x700).
// Function: apb_clk: FAULT_MAP (last accepted map) and the refusal of a write (PSLVERR, map
// unchanged, REFUSED set) while a change is pending or for an unsupported map (a bit outside the
// mesh, or more than one bit: the specification supports one failed router). An accepted map
// crosses to noc_clk in one handshake bundle with a toggle; there the fault controller requests
// a quiesce (fault_req, ORed into the Q-Channel controller's software request), writes the map
// and its fault configuration into the applied registers in its first cycle in QUIESCED, and
// withdraws; a denied drain is withdrawn and requested again once the controller is back in
// RUN. The applied map and toggle return as back-to-back snapshots: PENDING clears, and APPLIED
// shows the new map, when the snapshot's toggle equals the last accepted one.
// Latency: zero-wait APB (read data, hit and refusal combinational on the offset); the apply
// follows the drain; the applied registers drive every router, tile multiplexer and clock
// enable, so a new map reaches all of them in the same cycle, and the NIs, which register it
// once more, in the next cycle, before the quiesce release lets a request in.
// Handshakes: none at the ports (fault_req a level; fault_event a one-cycle pulse on apb_clk);
// the crossings are the four-phase handshakes inside bsn_hs_sync.
module bsn_fault_regs
  import bsn_pkg::*;
  import bsn_byp_pkg::*;
  import bsn_regs_pkg::*;
#(
    parameter int unsigned MESH_X  = 4,
    parameter int unsigned MESH_Y  = 4,
    // Bypass-neighbour direction of every tile, index = node id (node table column)
    parameter byp_table_t  BYP_DIR = circle_byp_table(MESH_X, MESH_Y)
) (
    // apb_clk domain: clock, synchronous reset, APB access phase decoded by the register block
    input  logic                         apb_clk,
    input  logic                         apb_rst,
    input  logic                         access,
    input  logic                         write,
    input  logic     [             11:0] ofs,
    input  logic     [             31:0] wdata,
    input  logic     [             31:0] wmask,        // write strobes expanded to bits
    output logic                         hit,          // ofs is a register of this part
    output logic                         refuse,       // this access is a refused write
    output logic     [             31:0] rdata,        // read value of ofs, zero when not hit
    output logic                         fault_event,  // a change applied or a write refused
    // noc_clk domain: quiesce controller state (0 RUN, 1 DRAIN, 2 QUIESCED, 3 DENIED), the
    // quiesce request of the fault controller, and the applied map and fault configuration
    input  logic                         noc_clk,
    input  logic                         noc_rst,
    input  logic     [              1:0] q_state,
    output logic                         fault_req,
    output logic     [MESH_X*MESH_Y-1:0] fault_map,
    output byp_cfg_t                     fault_cfg
);
  localparam int unsigned NumNodes = MESH_X * MESH_Y;
  localparam int unsigned MapW = FAULT_MAP_MAP_W;
  localparam logic [MapW-1:0] NodeMask = MapW'((64'd1 << NumNodes) - 64'd1);

  localparam logic [1:0] QRun = 2'd0;
  localparam logic [1:0] QQuiesced = 2'd2;
  localparam logic [1:0] QDenied = 2'd3;

  if ((NumNodes > MapW) || (FAULT_STATUS_APPLIED_W != MapW)) begin : g_bad_nodes
    $error("bsn_fault_regs: the mesh does not fit FAULT_MAP.MAP or FAULT_STATUS.APPLIED");
  end
  if (byp_table_errors(MESH_X, MESH_Y, BYP_DIR) != 0) begin : g_bad_byp
    $error("bsn_fault_regs: BYP_DIR is not a valid bypass-neighbour table");
  end

  // Fault configuration of the map with only node n failed (constants).
  function automatic byp_cfg_t node_cfg(int unsigned n);
    byp_cfg_t f;
    f        = '0;
    f.on     = 1'b1;
    f.fx     = coord_t'(n % MESH_X);
    f.fy     = coord_t'(n / MESH_X);
    f.bx     = next_x(coord_t'(n % MESH_X), BYP_DIR[n]);
    f.by     = next_y(coord_t'(n / MESH_X), BYP_DIR[n]);
    f.bp     = port_opposite(BYP_DIR[n]);
    f.side_n = (n / MESH_X + 1 < MESH_Y);
    f.side_e = (n % MESH_X + 1 < MESH_X);
    return f;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // apb_clk domain: FAULT_MAP, refusal, pending and refused flags
  // ---------------------------------------------------------------------------------------------
  logic            ofs_map;
  logic            ofs_status;
  logic            wr_map;
  logic            wr_status;
  logic [MapW-1:0] wr_value;
  logic            unsupported;
  logic            accept;
  logic [MapW-1:0] map_q;
  logic            req_tog_q;  // toggles with every accepted map
  logic            send_q;  // an accepted map waits for the synchronizer
  logic            pending_q;
  logic            refused_q;
  logic [MapW-1:0] applied_apb_q;
  logic            req_src_ready;
  logic            snap_valid;
  logic            snap_tog;
  logic [MapW-1:0] snap_map;
  logic            applied_now;

  assign ofs_map = (ofs == REG_FAULT_MAP);
  assign ofs_status = (ofs == REG_FAULT_STATUS);
  assign hit = ofs_map || ofs_status;
  assign wr_map = access && write && ofs_map;
  assign wr_status = access && write && ofs_status;
  // The written bytes merged into the current map; reserved bits count as written values.
  assign wr_value = MapW'((32'(map_q) & ~wmask) | (wdata & wmask));
  // More than one bit, or a bit outside the mesh (bits above MapW are reserved and ignored).
  assign unsupported = ((wr_value & ~NodeMask) != '0) || ((wr_value & (wr_value - MapW'(1))) != '0);
  assign refuse = wr_map && (pending_q || unsupported);
  assign accept = wr_map && !refuse;
  // The snapshot of the last accepted map's apply.
  assign applied_now = snap_valid && pending_q && (snap_tog == req_tog_q);

  always_ff @(posedge apb_clk) begin
    if (apb_rst) begin
      map_q         <= FAULT_MAP_MAP_RESET;
      req_tog_q     <= 1'b0;
      send_q        <= 1'b0;
      pending_q     <= 1'b0;
      refused_q     <= 1'b0;
      applied_apb_q <= '0;
    end else begin
      if (accept) begin
        map_q     <= wr_value;
        req_tog_q <= !req_tog_q;
        pending_q <= 1'b1;
      end else if (applied_now) begin
        pending_q <= 1'b0;
      end
      if (accept) send_q <= 1'b1;
      else if (send_q && req_src_ready) send_q <= 1'b0;
      if (refuse) refused_q <= 1'b1;
      else if (wr_status && wmask[FAULT_STATUS_REFUSED_LSB] && wdata[FAULT_STATUS_REFUSED_LSB])
        refused_q <= 1'b0;
      if (snap_valid) applied_apb_q <= snap_map;
    end
  end

  assign fault_event = refuse || applied_now;

  // ---------------------------------------------------------------------------------------------
  // Crossing to noc_clk: the accepted map with its toggle
  // ---------------------------------------------------------------------------------------------
  logic          req_dst_valid;
  logic [MapW:0] req_dst_data;

  bsn_hs_sync #(
      .WIDTH(MapW + 1)
  ) u_req_sync (
      .src_clk  (apb_clk),
      .src_rst  (apb_rst),
      .src_valid(send_q),
      .src_ready(req_src_ready),
      .src_data ({req_tog_q, map_q}),
      .dst_clk  (noc_clk),
      .dst_rst  (noc_rst),
      .dst_valid(req_dst_valid),
      .dst_data (req_dst_data)
  );

  // ---------------------------------------------------------------------------------------------
  // noc_clk domain: fault controller and the applied registers
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    F_IDLE     = 2'd0,  // no change waiting
    F_REQ      = 2'd1,  // quiesce requested, waiting for QUIESCED
    F_WAIT_RUN = 2'd2   // drain denied and withdrawn: request again once back in RUN
  } f_state_e;

  f_state_e                f_state_q;
  f_state_e                f_state_d;
  logic     [    MapW-1:0] new_map_q;
  logic                    new_tog_q;
  logic                    apply;
  logic     [NumNodes-1:0] applied_q;
  logic                    applied_tog_q;
  byp_cfg_t                cfg_q;
  byp_cfg_t                new_cfg;

  // A new map arrives only while no change is pending (the refusal in apb_clk), so the
  // controller is idle then.
  always_comb begin
    f_state_d = f_state_q;
    case (f_state_q)
      F_IDLE:     if (req_dst_valid) f_state_d = F_REQ;
      F_REQ: begin
        if (q_state == QQuiesced) f_state_d = F_IDLE;
        else if (q_state == QDenied) f_state_d = F_WAIT_RUN;
      end
      F_WAIT_RUN: if (q_state == QRun) f_state_d = F_REQ;
      default:    f_state_d = F_IDLE;
    endcase
  end

  assign apply = (f_state_q == F_REQ) && (q_state == QQuiesced);

  // Fault configuration of the new map: at most one bit is set (refusal), so an AND-OR of
  // per-node constants; zero (on = 0) for the empty map.
  always_comb begin
    new_cfg = '0;
    for (int unsigned n = 0; n < NumNodes; n++) begin
      if (new_map_q[n]) new_cfg = new_cfg | node_cfg(n);
    end
  end

  always_ff @(posedge noc_clk) begin
    if (noc_rst) begin
      f_state_q     <= F_IDLE;
      applied_q     <= '0;
      applied_tog_q <= 1'b0;
      cfg_q         <= '0;
    end else begin
      f_state_q <= f_state_d;
      if (apply) begin
        applied_q     <= new_map_q[NumNodes-1:0];
        applied_tog_q <= new_tog_q;
        cfg_q         <= new_cfg;
      end
    end
  end

  // The received map (datapath): loaded with the bundle, read at the apply.
  always_ff @(posedge noc_clk) begin
    if (req_dst_valid) begin
      new_map_q <= req_dst_data[MapW-1:0];
      new_tog_q <= req_dst_data[MapW];
    end
  end

  assign fault_req = (f_state_q == F_REQ);
  assign fault_map = applied_q;
  assign fault_cfg = cfg_q;

  // ---------------------------------------------------------------------------------------------
  // Crossing to apb_clk: applied map and toggle, back to back
  // ---------------------------------------------------------------------------------------------
  logic [MapW:0] snap_data;
  logic          snap_ready;

  bsn_hs_sync #(
      .WIDTH(MapW + 1)
  ) u_snap_sync (
      .src_clk  (noc_clk),
      .src_rst  (noc_rst),
      .src_valid(1'b1),
      .src_ready(snap_ready),
      .src_data ({applied_tog_q, MapW'(applied_q)}),
      .dst_clk  (apb_clk),
      .dst_rst  (apb_rst),
      .dst_valid(snap_valid),
      .dst_data (snap_data)
  );

  assign {snap_tog, snap_map} = snap_data;

  // The ready of a source that always offers carries no information.
  logic unused_snap;
  assign unused_snap = snap_ready;

  // ---------------------------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    rdata = '0;
    if (access && !write) begin
      if (ofs_map) rdata[FAULT_MAP_MAP_LSB+:MapW] = map_q;
      if (ofs_status) begin
        rdata[FAULT_STATUS_APPLIED_LSB+:MapW] = applied_apb_q;
        rdata[FAULT_STATUS_PENDING_LSB]       = pending_q;
        rdata[FAULT_STATUS_REFUSED_LSB]       = refused_q;
      end
    end
  end

endmodule
