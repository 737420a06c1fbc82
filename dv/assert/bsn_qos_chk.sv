// Bound checker of bsn_qos_regulator (bound into every instance by bsn_qos_bind.sv).
//
// Handshakes: on the AR and AW channels of up and dn, VALID stays high and the payload stable
// until READY. Requests on up are at most 4 KB (AXI: a burst does not cross a 4 KB boundary).
// Admission: no dn request is raised while a commit is pending, other than one raised before;
// with an outstanding limit, no address handshake on dn at or above the limit; a disabled set
// passes AR and AW combinationally. Counters never decrease except after a clear. Commit: an
// apply only with no write burst in progress (every AW handshaked on dn has had its WLAST on up,
// counted here independently) and no address handshake on dn. Tokens (the true count) stay
// within [min(0, depth - 4096), depth] with the bucket enabled.
// Checks start after the first agent reset and are off while it is high; the AXI port checks
// (handshake stability, 4 KB) are also off while the agent domain's reset input agent_rst_in_n
// is low (it may fall between clock edges, when a manager drops its VALIDs with it, while
// agent_rst follows only two edges later).
module bsn_qos_chk
  import bsn_qos_pkg::*;
#(
    parameter int unsigned ID_W        = 8,
    parameter int unsigned ADDR_W      = 40,
    parameter int unsigned TOK_W       = 26,
    parameter int unsigned OUTST_CNT_W = 10
) (
    input logic                              agent_clk,
    input logic                              agent_rst,
    // Reset input of the agent domain, active low, before its synchronizer
    input logic                              agent_rst_in_n,
    // Up read and write address channels
    input logic                              u_arvalid,
    input logic                              u_arready,
    input logic        [           ID_W-1:0] u_arid,
    input logic        [         ADDR_W-1:0] u_araddr,
    input logic        [                7:0] u_arlen,
    input logic        [                2:0] u_arsize,
    input logic        [                1:0] u_arburst,
    input logic        [                3:0] u_arqos,
    input logic                              u_awvalid,
    input logic                              u_awready,
    input logic        [           ID_W-1:0] u_awid,
    input logic        [         ADDR_W-1:0] u_awaddr,
    input logic        [                7:0] u_awlen,
    input logic        [                2:0] u_awsize,
    input logic        [                1:0] u_awburst,
    input logic        [                3:0] u_awqos,
    input logic                              u_wvalid,
    input logic                              u_wready,
    input logic                              u_wlast,
    // Dn read and write address channels
    input logic                              d_arvalid,
    input logic                              d_arready,
    input logic        [           ID_W-1:0] d_arid,
    input logic        [         ADDR_W-1:0] d_araddr,
    input logic        [                7:0] d_arlen,
    input logic        [                2:0] d_arsize,
    input logic        [                1:0] d_arburst,
    input logic        [                3:0] d_arqos,
    input logic                              d_awvalid,
    input logic                              d_awready,
    input logic        [           ID_W-1:0] d_awid,
    input logic        [         ADDR_W-1:0] d_awaddr,
    input logic        [                7:0] d_awlen,
    input logic        [                2:0] d_awsize,
    input logic        [                1:0] d_awburst,
    input logic        [                3:0] d_awqos,
    // Internal state: applied set, commit, raised requests, handshake bytes, tokens, counts
    input qos_cfg_t                          act,
    input logic                              pending,
    input logic                              apply,
    input logic                              clear,
    input logic                              ar_raised,
    input logic                              aw_raised,
    input logic                              rd_hs_q,
    input logic        [QOS_REQ_BYTES_W-1:0] rd_hs_bytes_q,
    input logic                              wr_hs_q,
    input logic        [QOS_REQ_BYTES_W-1:0] wr_hs_bytes_q,
    input logic signed [          TOK_W-1:0] rd_tok_q,
    input logic signed [          TOK_W-1:0] wr_tok_q,
    input logic        [    OUTST_CNT_W-1:0] rd_outst,
    input logic        [    OUTST_CNT_W-1:0] wr_outst,
    input qos_cnt_t                          cnt
);

  localparam int unsigned MAX_BURST_BYTES = 4096;

  typedef struct packed {
    logic [ID_W-1:0]   id;
    logic [ADDR_W-1:0] addr;
    logic [7:0]        len;
    logic [2:0]        size;
    logic [1:0]        burst;
    logic [3:0]        qos;
  } addr_req_t;

  bit                      reset_seen;
  addr_req_t               u_ar;
  addr_req_t               u_aw;
  addr_req_t               d_ar;
  addr_req_t               d_aw;
  int                      wr_open;
  logic signed [TOK_W-1:0] rd_tok_true;
  logic signed [TOK_W-1:0] wr_tok_true;
  logic signed [TOK_W-1:0] rd_tok_lo;
  logic signed [TOK_W-1:0] wr_tok_lo;
  logic signed [TOK_W-1:0] rd_tok_hi;
  logic signed [TOK_W-1:0] wr_tok_hi;
  logic                    chk_off;
  logic                    port_off;

  initial reset_seen = 1'b0;

  always @(posedge agent_clk) begin
    if (agent_rst) begin
      reset_seen <= 1'b1;
    end
  end

  assign chk_off  = agent_rst || !reset_seen;
  assign port_off = chk_off || !agent_rst_in_n;

  assign u_ar     = '{u_arid, u_araddr, u_arlen, u_arsize, u_arburst, u_arqos};
  assign u_aw     = '{u_awid, u_awaddr, u_awlen, u_awsize, u_awburst, u_awqos};
  assign d_ar     = '{d_arid, d_araddr, d_arlen, d_arsize, d_arburst, d_arqos};
  assign d_aw     = '{d_awid, d_awaddr, d_awlen, d_awsize, d_awburst, d_awqos};

  // Write bursts handshaked on dn without their WLAST on up (negative while W leads AW).
  always @(posedge agent_clk) begin
    if (agent_rst) begin
      wr_open <= 0;
    end else begin
      wr_open <= wr_open + ((d_awvalid && d_awready) ? 1 : 0)
          - ((u_wvalid && u_wready && u_wlast) ? 1 : 0);
    end
  end

  // True token counts: the register less the bytes of the previous cycle's handshake.
  always_comb begin
    rd_tok_true = rd_tok_q;
    wr_tok_true = wr_tok_q;
    if (rd_hs_q && act.rd.bucket_en) begin
      rd_tok_true = rd_tok_q - TOK_W'({rd_hs_bytes_q, 8'b0});
    end
    if (wr_hs_q && act.wr.bucket_en) begin
      wr_tok_true = wr_tok_q - TOK_W'({wr_hs_bytes_q, 8'b0});
    end
    rd_tok_hi = TOK_W'({act.rd.depth, 8'b0});
    wr_tok_hi = TOK_W'({act.wr.depth, 8'b0});
    rd_tok_lo = (act.rd.depth < MAX_BURST_BYTES) ?
        TOK_W'(($signed({1'b0, act.rd.depth}) - MAX_BURST_BYTES) * 256) : '0;
    wr_tok_lo = (act.wr.depth < MAX_BURST_BYTES) ?
        TOK_W'(($signed({1'b0, act.wr.depth}) - MAX_BURST_BYTES) * 256) : '0;
  end

  // ------------------------------------------------------------------------------------------
  // AXI handshake stability
  // ------------------------------------------------------------------------------------------
  a_up_ar_stable :
  assert property (@(posedge agent_clk) disable iff (port_off)
      u_arvalid && !u_arready |=> u_arvalid && (u_ar == $past(
      u_ar
  )))
  else $error("bsn_qos_chk: up AR withdrawn or changed before its handshake");

  a_up_aw_stable :
  assert property (@(posedge agent_clk) disable iff (port_off)
      u_awvalid && !u_awready |=> u_awvalid && (u_aw == $past(
      u_aw
  )))
  else $error("bsn_qos_chk: up AW withdrawn or changed before its handshake");

  a_dn_ar_stable :
  assert property (@(posedge agent_clk) disable iff (port_off)
      d_arvalid && !d_arready |=> d_arvalid && (d_ar == $past(
      d_ar
  )))
  else $error("bsn_qos_chk: dn AR withdrawn or changed before its handshake");

  a_dn_aw_stable :
  assert property (@(posedge agent_clk) disable iff (port_off)
      d_awvalid && !d_awready |=> d_awvalid && (d_aw == $past(
      d_aw
  )))
  else $error("bsn_qos_chk: dn AW withdrawn or changed before its handshake");

  a_up_ar_4k :
  assert property (@(posedge agent_clk) disable iff (port_off) u_arvalid |-> axi_req_bytes(
      u_arlen, u_arsize
  ) <= MAX_BURST_BYTES)
  else $error("bsn_qos_chk: up AR larger than 4 KB");

  a_up_aw_4k :
  assert property (@(posedge agent_clk) disable iff (port_off) u_awvalid |-> axi_req_bytes(
      u_awlen, u_awsize
  ) <= MAX_BURST_BYTES)
  else $error("bsn_qos_chk: up AW larger than 4 KB");

  // The request on dn is the request on up (payload other than AxQOS unchanged).
  a_ar_pass :
  assert property (@(posedge agent_clk) disable iff (chk_off)
      d_arvalid |-> u_arvalid && (d_ar.addr == u_ar.addr) && (d_ar.id == u_ar.id)
      && (d_ar.len == u_ar.len) && (d_ar.size == u_ar.size) && (d_arready == u_arready))
  else $error("bsn_qos_chk: dn AR differs from up AR");

  a_aw_pass :
  assert property (@(posedge agent_clk) disable iff (chk_off)
      d_awvalid |-> u_awvalid && (d_aw.addr == u_aw.addr) && (d_aw.id == u_aw.id)
      && (d_aw.len == u_aw.len) && (d_aw.size == u_aw.size) && (d_awready == u_awready))
  else $error("bsn_qos_chk: dn AW differs from up AW");

  // ------------------------------------------------------------------------------------------
  // Admission
  // ------------------------------------------------------------------------------------------
  a_no_ar_while_pending :
  assert property (@(posedge agent_clk) disable iff (chk_off) pending && !ar_raised |-> !d_arvalid)
  else $error("bsn_qos_chk: AR admitted while a commit is pending");

  a_no_aw_while_pending :
  assert property (@(posedge agent_clk) disable iff (chk_off) pending && !aw_raised |-> !d_awvalid)
  else $error("bsn_qos_chk: AW admitted while a commit is pending");

  a_rd_outst_limit :
  assert property (@(posedge agent_clk) disable iff (chk_off)
      (act.rd.max_outst != '0) && d_arvalid && d_arready
      |-> rd_outst < OUTST_CNT_W'(act.rd.max_outst))
  else $error("bsn_qos_chk: AR admitted at the outstanding limit");

  a_wr_outst_limit :
  assert property (@(posedge agent_clk) disable iff (chk_off)
      (act.wr.max_outst != '0) && d_awvalid && d_awready
      |-> wr_outst < OUTST_CNT_W'(act.wr.max_outst))
  else $error("bsn_qos_chk: AW admitted at the outstanding limit");

  // A count above the limit only follows a commit that lowered it, and then never grows.
  a_rd_outst_no_grow :
  assert property (@(posedge agent_clk) disable iff (chk_off)
      (act.rd.max_outst != '0) && (rd_outst >= OUTST_CNT_W'(act.rd.max_outst))
      |=> rd_outst <= $past(
      rd_outst
  ))
  else $error("bsn_qos_chk: read outstanding count grew at or above its limit");

  a_wr_outst_no_grow :
  assert property (@(posedge agent_clk) disable iff (chk_off)
      (act.wr.max_outst != '0) && (wr_outst >= OUTST_CNT_W'(act.wr.max_outst))
      |=> wr_outst <= $past(
      wr_outst
  ))
  else $error("bsn_qos_chk: write outstanding count grew at or above its limit");

  a_disabled_pass :
  assert property (@(posedge agent_clk) disable iff (chk_off)
      (act == '0) && !pending |-> (d_arvalid == u_arvalid) && (d_awvalid == u_awvalid)
      && (d_arqos == u_arqos) && (d_awqos == u_awqos))
  else $error("bsn_qos_chk: a disabled regulator did not pass AR/AW combinationally");

  // ------------------------------------------------------------------------------------------
  // Counters
  // ------------------------------------------------------------------------------------------
  a_cnt_no_decrease :
  assert property (@(posedge agent_clk) disable iff (chk_off) !clear |=> (cnt.rd_bytes >= $past(
      cnt.rd_bytes
  )) && (cnt.wr_bytes >= $past(
      cnt.wr_bytes
  )) && (cnt.rd_stall >= $past(
      cnt.rd_stall
  )) && (cnt.wr_stall >= $past(
      cnt.wr_stall
  )))
  else $error("bsn_qos_chk: a counter decreased without a clear");

  a_cnt_clear :
  assert property (@(posedge agent_clk) disable iff (chk_off) clear |=> cnt == '0)
  else $error("bsn_qos_chk: a clear left a counter non-zero");

  // ------------------------------------------------------------------------------------------
  // Commit and quiet point
  // ------------------------------------------------------------------------------------------
  a_apply_quiet :
  assert property (@(posedge agent_clk) disable iff (chk_off)
      apply |-> (wr_open <= 0) && !(d_arvalid && d_arready) && !(d_awvalid && d_awready))
  else $error("bsn_qos_chk: a commit applied with a write burst in progress or a handshake");

  a_apply_pending :
  assert property (@(posedge agent_clk) disable iff (chk_off) apply |-> pending)
  else $error("bsn_qos_chk: a commit applied without one pending");

  // ------------------------------------------------------------------------------------------
  // Tokens
  // ------------------------------------------------------------------------------------------
  a_rd_tokens :
  assert property (@(posedge agent_clk) disable iff (chk_off)
      act.rd.bucket_en |-> (rd_tok_true <= rd_tok_hi) && (rd_tok_true >= rd_tok_lo))
  else $error("bsn_qos_chk: read tokens out of range");

  a_wr_tokens :
  assert property (@(posedge agent_clk) disable iff (chk_off)
      act.wr.bucket_en |-> (wr_tok_true <= wr_tok_hi) && (wr_tok_true >= wr_tok_lo))
  else $error("bsn_qos_chk: write tokens out of range");

endmodule
