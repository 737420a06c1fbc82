// bsn_qos_pkg: definitions shared by the QoS regulators and the register block.
// Function: the widths and encodings of one regulator's setting set (token bucket rate and depth,
// outstanding limit and AxQOS override per direction, urgency bound and level), of its counters
// (bytes admitted, agent cycles held, per direction) and of the status snapshot that crosses from
// the agent domain to apb_clk (counters, saturation flags, escalation and commit counts).
// Latency: none (definitions only). Handshakes: none.
package bsn_qos_pkg;

  // Token bucket rate: bytes per agent_clk cycle, unsigned fixed point with QOS_RATE_FRAC_W
  // fractional bits (8.8: 1/256 byte per cycle steps, up to 255.996 bytes per cycle).
  localparam int unsigned QOS_RATE_W = 16;
  localparam int unsigned QOS_RATE_FRAC_W = 8;
  // Token bucket depth in whole bytes.
  localparam int unsigned QOS_DEPTH_W = 16;
  // Outstanding-transaction limit per direction; 0: no limit.
  localparam int unsigned QOS_OUTST_W = 8;
  // Urgency bound in agent_clk cycles a request is held; 0: no escalation.
  localparam int unsigned QOS_URG_BOUND_W = 16;
  // AXI AxQOS value.
  localparam int unsigned QOS_AXQOS_W = 4;
  // Byte and stall counters, saturating.
  localparam int unsigned QOS_CNT_W = 32;
  // Wrapping event counts carried in the status snapshot.
  localparam int unsigned QOS_URG_EVT_W = 8;
  localparam int unsigned QOS_EPOCH_W = 4;

  // Directions, used as array indices.
  localparam int unsigned QOS_DIR_RD = 0;
  localparam int unsigned QOS_DIR_WR = 1;

  // Settings of one direction (read: AR/R, write: AW/W/B).
  typedef struct packed {
    logic                   bucket_en;  // 1: admission waits for tokens
    logic [QOS_RATE_W-1:0]  rate;       // bytes per agent_clk cycle, 8.8 fixed point
    logic [QOS_DEPTH_W-1:0] depth;      // bucket depth, bytes
    logic [QOS_OUTST_W-1:0] max_outst;  // outstanding limit, 0: none
    logic                   ovr_en;     // 1: AxQOS replaced by ovr_qos
    logic [QOS_AXQOS_W-1:0] ovr_qos;
  } qos_dir_cfg_t;

  // One regulator's whole setting set: written to shadow registers on apb_clk, carried to the
  // agent domain by a commit and applied there at a quiet point. The all-zero set (the reset
  // value) is a disabled regulator: requests pass with no added cycle.
  typedef struct packed {
    logic [QOS_URG_BOUND_W-1:0] urg_bound;  // agent cycles held before escalation, 0: off
    logic [QOS_AXQOS_W-1:0]     urg_qos;    // AxQOS of an escalated request
    qos_dir_cfg_t               wr;
    qos_dir_cfg_t               rd;
  } qos_cfg_t;

  // Counters of one regulator (agent domain), saturating at all ones.
  typedef struct packed {
    logic [QOS_CNT_W-1:0] wr_stall;  // agent cycles a write request was held by the regulator
    logic [QOS_CNT_W-1:0] rd_stall;  // agent cycles a read request was held by the regulator
    logic [QOS_CNT_W-1:0] wr_bytes;  // bytes of write requests admitted
    logic [QOS_CNT_W-1:0] rd_bytes;  // bytes of read requests admitted
  } qos_cnt_t;

  // Saturation flags, one per counter, in the order of qos_cnt_t from the LSB.
  localparam int unsigned QOS_SAT_RD_BYTES = 0;
  localparam int unsigned QOS_SAT_WR_BYTES = 1;
  localparam int unsigned QOS_SAT_RD_STALL = 2;
  localparam int unsigned QOS_SAT_WR_STALL = 3;

  // Status snapshot, agent domain to apb_clk (handshake bundle synchronizer, sent continuously).
  typedef struct packed {
    logic [QOS_EPOCH_W-1:0]   commit_epoch;  // setting sets applied since reset, wrapping
    logic [QOS_EPOCH_W-1:0]   clear_epoch;   // counter clears applied since reset, wrapping
    logic [QOS_URG_EVT_W-1:0] urg_events;    // escalations since reset, wrapping
    logic [3:0]               sat;           // counter saturated since its last clear
    qos_cnt_t                 cnt;
  } qos_snap_t;

  // Bytes of an AXI request: (AxLEN + 1) << AxSIZE, up to 256 x 128 bytes.
  localparam int unsigned QOS_REQ_BYTES_W = 16;
  // AxLEN and AxSIZE widths (AXI4)
  localparam int unsigned QOS_AXLEN_W = 8;
  localparam int unsigned QOS_AXSIZE_W = 3;

  function automatic logic [QOS_REQ_BYTES_W-1:0] axi_req_bytes(logic [7:0] len, logic [2:0] size);
    return QOS_REQ_BYTES_W'({8'b0, len} + 16'd1) << size;
  endfunction

endpackage
