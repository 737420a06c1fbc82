// bsn_regblock: APB4 register block of Basalt-NoC (map: sw/bsn_regs.tsv, doc/registers.rst).
// Function: identification and configuration registers, the decode-error log (bsn_err_log, in
// noc_clk, first error since the last clear with a saturating count), interrupt status (W1C) and
// enable with one level interrupt, the target NIs' low-class cap, the congestion base and the
// congestion read-out (bsn_cong_readout), and one block of QoS regulator registers per initiator
// (bsn_qos_regs), the error-protection registers with their own log and crossings
// (bsn_ras_regs), and the multicast group sets (bsn_mcast_regs). The cap, the log clear, the
// congestion base, the congestion selection and the eight multicast sets cross to noc_clk as one
// handshake bundle (latest value wins); the error log and the congestion value return as
// handshake snapshots. The regulators do their own crossings (bsn_qos_cfg_if).
// Latency: APB without wait states out of reset, except a write of 1 to ERR_STATUS.VALID or
// RAS_LOG.VALID, held until its clear is applied in noc_clk and the bundle handshake has
// returned (7 apb_clk cycles at 100/625 MHz, 11 behind a bundle in flight); PREADY low, with no
// access taken, while apb_rst is high; a register write reaches noc_clk after one handshake; an
// error reaches ERR_STATUS about six cycles of each clock after its report.
// Handshakes: APB4 setup and access phases; PSLVERR for unmapped offsets, for the regulator
// blocks of absent initiators and for a refused FAULT_MAP write (bsn_fault_regs); PSTRB selects
// the bytes written. irq is a registered level in the apb_clk domain; so is noc_clk_req, toward
// qactive: high while a clear waits, from its second access cycle to the cycle PREADY is high.
module bsn_regblock
  import bsn_pkg::*;
  import bsn_byp_pkg::*;
  import bsn_regs_pkg::*;
