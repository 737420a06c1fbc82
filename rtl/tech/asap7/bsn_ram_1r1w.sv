// Two-port (one read, one write) synchronous RAM, ASAP7 technology wrapper (synthesis only).
//
// Function and ports as the behavioral bsn_ram_1r1w: read data one clk cycle after rd_en, held
// in every cycle without rd_en; no reset. Arrays of at most 4,096 bits are flops. Larger arrays
// are tiled over one type of the platform's 1R1W register-file macros (fakeregfile_32x46,
// fakeregfile_64x64, fakeregfile_128x64): DepthTiles rows of WidthTiles macros, the data padded
// to whole macros. The macro type is the one with the least total macro area for this array,
// which is the one that wastes least; on a tie the larger macro wins (fewer instances).
// Latency: one cycle, as the behavioral model; the macro output register is the read register.
// Hazards: a read of the address written in the same cycle is undefined with macros (the
// behavioral model returns the old word); users must not rely on it. The macros do not promise
// to hold rdata_out while ren_in is low, so the wrapper keeps the last read word in a hold
// register and selects it in cycles after no read.
// Implementation: the upper address bits pick the depth tile; only that row gets wen_in or
// ren_in. The row of the read is registered (rd_tile_q) and selects the row outputs in the next
// cycle, so the select is not in the path from rd_addr. Timing of the macros (liberty): clk to
// rdata_out 218 ps, setup 50 ps.
module bsn_ram_1r1w #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64
) (
    // Clock
    input  logic                     clk,
    // Write port
    input  logic                     wr_en,
    input  logic [$clog2(DEPTH)-1:0] wr_addr,
    input  logic [        WIDTH-1:0] wr_data,
    // Read port
    input  logic                     rd_en,
    input  logic [$clog2(DEPTH)-1:0] rd_addr,
    output logic [        WIDTH-1:0] rd_data
);

  if (WIDTH < 1) begin : g_bad_width
    $error("bsn_ram_1r1w: WIDTH must be at least 1");
  end
  if (DEPTH < 2) begin : g_bad_depth
    $error("bsn_ram_1r1w: DEPTH must be at least 2");
  end

  localparam int unsigned AddrW = $clog2(DEPTH);
  // Largest array that the flow accepts in flops.
  localparam int unsigned FlopMaxBits = 4096;

  // Macro catalogue: words, bits per word and area (liberty area, in 0.001 um^2).
  typedef enum logic [1:0] {
    MacroRf32x46  = 2'd0,
    MacroRf64x64  = 2'd1,
    MacroRf128x64 = 2'd2
  } macro_e;

  localparam int unsigned MacroCount = 3;
  localparam int unsigned MacroWords[MacroCount] = '{32, 64, 128};
  localparam int unsigned MacroBits[MacroCount] = '{46, 64, 64};
  localparam int unsigned MacroArea[MacroCount] = '{82413, 229324, 275188};

  function automatic int unsigned ceil_div(input int unsigned num, input int unsigned den);
    return (num + den - 1) / den;
  endfunction

  function automatic longint unsigned tiling_area(input macro_e macro);
    return longint'(ceil_div(DEPTH, MacroWords[macro])) *
        longint'(ceil_div(WIDTH, MacroBits[macro])) * longint'(MacroArea[macro]);
  endfunction

  // Least area; scanning from the largest macro down keeps the larger one on a tie.
  function automatic macro_e pick_macro();
    macro_e best;
    best = MacroRf128x64;
    if (tiling_area(MacroRf64x64) < tiling_area(best)) begin
      best = MacroRf64x64;
    end
    if (tiling_area(MacroRf32x46) < tiling_area(best)) begin
      best = MacroRf32x46;
    end
    return best;
  endfunction

  localparam macro_e Macro = pick_macro();
  localparam int unsigned TileWords = MacroWords[Macro];
  localparam int unsigned TileBits = MacroBits[Macro];
  localparam int unsigned TileAddrW = $clog2(TileWords);
  localparam int unsigned DepthTiles = ceil_div(DEPTH, TileWords);
  localparam int unsigned WidthTiles = ceil_div(WIDTH, TileBits);
  localparam int unsigned PadWidth = WidthTiles * TileBits;
  localparam int unsigned TileSelW = (DepthTiles > 1) ? $clog2(DepthTiles) : 1;

  if (WIDTH * DEPTH <= FlopMaxBits) begin : g_flops
    // Small array: flops, exactly as the behavioral model.
    logic [WIDTH-1:0] mem_q     [DEPTH];
    logic [WIDTH-1:0] rd_data_q;

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem_q[wr_addr] <= wr_data;
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data_q <= mem_q[rd_addr];
      end
    end

    assign rd_data = rd_data_q;
  end else begin : g_macros
    typedef logic [PadWidth-1:0] row_data_t;
    typedef logic [TileAddrW-1:0] tile_addr_t;
    typedef logic [TileSelW-1:0] tile_sel_t;

    row_data_t              wr_data_pad;
    row_data_t              row_rdata    [DepthTiles];
    tile_addr_t             tile_wr_addr;
    tile_addr_t             tile_rd_addr;
    tile_sel_t              wr_tile;
    tile_sel_t              rd_tile;
    tile_sel_t              rd_tile_q;
    logic                   rd_done_q;
    logic       [WIDTH-1:0] rd_word;
    logic       [WIDTH-1:0] rd_hold_q;

    assign wr_data_pad = row_data_t'(wr_data);

    // Address split: low bits address the word inside a macro, high bits pick the row.
    if (AddrW > TileAddrW) begin : g_rows
      assign tile_wr_addr = wr_addr[TileAddrW-1:0];
      assign tile_rd_addr = rd_addr[TileAddrW-1:0];
      assign wr_tile      = tile_sel_t'(wr_addr[AddrW-1:TileAddrW]);
      assign rd_tile      = tile_sel_t'(rd_addr[AddrW-1:TileAddrW]);
    end else begin : g_one_row
      assign tile_wr_addr = tile_addr_t'(wr_addr);
      assign tile_rd_addr = tile_addr_t'(rd_addr);
      assign wr_tile      = '0;
      assign rd_tile      = '0;
    end

    for (genvar row = 0; row < DepthTiles; row++) begin : g_row
      logic row_wen;
      logic row_ren;

      assign row_wen = wr_en && (wr_tile == tile_sel_t'(row));
      assign row_ren = rd_en && (rd_tile == tile_sel_t'(row));

      for (genvar col = 0; col < WidthTiles; col++) begin : g_col
        if (Macro == MacroRf32x46) begin : g_rf32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .ren_in   (row_ren),
              .raddr_in (tile_rd_addr),
              .rdata_out(row_rdata[row][col*TileBits+:TileBits]),
              .wclk     (clk),
              .wen_in   (row_wen),
              .waddr_in (tile_wr_addr),
              .wdata_in (wr_data_pad[col*TileBits+:TileBits]),
              .wmask_in ({TileBits{1'b1}})
          );
        end else if (Macro == MacroRf64x64) begin : g_rf64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .ren_in   (row_ren),
              .raddr_in (tile_rd_addr),
              .rdata_out(row_rdata[row][col*TileBits+:TileBits]),
              .wclk     (clk),
              .wen_in   (row_wen),
              .waddr_in (tile_wr_addr),
              .wdata_in (wr_data_pad[col*TileBits+:TileBits]),
              .wmask_in ({TileBits{1'b1}})
          );
        end else if (Macro == MacroRf128x64) begin : g_rf128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .ren_in   (row_ren),
              .raddr_in (tile_rd_addr),
              .rdata_out(row_rdata[row][col*TileBits+:TileBits]),
              .wclk     (clk),
              .wen_in   (row_wen),
              .waddr_in (tile_wr_addr),
              .wdata_in (wr_data_pad[col*TileBits+:TileBits]),
              .wmask_in ({TileBits{1'b1}})
          );
        end else begin : g_bad_macro
          $error("bsn_ram_1r1w: no macro selected");
        end
      end
    end

    // Registered row select and read marker. Neither needs a reset: both only qualify rd_data,
    // which is unknown until the first read anyway.
    always_ff @(posedge clk) begin
      rd_done_q <= rd_en;
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_tile_q <= rd_tile;
      end
    end

    // Word of the row read in the previous cycle (padding bits dropped).
    always_comb begin
      rd_word = '0;
      for (int unsigned row = 0; row < DepthTiles; row++) begin
        if (rd_tile_q == tile_sel_t'(row)) begin
          rd_word = row_rdata[row][WIDTH-1:0];
        end
      end
    end

    // Hold register: keeps the last read word for the cycles without a read.
    always_ff @(posedge clk) begin
      if (rd_done_q) begin
        rd_hold_q <= rd_word;
      end
    end

    assign rd_data = rd_done_q ? rd_word : rd_hold_q;
  end

endmodule
