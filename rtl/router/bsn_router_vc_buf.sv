// bsn_router_vc_buf: VC buffer of one router input VC, a synchronous FIFO in flops with a read
// position separate from the free position, that also shows the entry behind the read position.
// Function: DEPTH entries of WIDTH bits. pop_data is the entry at the read position, next_data
// the one behind it (a head queued behind a tail requests allocation in the tail's read cycle).
// rd advances the read position, free releases the oldest entry; a unicast read does both. A
// multicast branch other than the last reads without freeing, and rewind returns the read
// position to the oldest entry kept (the packet's head) for the next branch.
// Latency: an entry pushed in cycle t can be read from t+1 (no bypass); pop_data and next_data
// are combinational from the array; front_ctl and next_ctl are registered copies of the
// CTL_MASK bits of the same two entries (other bits zero), for the allocation requests: no read
// multiplexer in their path.
// Handshakes: push is illegal while full unless free is high in the same cycle; rd is illegal
// while empty (no unread entry), free while count is zero; an illegal operation is ignored (the
// bound checker reports it). rewind applies after the cycle's free.
// Implementation: write, free, read and read-plus-one pointers wrap by compare with DEPTH-1 (no
// modulo); occupancy and unread counts, full and empty flags registered from the next counts.
// Array entries are flops with a write enable and no reset; the copies are loaded on every
// push, read or rewind from the entries at the next pointers (an entry written in the cycle
// from push_data).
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
    // Read port: read (advance the read position), free the oldest entry, rewind
    input  logic                       rd,
    input  logic                       free,
    input  logic                       rewind,
    output logic [          WIDTH-1:0] pop_data,
    output logic [          WIDTH-1:0] next_data,  // entry behind the read position
    // Registered copies of the CTL_MASK bits of pop_data and next_data (other bits zero)
    output logic [          WIDTH-1:0] front_ctl,
    output logic [          WIDTH-1:0] next_ctl,
    output logic                       empty,      // no unread entry
    // Occupancy (entries not freed) and unread entries (from the read position)
    output logic [$clog2(DEPTH+1)-1:0] count,
    output logic [$clog2(DEPTH+1)-1:0] unread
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

  function automatic logic [PtrW-1:0] ptr_inc(logic [PtrW-1:0] p);
    return (p == PtrLast) ? '0 : p + PtrW'(1);
  endfunction

  logic [ WIDTH-1:0] mem_q    [DEPTH];
  logic [  PtrW-1:0] wr_ptr_q;
  logic [  PtrW-1:0] wr_ptr_d;
  logic [  PtrW-1:0] hd_ptr_q;
  logic [  PtrW-1:0] hd_ptr_d;
  logic [  PtrW-1:0] rd_ptr_q;
  logic [  PtrW-1:0] rd_ptr_d;
  logic [  PtrW-1:0] nx_ptr_q;
  logic [  PtrW-1:0] nx_ptr_d;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] count_d;
  logic [CountW-1:0] unread_q;
  logic [CountW-1:0] unread_d;
  logic              full_q;
  logic              empty_q;
  logic              push_en;
  logic              rd_en;
  logic              free_en;

  // A push into a full FIFO is legal only together with a free, which releases an entry.
  assign push_en = push && (!full_q || free);
  assign rd_en   = rd && !empty_q;
  assign free_en = free && (count_q != '0);

  always_comb begin
    wr_ptr_d = wr_ptr_q;
    if (push_en) begin
      wr_ptr_d = ptr_inc(wr_ptr_q);
    end
  end

  always_comb begin
    hd_ptr_d = hd_ptr_q;
    if (free_en) begin
      hd_ptr_d = ptr_inc(hd_ptr_q);
    end
  end

  // Read position: back to the oldest entry kept on a rewind, else one entry on per read.
  always_comb begin
    rd_ptr_d = rd_ptr_q;
    nx_ptr_d = nx_ptr_q;
    if (rewind) begin
      rd_ptr_d = hd_ptr_d;
      nx_ptr_d = ptr_inc(hd_ptr_d);
    end else if (rd_en) begin
      rd_ptr_d = nx_ptr_q;
      nx_ptr_d = ptr_inc(nx_ptr_q);
    end
  end

  // Counts: unchanged when a push and a free (a read) happen together; a rewind makes every
  // entry kept unread again.
  always_comb begin
    count_d = count_q;
    if (push_en && !free_en) begin
      count_d = count_q + CountW'(1);
    end else if (free_en && !push_en) begin
      count_d = count_q - CountW'(1);
    end
  end

  always_comb begin
    unread_d = unread_q;
    if (rewind) begin
      unread_d = count_d;
    end else if (push_en && !rd_en) begin
      unread_d = unread_q + CountW'(1);
    end else if (rd_en && !push_en) begin
      unread_d = unread_q - CountW'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      wr_ptr_q <= '0;
      hd_ptr_q <= '0;
      rd_ptr_q <= '0;
      nx_ptr_q <= PtrW'(1);
      count_q  <= '0;
      unread_q <= '0;
      full_q   <= 1'b0;
      empty_q  <= 1'b1;
    end else begin
      wr_ptr_q <= wr_ptr_d;
      hd_ptr_q <= hd_ptr_d;
      rd_ptr_q <= rd_ptr_d;
      nx_ptr_q <= nx_ptr_d;
      count_q  <= count_d;
      unread_q <= unread_d;
      full_q   <= (count_d == CountFull);
      empty_q  <= (unread_d == '0);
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
  assign ctl_en   = push_en || rd_en || rewind;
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
  assign unread    = unread_q;

endmodule
