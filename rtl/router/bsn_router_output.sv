// bsn_router_output: one output port of the router (crossbar column, output VCs, output register).
// Function: the switch grant register selects one input port's switch-traversal flit (one-hot
// AND-OR mux) into the output register that drives out_link. Per output VC: the allocation state
// (FREE or ALLOCATED; VA allocates, the tail's switch traversal frees), a registered VA free flag
// (FREE, or its tail in switch traversal now), a bsn_credit_cnt (the switch traversal of a flit
// takes a credit, out_link.crd_valid returns one; never reset on reallocation), and a registered
// credit-available flag for the switch allocator that already counts the grant of the previous
// cycle, whose credit the counter takes only in this cycle. crd_ret (a credit arriving now) goes
// to the switch allocator too, which may use it in this cycle.
// Latency: switch grant in cycle g -> switch traversal in g+1 -> output register (out_link.valid)
// in g+2. A credit on out_link.crd_valid in cycle c may be used by a grant in c and counts in
// the flag from c+1. VA allocation takes effect from the next cycle; a tail granted in g leaves
// its output VC free for VA in g+1, its switch-traversal cycle.
// Handshakes: sa_gnt is one-hot or zero; the switch allocator grants a VC only with crd_avail or
// crd_ret. The port's congestion monitor (bsn_cong_mon) times every flit-to-credit interval
// from crd_take and crd_ret; its registered value and the credit counts feed route selection.
module bsn_router_output
  import bsn_pkg::*;
  import bsn_router_pkg::*;
