// Flat-port wrapper of the register block for the equivalence proofs of the mutation table.
//
// Function: instantiates bsn_regblock at the edge-pair configuration (three initiators, one
// target, 2 x 2 mesh, 64-bit flits) with its APB and regulator interfaces brought out as plain
// ports, so that Yosys can read the same top from the product sources and from a mutated copy
// (dv/mutants/equiv/M27.f).
// Latency and handshakes: those of bsn_regblock; this module adds no logic.
module bsn_regblock_equiv_top
  import bsn_pkg::*;
  import bsn_qos_pkg::*;
#(
    parameter int unsigned NUM_INI = 3,
    parameter int unsigned MESH_N  = 4
) (
    // APB4 port (apb_clk domain)
    input  logic                                       apb_clk,
    input  logic                                       apb_rst,
    input  logic                                       psel,
    input  logic                                       penable,
    input  logic                                       pwrite,
    input  logic          [       11:0]                paddr,
    input  logic          [       31:0]                pwdata,
    input  logic          [        3:0]                pstrb,
    input  logic          [        2:0]                pprot,
    output logic          [       31:0]                prdata,
    output logic                                       pready,
    output logic                                       pslverr,
    // noc_clk domain
    input  logic                                       noc_clk,
    input  logic                                       noc_rst,
    input  logic          [NUM_INI-1:0]                decerr_valid,
    input  decerr_event_t [NUM_INI-1:0]                decerr_info,
    output logic          [        7:0]                tgt_lo_cap,
    output cong_t                                      cong_base,
    input  cong_t         [ MESH_N-1:0][NUM_PORTS-1:0] cong_value,
    // QoS regulators, index = initiator
    output qos_cfg_t      [NUM_INI-1:0]                qos_cfg,
    output logic          [NUM_INI-1:0]                qos_commit_valid,
    input  logic          [NUM_INI-1:0]                qos_commit_ready,
    output logic          [NUM_INI-1:0]                qos_clear_valid,
    input  logic          [NUM_INI-1:0]                qos_clear_ready,
    input  logic          [NUM_INI-1:0]                qos_snap_valid,
    input  qos_snap_t     [NUM_INI-1:0]                qos_snap,
    // Interrupt
    output logic                                       irq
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
      .NUM_INI  (NUM_INI),
      .NUM_TGT  (1),
      .MESH_X   (2),
      .MESH_Y   (2),
      .FLIT_W   (64),
      .CONFIG_ID(1)
  ) u_regblock (
      .apb_clk     (apb_clk),
      .apb_rst     (apb_rst),
      .apb         (apb),
      .noc_clk     (noc_clk),
      .noc_rst     (noc_rst),
      .decerr_valid(decerr_valid),
      .decerr_info (decerr_info),
      .tgt_lo_cap  (tgt_lo_cap),
      .cong_base   (cong_base),
      .cong_value  (cong_value),
      .qos         (qos),
      .irq         (irq)
  );

endmodule
