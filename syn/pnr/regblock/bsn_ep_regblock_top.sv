// bsn_ep_regblock_top: flat-port wrapper of the edge-pair bsn_regblock for its layout.
// Function: brings every port of the register block out to flat ports: APB4 (apb_clk), the
// noc_clk-side ports (decode-error events, low-class cap, congestion base and values, the
// error-protection events and settings, clock-gating and Q-Channel settings and status, node
// bypass, multicast group sets), the flattened QoS regulator interfaces (apb_clk), the
// interrupt and the noc_clk request (apb_clk). Parameters: as the edge-pair top instantiates it
// (bsn_cfg_edge_pair_pkg): 3 initiators, 1 target, 2 x 2 mesh, 64-bit flits, configuration
// identifier 1, the top's error-protection source list and kinds, the node table's bypass
// directions.
// Latency: that of bsn_regblock. Handshakes: APB4 setup and access phases.
module bsn_ep_regblock_top
  import bsn_pkg::*;
  import bsn_byp_pkg::*;
  import bsn_cfg_edge_pair_pkg::*;
  import bsn_qos_pkg::qos_cfg_t;
  import bsn_qos_pkg::qos_snap_t;
#(
    parameter int unsigned APB_ADDR_W = 12,
    parameter int unsigned APB_DATA_W = 32,
    // Error-protection event sources, in the top's order: DATA_W per target, DATA_R per
    // initiator, HDR_RTR per router port, HDR_TGT two per target, HDR_INI per initiator, TIMEOUT
    // and LATE per initiator, DATA_W and HDR_TGT per invalidation port
    localparam int unsigned NUM_RAS_SRC = 3 * NUM_TGT + 4 * NUM_INI + MESH_X * MESH_Y * NUM_PORTS +
                                          2 * NUM_INV
) (
    // APB4 port (apb_clk domain): clock and synchronous reset
    input  logic                                                     apb_clk,
    input  logic                                                     apb_rst,
    // APB4 port: requests
    input  logic                                                     psel,
    input  logic                                                     penable,
    input  logic                                                     pwrite,
    input  logic                  [   APB_ADDR_W-1:0]                paddr,
    input  logic                  [   APB_DATA_W-1:0]                pwdata,
    input  logic                  [ APB_DATA_W/8-1:0]                pstrb,
    input  logic                  [              2:0]                pprot,
    // APB4 port: responses
    output logic                  [   APB_DATA_W-1:0]                prdata,
    output logic                                                     pready,
    output logic                                                     pslverr,
    // noc_clk domain: clock and synchronous reset
    input  logic                                                     noc_clk,
    input  logic                                                     noc_rst,
    // noc_clk domain: decode-error events of the initiator NIs, low-class cap to the target NIs
    input  logic                  [      NUM_INI-1:0]                decerr_valid,
    input  decerr_event_t         [      NUM_INI-1:0]                decerr_info,
    output logic                  [              7:0]                tgt_lo_cap,
    // noc_clk domain: congestion base to the routers, congestion value of every router port
    output cong_t                                                    cong_base,
    input  cong_t                 [MESH_X*MESH_Y-1:0][NUM_PORTS-1:0] cong_value,
    // QoS regulators (apb_clk domain), one per initiator: settings, commit, clear, snapshots
    output qos_cfg_t              [      NUM_INI-1:0]                qos_cfg,
    output logic                  [      NUM_INI-1:0]                qos_commit_valid,
    input  logic                  [      NUM_INI-1:0]                qos_commit_ready,
    output logic                  [      NUM_INI-1:0]                qos_clear_valid,
    input  logic                  [      NUM_INI-1:0]                qos_clear_ready,
    input  logic                  [      NUM_INI-1:0]                qos_snap_valid,
    input  qos_snap_t             [      NUM_INI-1:0]                qos_snap,
    // noc_clk domain: error-protection events (kinds fixed by source as in the top, locations
    // from the ports) and settings
    input  logic                  [  NUM_RAS_SRC-1:0]                ras_ev_valid,
    input  bsn_ras_pkg::ras_loc_t [  NUM_RAS_SRC-1:0]                ras_ev_loc,
    output logic                                                     ras_dpar_en,
    output logic                                                     ras_hpar_en,
    output logic                                                     ras_to_en,
    output logic                  [             15:0]                ras_to_prescale,
    output logic                  [              3:0]                ras_to_bound,
    output node_id_t                                                 ras_inj_node,
    output logic                  [              1:0]                ras_inj_kind,
    output logic                                                     ras_inj_gran,
    output logic                                                     ras_inj_arm,
    input  logic                                                     ras_inj_done,
    // noc_clk domain: router clock gating and fabric quiesce settings out, status in
    output logic                  [             15:0]                pm_idle_time,
    output logic                                                     pm_cnt_clear,
    output logic                                                     qch_sw_req,
    output logic                  [             15:0]                qch_deny_bound,
    input  logic                  [MESH_X*MESH_Y-1:0]                rtr_asleep,
    input  logic                  [MESH_X*MESH_Y-1:0][         31:0] gated_cnt,
    input  logic                                                     gated_sat,
    input  logic                  [              1:0]                qch_state,
    input  logic                                                     qch_req,
    input  logic                                                     qch_active,
    input  logic                                                     qch_drained,
    input  logic                  [              7:0]                qch_accept_cnt,
    input  logic                  [              7:0]                qch_deny_cnt,
    // noc_clk domain: node bypass: the fault controller's quiesce request, the applied map and
    // fault configuration
    output logic                                                     fault_req,
    output logic                  [MESH_X*MESH_Y-1:0]                fault_map,
    output byp_cfg_t                                                 fault_cfg,
    // noc_clk domain: multicast group sets to the initiator NIs
    output mcast_mask_t           [ MCAST_GROUPS-1:0]                mcast_mask,
    // Interrupt (apb_clk domain, level)
    output logic                                                     irq,
    // apb_clk domain register: an APB access waits for noc_clk (to the fabric's qactive)
    output logic                                                     noc_clk_req
);

  // First source of each group of the top's error-protection source list.
  localparam int unsigned SrcRtrHdr = NUM_TGT + NUM_INI;
  localparam int unsigned SrcTgtHdr = SrcRtrHdr + MESH_X * MESH_Y * NUM_PORTS;
  localparam int unsigned SrcIniHdr = SrcTgtHdr + 2 * NUM_TGT;
  localparam int unsigned SrcTmo = SrcIniHdr + NUM_INI;
  localparam int unsigned SrcLate = SrcTmo + NUM_INI;
  localparam int unsigned SrcInvDpar = SrcLate + NUM_INI;
  localparam int unsigned SrcInvHdr = SrcInvDpar + NUM_INV;

  // Bypass-neighbour direction of every tile: the node table's column, as the top passes it.
  function automatic byp_table_t byp_table();
    byp_table_t t;
    t = '0;
    for (int unsigned n = 0; n < MESH_X * MESH_Y; n++) begin
      t[n] = NODE_TABLE[n].byp_dir;
    end
    return t;
  endfunction

  bsn_ras_pkg::ras_kind_e [NUM_RAS_SRC-1:0] ras_ev_kind;

  for (genvar s = 0; s < NUM_RAS_SRC; s++) begin : g_kind
    assign ras_ev_kind[s] = (s < NUM_TGT) ? bsn_ras_pkg::RAS_DATA_W :
        (s < SrcRtrHdr) ? bsn_ras_pkg::RAS_DATA_R :
        (s < SrcTgtHdr) ? bsn_ras_pkg::RAS_HDR_RTR :
        (s < SrcIniHdr) ? bsn_ras_pkg::RAS_HDR_TGT :
        (s < SrcTmo) ? bsn_ras_pkg::RAS_HDR_INI :
        (s < SrcLate) ? bsn_ras_pkg::RAS_TIMEOUT :
        (s < SrcInvDpar) ? bsn_ras_pkg::RAS_LATE :
        (s < SrcInvHdr) ? bsn_ras_pkg::RAS_DATA_W : bsn_ras_pkg::RAS_HDR_TGT;
  end

  bsn_apb_if #(
      .ADDR_W(APB_ADDR_W),
      .DATA_W(APB_DATA_W)
  ) apb ();

  assign apb.psel    = psel;
  assign apb.penable = penable;
  assign apb.pwrite  = pwrite;
  assign apb.paddr   = paddr;
  assign apb.pwdata  = pwdata;
  assign apb.pstrb   = pstrb;
  assign apb.pprot   = pprot;
  assign prdata      = apb.prdata;
  assign pready      = apb.pready;
  assign pslverr     = apb.pslverr;

  bsn_qos_cfg_if qos[NUM_INI] ();

  for (genvar i = 0; i < NUM_INI; i++) begin : g_qos
    assign qos_cfg[i]          = qos[i].cfg;
    assign qos_commit_valid[i] = qos[i].commit_valid;
    assign qos[i].commit_ready = qos_commit_ready[i];
    assign qos_clear_valid[i]  = qos[i].clear_valid;
    assign qos[i].clear_ready  = qos_clear_ready[i];
    assign qos[i].snap_valid   = qos_snap_valid[i];
    assign qos[i].snap         = qos_snap[i];
  end

  bsn_regblock #(
      .NUM_INI      (NUM_INI),
      .NUM_TGT      (NUM_TGT),
      .MESH_X       (MESH_X),
      .MESH_Y       (MESH_Y),
      .FLIT_W       (FLIT_W),
      .CONFIG_ID    (1),
      .NUM_RAS_SRC  (NUM_RAS_SRC),
      .BYP_DIR      (byp_table()),
      .INV_NODE_MASK(INV_NODE_MASK)
  ) u_regblock (
      .apb_clk        (apb_clk),
      .apb_rst        (apb_rst),
      .apb            (apb),
      .noc_clk        (noc_clk),
      .noc_rst        (noc_rst),
      .decerr_valid   (decerr_valid),
      .decerr_info    (decerr_info),
      .tgt_lo_cap     (tgt_lo_cap),
      .ras_ev_valid   (ras_ev_valid),
      .ras_ev_kind    (ras_ev_kind),
      .ras_ev_loc     (ras_ev_loc),
      .ras_dpar_en    (ras_dpar_en),
      .ras_hpar_en    (ras_hpar_en),
      .ras_to_en      (ras_to_en),
      .ras_to_prescale(ras_to_prescale),
      .ras_to_bound   (ras_to_bound),
      .ras_inj_node   (ras_inj_node),
      .ras_inj_kind   (ras_inj_kind),
      .ras_inj_gran   (ras_inj_gran),
      .ras_inj_arm    (ras_inj_arm),
      .ras_inj_done   (ras_inj_done),
      .cong_base      (cong_base),
      .cong_value     (cong_value),
      .qos            (qos),
      .pm_idle_time   (pm_idle_time),
      .pm_cnt_clear   (pm_cnt_clear),
      .qch_sw_req     (qch_sw_req),
      .qch_deny_bound (qch_deny_bound),
      .rtr_asleep     (rtr_asleep),
      .gated_cnt      (gated_cnt),
      .gated_sat      (gated_sat),
      .qch_state      (qch_state),
      .qch_req        (qch_req),
      .qch_active     (qch_active),
      .qch_drained    (qch_drained),
      .qch_accept_cnt (qch_accept_cnt),
      .qch_deny_cnt   (qch_deny_cnt),
      .fault_req      (fault_req),
      .fault_map      (fault_map),
      .fault_cfg      (fault_cfg),
      .mcast_mask     (mcast_mask),
      .irq            (irq),
      .noc_clk_req    (noc_clk_req)
  );

endmodule
