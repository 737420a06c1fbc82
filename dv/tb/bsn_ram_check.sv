// Random read/write check of one pair of RAMs (bsn_ram_1r1w and bsn_ram_1p) of one size.
//
// Drives random traffic into the two RAMs and compares every cycle's read data with a reference
// model written from the RAM specification: a read returns the last word written to its address
// one cycle later, and the read data holds its value in every cycle without a read. Words never
// written are not checked. On bsn_ram_1r1w a read of the address written in the same cycle is
// undefined, so such a read (generated on purpose) leaves the expected data unknown until the
// next read.
// Traffic: a first pass writes every address once in order, with random reads of written words
// in between; then CYCLES cycles of random reads and writes with random idle cycles, over the
// whole array or a small window (so that reads hit recently written words).
// done rises when the traffic has finished; errors counts mismatches.
module bsn_ram_check #(
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned CYCLES = 20000
) (
    input  logic clk,
    input  logic rst,
    output logic done,
    output int   errors
);

  localparam int unsigned AddrW = $clog2(DEPTH);
  localparam int unsigned Window = 8;

  typedef logic [WIDTH-1:0] word_t;
  typedef logic [AddrW-1:0] addr_t;

  // Stimulus of both RAMs.
  logic  dp_wr_en;
  addr_t dp_wr_addr;
  word_t dp_wr_data;
  logic  dp_rd_en;
  addr_t dp_rd_addr;
  word_t dp_rd_data;
  logic  sp_en;
  logic  sp_we;
  addr_t sp_addr;
  word_t sp_wdata;
  word_t sp_rdata;

  bsn_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram_1r1w (
      .clk    (clk),
      .wr_en  (dp_wr_en),
      .wr_addr(dp_wr_addr),
      .wr_data(dp_wr_data),
      .rd_en  (dp_rd_en),
      .rd_addr(dp_rd_addr),
      .rd_data(dp_rd_data)
  );

  bsn_ram_1p #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram_1p (
      .clk  (clk),
      .en   (sp_en),
      .we   (sp_we),
      .addr (sp_addr),
      .wdata(sp_wdata),
      .rdata(sp_rdata)
  );

  // Reference model: contents with a written flag per word, and the expected read data.
  word_t dp_ref_mem    [DEPTH];
  bit    dp_ref_written[DEPTH];
  word_t dp_ref_rdata;
  bit    dp_ref_known;
  word_t sp_ref_mem    [DEPTH];
  bit    sp_ref_written[DEPTH];
  word_t sp_ref_rdata;
  bit    sp_ref_known;

  function automatic word_t random_word();
    word_t word;
    word = '0;
    for (int unsigned i = 0; i < WIDTH; i += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  function automatic addr_t random_addr(input bit in_window, input int unsigned base);
    int unsigned addr;
    if (in_window) begin
      addr = (base + ($urandom() % Window)) % DEPTH;
    end else begin
      addr = $urandom() % DEPTH;
    end
    return addr_t'(addr);
  endfunction

  int unsigned cycle;
  int unsigned fill_addr;
  int unsigned window_base;
  bit          in_window;
  int unsigned dp_checks;
  int unsigned sp_checks;

  initial begin
    done         = 1'b0;
    errors       = 0;
    dp_checks    = 0;
    sp_checks    = 0;
    dp_ref_known = 1'b0;
    sp_ref_known = 1'b0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      dp_ref_written[i] = 1'b0;
      sp_ref_written[i] = 1'b0;
    end
    dp_wr_en = 1'b0;
    dp_rd_en = 1'b0;
    sp_en    = 1'b0;
    sp_we    = 1'b0;
    wait (!rst);
    @(posedge clk);
    fill_addr   = 0;
    window_base = 0;
    in_window   = 1'b0;
    for (cycle = 0; cycle < DEPTH + CYCLES; cycle++) begin
      // Drive this cycle's operations just after the clock edge.
      #1;
      if (cycle < DEPTH) begin
        dp_wr_en   = 1'b1;
        dp_wr_addr = addr_t'(fill_addr);
        dp_wr_data = random_word();
        sp_en      = 1'b1;
        sp_we      = ($urandom() % 4) != 0;
        sp_addr    = sp_we ? addr_t'(fill_addr) : random_addr(1'b0, 0);
        sp_wdata   = random_word();
        dp_rd_en   = ($urandom() % 2) == 0;
        dp_rd_addr = random_addr(1'b0, 0);
        if (sp_we) begin
          fill_addr++;
        end else begin
          // The dual-port RAM writes every fill cycle; keep both fills in step.
          dp_wr_en = 1'b0;
        end
      end else begin
        if (($urandom() % 64) == 0) begin
          in_window   = !in_window;
          window_base = $urandom() % DEPTH;
        end
        dp_wr_en   = ($urandom() % 3) != 0;
        dp_wr_addr = random_addr(in_window, window_base);
        dp_wr_data = random_word();
        dp_rd_en   = ($urandom() % 3) != 0;
        dp_rd_addr = random_addr(in_window, window_base);
        sp_en      = ($urandom() % 4) != 0;
        sp_we      = ($urandom() % 2) != 0;
        sp_addr    = random_addr(in_window, window_base);
        sp_wdata   = random_word();
      end
      @(posedge clk);
      // Reference model update on the same edge as the RAMs.
      if (dp_rd_en) begin
        dp_ref_known = dp_ref_written[dp_rd_addr] && !(dp_wr_en && (dp_wr_addr == dp_rd_addr));
        dp_ref_rdata = dp_ref_mem[dp_rd_addr];
      end
      if (dp_wr_en) begin
        dp_ref_mem[dp_wr_addr]     = dp_wr_data;
        dp_ref_written[dp_wr_addr] = 1'b1;
      end
      if (sp_en && !sp_we) begin
        sp_ref_known = sp_ref_written[sp_addr];
        sp_ref_rdata = sp_ref_mem[sp_addr];
      end
      if (sp_en && sp_we) begin
        sp_ref_mem[sp_addr]     = sp_wdata;
        sp_ref_written[sp_addr] = 1'b1;
      end
      // Read data after the edge: new data after a read, the held word otherwise.
      #1;
      if (dp_ref_known) begin
        dp_checks++;
        if (dp_rd_data !== dp_ref_rdata) begin
          errors++;
          $display("ERROR: bsn_ram_1r1w %0dx%0d cycle %0d: rd_data %h, expected %h", DEPTH, WIDTH,
                   cycle, dp_rd_data, dp_ref_rdata);
        end
      end
      if (sp_ref_known) begin
        sp_checks++;
        if (sp_rdata !== sp_ref_rdata) begin
          errors++;
          $display("ERROR: bsn_ram_1p %0dx%0d cycle %0d: rdata %h, expected %h", DEPTH, WIDTH,
                   cycle, sp_rdata, sp_ref_rdata);
        end
      end
    end
    dp_wr_en = 1'b0;
    dp_rd_en = 1'b0;
    sp_en    = 1'b0;
    $display("bsn_ram %0dx%0d: %0d checks on bsn_ram_1r1w, %0d on bsn_ram_1p, %0d errors", DEPTH,
             WIDTH, dp_checks, sp_checks, errors);
    done = 1'b1;
  end

endmodule