#(
    parameter int unsigned NUM_INI = 12,
    parameter int unsigned NUM_TGT = 4,
    parameter int unsigned MESH_X = 4,
    parameter int unsigned MESH_Y = 4,
    parameter int unsigned FLIT_W = 128,
    parameter int unsigned CONFIG_ID = 0,
    parameter int unsigned NUM_RAS_SRC = 16,  // error-protection event sources
    // Node bypass: bypass-neighbour direction of every tile (node table column)
    parameter byp_table_t BYP_DIR = circle_byp_table(MESH_X, MESH_Y),
    // Multicast: nodes with an invalidation port (configuration package)
    parameter mcast_mask_t INV_NODE_MASK = '1
) (
    // APB4 port (apb_clk domain)
    input  logic                                                      apb_clk,
    input  logic                                                      apb_rst,
           bsn_apb_if.sub                                             apb,
    // noc_clk domain
    input  logic                                                      noc_clk,
    input  logic                                                      noc_rst,
    input  logic                   [      NUM_INI-1:0]                decerr_valid,
    input  decerr_event_t          [      NUM_INI-1:0]                decerr_info,
    output logic                   [              7:0]                tgt_lo_cap,
    // noc_clk domain: error-protection events and settings
    input  logic                   [  NUM_RAS_SRC-1:0]                ras_ev_valid,
    input  bsn_ras_pkg::ras_kind_e [  NUM_RAS_SRC-1:0]                ras_ev_kind,
    input  bsn_ras_pkg::ras_loc_t  [  NUM_RAS_SRC-1:0]                ras_ev_loc,
    output logic                                                      ras_dpar_en,
    output logic                                                      ras_hpar_en,
    output logic                                                      ras_to_en,
    output logic                   [             15:0]                ras_to_prescale,
    output logic                   [              3:0]                ras_to_bound,
    output node_id_t                                                  ras_inj_node,
    output logic                   [              1:0]                ras_inj_kind,
    output logic                                                      ras_inj_gran,
    output logic                                                      ras_inj_arm,
    input  logic                                                      ras_inj_done,
    // noc_clk domain: congestion base to every router, congestion values for CONG_VALUE
    output cong_t                                                     cong_base,
    input  cong_t                  [MESH_X*MESH_Y-1:0][NUM_PORTS-1:0] cong_value,
    // QoS regulators (apb_clk domain), index = initiator
           bsn_qos_cfg_if.regs                                        qos                [NUM_INI],
    // noc_clk domain: router clock gating and fabric quiesce settings and status (bsn_pm_regs)
    output logic                   [             15:0]                pm_idle_time,
    output logic                                                      pm_cnt_clear,
    output logic                                                      qch_sw_req,
    output logic                   [             15:0]                qch_deny_bound,
    input  logic                   [MESH_X*MESH_Y-1:0]                rtr_asleep = '0,
    input  logic                   [MESH_X*MESH_Y-1:0][         31:0] gated_cnt = '0,
    input  logic                                                      gated_sat = 1'b0,
    input  logic                   [              1:0]                qch_state = '0,
    input  logic                                                      qch_req = 1'b0,
    input  logic                                                      qch_active = 1'b0,
    input  logic                                                      qch_drained = 1'b0,
    input  logic                   [              7:0]                qch_accept_cnt = '0,
    input  logic                   [              7:0]                qch_deny_cnt = '0,
    // noc_clk domain: node bypass (bsn_fault_regs): its quiesce request, the applied map and
    // fault configuration
    output logic                                                      fault_req,
    output logic                   [MESH_X*MESH_Y-1:0]                fault_map,
    output byp_cfg_t                                                  fault_cfg,
    // noc_clk domain: multicast destination sets of the groups, read by every initiator NI
    output mcast_mask_t            [ MCAST_GROUPS-1:0]                mcast_mask,
    // Interrupt (apb_clk domain)
    output logic                                                      irq,
    // apb_clk domain register, to the fabric's qactive: an APB access waits for noc_clk
    output logic                                                      noc_clk_req
);
  localparam int unsigned COUNT_W = ERR_STATUS_COUNT_W;
  localparam int unsigned SNAP_W = 1 + 2 + 1 + $bits(decerr_event_t) + COUNT_W;
  localparam int unsigned MCAST_SETS_W = MCAST_GROUPS * MCAST_MASK_W;
  localparam int unsigned CTRL_W = 1 + MCAST_SETS_W + CONG_SEL_PORT_W + CONG_SEL_NODE_W +
      CONG_BASE_BASE_W + TGT_LO_CAP_CAP_W;
  localparam int unsigned IRQ_W = 13;
  // Interrupt bits that this block defines; the others of IRQ_W are reserved and read as zero.
  localparam logic [IRQ_W-1:0] IRQ_DEFINED = IRQ_W'((1 << IRQ_STATUS_DECERR_LSB) |
      (1 << IRQ_STATUS_QOS_SAT_LSB) | (1 << IRQ_STATUS_QOS_URG_LSB) |
      (1 << IRQ_STATUS_DPAR_LSB) | (1 << IRQ_STATUS_HPAR_LSB) |
      (1 << IRQ_STATUS_TIMEOUT_LSB) | (1 << IRQ_STATUS_LATE_LSB) |
      (1 << IRQ_STATUS_QUIESCED_LSB) | (1 << IRQ_STATUS_QDENIED_LSB) |
      (1 << IRQ_STATUS_PM_SAT_LSB) | (1 << IRQ_STATUS_FAULT_LSB) |
      (1 << IRQ_STATUS_MCAST_ERR_LSB));

  if (CONFIG_ID > 255 || MESH_X > 15 || MESH_Y > 15 || NUM_INI > REG_QOS_MAX || NUM_TGT > 255)
  begin : g_bad_params
    $error("bsn_regblock: a configuration value does not fit its register field");
  end
  if ($bits(cong_t) != CONG_BASE_BASE_W) begin : g_bad_cong_w
    $error("bsn_regblock: CONG_BASE.BASE does not match the congestion value width");
  end
  if (IRQ_STATUS_DECERR_LSB >= IRQ_W || IRQ_STATUS_QOS_SAT_LSB >= IRQ_W ||
      IRQ_STATUS_QOS_URG_LSB >= IRQ_W || IRQ_STATUS_LATE_LSB >= IRQ_W ||
      IRQ_STATUS_QUIESCED_LSB >= IRQ_W || IRQ_STATUS_QDENIED_LSB >= IRQ_W ||
      IRQ_STATUS_PM_SAT_LSB >= IRQ_W || IRQ_STATUS_FAULT_LSB >= IRQ_W ||
      IRQ_STATUS_MCAST_ERR_LSB >= IRQ_W) begin : g_bad_irq
    $error("bsn_regblock: an interrupt bit lies outside IRQ_W");
  end

  // ---------------------------------------------------------------------------------------------
  // noc_clk domain: error log, and the control bundle from APB
  // ---------------------------------------------------------------------------------------------
  logic                                noc_clear;
  logic                                ctrl_dst_valid;
  logic          [         CTRL_W-1:0] ctrl_dst_data;
  logic          [                7:0] lo_cap_q;
  cong_t                               cong_base_q;
  logic          [CONG_SEL_NODE_W-1:0] noc_sel_node_q;
  logic          [CONG_SEL_PORT_W-1:0] noc_sel_port_q;
  mcast_mask_t   [   MCAST_GROUPS-1:0] noc_mcast_q;
  logic                                snap_valid;
  logic                                snap_ready;
  logic                                snap_log_valid;
  decerr_event_t                       snap_info;
  logic          [        COUNT_W-1:0] snap_count;
  logic          [                1:0] snap_epoch;
  logic                                snap_mcast;

  assign noc_clear = ctrl_dst_valid && ctrl_dst_data[CTRL_W-1];

  always_ff @(posedge noc_clk) begin
    if (noc_rst) begin
      lo_cap_q       <= TGT_LO_CAP_CAP_RESET;
      cong_base_q    <= CONG_BASE_BASE_RESET;
      noc_sel_node_q <= CONG_SEL_NODE_RESET;
      noc_sel_port_q <= CONG_SEL_PORT_RESET;
      noc_mcast_q    <= '0;
    end else if (ctrl_dst_valid) begin
      {noc_mcast_q, noc_sel_port_q, noc_sel_node_q, cong_base_q, lo_cap_q} <=
          ctrl_dst_data[CTRL_W-2:0];
    end
  end

  assign tgt_lo_cap = lo_cap_q;
  assign cong_base  = cong_base_q;
  assign mcast_mask = noc_mcast_q;

  logic [   CONG_VALUE_VALUE_W-1:0] cong_rd_value;
  logic [CONG_VALUE_SEL_NODE_W-1:0] cong_rd_node;
  logic [CONG_VALUE_SEL_PORT_W-1:0] cong_rd_port;

  bsn_cong_readout #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y)
  ) u_cong_readout (
      .noc_clk   (noc_clk),
      .noc_rst   (noc_rst),
      .sel_node  (noc_sel_node_q),
      .sel_port  (noc_sel_port_q),
      .cong_value(cong_value),
      .apb_clk   (apb_clk),
      .apb_rst   (apb_rst),
      .value     (cong_rd_value),
      .value_node(cong_rd_node),
      .value_port(cong_rd_port)
  );

  bsn_err_log #(
      .NUM_INI(NUM_INI),
      .COUNT_W(COUNT_W)
  ) u_err_log (
      .clk           (noc_clk),
      .rst           (noc_rst),
      .decerr_valid  (decerr_valid),
      .decerr_info   (decerr_info),
      .clear         (noc_clear),
      .snap_valid    (snap_valid),
      .snap_ready    (snap_ready),
      .snap_log_valid(snap_log_valid),
      .snap_info     (snap_info),
      .snap_count    (snap_count),
      .snap_epoch    (snap_epoch),
      .snap_mcast    (snap_mcast)
  );

  // ---------------------------------------------------------------------------------------------
  // Crossings
  // ---------------------------------------------------------------------------------------------
  logic              snap_dst_valid;
  logic [SNAP_W-1:0] snap_dst_data;
  logic              ctrl_src_valid;
  logic              ctrl_src_ready;
  logic [CTRL_W-1:0] ctrl_src_data;

  bsn_hs_sync #(
      .WIDTH(SNAP_W)
  ) u_snap_sync (
      .src_clk  (noc_clk),
      .src_rst  (noc_rst),
      .src_valid(snap_valid),
      .src_ready(snap_ready),
      .src_data ({snap_mcast, snap_epoch, snap_log_valid, snap_info, snap_count}),
      .dst_clk  (apb_clk),
      .dst_rst  (apb_rst),
      .dst_valid(snap_dst_valid),
      .dst_data (snap_dst_data)
  );

  bsn_hs_sync #(
      .WIDTH(CTRL_W)
  ) u_ctrl_sync (
      .src_clk  (apb_clk),
      .src_rst  (apb_rst),
      .src_valid(ctrl_src_valid),
      .src_ready(ctrl_src_ready),
      .src_data (ctrl_src_data),
      .dst_clk  (noc_clk),
      .dst_rst  (noc_rst),
      .dst_valid(ctrl_dst_valid),
      .dst_data (ctrl_dst_data)
  );

  // ---------------------------------------------------------------------------------------------
  // apb_clk domain: APB access decode
  // ---------------------------------------------------------------------------------------------
  logic        access;  // first cycle of an access phase (write effects are applied once)
  logic        wr_access;
  logic        apb_wait_q;  // access phase past its first cycle, PREADY low
  logic        err_clr_busy;  // an ERR_STATUS clear not yet applied and acknowledged
  logic        ras_clr_busy;  // likewise for RAS_LOG (bsn_ras_regs)
  logic        noc_clk_wait;  // the access phase is held until noc_clk has applied a clear
  logic [11:0] ofs;
  logic        flat_hit;
  logic        hit;
  logic [31:0] flat_rdata;
  logic [31:0] rdata;
  logic [31:0] wmask;  // PSTRB expanded to bits

  // No access completes while the apb_clk registers are held in reset: PREADY is low then.
  assign access    = apb.psel && apb.penable && !apb_wait_q && !apb_rst;
  assign wr_access = access && apb.pwrite;
  assign ofs       = {apb.paddr[11:2], 2'b00};

  always_comb begin
    case (ofs)
      REG_ID, REG_VERSION, REG_CFG0, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_ERR_STATUS,
      REG_ERR_ADDR_LO, REG_ERR_ADDR_HI, REG_ERR_ID, REG_TGT_LO_CAP, REG_CONG_BASE, REG_CONG_SEL,
      REG_CONG_VALUE:
      flat_hit = 1'b1;
      default: flat_hit = 1'b0;
    endcase
  end

  for (genvar b = 0; b < 4; b++) begin : g_wmask
    assign wmask[8*b+:8] = {8{apb.pstrb[b]}};
  end

  // Byte-strobed write of one field (at most FLD_MAX_W bits) that starts at bit lsb of the word.
  localparam int unsigned FLD_MAX_W = 8;

  function automatic logic [FLD_MAX_W-1:0] fld_wr(logic [FLD_MAX_W-1:0] old, int unsigned lsb);
    logic [FLD_MAX_W-1:0] m;
    logic [FLD_MAX_W-1:0] d;
    m = FLD_MAX_W'(wmask >> lsb);
    d = FLD_MAX_W'(apb.pwdata >> lsb);
    return (old & ~m) | (d & m);
  endfunction

  logic [31:0] wr_value_w1c;  // strobed write data, zero in unwritten bytes (for W1C)

  assign wr_value_w1c = apb.pwdata & wmask;

  // ---------------------------------------------------------------------------------------------
  // apb_clk domain: QoS regulator blocks
  // ---------------------------------------------------------------------------------------------
  // Only the blocks of present initiators exist: the offsets of the others hit nothing and
  // return PSLVERR.
  logic [NUM_INI-1:0]       qos_hit;
  logic [NUM_INI-1:0][31:0] qos_rdata;
  logic [NUM_INI-1:0]       qos_sat_event;
  logic [NUM_INI-1:0]       qos_urg_event;
  logic [       31:0]       qos_rdata_or;

  for (genvar i = 0; i < NUM_INI; i++) begin : g_qos
    bsn_qos_regs #(
        .BASE(REG_QOS_BASE + REG_QOS_STRIDE * 12'(i))
    ) u_qos_regs (
        .clk      (apb_clk),
        .rst      (apb_rst),
        .access   (access),
        .write    (apb.pwrite),
        .ofs      (ofs),
        .wdata    (apb.pwdata),
        .wmask    (wmask),
        .hit      (qos_hit[i]),
        .rdata    (qos_rdata[i]),
        .qos      (qos[i]),
        .sat_event(qos_sat_event[i]),
        .urg_event(qos_urg_event[i])
    );
  end

  // Each block's read data is zero unless it is hit, so the blocks combine by OR.
  always_comb begin
    qos_rdata_or = '0;
    for (int i = 0; i < NUM_INI; i++) qos_rdata_or = qos_rdata_or | qos_rdata[i];
  end

  // ---------------------------------------------------------------------------------------------
  // Error protection registers (their own crossings and noc_clk log)
  // ---------------------------------------------------------------------------------------------
  logic        ras_hit;
  logic [31:0] ras_rdata;
  logic        ras_dpar_event;
  logic        ras_hpar_event;
  logic        ras_timeout_event;
  logic        ras_late_event;

  bsn_ras_regs #(
      .NUM_SRC(NUM_RAS_SRC)
  ) u_ras_regs (
      .clk          (apb_clk),
      .rst          (apb_rst),
      .access       (access),
      .write        (apb.pwrite),
      .ofs          (ofs),
      .wdata        (apb.pwdata),
      .wmask        (wmask),
      .hit          (ras_hit),
      .rdata        (ras_rdata),
      .dpar_event   (ras_dpar_event),
      .hpar_event   (ras_hpar_event),
      .timeout_event(ras_timeout_event),
      .late_event   (ras_late_event),
      .noc_clk      (noc_clk),
      .noc_rst      (noc_rst),
      .ev_valid     (ras_ev_valid),
      .ev_kind      (ras_ev_kind),
      .ev_loc       (ras_ev_loc),
      .dpar_en      (ras_dpar_en),
      .hpar_en      (ras_hpar_en),
      .to_en        (ras_to_en),
      .to_prescale  (ras_to_prescale),
      .to_bound     (ras_to_bound),
      .inj_node     (ras_inj_node),
      .inj_kind     (ras_inj_kind),
      .inj_gran     (ras_inj_gran),
      .inj_arm      (ras_inj_arm),
      .inj_done     (ras_inj_done),
      .clear_busy   (ras_clr_busy)
  );

  // ---------------------------------------------------------------------------------------------
  // Router clock gating and fabric quiesce (0x600-0x6ff)
  // ---------------------------------------------------------------------------------------------
  logic        pm_hit;
  logic [31:0] pm_rdata;
  logic        pm_quiesced_event;
  logic        pm_denied_event;
  logic        pm_sat_event;

  bsn_pm_regs #(
      .NUM_NODES(MESH_X * MESH_Y)
  ) u_pm_regs (
      .apb_clk       (apb_clk),
      .apb_rst       (apb_rst),
      .access        (access),
      .write         (apb.pwrite),
      .ofs           (ofs),
      .wdata         (apb.pwdata),
      .wmask         (wmask),
      .hit           (pm_hit),
      .rdata         (pm_rdata),
      .quiesced_event(pm_quiesced_event),
      .denied_event  (pm_denied_event),
      .sat_event     (pm_sat_event),
      .noc_clk       (noc_clk),
      .noc_rst       (noc_rst),
      .idle_time     (pm_idle_time),
      .cnt_clear     (pm_cnt_clear),
      .sw_req        (qch_sw_req),
      .deny_bound    (qch_deny_bound),
      .rtr_asleep    (rtr_asleep),
      .gated_cnt     (gated_cnt),
      .gated_sat     (gated_sat),
      .q_state       (qch_state),
      .q_req         (qch_req),
      .q_active      (qch_active),
      .q_drained     (qch_drained),
      .accept_cnt    (qch_accept_cnt),
      .deny_cnt      (qch_deny_cnt)
  );

  // ---------------------------------------------------------------------------------------------
  // Node bypass fault map (0x700-0x77f)
  // ---------------------------------------------------------------------------------------------
  logic        fault_hit;
  logic        fault_refuse;
  logic [31:0] fault_rdata;
  logic        fault_event;

  bsn_fault_regs #(
      .MESH_X (MESH_X),
      .MESH_Y (MESH_Y),
      .BYP_DIR(BYP_DIR)
  ) u_fault_regs (
      .apb_clk    (apb_clk),
      .apb_rst    (apb_rst),
      .access     (access),
      .write      (apb.pwrite),
      .ofs        (ofs),
      .wdata      (apb.pwdata),
      .wmask      (wmask),
      .hit        (fault_hit),
      .refuse     (fault_refuse),
      .rdata      (fault_rdata),
      .fault_event(fault_event),
      .noc_clk    (noc_clk),
      .noc_rst    (noc_rst),
      .q_state    (qch_state),
      .fault_req  (fault_req),
      .fault_map  (fault_map),
      .fault_cfg  (fault_cfg)
  );

  // ---------------------------------------------------------------------------------------------
  // Multicast group sets (0x780-0x79f) and MCAST_STATUS (0x7c0)
  // ---------------------------------------------------------------------------------------------
  logic                           mcast_hit;
  logic        [            31:0] mcast_rdata;
  logic                           wr_mcast;
  mcast_mask_t [MCAST_GROUPS-1:0] mcast_apb;

  bsn_mcast_regs #(
      .INV_NODE_MASK(INV_NODE_MASK)
  ) u_mcast_regs (
      .apb_clk   (apb_clk),
      .apb_rst   (apb_rst),
      .access    (access),
      .write     (apb.pwrite),
      .ofs       (ofs),
      .wdata     (apb.pwdata),
      .wmask     (wmask),
      .hit       (mcast_hit),
      .rdata     (mcast_rdata),
      .group_wr  (wr_mcast),
      .ctrl_fire (ctrl_src_valid && ctrl_src_ready),
      .ctrl_ready(ctrl_src_ready),
      .masks     (mcast_apb)
  );

  assign hit = flat_hit || (|qos_hit) || ras_hit || pm_hit || fault_hit || mcast_hit;
  assign rdata = flat_rdata | qos_rdata_or | (ras_hit ? ras_rdata : '0) | pm_rdata | fault_rdata |
      mcast_rdata;

  // ---------------------------------------------------------------------------------------------
  // apb_clk domain: registers
  // ---------------------------------------------------------------------------------------------
  logic [IRQ_W-1:0] irq_en_q;
  logic [IRQ_W-1:0] irq_en_d;
  logic [IRQ_W-1:0] irq_stat_q;
  logic [IRQ_W-1:0] irq_stat_d;
  logic [IRQ_W-1:0] irq_set;
  logic [TGT_LO_CAP_CAP_W-1:0] cap_q;
  cong_t cong_base_apb_q;
  logic [CONG_SEL_NODE_W-1:0] sel_node_q;
  logic [CONG_SEL_PORT_W-1:0] sel_port_q;
  logic ctrl_pending_q;
  logic ctrl_pending_d;
  logic clear_pending_q;
  logic clear_pending_d;
  logic clear_sent_q;  // the bundle carrying a clear is in its handshake
  logic [1:0] epoch_q;  // clears sent to noc_clk: snapshot epoch to accept
  logic log_valid_q;
  decerr_event_t log_info_q;
  logic [COUNT_W-1:0] log_count_q;

  logic wr_irq_en;
  logic wr_irq_stat;
  logic wr_err_clear;
  logic wr_cap;
  logic wr_cong_base;
  logic wr_cong_sel;
  logic snap_accept;
  logic [1:0] snap_epoch_in;
  logic snap_log_valid_in;
  logic snap_mcast_in;
  decerr_event_t snap_info_in;
  logic [COUNT_W-1:0] snap_count_in;

  assign wr_irq_en = wr_access && (ofs == REG_IRQ_ENABLE);
  assign wr_irq_stat = wr_access && (ofs == REG_IRQ_STATUS);
  assign wr_err_clear = wr_access && (ofs == REG_ERR_STATUS) && wr_value_w1c[ERR_STATUS_VALID_LSB];
  assign wr_cap = wr_access && (ofs == REG_TGT_LO_CAP);
  assign wr_cong_base = wr_access && (ofs == REG_CONG_BASE);
  assign wr_cong_sel = wr_access && (ofs == REG_CONG_SEL);

  assign {snap_mcast_in, snap_epoch_in, snap_log_valid_in, snap_info_in, snap_count_in} =
      snap_dst_data;
  // A snapshot taken before the last clear reached noc_clk carries an older epoch: drop it. While
  // a clear waits to be sent, every snapshot predates it: drop those too. Clears that are written
  // while one is pending merge into one, and epoch_q counts the clears actually sent.
  assign snap_accept = snap_dst_valid && !clear_pending_q && (snap_epoch_in == epoch_q);

  // Interrupt status events: a newly accepted error-log snapshot that shows a logged error not
  // shown before, and the status events of the regulators (the OR over all of them).
  always_comb begin
    irq_set                           = '0;
    irq_set[IRQ_STATUS_DECERR_LSB]    = snap_accept && snap_log_valid_in && !log_valid_q;
    irq_set[IRQ_STATUS_QOS_SAT_LSB]   = |qos_sat_event;
    irq_set[IRQ_STATUS_QOS_URG_LSB]   = |qos_urg_event;
    irq_set[IRQ_STATUS_DPAR_LSB]      = ras_dpar_event;
    irq_set[IRQ_STATUS_HPAR_LSB]      = ras_hpar_event;
    irq_set[IRQ_STATUS_TIMEOUT_LSB]   = ras_timeout_event;
    irq_set[IRQ_STATUS_LATE_LSB]      = ras_late_event;
    irq_set[IRQ_STATUS_QUIESCED_LSB]  = pm_quiesced_event;
    irq_set[IRQ_STATUS_QDENIED_LSB]   = pm_denied_event;
    irq_set[IRQ_STATUS_PM_SAT_LSB]    = pm_sat_event;
    irq_set[IRQ_STATUS_FAULT_LSB]     = fault_event;
    // Every snapshot counts here, also one dropped for the log: its multicast flag is sent once.
    irq_set[IRQ_STATUS_MCAST_ERR_LSB] = snap_dst_valid && snap_mcast_in;
  end

  // Interrupt status: set by its event; a W1C write clears it (a set in the same cycle wins).
  always_comb begin
    irq_stat_d = irq_stat_q;
    if (wr_irq_stat) irq_stat_d = irq_stat_q & ~wr_value_w1c[IRQ_W-1:0];
    irq_stat_d = irq_stat_d | irq_set;
  end

  always_comb begin
    irq_en_d = irq_en_q;
    if (wr_irq_en) begin
      irq_en_d = ((irq_en_q & ~wmask[IRQ_W-1:0]) | (apb.pwdata[IRQ_W-1:0] & wmask[IRQ_W-1:0])) &
          IRQ_DEFINED;
    end
  end

  // Control bundle toward noc_clk: a cap, base, selection or group write or a log clear marks it
  // pending; it is sent as soon as the synchronizer is free, with the latest values.
  always_comb begin
    ctrl_pending_d  = ctrl_pending_q;
    clear_pending_d = clear_pending_q;
    if (ctrl_src_valid && ctrl_src_ready) begin
      ctrl_pending_d  = 1'b0;
      clear_pending_d = 1'b0;
    end
    if (wr_cap || wr_cong_base || wr_cong_sel || wr_err_clear || wr_mcast) begin
      ctrl_pending_d = 1'b1;
    end
    if (wr_err_clear) clear_pending_d = 1'b1;
  end

  // A clear is applied in noc_clk one cycle after the destination captures the bundle, before
  // the acknowledge rises; the source is ready again only after the acknowledge has returned
  // low, so a clearing write that completes then has its clear applied before any error that
  // an initiator NI reports after the completion.
  assign err_clr_busy = wr_err_clear || clear_pending_q || (clear_sent_q && !ctrl_src_ready);

  assign ctrl_src_valid = ctrl_pending_q;
  assign ctrl_src_data = {
    clear_pending_q, mcast_apb, sel_port_q, sel_node_q, cong_base_apb_q, cap_q
  };

  always_ff @(posedge apb_clk) begin
    if (apb_rst) begin
      irq_en_q        <= '0;
      irq_stat_q      <= '0;
      cap_q           <= TGT_LO_CAP_CAP_RESET;
      cong_base_apb_q <= CONG_BASE_BASE_RESET;
      sel_node_q      <= CONG_SEL_NODE_RESET;
      sel_port_q      <= CONG_SEL_PORT_RESET;
      ctrl_pending_q  <= 1'b0;
      clear_pending_q <= 1'b0;
      clear_sent_q    <= 1'b0;
      apb_wait_q      <= 1'b0;
      epoch_q         <= '0;
      log_valid_q     <= 1'b0;
      log_count_q     <= '0;
      irq             <= 1'b0;
    end else begin
      irq_stat_q      <= irq_stat_d;
      ctrl_pending_q  <= ctrl_pending_d;
      clear_pending_q <= clear_pending_d;
      apb_wait_q      <= apb.psel && apb.penable && !apb.pready;
      irq_en_q        <= irq_en_d;
      // irq is registered from the next status and enable, so it equals IRQ_STATUS & IRQ_ENABLE
      // in every cycle.
      irq             <= |(irq_stat_d & irq_en_d);
      if (ctrl_src_valid && ctrl_src_ready && clear_pending_q) begin
        epoch_q      <= epoch_q + 2'd1;
        clear_sent_q <= 1'b1;
      end else if (ctrl_src_ready) begin
        clear_sent_q <= 1'b0;
      end
      if (wr_cap) cap_q <= fld_wr(cap_q, TGT_LO_CAP_CAP_LSB);
      if (wr_cong_base) cong_base_apb_q <= fld_wr(cong_base_apb_q, CONG_BASE_BASE_LSB);
      if (wr_cong_sel) begin
        sel_node_q <= CONG_SEL_NODE_W'(fld_wr(8'(sel_node_q), CONG_SEL_NODE_LSB));
        sel_port_q <= CONG_SEL_PORT_W'(fld_wr(8'(sel_port_q), CONG_SEL_PORT_LSB));
      end
      // A clear empties the visible log at once; the noc_clk log follows when the control bundle
      // arrives.
      if (wr_err_clear) begin
        log_valid_q <= 1'b0;
        log_count_q <= '0;
      end else if (snap_accept) begin
        log_valid_q <= snap_log_valid_in;
        log_count_q <= snap_count_in;
      end
    end
  end

  always_ff @(posedge apb_clk) begin
    if (snap_accept && !wr_err_clear) begin
      log_info_q <= snap_info_in;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // apb_clk domain: request for noc_clk
  // ---------------------------------------------------------------------------------------------
  // The clears are the only accesses that wait on noc_clk; every other register, those of the
  // sub-blocks included, completes without wait states. The SoC may stop noc_clk in QUIESCED, so
  // a waiting access asks for it: noc_clk_req is high from the second cycle of the access phase
  // to the cycle in which PREADY is high (one cycle past the wait). It is a plain register, free
  // of glitches, and feeds the asynchronous qactive (bsn_qch_ctrl), which the SoC's clock
  // controller synchronizes; nothing in noc_clk samples it.
  logic noc_clk_req_q;

  assign noc_clk_wait = err_clr_busy || ras_clr_busy;

  always_ff @(posedge apb_clk) begin
    if (apb_rst) begin
      noc_clk_req_q <= 1'b0;
    end else begin
      noc_clk_req_q <= noc_clk_wait;
    end
  end

  assign noc_clk_req = noc_clk_req_q;

  // ---------------------------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    flat_rdata = '0;
    case (ofs)
      REG_ID: begin
        flat_rdata[ID_CONFIG_LSB+:ID_CONFIG_W] = ID_CONFIG_W'(CONFIG_ID);
        flat_rdata[ID_MAGIC_LSB+:ID_MAGIC_W]   = ID_MAGIC_RESET;
      end
      REG_VERSION: begin
        flat_rdata[VERSION_MINOR_LSB+:VERSION_MINOR_W] = VERSION_MINOR_RESET;
        flat_rdata[VERSION_MAJOR_LSB+:VERSION_MAJOR_W] = VERSION_MAJOR_RESET;
      end
      REG_CFG0: begin
        flat_rdata[CFG0_MESH_X_LSB+:CFG0_MESH_X_W]         = CFG0_MESH_X_W'(MESH_X);
        flat_rdata[CFG0_MESH_Y_LSB+:CFG0_MESH_Y_W]         = CFG0_MESH_Y_W'(MESH_Y);
        flat_rdata[CFG0_FLIT_BYTES_LSB+:CFG0_FLIT_BYTES_W] = CFG0_FLIT_BYTES_W'(FLIT_W / 8);
        flat_rdata[CFG0_NUM_INI_LSB+:CFG0_NUM_INI_W]       = CFG0_NUM_INI_W'(NUM_INI);
        flat_rdata[CFG0_NUM_TGT_LSB+:CFG0_NUM_TGT_W]       = CFG0_NUM_TGT_W'(NUM_TGT);
      end
      REG_IRQ_STATUS:  flat_rdata[IRQ_W-1:0] = irq_stat_q;
      REG_IRQ_ENABLE:  flat_rdata[IRQ_W-1:0] = irq_en_q;
      REG_ERR_STATUS: begin
        flat_rdata[ERR_STATUS_VALID_LSB]                   = log_valid_q;
        flat_rdata[ERR_STATUS_IS_WRITE_LSB]                = log_valid_q && log_info_q.is_write;
        flat_rdata[ERR_STATUS_INI_LSB+:ERR_STATUS_INI_W]   = log_valid_q ? log_info_q.ini : '0;
        flat_rdata[ERR_STATUS_KIND_LSB+:ERR_STATUS_KIND_W] = log_valid_q ? log_info_q.kind : '0;
        flat_rdata[ERR_STATUS_COUNT_LSB+:COUNT_W]          = log_count_q;
      end
      REG_ERR_ADDR_LO: flat_rdata = log_valid_q ? log_info_q.addr[31:0] : '0;
      REG_ERR_ADDR_HI: begin
        flat_rdata[ERR_ADDR_HI_ADDR_W-1:0] = log_valid_q ? log_info_q.addr[39:32] : '0;
      end
      REG_ERR_ID:      flat_rdata[ERR_ID_ID_W-1:0] = log_valid_q ? log_info_q.id : '0;
      REG_TGT_LO_CAP:  flat_rdata[TGT_LO_CAP_CAP_LSB+:TGT_LO_CAP_CAP_W] = cap_q;
      REG_CONG_BASE:   flat_rdata[CONG_BASE_BASE_LSB+:CONG_BASE_BASE_W] = cong_base_apb_q;
      REG_CONG_SEL: begin
        flat_rdata[CONG_SEL_NODE_LSB+:CONG_SEL_NODE_W] = sel_node_q;
        flat_rdata[CONG_SEL_PORT_LSB+:CONG_SEL_PORT_W] = sel_port_q;
      end
      REG_CONG_VALUE: begin
        flat_rdata[CONG_VALUE_VALUE_LSB+:CONG_VALUE_VALUE_W]       = cong_rd_value;
        flat_rdata[CONG_VALUE_SEL_NODE_LSB+:CONG_VALUE_SEL_NODE_W] = cong_rd_node;
        flat_rdata[CONG_VALUE_SEL_PORT_LSB+:CONG_VALUE_SEL_PORT_W] = cong_rd_port;
      end
      default:         flat_rdata = '0;
    endcase
  end

  // Wait states while the apb_clk registers are held in reset, and while a clear written by this
  // access is on its way (see err_clr_busy).
  assign apb.pready  = !apb_rst && !noc_clk_wait;
  assign apb.prdata  = (access && !apb.pwrite && hit) ? rdata : '0;
  // PSLVERR: an unmapped offset, or a refused FAULT_MAP write (the map is unchanged).
  assign apb.pslverr = access && (!hit || fault_refuse);

  // PPROT is accepted and not checked (every register is open to every access type); PADDR[1:0]
  // are ignored (word-aligned registers).
  logic unused_apb;
  assign unused_apb = ^{apb.pprot, apb.paddr[1:0]};

endmodule
