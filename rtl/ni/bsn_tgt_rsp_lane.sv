// bsn_tgt_rsp_lane: one response lane of the target NI: at most one read response packet on one
// response VC, with its header register and a beat buffer of RSP_LANE_BEATS beats.
// Function: idle, open (takes the beats of one ARID; the newest beat is held until the next beat
// of that ARID enters, so it is known not to be the tail) or closing (takes no beat; sends what it
// holds, the last beat as the tail flit). It opens with a beat and its header; it closes when an
// RLAST beat enters, when close_req is high, or when it has held only its newest beat, with the
// header sent and no beat entering, for RSP_HOLD_MAX cycles. So its tail never waits on the
// subordinate beyond that bound.
// Latency: in the cycle it opens, the header is offered from hdr_in (to the output register, so
// the head flit is on the link in the next cycle); a beat that entered in cycle t is offered as a
// body flit from t+1 when the next beat of its ARID enters, as the tail at once when closing.
// Handshakes: open and push only while idle (open) or open with room (push without open); the
// flit is taken by gnt, only while can is high; can includes crd_ok, the credit of the VC.
module bsn_tgt_rsp_lane
  import bsn_pkg::*;
  import bsn_tgt_rsp_pkg::*;
#(
    parameter int unsigned FLIT_W   = 128,
    parameter int unsigned TGT_ID_W = 8
) (
    // Clock and synchronous reset
    input  logic                            clk,
    input  logic                            rst,
    // Beat entry: open a packet with this beat, or the next beat of the lane's ARID
    input  logic                            open,
    input  logic                            push,
    input  logic       [      TGT_ID_W-1:0] in_id,
    input  logic       [        FLIT_W-1:0] in_data,
    input  logic       [               1:0] in_resp,
    input  logic                            in_last,
    input  logic       [   QOS_LEVEL_W-1:0] in_qos,
    input  logic       [RSP_HDR_USED_W-1:0] hdr_in,
    // The VC is needed for another packet: close at the next clock edge
    input  logic                            close_req,
    // Lane state toward the beat steering
    output logic                            is_idle,
    output logic                            is_open,
    output logic       [      TGT_ID_W-1:0] id,
    output logic                            full,
    output logic                            on_link,
    // Flit offered to the output arbitration, its QoS level, and its grant
    input  logic                            crd_ok,
    output logic                            can,
    output logic       [   QOS_LEVEL_W-1:0] qos,
    output flit_type_e                      flit_type,
    output logic       [        FLIT_W-1:0] flit_data,
    output logic       [               1:0] flit_resp,
    input  logic                            gnt,
    // A flit to offer, credit or not (for the sleep handshake's wake)
    output logic                            has_flit
);

  if (RSP_LANE_BEATS < 2 || (1 << RSP_LANE_PTR_W) != RSP_LANE_BEATS) begin : g_bad_beats
    $error("bsn_tgt_rsp_lane: RSP_LANE_BEATS must be a power of two of at least 2");
  end
  if (FLIT_W < RSP_HDR_USED_W) begin : g_bad_flit_w
    $error("bsn_tgt_rsp_lane: the response header does not fit a flit");
  end

  typedef struct packed {
    logic [FLIT_W-1:0] data;
    logic [1:0]        resp;
  } beat_t;

  lane_state_e                      state_q;
  lane_state_e                      state_d;
  logic        [      TGT_ID_W-1:0] id_q;
  logic        [   QOS_LEVEL_W-1:0] qos_q;
  logic        [RSP_HDR_USED_W-1:0] hdr_q;
  logic                             hdr_pend_q;
  logic                             hdr_pend_d;
  logic                             on_link_q;
  logic                             on_link_d;
  beat_t                            mem_q      [RSP_LANE_BEATS];
  logic        [RSP_LANE_PTR_W-1:0] rd_ptr_q;
  logic        [RSP_LANE_PTR_W-1:0] wr_ptr_q;
  logic        [RSP_LANE_CNT_W-1:0] count_q;
  logic        [    RSP_HOLD_W-1:0] hold_q;
  logic                             holding;
  logic                             hold_out;
  logic                             send_hdr;
  logic                             beat_ok;
  logic                             tail;
  logic                             pop;
  beat_t                            rd_beat;

  // ---------------------------------------------------------------------------------------------
  // Offered flit: the header first (from hdr_in in the cycle the lane opens), then the oldest
  // beat, except the held one (the only beat of an open lane, unless the next beat enters now).
  // ---------------------------------------------------------------------------------------------
  assign send_hdr = hdr_pend_q || open;
  assign tail = (state_q == LANE_CLOSING) && (count_q == RSP_LANE_CNT_W'(1));
  assign beat_ok = (count_q > RSP_LANE_CNT_W'(1)) ||
                   ((count_q == RSP_LANE_CNT_W'(1)) && (push || state_q == LANE_CLOSING));
  assign can = crd_ok && (send_hdr || beat_ok);
  assign has_flit = send_hdr || beat_ok;
  assign pop = gnt && !send_hdr;
  assign rd_beat = mem_q[rd_ptr_q];

  always_comb begin
    flit_type = FLIT_BODY;
    flit_data = rd_beat.data;
    flit_resp = rd_beat.resp;
    if (send_hdr) begin
      flit_type                     = FLIT_HEAD;
      flit_data                     = '0;
      flit_data[RSP_HDR_USED_W-1:0] = hdr_pend_q ? hdr_q : hdr_in;
      flit_resp                     = '0;
    end else if (tail) begin
      flit_type = FLIT_TAIL;
    end
  end

  assign qos = open ? in_qos : qos_q;

  // ---------------------------------------------------------------------------------------------
  // Hold time: the lane is open, its header is sent, and it holds only its newest beat while no
  // beat enters; after RSP_HOLD_MAX such cycles in a row the held beat becomes the tail.
  // ---------------------------------------------------------------------------------------------
  assign holding = (state_q == LANE_OPEN) && !hdr_pend_q && (count_q == RSP_LANE_CNT_W'(1)) &&
                   !push;
  assign hold_out = holding && (hold_q == RSP_HOLD_W'(RSP_HOLD_MAX - 1));

  always_ff @(posedge clk) begin
    if (rst) begin
      hold_q <= '0;
    end else if (!holding || hold_out) begin
      hold_q <= '0;
    end else begin
      hold_q <= hold_q + RSP_HOLD_W'(1);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // State: an RLAST beat closes the lane as it enters; close_req and the hold time close an open
  // lane at the next edge (a beat entering in that cycle is still its own and becomes the tail).
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    state_d = state_q;
    case (state_q)
      LANE_IDLE: begin
        if (open) begin
          state_d = in_last ? LANE_CLOSING : LANE_OPEN;
        end
      end
      LANE_OPEN: begin
        if ((push && in_last) || close_req || hold_out) begin
          state_d = LANE_CLOSING;
        end
      end
      LANE_CLOSING: begin
        if (gnt && tail && !send_hdr) begin
          state_d = LANE_IDLE;
        end
      end
      default: state_d = LANE_IDLE;
    endcase
  end

  // Header register: written when the lane opens and its header is not sent in that cycle.
  always_comb begin
    hdr_pend_d = hdr_pend_q;
    if (gnt && send_hdr) begin
      hdr_pend_d = 1'b0;
    end else if (open) begin
      hdr_pend_d = 1'b1;
    end
  end

  // On the link: from the header sent to the tail sent (a B may not use the VC meanwhile).
  always_comb begin
    on_link_d = on_link_q;
    if (gnt && send_hdr) begin
      on_link_d = 1'b1;
    end else if (gnt && tail) begin
      on_link_d = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      state_q    <= LANE_IDLE;
      hdr_pend_q <= 1'b0;
      on_link_q  <= 1'b0;
      rd_ptr_q   <= '0;
      wr_ptr_q   <= '0;
      count_q    <= '0;
    end else begin
      state_q    <= state_d;
      hdr_pend_q <= hdr_pend_d;
      on_link_q  <= on_link_d;
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + RSP_LANE_PTR_W'(1);
      end
      if (push) begin
        wr_ptr_q <= wr_ptr_q + RSP_LANE_PTR_W'(1);
      end
      count_q <= count_q + RSP_LANE_CNT_W'(push) - RSP_LANE_CNT_W'(pop);
    end
  end

  // Packet fields, loaded when the lane opens (datapath).
  always_ff @(posedge clk) begin
    if (open) begin
      id_q  <= in_id;
      qos_q <= in_qos;
      hdr_q <= hdr_in;
    end
  end

  // Beat buffer (flops): written at the write pointer as a beat enters.
  always_ff @(posedge clk) begin
    if (push) begin
      mem_q[wr_ptr_q] <= '{data: in_data, resp: in_resp};
    end
  end

  assign is_idle = (state_q == LANE_IDLE);
  assign is_open = (state_q == LANE_OPEN);
  assign id      = id_q;
  assign full    = (count_q == RSP_LANE_CNT_W'(RSP_LANE_BEATS));
  assign on_link = on_link_q;

endmodule
