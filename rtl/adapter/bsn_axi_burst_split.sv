// Part generator of the AXI downsizer: one agent AW or AR into one or more NI requests (parts).
//
// Function: a burst of size at most log2(NI_W/8) passes unchanged. A wider burst is issued at
// the NI size: INCR as one part of nb = (len + 1) * R - skip beats, or parts of 256 beats and a
// remainder (R = 2**(size - log2(NI_W/8)), skip = NI windows of the first beat below its
// address); WRAP as one WRAP part when nb <= 16, else as two INCR parts (address to wrap end,
// wrap base to address); FIXED as len + 1 INCR parts of R - skip beats at the same address.
// A single-beat AtomicCompare whose address is aligned to half its size only carries data on
// every lane of its size window (compare value at the address, swap value in the other half):
// it is one WRAP part of R beats at its own address, wrapping within that window (plan_whole).
// The plan outputs describe the request at the input, for the W, R and B paths of the
// downsizer.
// Latency: part 0 one cycle after the input handshake (output register); later parts one per
// cycle. A new request is accepted once the last part of the previous one has been issued.
// Handshakes: valid/ready. in_ready depends on registers only; out_valid and the part fields
// come from the output register (bsn_skid_buf).
// Timing: part lengths are wiring of len and the address bits; the only address arithmetic is
// an increment of the address bits from log2(NI_W/8) + 8 to 11 between INCR parts (a legal
// INCR burst stays within its 4 KB page, so higher bits never change).
module bsn_axi_burst_split #(
    parameter int unsigned AGENT_W = 128,
    parameter int unsigned NI_W    = 64,
    parameter int unsigned ID_W    = 8
) (
    // Clock and synchronous reset
    input  logic                      clk,
    input  logic                      rst,
    // Agent request
    input  logic                      in_valid,
    output logic                      in_ready,
    input  logic           [ID_W-1:0] in_id,
    input  bsn_pkg::addr_t            in_addr,
    input  logic           [     7:0] in_len,
    input  logic           [     2:0] in_size,
    input  logic           [     1:0] in_burst,
    input  logic                      in_lock,
    input  logic           [     3:0] in_cache,
    input  logic           [     2:0] in_prot,
    input  logic           [     3:0] in_qos,
    input  logic           [     5:0] in_atop,
    // Plan of the request at the input (combinational)
    output logic                      plan_wide,          // beats split into NI beats
    output logic                      plan_whole,         // one beat over its whole window
    output logic           [     7:0] plan_parts_m1,      // NI parts - 1
    output logic           [     7:0] plan_first_len_m1,  // W beats - 1 of the first part
    output logic           [     7:0] plan_next_len_m1,   // W beats - 1 of later parts
    // NI request parts
    output logic                      out_valid,
    input  logic                      out_ready,
    output logic           [ID_W-1:0] out_id,
    output bsn_pkg::addr_t            out_addr,
    output logic           [     7:0] out_len,
    output logic           [     2:0] out_size,
    output logic           [     1:0] out_burst,
    output logic                      out_lock,
    output logic           [     3:0] out_cache,
    output logic           [     2:0] out_prot,
    output logic           [     3:0] out_qos,
    output logic           [     5:0] out_atop
);
  import bsn_pkg::*;

  if ((NI_W < 32) || (AGENT_W <= NI_W) || (AGENT_W > 1024)) begin : g_bad_width
    $error("bsn_axi_burst_split: AGENT_W must be above NI_W");
  end

  localparam int unsigned AgentLog = $clog2(AGENT_W / 8);
  localparam int unsigned NiLog = $clog2(NI_W / 8);
  localparam int unsigned SlotW = AgentLog - NiLog;
  localparam int unsigned NbW = 8 + SlotW;  // NI beats - 1 of a whole burst
  localparam int unsigned PageW = 12;  // 4 KB page offset bits
  localparam int unsigned PartLsb = NiLog + 8;  // address bit of a 256-beat part step
  localparam logic [7:0] LenMax = 8'hff;

  typedef logic [SlotW-1:0] slot_t;
  typedef logic [NbW-1:0] nb_t;
  typedef logic [PageW-1:0] page_t;

  typedef struct packed {
    logic [ID_W-1:0] id;
    addr_t           addr;
    logic [7:0]      len;
    logic [2:0]      size;
    axi_burst_e      burst;
    logic            lock;
    logic [3:0]      cache;
    logic [2:0]      prot;
    logic [3:0]      qos;
    logic [5:0]      atop;
  } req_t;

  // Address of the next 256-beat INCR part: low NI bits cleared, part step added within the page.
  function automatic addr_t part_step(addr_t a);
    addr_t o;
    o            = a;
    o[NiLog-1:0] = '0;
    if (PartLsb < PageW) begin
      o[PageW-1:PartLsb] = a[PageW-1:PartLsb] + 1'b1;
    end
    return o;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Plan of the input request
  // ---------------------------------------------------------------------------------------------
  logic  [2:0] k;  // log2 of NI beats per agent beat
  slot_t       k_mask;
  slot_t       skip;
  slot_t       beat_m1;  // NI beats - 1 of the first (and of every FIXED) agent beat
  nb_t         nb_m1;
  page_t       size_mask;
  page_t       wrap_m1;  // wrap boundary bytes - 1
  page_t       wrap_ofs;  // address offset within the wrap boundary
  logic        wrap_small;
  logic  [7:0] wrap_a_m1;
  logic  [7:0] wrap_b_m1;
  req_t        part0;
  logic  [7:0] parts_m1;
  addr_t       gen_addr_ld;
  logic  [7:0] gen_len_ld;
  logic        gen_incr_ld;
  req_t        gen_ld;

  assign k          = in_size - 3'(NiLog);
  assign k_mask     = (slot_t'(1) << k) - slot_t'(1);
  assign size_mask  = (page_t'(1) << in_size) - page_t'(1);
  assign skip       = slot_t'((page_t'(in_addr[AgentLog-1:0]) & size_mask) >> NiLog);
  assign beat_m1    = ~skip & k_mask;
  assign nb_m1      = (nb_t'(in_len) << k) | nb_t'(beat_m1);
  assign wrap_m1    = (page_t'(in_len[3:0]) << in_size) | size_mask;
  assign wrap_ofs   = in_addr[PageW-1:0] & wrap_m1;
  assign wrap_small = (nb_m1 < nb_t'(16));
  assign wrap_a_m1  = 8'((~wrap_ofs & wrap_m1) >> NiLog);
  assign wrap_b_m1  = 8'(wrap_ofs >> NiLog) - 8'd1;
  assign plan_wide  = (in_size > 3'(NiLog));
  assign plan_whole = plan_wide && (in_atop == ATOP_COMPARE) && (in_len == 8'd0) && (skip != '0);

  // Part 0, the number of parts and the first later part.
  always_comb begin
    part0 = '{
        id: in_id,
        addr: in_addr,
        len: in_len,
        size: in_size,
        burst: axi_burst_e'(in_burst),
        lock: in_lock,
        cache: in_cache,
        prot: in_prot,
        qos: in_qos,
        atop: in_atop
    };
    parts_m1 = '0;
    plan_first_len_m1 = LenMax;
    plan_next_len_m1 = LenMax;
    gen_addr_ld = in_addr;
    gen_len_ld = LenMax;
    gen_incr_ld = 1'b0;
    if (plan_whole) begin
      part0.size  = 3'(NiLog);
      part0.burst = BURST_WRAP;
      part0.len   = 8'(k_mask);
    end else if (plan_wide) begin
      part0.size  = 3'(NiLog);
      part0.burst = BURST_INCR;
      case (axi_burst_e'(in_burst))
        BURST_FIXED: begin
          part0.len         = 8'(beat_m1);
          parts_m1          = in_len;
          plan_first_len_m1 = 8'(beat_m1);
          plan_next_len_m1  = 8'(beat_m1);
          gen_len_ld        = 8'(beat_m1);
        end
        BURST_WRAP: begin
          if (wrap_small) begin
            part0.len   = 8'(nb_m1);
            part0.burst = BURST_WRAP;
          end else if (wrap_ofs == '0) begin
            part0.len = 8'(nb_m1);
          end else begin
            part0.len              = wrap_a_m1;
            parts_m1               = 8'd1;
            plan_first_len_m1      = wrap_a_m1;
            gen_addr_ld[PageW-1:0] = in_addr[PageW-1:0] & ~wrap_m1;
            gen_len_ld             = wrap_b_m1;
          end
        end
        default: begin
          parts_m1    = 8'(nb_m1 >> 8);
          part0.len   = (parts_m1 == '0) ? 8'(nb_m1) : LenMax;
          gen_addr_ld = part_step(in_addr);
          gen_len_ld  = (parts_m1 == 8'd1) ? 8'(nb_m1) : LenMax;
          gen_incr_ld = 1'b1;
        end
      endcase
    end
  end

  assign plan_parts_m1 = parts_m1;

  // Later parts are INCR at the NI size, with the request's other fields.
  always_comb begin
    gen_ld       = part0;
    gen_ld.addr  = gen_addr_ld;
    gen_ld.len   = gen_len_ld;
    gen_ld.burst = BURST_INCR;
  end

  // ---------------------------------------------------------------------------------------------
  // Generator of parts 1 .. parts_m1
  // ---------------------------------------------------------------------------------------------
  logic       skid_ready;
  logic       in_fire;
  logic       gen_fire;
  logic       gen_busy_q;
  logic [7:0] gen_left_q;  // parts still to issue
  logic [7:0] gen_left_d;
  req_t       gen_req_q;  // next part (fields other than address and length are fixed)
  logic [7:0] gen_last_len_q;  // length of the last INCR part
  logic       gen_incr_q;  // parts advance by 256 beats
  req_t       skid_in;
  req_t       skid_out;

  assign in_ready = !gen_busy_q && skid_ready;
  assign in_fire  = in_valid && in_ready;
  assign gen_fire = gen_busy_q && skid_ready;

  always_comb begin
    gen_left_d = gen_left_q;
    if (in_fire) begin
      gen_left_d = parts_m1;
    end else if (gen_fire) begin
      gen_left_d = gen_left_q - 8'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      gen_left_q <= '0;
      gen_busy_q <= 1'b0;
    end else begin
      gen_left_q <= gen_left_d;
      gen_busy_q <= (gen_left_d != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (in_fire) begin
      gen_req_q      <= gen_ld;
      gen_last_len_q <= 8'(nb_m1);
      gen_incr_q     <= gen_incr_ld;
    end else if (gen_fire && gen_incr_q) begin
      gen_req_q.addr <= part_step(gen_req_q.addr);
      gen_req_q.len  <= (gen_left_q == 8'd2) ? gen_last_len_q : LenMax;
    end
  end

  assign skid_in = gen_busy_q ? gen_req_q : part0;

  bsn_skid_buf #(
      .WIDTH($bits(req_t))
  ) u_out_reg (
      .clk      (clk),
      .rst      (rst),
      .in_valid (gen_busy_q || in_valid),
      .in_ready (skid_ready),
      .in_data  (skid_in),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (skid_out)
  );

  assign out_id    = skid_out.id;
  assign out_addr  = skid_out.addr;
  assign out_len   = skid_out.len;
  assign out_size  = skid_out.size;
  assign out_burst = skid_out.burst;
  assign out_lock  = skid_out.lock;
  assign out_cache = skid_out.cache;
  assign out_prot  = skid_out.prot;
  assign out_qos   = skid_out.qos;
  assign out_atop  = skid_out.atop;

endmodule
