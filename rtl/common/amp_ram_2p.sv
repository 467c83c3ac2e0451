// amp_ram_2p: two-port synchronous RAM wrapper, one read port and one write port, one clock.
// Function: Words words of DataW bits. wr_en_i writes wr_data_i at wr_addr_i; rd_en_i reads
//   rd_addr_i. rd_data_o holds the last read word while rd_en_i is low. A read of the address
//   written in the same cycle is undefined (the behavioural array returns the old word, the
//   macros leave it open): a user never depends on that word, and forwards the new word
//   around the RAM itself where it needs it.
// Latency: read data on rd_data_o in the cycle after rd_en_i.
// Handshakes: none; one read and one write per cycle, every cycle.
// Technology mapping: with AMP_ASAP7_MACROS defined, an array of more than FlopMaxBits bits
//   is tiled from the ASAP7 one-read one-write fakeregfile macros (the one-port fakeram7
//   macros cannot read and write in one cycle). A constant function picks, among the shapes
//   needing at most MaxTiles macros, the one with the least total macro area; tiles and
//   output multiplexer as in amp_ram_1p. Elaboration stops with an error when no shape fits
//   in MaxTiles macros. Smaller arrays, and all arrays without the define, use the
//   behavioural array below (flops in synthesis).
module amp_ram_2p #(
    parameter int unsigned Words = 64,
    parameter int unsigned DataW = 32
) (
    // Clock
    input  logic                                       clk_i,
    // Read port
    input  logic                                       rd_en_i,
    input  logic [(Words > 1 ? $clog2(Words) : 1)-1:0] rd_addr_i,
    output logic [                          DataW-1:0] rd_data_o,
    // Write port
    input  logic                                       wr_en_i,
    input  logic [(Words > 1 ? $clog2(Words) : 1)-1:0] wr_addr_i,
    input  logic [                          DataW-1:0] wr_data_i
);

  localparam int unsigned NumShapes = 3;

  if (Words < 1 || DataW < 1) begin : gen_check_size
    $fatal(1, "amp_ram_2p: Words and DataW must be at least 1");
  end

  // Shape table of the two-port macros: depth, width and area (square micrometres, rounded).
  function automatic int unsigned shape_depth(input int unsigned k);
    case (k)
      0: return 128;  // fakeregfile_128x64
      1: return 64;  // fakeregfile_64x64
      default: return 32;  // fakeregfile_32x46
    endcase
  endfunction

  function automatic int unsigned shape_width(input int unsigned k);
    case (k)
      0: return 64;
      1: return 64;
      default: return 46;
    endcase
  endfunction

  function automatic int unsigned shape_area(input int unsigned k);
    case (k)
      0: return 275;
      1: return 229;
      default: return 82;
    endcase
  endfunction

  function automatic int unsigned shape_tiles(input int unsigned k);
    int unsigned rows;
    int unsigned cols;
    rows = (Words + shape_depth(k) - 1) / shape_depth(k);
    cols = (DataW + shape_width(k) - 1) / shape_width(k);
    return rows * cols;
  endfunction

  // Elaboration-time choice among the shapes that need at most max_tiles macros: least
  // total area, then fewest tiles, then first in the table. With no such shape, the shape
  // with the fewest tiles is returned and the tile-count check stops elaboration.
  function automatic int unsigned shape_pick(input int unsigned max_tiles);
    int unsigned best;
    int unsigned best_cost;
    int unsigned best_tiles;
    int unsigned cost;
    int unsigned tiles;
    int unsigned fewest;
    bit          found;
    best       = 0;
    best_cost  = 0;
    best_tiles = 0;
    fewest     = 0;
    found      = 1'b0;
    for (int unsigned shape = 0; shape < NumShapes; shape++) begin
      tiles = shape_tiles(shape);
      cost  = tiles * shape_area(shape);
      if (tiles < shape_tiles(fewest)) fewest = shape;
      if (tiles <= max_tiles) begin
        if (!found || cost < best_cost || (cost == best_cost && tiles < best_tiles)) begin
          best       = shape;
          best_cost  = cost;
          best_tiles = tiles;
          found      = 1'b1;
        end
      end
    end
    return found ? best : fewest;
  endfunction