#(
    parameter int unsigned FLIT_W   = 128,
    parameter int unsigned VC_DEPTH = 4
) (
    // Clock and synchronous reset
    input  logic                                   clk,
    input  logic                                   rst,
    // Output link: flits downstream, credits back from it
           bsn_link_if.tx                          out_link,
    // Congestion monitor: router timestamp, base, registered congestion value
    input  logic          [         CONG_TS_W-1:0] ts,
    input  cong_t                                  cong_base,
    output cong_t                                  cong_value,
    // VC allocation of this port's output VCs
    input  logic          [           NUM_VCS-1:0] va_alloc,                // allocated this cycle
    output logic          [           NUM_VCS-1:0] ovc_free,                // free for VA
    output logic          [           NUM_VCS-1:0] ovc_idle,                // state FREE
    // Final switch grant for this output port
    input  logic          [         NUM_PORTS-1:0] sa_gnt,                  // input port, one-hot
    input  logic          [           NUM_VCS-1:0] sa_gnt_ovc,              // output VC, one-hot
    input  logic                                   sa_gnt_tail,             // the flit is a tail
    // Credits of this port's output VCs
    output logic          [           NUM_VCS-1:0] crd_avail,               // for the allocator
    output logic          [           NUM_VCS-1:0] crd_take,                // a flit took a credit
    output logic          [           NUM_VCS-1:0] crd_ret,                 // a credit arrives
    output logic          [$clog2(VC_DEPTH+1)-1:0] crd_count  [  NUM_VCS],
    // Switch-traversal flits of all input ports
    input  flit_type_e                             st_ftype   [NUM_PORTS],
    input  vc_t                                    st_vc      [NUM_PORTS],
    input  logic          [            FLIT_W-1:0] st_data    [NUM_PORTS],
    input  logic          [          FLIT_W/8-1:0] st_side    [NUM_PORTS],
    // A flit of this port in switch traversal or in the output register (clock gating)
    output logic                                   busy
);

  localparam int unsigned SideW = FLIT_W / 8;
  localparam int unsigned CountW = $clog2(VC_DEPTH + 1);

  if (VC_DEPTH < 1) begin : g_bad_depth
    $error("bsn_router_output: VC_DEPTH must be at least 1");
  end

  // -------------------------------------------------------------------------------------------
  // Crossbar column and output register
  // -------------------------------------------------------------------------------------------
  logic [NUM_PORTS-1:0] xbar_sel_q;
  logic [  NUM_VCS-1:0] take_q;
  logic [  NUM_VCS-1:0] rel_d;
  logic [  NUM_VCS-1:0] rel_q;

  // A granted tail releases its output VC in its switch-traversal cycle.
  assign rel_d = ((sa_gnt != '0) && sa_gnt_tail) ? sa_gnt_ovc : '0;

  always_ff @(posedge clk) begin
    if (rst) begin
      xbar_sel_q <= '0;
      take_q     <= '0;
      rel_q      <= '0;
    end else begin
      xbar_sel_q <= sa_gnt;
      take_q     <= (sa_gnt != '0) ? sa_gnt_ovc : '0;
      rel_q      <= rel_d;
    end
  end

  logic [       1:0] xbar_ftype;
  vc_t               xbar_vc;
  logic [FLIT_W-1:0] xbar_data;
  logic [ SideW-1:0] xbar_side;
  logic              xbar_valid;

  always_comb begin
    xbar_ftype = '0;
    xbar_vc    = '0;
    xbar_data  = '0;
    xbar_side  = '0;
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      if (xbar_sel_q[i]) begin
        xbar_ftype = xbar_ftype | st_ftype[i];
        xbar_vc    = xbar_vc | st_vc[i];
        xbar_data  = xbar_data | st_data[i];
        xbar_side  = xbar_side | st_side[i];
      end
    end
  end

  assign xbar_valid = (xbar_sel_q != '0);

  logic                    out_valid_q;
  flit_type_e              out_ftype_q;
  vc_t                     out_vc_q;
  logic       [FLIT_W-1:0] out_data_q;
  logic       [ SideW-1:0] out_side_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= xbar_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (xbar_valid) begin
      out_ftype_q <= flit_type_e'(xbar_ftype);
      out_vc_q    <= xbar_vc;
      out_data_q  <= xbar_data;
      out_side_q  <= xbar_side;
    end
  end

  assign out_link.valid = out_valid_q;
  assign busy           = xbar_valid || out_valid_q;
  assign out_link.ftype = out_ftype_q;
  assign out_link.vc    = out_vc_q;
  assign out_link.data  = out_data_q;
  assign out_link.side  = out_side_q;

  // -------------------------------------------------------------------------------------------
  // Output VCs: allocation state and credits
  // -------------------------------------------------------------------------------------------
  // The tail in the crossbar, for the bound checker (equal to the registered release).
  logic tail_out;
  assign tail_out = xbar_valid && flit_is_tail(flit_type_e'(xbar_ftype));

  logic [NUM_VCS-1:0] tail_sent;
  for (genvar w = 0; w < NUM_VCS; w++) begin : g_ovc
    localparam vc_t VcNum = vc_t'(w);

    ovc_state_e              state_q;
    ovc_state_e              state_d;
    logic                    free_q;
    logic                    free_d;
    logic                    cnt_dec;
    logic                    cnt_inc;
    logic                    cnt_avail;
    logic       [CountW-1:0] cnt_next;
    logic                    avail_q;
    logic                    avail_d;

    // The flit granted in the previous cycle is in switch traversal now and takes its credit.
    assign crd_take[w]  = take_q[w];
    assign crd_ret[w]   = out_link.crd_valid && (out_link.crd_vc == VcNum);
    assign tail_sent[w] = tail_out && (xbar_vc == VcNum);

    // A tail in switch traversal (rel_q) frees its VC. VA may allocate the VC in that same cycle
    // (the free flag is set already): the new packet's allocation wins, and its flits follow the
    // tail. The free flag for the next cycle is the next state, or a tail granted now.
    always_comb begin
      state_d = state_q;
      if (va_alloc[w]) begin
        state_d = OVC_ALLOCATED;
      end else if (rel_q[w]) begin
        state_d = OVC_FREE;
      end
    end

    assign free_d = (state_d == OVC_FREE) || rel_d[w];

    always_ff @(posedge clk) begin
      if (rst) begin
        state_q <= OVC_FREE;
        free_q  <= 1'b1;
      end else begin
        state_q <= state_d;
        free_q  <= free_d;
      end
    end

    assign ovc_free[w] = free_q;
    assign ovc_idle[w] = (state_q == OVC_FREE);

    // A credit returned in the cycle a flit takes one leaves the count unchanged; the counter
    // sees neither.
    assign cnt_dec     = crd_take[w] && !crd_ret[w];
    assign cnt_inc     = crd_ret[w] && !crd_take[w];

    bsn_credit_cnt #(
        .DEPTH(VC_DEPTH)
    ) u_crd (
        .clk  (clk),
        .rst  (rst),
        .dec  (cnt_dec),
        .inc  (cnt_inc),
        .count(crd_count[w]),
        .avail(cnt_avail)
    );

    // Credits for the next allocation: the counter's next value, less one when this cycle's
    // grant takes this VC (the grant selects between two values computed ahead of it).
    always_comb begin
      cnt_next = crd_count[w];
      if (cnt_dec) begin
        cnt_next = crd_count[w] - CountW'(1);
      end else if (cnt_inc) begin
        cnt_next = crd_count[w] + CountW'(1);
      end
    end

    assign avail_d = ((sa_gnt != '0) && sa_gnt_ovc[w]) ? (cnt_next > CountW'(1)) : (cnt_next != '0);

    always_ff @(posedge clk) begin
      if (rst) begin
        avail_q <= 1'b1;
      end else begin
        avail_q <= avail_d;
      end
    end

    assign crd_avail[w] = avail_q;

    logic unused_avail;
    assign unused_avail = cnt_avail;
  end

  // The crossbar's tail flag is read by the bound checker only.
  logic unused_tail_sent;
  assign unused_tail_sent = ^tail_sent;

  // -------------------------------------------------------------------------------------------
  // Congestion monitor
  // -------------------------------------------------------------------------------------------
  bsn_cong_mon #(
      .VC_DEPTH(VC_DEPTH)
  ) u_cong_mon (
      .clk       (clk),
      .rst       (rst),
      .ts        (ts),
      .crd_take  (crd_take),
      .crd_ret   (crd_ret),
      .cong_base (cong_base),
      .cong_value(cong_value)
  );

endmodule
