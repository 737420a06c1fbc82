// bsn_mcast_regs: the register block's part for multicast (MCAST_GROUP[0..7] at 0x780,
// MCAST_STATUS at 0x7c0), in the apb_clk domain.
// Function: the eight destination sets (node bit masks, bits of nodes without an invalidation
// port kept at zero, so they read as zero), and MCAST_STATUS.PENDING. The sets travel to noc_clk
// in the register block's control handshake bundle: a group write asks the register block for a
// transfer (group_wr); PENDING is high from the write's edge until a transfer that carries the
// written value has completed its four-phase cycle. The destination takes the word in the edge
// that raises its acknowledge, and its noc_clk copy one cycle later, long before the acknowledge
// has returned low, so PENDING low means every initiator NI reads the new sets.
// Latency: zero-wait APB (read data and hit combinational on the offset); a write is in the
// registers from the next edge.
// Handshakes: ctrl_fire is the bundle's source handshake (valid and ready); ctrl_ready high
// again after a fire means that transfer completed.
module bsn_mcast_regs
  import bsn_pkg::*;
  import bsn_regs_pkg::*;
#(
    // Nodes with an invalidation port (configuration package); other bits stay zero
    parameter mcast_mask_t INV_NODE_MASK = '1
) (
    // apb_clk domain: clock, synchronous reset, APB access phase decoded by the register block
    input  logic                           apb_clk,
    input  logic                           apb_rst,
    input  logic                           access,
    input  logic                           write,
    input  logic        [            11:0] ofs,
    input  logic        [            31:0] wdata,
    input  logic        [            31:0] wmask,       // write strobes expanded to bits
    output logic                           hit,         // ofs is a register of this part
    output logic        [            31:0] rdata,       // read value of ofs, zero when not hit
    // Control bundle: a group was written (transfer wanted), the bundle's source handshake and
    // ready, and the sets sent with it
    output logic                           group_wr,
    input  logic                           ctrl_fire,
    input  logic                           ctrl_ready,
    output mcast_mask_t [MCAST_GROUPS-1:0] masks
);
  localparam int unsigned GroupW = MCAST_GROUP_W;

  if (REG_MCAST_MAX != MCAST_GROUPS || MCAST_GROUP_MASK_W != MCAST_MASK_W) begin : g_bad_map
    $error("bsn_mcast_regs: the MCAST array does not match MCAST_GROUPS or the mask width");
  end
  if (REG_MCAST_STRIDE != 12'h004) begin : g_bad_stride
    $error("bsn_mcast_regs: one word per group is expected");
  end

  // ---------------------------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------------------------
  localparam logic [11:0] ArrEnd = REG_MCAST_BASE + REG_MCAST_STRIDE * 12'(MCAST_GROUPS);

  logic              ofs_group;
  logic              ofs_status;
  logic [GroupW-1:0] grp;
  logic [      11:0] grp_ofs;

  assign grp_ofs    = ofs - REG_MCAST_BASE;
  assign grp        = grp_ofs[2+:GroupW];
  assign ofs_group  = (ofs >= REG_MCAST_BASE) && (ofs < ArrEnd);
  assign ofs_status = (ofs == REG_MCAST_STATUS);
  assign hit        = ofs_group || ofs_status;
  assign group_wr   = access && write && ofs_group;

  // ---------------------------------------------------------------------------------------------
  // Group registers
  // ---------------------------------------------------------------------------------------------
  mcast_mask_t [MCAST_GROUPS-1:0] mask_q;
  mcast_mask_t                    wr_value;

  assign wr_value = mcast_mask_t'((32'(mask_q[grp]) & ~wmask) | (wdata & wmask)) & INV_NODE_MASK;

  for (genvar g = 0; g < MCAST_GROUPS; g++) begin : g_group
    always_ff @(posedge apb_clk) begin
      if (apb_rst) begin
        mask_q[g] <= MCAST_GROUP_MASK_RESET;
      end else if (group_wr && (grp == GroupW'(g))) begin
        mask_q[g] <= wr_value;
      end
    end
  end

  assign masks = mask_q;

  // ---------------------------------------------------------------------------------------------
  // PENDING: a written value waits for the bundle (dirty), then for its transfer to complete
  // (in flight). A write in the cycle of a fire is not in that transfer's word: dirty stays.
  // ---------------------------------------------------------------------------------------------
  logic dirty_q;
  logic dirty_d;
  logic flight_q;
  logic flight_d;

  always_comb begin
    dirty_d = dirty_q;
    if (ctrl_fire) dirty_d = 1'b0;
    if (group_wr) dirty_d = 1'b1;
  end

  always_comb begin
    flight_d = flight_q;
    if (ctrl_ready) flight_d = 1'b0;
    if (ctrl_fire && dirty_q) flight_d = 1'b1;
  end

  always_ff @(posedge apb_clk) begin
    if (apb_rst) begin
      dirty_q  <= 1'b0;
      flight_q <= 1'b0;
    end else begin
      dirty_q  <= dirty_d;
      flight_q <= flight_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    rdata = '0;
    if (ofs_group) begin
      rdata[MCAST_GROUP_MASK_LSB+:MCAST_GROUP_MASK_W] = mask_q[grp];
    end
    if (ofs_status) begin
      rdata[MCAST_STATUS_PENDING_LSB] = dirty_q || flight_q;
    end
  end

  logic unused_grp_ofs;
  assign unused_grp_ofs = ^{grp_ofs[11:2+GroupW], grp_ofs[1:0]};

endmodule
