// bsn_regblock: APB4 register block of Basalt-NoC (map: sw/bsn_regs.tsv, doc/registers.rst).
// Function: identification and configuration registers, the decode-error log (first error since
// the last clear, held until cleared, with a saturating error count), interrupt status (W1C) and
// enable with one level interrupt, and the target NIs' low-class issue cap. The error log lives
// in the noc_clk domain (bsn_err_log) and reaches apb_clk as handshake snapshots; the cap and
// the log clear cross to noc_clk as one handshake bundle (latest value wins).
// Latency: zero-wait APB (PREADY high in every access phase); a register write reaches noc_clk
// after one handshake (a few cycles of each clock); an error reaches ERR_STATUS and IRQ_STATUS
// about six cycles of each clock after the NI reports it.
// Handshakes: APB4 setup and access phases; PSLVERR for unmapped offsets; PSTRB selects the bytes
// written. irq is a registered level in the apb_clk domain.
module bsn_regblock
  import bsn_pkg::*;
  import bsn_regs_pkg::*;
#(
    parameter int unsigned NUM_INI   = 12,
    parameter int unsigned NUM_TGT   = 4,
    parameter int unsigned MESH_X    = 4,
    parameter int unsigned MESH_Y    = 4,
    parameter int unsigned FLIT_W    = 128,
    parameter int unsigned CONFIG_ID = 0
) (
    // APB4 port (apb_clk domain)
    input  logic                        apb_clk,
    input  logic                        apb_rst,
           bsn_apb_if.sub               apb,
    // noc_clk domain
    input  logic                        noc_clk,
    input  logic                        noc_rst,
    input  logic          [NUM_INI-1:0] decerr_valid,
    input  decerr_event_t [NUM_INI-1:0] decerr_info,
    output logic          [        7:0] tgt_lo_cap,
    // Interrupt (apb_clk domain)
    output logic                        irq
);
  localparam int unsigned COUNT_W = ERR_STATUS_COUNT_W;
  localparam int unsigned SNAP_W = 2 + 1 + $bits(decerr_event_t) + COUNT_W;
  localparam int unsigned CTRL_W = 1 + TGT_LO_CAP_CAP_W;

  if (CONFIG_ID > 255 || MESH_X > 15 || MESH_Y > 15 || NUM_INI > 16 || NUM_TGT > 255) begin
    : g_bad_params
    $error("bsn_regblock: a configuration value does not fit its register field");
  end

  // ---------------------------------------------------------------------------------------------
  // noc_clk domain: error log, and the control bundle from APB
  // ---------------------------------------------------------------------------------------------
  logic                        noc_clear;
  logic                        ctrl_dst_valid;
  logic          [ CTRL_W-1:0] ctrl_dst_data;
  logic          [        7:0] lo_cap_q;
  logic                        snap_valid;
  logic                        snap_ready;
  logic                        snap_log_valid;
  decerr_event_t               snap_info;
  logic          [COUNT_W-1:0] snap_count;
  logic          [        1:0] snap_epoch;

  assign noc_clear = ctrl_dst_valid && ctrl_dst_data[CTRL_W-1];

  always_ff @(posedge noc_clk) begin
    if (noc_rst) begin
      lo_cap_q <= TGT_LO_CAP_CAP_RESET;
    end else if (ctrl_dst_valid) begin
      lo_cap_q <= ctrl_dst_data[TGT_LO_CAP_CAP_W-1:0];
    end
  end

  assign tgt_lo_cap = lo_cap_q;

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
      .snap_epoch    (snap_epoch)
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
      .src_data ({snap_epoch, snap_log_valid, snap_info, snap_count}),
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
  logic        access;
  logic        wr_access;
  logic [11:0] ofs;
  logic        hit;
  logic [31:0] rdata;

  assign access    = apb.psel && apb.penable;
  assign wr_access = access && apb.pwrite;
  assign ofs       = {apb.paddr[11:2], 2'b00};

  always_comb begin
    case (ofs)
      REG_ID, REG_VERSION, REG_CFG0, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_ERR_STATUS,
      REG_ERR_ADDR_LO, REG_ERR_ADDR_HI, REG_ERR_ID, REG_TGT_LO_CAP:
      hit = 1'b1;
      default: hit = 1'b0;
    endcase
  end

  // Byte-strobed write value of a 32-bit register.
  function automatic logic [31:0] strobe_merge(logic [31:0] old, logic [31:0] wdata,
                                               logic [3:0] strb);
    logic [31:0] merged;
    for (int b = 0; b < 4; b++) begin
      merged[8*b+:8] = strb[b] ? wdata[8*b+:8] : old[8*b+:8];
    end
    return merged;
  endfunction

  logic [31:0] wr_value_w1c;  // strobed write data, zero in unwritten bytes (for W1C)

  assign wr_value_w1c = strobe_merge(32'h0, apb.pwdata, apb.pstrb);

  // ---------------------------------------------------------------------------------------------
  // apb_clk domain: registers
  // ---------------------------------------------------------------------------------------------
  logic irq_en_q;
  logic irq_stat_q;
  logic irq_stat_d;
  logic [TGT_LO_CAP_CAP_W-1:0] cap_q;
  logic ctrl_pending_q;
  logic ctrl_pending_d;
  logic clear_pending_q;
  logic clear_pending_d;
  logic [1:0] epoch_q;  // clears sent to noc_clk: snapshot epoch to accept
  logic irq_en_d;
  logic log_valid_q;
  decerr_event_t log_info_q;
  logic [COUNT_W-1:0] log_count_q;

  logic wr_irq_en;
  logic wr_irq_stat;
  logic wr_err_clear;
  logic wr_cap;
  logic snap_accept;
  logic [1:0] snap_epoch_in;
  logic snap_log_valid_in;
  decerr_event_t snap_info_in;
  logic [COUNT_W-1:0] snap_count_in;

  assign wr_irq_en = wr_access && (ofs == REG_IRQ_ENABLE);
  assign wr_irq_stat = wr_access && (ofs == REG_IRQ_STATUS);
  assign wr_err_clear = wr_access && (ofs == REG_ERR_STATUS) && wr_value_w1c[ERR_STATUS_VALID_LSB];
  assign wr_cap = wr_access && (ofs == REG_TGT_LO_CAP);

  assign {snap_epoch_in, snap_log_valid_in, snap_info_in, snap_count_in} = snap_dst_data;
  // A snapshot taken before the last clear reached noc_clk carries an older epoch: drop it. While
  // a clear waits to be sent, every snapshot predates it: drop those too. Clears that are written
  // while one is pending merge into one, and epoch_q counts the clears actually sent.
  assign snap_accept = snap_dst_valid && !clear_pending_q && (snap_epoch_in == epoch_q);

  // Interrupt status: set when a newly accepted snapshot shows a logged error that was not shown
  // before; a W1C write clears it (a set in the same cycle wins).
  always_comb begin
    irq_stat_d = irq_stat_q;
    if (wr_irq_stat && wr_value_w1c[IRQ_STATUS_DECERR_LSB]) irq_stat_d = 1'b0;
    if (snap_accept && snap_log_valid_in && !log_valid_q) irq_stat_d = 1'b1;
  end

  always_comb begin
    irq_en_d = irq_en_q;
    if (wr_irq_en) begin
      irq_en_d = strobe_merge({31'b0, irq_en_q}, apb.pwdata, apb.pstrb) [IRQ_ENABLE_DECERR_LSB];
    end
  end

  // Control bundle toward noc_clk: a cap write or a log clear marks it pending; it is sent as
  // soon as the synchronizer is free, with the latest cap value.
  always_comb begin
    ctrl_pending_d  = ctrl_pending_q;
    clear_pending_d = clear_pending_q;
    if (ctrl_src_valid && ctrl_src_ready) begin
      ctrl_pending_d  = 1'b0;
      clear_pending_d = 1'b0;
    end
    if (wr_cap || wr_err_clear) ctrl_pending_d = 1'b1;
    if (wr_err_clear) clear_pending_d = 1'b1;
  end

  assign ctrl_src_valid = ctrl_pending_q;
  assign ctrl_src_data  = {clear_pending_q, cap_q};

  always_ff @(posedge apb_clk) begin
    if (apb_rst) begin
      irq_en_q        <= 1'b0;
      irq_stat_q      <= 1'b0;
      cap_q           <= TGT_LO_CAP_CAP_RESET;
      ctrl_pending_q  <= 1'b0;
      clear_pending_q <= 1'b0;
      epoch_q         <= '0;
      log_valid_q     <= 1'b0;
      log_count_q     <= '0;
      irq             <= 1'b0;
    end else begin
      irq_stat_q      <= irq_stat_d;
      ctrl_pending_q  <= ctrl_pending_d;
      clear_pending_q <= clear_pending_d;
      irq_en_q        <= irq_en_d;
      // irq is registered from the next status and enable, so it equals IRQ_STATUS & IRQ_ENABLE
      // in every cycle.
      irq             <= irq_stat_d && irq_en_d;
      if (ctrl_src_valid && ctrl_src_ready && clear_pending_q) begin
        epoch_q <= epoch_q + 2'd1;
      end
      if (wr_cap) begin
        cap_q <= strobe_merge({24'b0, cap_q}, apb.pwdata, apb.pstrb) [TGT_LO_CAP_CAP_W-1:0];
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
  // Read data
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    rdata = '0;
    case (ofs)
      REG_ID: begin
        rdata[ID_CONFIG_LSB+:ID_CONFIG_W] = ID_CONFIG_W'(CONFIG_ID);
        rdata[ID_MAGIC_LSB+:ID_MAGIC_W]   = ID_MAGIC_RESET;
      end
      REG_VERSION: begin
        rdata[VERSION_MINOR_LSB+:VERSION_MINOR_W] = VERSION_MINOR_RESET;
        rdata[VERSION_MAJOR_LSB+:VERSION_MAJOR_W] = VERSION_MAJOR_RESET;
      end
      REG_CFG0: begin
        rdata[CFG0_MESH_X_LSB+:CFG0_MESH_X_W]         = CFG0_MESH_X_W'(MESH_X);
        rdata[CFG0_MESH_Y_LSB+:CFG0_MESH_Y_W]         = CFG0_MESH_Y_W'(MESH_Y);
        rdata[CFG0_FLIT_BYTES_LSB+:CFG0_FLIT_BYTES_W] = CFG0_FLIT_BYTES_W'(FLIT_W / 8);
        rdata[CFG0_NUM_INI_LSB+:CFG0_NUM_INI_W]       = CFG0_NUM_INI_W'(NUM_INI);
        rdata[CFG0_NUM_TGT_LSB+:CFG0_NUM_TGT_W]       = CFG0_NUM_TGT_W'(NUM_TGT);
      end
      REG_IRQ_STATUS:  rdata[IRQ_STATUS_DECERR_LSB] = irq_stat_q;
      REG_IRQ_ENABLE:  rdata[IRQ_ENABLE_DECERR_LSB] = irq_en_q;
      REG_ERR_STATUS: begin
        rdata[ERR_STATUS_VALID_LSB]                 = log_valid_q;
        rdata[ERR_STATUS_IS_WRITE_LSB]              = log_valid_q && log_info_q.is_write;
        rdata[ERR_STATUS_INI_LSB+:ERR_STATUS_INI_W] = log_valid_q ? log_info_q.ini : '0;
        rdata[ERR_STATUS_COUNT_LSB+:COUNT_W]        = log_count_q;
      end
      REG_ERR_ADDR_LO: rdata = log_valid_q ? log_info_q.addr[31:0] : '0;
      REG_ERR_ADDR_HI: rdata[ERR_ADDR_HI_ADDR_W-1:0] = log_valid_q ? log_info_q.addr[39:32] : '0;
      REG_ERR_ID:      rdata[ERR_ID_ID_W-1:0] = log_valid_q ? log_info_q.id : '0;
      REG_TGT_LO_CAP:  rdata[TGT_LO_CAP_CAP_W-1:0] = cap_q;
      default:         rdata = '0;
    endcase
  end

  assign apb.pready  = 1'b1;
  assign apb.prdata  = (access && !apb.pwrite && hit) ? rdata : '0;
  assign apb.pslverr = access && !hit;

  // PPROT is accepted and not checked (every register is open to every access type); PADDR[1:0]
  // are ignored (word-aligned registers).
  logic unused_apb;
  assign unused_apb = ^{apb.pprot, apb.paddr[1:0]};

endmodule