`ifdef AMP_ASAP7_MACROS
  // Arrays up to this size stay in flops; the physical flow takes no larger flop memory.
  localparam int unsigned FlopMaxBits = 4096;
  localparam bit UseMacro = (Words * DataW > FlopMaxBits);
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : gen_macro
`ifdef AMP_ASAP7_MACROS
    localparam int unsigned AddrW = (Words > 1) ? $clog2(Words) : 1;
    localparam int unsigned MaxTiles = 64;
    localparam int unsigned Shape = shape_pick(MaxTiles);
    localparam int unsigned TileD = shape_depth(Shape);
    localparam int unsigned TileW = shape_width(Shape);
    localparam int unsigned TileAW = $clog2(TileD);
    localparam int unsigned NumRows = (Words + TileD - 1) / TileD;
    localparam int unsigned NumCols = (DataW + TileW - 1) / TileW;
    localparam int unsigned RowW = (NumRows > 1) ? $clog2(NumRows) : 1;
    localparam int unsigned ExtW = (AddrW > TileAW + RowW) ? AddrW : TileAW + RowW;
    localparam int unsigned PadW = NumCols * TileW;

    if (NumRows * NumCols > MaxTiles) begin : gen_check_tiles
      $fatal(
          1,
          "amp_ram_2p: %0d x %0d bits needs %0d regfile macros (limit %0d); %s",
          Words,
          DataW,
          NumRows * NumCols,
          MaxTiles,
          "split it in banks of amp_ram_1p or narrower amp_ram_2p"
      );
    end

    logic [   ExtW-1:0]           rd_addr_ext;
    logic [   ExtW-1:0]           wr_addr_ext;
    logic [ TileAW-1:0]           rd_tile_addr;
    logic [ TileAW-1:0]           wr_tile_addr;
    logic [   RowW-1:0]           rd_row_sel;
    logic [   RowW-1:0]           wr_row_sel;
    logic [   RowW-1:0]           rd_row_q;
    logic                         rd_pending_q;
    logic [   PadW-1:0]           wr_data_pad;
    logic [NumRows-1:0]           row_ren;
    logic [NumRows-1:0]           row_wen;
    logic [NumRows-1:0][PadW-1:0] row_rdata;
    logic [  DataW-1:0]           macro_rdata;
    logic [  DataW-1:0]           rd_data_hold_q;

    always_comb begin
      rd_addr_ext  = ExtW'(rd_addr_i);
      wr_addr_ext  = ExtW'(wr_addr_i);
      rd_tile_addr = rd_addr_ext[TileAW-1:0];
      wr_tile_addr = wr_addr_ext[TileAW-1:0];
      rd_row_sel   = (NumRows > 1) ? rd_addr_ext[ExtW-1:TileAW] : '0;
      wr_row_sel   = (NumRows > 1) ? wr_addr_ext[ExtW-1:TileAW] : '0;
      wr_data_pad  = PadW'(wr_data_i);
    end

    for (genvar r = 0; r < NumRows; r++) begin : gen_row
      assign row_ren[r] = rd_en_i && (rd_row_sel == RowW'(r));
      assign row_wen[r] = wr_en_i && (wr_row_sel == RowW'(r));
      for (genvar c = 0; c < NumCols; c++) begin : gen_col
        logic [TileW-1:0] tile_wd;
        logic [TileW-1:0] tile_rd;
        assign tile_wd = wr_data_pad[c*TileW+:TileW];
        assign row_rdata[r][c*TileW+:TileW] = tile_rd;
        if (Shape == 0) begin : gen_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (row_ren[r]),
              .raddr_in (rd_tile_addr),
              .rdata_out(tile_rd),
              .wclk     (clk_i),
              .wen_in   (row_wen[r]),
              .waddr_in (wr_tile_addr),
              .wdata_in (tile_wd),
              .wmask_in ('1)
          );
        end else if (Shape == 1) begin : gen_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (row_ren[r]),
              .raddr_in (rd_tile_addr),
              .rdata_out(tile_rd),
              .wclk     (clk_i),
              .wen_in   (row_wen[r]),
              .waddr_in (wr_tile_addr),
              .wdata_in (tile_wd),
              .wmask_in ('1)
          );
        end else begin : gen_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk_i),
              .ren_in   (row_ren[r]),
              .raddr_in (rd_tile_addr),
              .rdata_out(tile_rd),
              .wclk     (clk_i),
              .wen_in   (row_wen[r]),
              .waddr_in (wr_tile_addr),
              .wdata_in (tile_wd),
              .wmask_in ('1)
          );
        end
      end
    end

    // Row of the last read, and whether the macro outputs carry a fresh read this cycle.
    // The wrapper has no reset: rd_pending_q is rewritten every cycle, so it is known one
    // cycle after the read enable is.
    always_ff @(posedge clk_i) begin
      if (rd_en_i) rd_row_q <= rd_row_sel;
    end

    always_ff @(posedge clk_i) begin
      rd_pending_q <= rd_en_i;
    end

    always_comb begin
      macro_rdata = row_rdata[rd_row_q][DataW-1:0];
      rd_data_o   = rd_pending_q ? macro_rdata : rd_data_hold_q;
    end

    always_ff @(posedge clk_i) begin
      if (rd_pending_q) rd_data_hold_q <= macro_rdata;
    end
`endif
  end else begin : gen_flop
    logic [DataW-1:0] mem_q[Words];
    logic [DataW-1:0] rd_data_q;

    always_ff @(posedge clk_i) begin
      if (wr_en_i) mem_q[wr_addr_i] <= wr_data_i;
    end

    // Nonblocking read of the array: a same-cycle write to the address is not yet visible.
    always_ff @(posedge clk_i) begin
      if (rd_en_i) rd_data_q <= mem_q[rd_addr_i];
    end

    assign rd_data_o = rd_data_q;
  end

endmodule
