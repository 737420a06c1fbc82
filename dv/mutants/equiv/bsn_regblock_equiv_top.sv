// Flat-port wrapper of the register block for the equivalence proofs of the mutation table.
//
// Function: instantiates bsn_regblock at the edge-pair configuration (three initiators, one
// target, 2 x 2 mesh, 64-bit flits, four error-protection sources) with its APB and regulator
// interfaces brought out as plain ports and every other port as a port of this module, so that
// Yosys can read the same top from the product sources and from a mutated copy
// (dv/mutants/equiv/M27.f).
// Latency and handshakes: those of bsn_regblock; this module adds no logic.
module bsn_regblock_equiv_top
  import bsn_pkg::*;
  import bsn_qos_pkg::*;
#(
    parameter int unsigned NUM_INI = 3,
    parameter int unsigned MESH_N  = 4,
    parameter int unsigned NUM_RAS = 4
) (
    // APB4 port (apb_clk domain)
    input  logic                                                     apb_clk,
    input  logic                                                     apb_rst,
    input  logic                                                     psel,
    input  logic                                                     penable,
    input  logic                                                     pwrite,
    input  logic                   [            11:0]                paddr,
    input  logic                   [            31:0]                pwdata,
    input  logic                   [             3:0]                pstrb,
    input  logic                   [             2:0]                pprot,
    output logic                   [            31:0]                prdata,
    output logic                                                     pready,
    output logic                                                     pslverr,
    // noc_clk domain
    input  logic                                                     noc_clk,
    input  logic                                                     noc_rst,
    input  logic                   [     NUM_INI-1:0]                decerr_valid,
    input  decerr_event_t          [     NUM_INI-1:0]                decerr_info,
    output logic                   [             7:0]                tgt_lo_cap,
    // noc_clk domain: error-protection events and settings
    input  logic                   [     NUM_RAS-1:0]                ras_ev_valid,
    input  bsn_ras_pkg::ras_kind_e [     NUM_RAS-1:0]                ras_ev_kind,
    input  bsn_ras_pkg::ras_loc_t  [     NUM_RAS-1:0]                ras_ev_loc,
    output logic                                                     ras_dpar_en,
    output logic                                                     ras_hpar_en,
    output logic                                                     ras_to_en,
    output logic                   [            15:0]                ras_to_prescale,
    output logic                   [             3:0]                ras_to_bound,
    output node_id_t                                                 ras_inj_node,
    output logic                   [             1:0]                ras_inj_kind,
    output logic                                                     ras_inj_gran,
    output logic                                                     ras_inj_arm,
    input  logic                                                     ras_inj_done,
    output cong_t                                                    cong_base,
    input  cong_t                  [      MESH_N-1:0][NUM_PORTS-1:0] cong_value,
    // QoS regulators, index = initiator
    output qos_cfg_t               [     NUM_INI-1:0]                qos_cfg,
    output logic                   [     NUM_INI-1:0]                qos_commit_valid,
    input  logic                   [     NUM_INI-1:0]                qos_commit_ready,
    output logic                   [     NUM_INI-1:0]                qos_clear_valid,
    input  logic                   [     NUM_INI-1:0]                qos_clear_ready,
    input  logic                   [     NUM_INI-1:0]                qos_snap_valid,
    input  qos_snap_t              [     NUM_INI-1:0]                qos_snap,
    // noc_clk domain: router clock gating and fabric quiesce settings and status
    output logic                   [            15:0]                pm_idle_time,
    output logic                                                     pm_cnt_clear,
    output logic                                                     qch_sw_req,
    output logic                   [            15:0]                qch_deny_bound,
    input  logic                   [      MESH_N-1:0]                rtr_asleep,
    input  logic                   [      MESH_N-1:0][         31:0] gated_cnt,
    input  logic                                                     gated_sat,
    input  logic                   [             1:0]                qch_state,
    input  logic                                                     qch_req,
    input  logic                                                     qch_active,
    input  logic                                                     qch_drained,
    input  logic                   [             7:0]                qch_accept_cnt,
    input  logic                   [             7:0]                qch_deny_cnt,
    // noc_clk domain: node bypass request, applied map and fault configuration
    output logic                                                     fault_req,
    output logic                   [      MESH_N-1:0]                fault_map,
    output byp_cfg_t                                                 fault_cfg,
    // noc_clk domain: multicast group destination sets
    output mcast_mask_t            [MCAST_GROUPS-1:0]                mcast_mask,
    // Interrupt
    output logic                                                     irq,
    // apb_clk domain register: an APB access waits for noc_clk (to the fabric's qactive)
    output logic                                                     noc_clk_req
);

  bsn_apb_if apb ();
  bsn_qos_cfg_if qos[NUM_INI] ();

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
      .NUM_TGT      (1),
      .MESH_X       (2),
      .MESH_Y       (2),
      .FLIT_W       (64),
      .CONFIG_ID    (1),
      .NUM_RAS_SRC  (NUM_RAS),
      .INV_NODE_MASK(mcast_mask_t'(7))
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
