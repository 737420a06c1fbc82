// bsn_router_vc_buf: VC buffer of one router input VC, a synchronous FIFO in flops that also
// shows the entry behind the front.
// Function: first-in first-out buffer of DEPTH entries of WIDTH bits. next_data is the entry
// behind the front (the second oldest), so that the head of the next packet, queued behind the
// tail of the current one, can request allocation in the tail's read cycle.
// Latency: an entry pushed in cycle t can be popped from cycle t+1 (no bypass); pop_data is
// combinational from the array (the entry at the read pointer) while empty is low, next_data
// (the entry after it) while count is at least two.
// Handshakes: push is illegal while full unless pop is high in the same cycle; pop is illegal
// while empty. An illegal push or pop is ignored, so the array and the pointers stay consistent
// (the bound checker reports it).
// front_ctl and next_ctl are registered copies of the CTL_MASK bits of the same two entries
// (the other bits zero), for the allocation requests: no read multiplexer in their path.
// Implementation: read and write pointers wrap by compare with DEPTH-1 (no modulo), a second
// read pointer one entry ahead, an occupancy count register, and full and empty flags
// registered from the next count. Array entries are flops with a write enable and no reset; the
// copies are loaded on every push or pop from the entries at the next pointers, the entry
// written in the same cycle taken from push_data.
module bsn_router_vc_buf #(
    parameter int unsigned             WIDTH    = 8,
    parameter int unsigned             DEPTH    = 4,
    parameter logic        [WIDTH-1:0] CTL_MASK = '0  // bits with registered front/next copies
) (
    // Clock and synchronous reset (empties the FIFO)
    input  logic                       clk,
    input  logic                       rst,
    // Write port
    input  logic                       push,
    input  logic [          WIDTH-1:0] push_data,
    output logic                       full,
    // Read port
    input  logic                       pop,
    output logic [          WIDTH-1:0] pop_data,
    output logic [          WIDTH-1:0] next_data,  // entry behind the front
    // Registered copies of the CTL_MASK bits of pop_data and next_data (other bits zero)
    output logic [          WIDTH-1:0] front_ctl,
    output logic [          WIDTH-1:0] next_ctl,
    output logic                       empty,
    // Occupancy
    output logic [$clog2(DEPTH+1)-1:0] count
);

  if (WIDTH < 1) begin : g_bad_width
    $error("bsn_router_vc_buf: WIDTH must be at least 1");
  end
  if (DEPTH < 2) begin : g_bad_depth
    $error("bsn_router_vc_buf: DEPTH must be at least 2");
  end

  localparam int unsigned PtrW = $clog2(DEPTH);
  localparam int unsigned CountW = $clog2(DEPTH + 1);
  localparam logic [PtrW-1:0] PtrLast = PtrW'(DEPTH - 1);
  localparam logic [CountW-1:0] CountFull = CountW'(DEPTH);

  logic [ WIDTH-1:0] mem_q    [DEPTH];
  logic [  PtrW-1:0] wr_ptr_q;
  logic [  PtrW-1:0] wr_ptr_d;
  logic [  PtrW-1:0] rd_ptr_q;
  logic [  PtrW-1:0] rd_ptr_d;
  logic [  PtrW-1:0] nx_ptr_q;
  logic [  PtrW-1:0] nx_ptr_d;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] count_d;
  logic              full_q;
  logic              empty_q;
  logic              push_en;
  logic              pop_en;

  // A push into a full FIFO is legal only together with a pop, which frees the entry.
  assign push_en = push && (!full_q || pop);
  assign pop_en  = pop && !empty_q;

  // Pointers: increment and wrap by compare.
  always_comb begin
    wr_ptr_d = wr_ptr_q;
    if (push_en) begin
      wr_ptr_d = (wr_ptr_q == PtrLast) ? '0 : wr_ptr_q + PtrW'(1);
    end
  end

  always_comb begin
    rd_ptr_d = rd_ptr_q;
    nx_ptr_d = nx_ptr_q;
    if (pop_en) begin
      rd_ptr_d = nx_ptr_q;
      nx_ptr_d = (nx_ptr_q == PtrLast) ? '0 : nx_ptr_q + PtrW'(1);
    end
  end

  // Occupancy: unchanged when a push and a pop happen together.
  always_comb begin
    count_d = count_q;
    if (push_en && !pop_en) begin
      count_d = count_q + CountW'(1);
    end else if (pop_en && !push_en) begin
      count_d = count_q - CountW'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      nx_ptr_q <= PtrW'(1);
      count_q  <= '0;
      full_q   <= 1'b0;
      empty_q  <= 1'b1;
    end else begin
      wr_ptr_q <= wr_ptr_d;
      rd_ptr_q <= rd_ptr_d;
      nx_ptr_q <= nx_ptr_d;
      count_q  <= count_d;
      full_q   <= (count_d == CountFull);
      empty_q  <= (count_d == '0);
    end
  end

  // Array: flops with a write enable, not reset.
  always_ff @(posedge clk) begin
    if (push_en) begin
      mem_q[wr_ptr_q] <= push_data;
    end
  end

  // Control copies: the entries at the next read pointers as they are after this cycle's write.
  logic [WIDTH-1:0] front_nx;
  logic [WIDTH-1:0] next_nx;
  logic             ctl_en;
  assign ctl_en   = push_en || pop_en;
  assign front_nx = (push_en && (wr_ptr_q == rd_ptr_d)) ? push_data : mem_q[rd_ptr_d];
  assign next_nx  = (push_en && (wr_ptr_q == nx_ptr_d)) ? push_data : mem_q[nx_ptr_d];

  for (genvar i = 0; i < WIDTH; i++) begin : g_ctl
    if (CTL_MASK[i]) begin : g_copy
      logic front_q;
      logic next_q;
      always_ff @(posedge clk) begin
        if (ctl_en) begin
          front_q <= front_nx[i];
          next_q  <= next_nx[i];
        end
      end
      assign front_ctl[i] = front_q;
      assign next_ctl[i]  = next_q;
    end else begin : g_none
      assign front_ctl[i] = 1'b0;
      assign next_ctl[i]  = 1'b0;
    end
  end

  // Bits without a copy have no use here.
  logic unused_nx;
  assign unused_nx = ^{front_nx & ~CTL_MASK, next_nx & ~CTL_MASK};

  assign pop_data  = mem_q[rd_ptr_q];
  assign next_data = mem_q[nx_ptr_q];
  assign full      = full_q;
  assign empty     = empty_q;
  assign count     = count_q;

endmodule
