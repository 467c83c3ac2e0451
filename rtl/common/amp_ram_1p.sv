// amp_ram_1p: single-port synchronous RAM wrapper (one read/write port).
// Function: Words words of DataW bits. req_i && we_i writes wdata_i at addr_i; req_i && !we_i
//   reads addr_i. rdata_o holds the last read word until the next read; a write cycle leaves
//   it unchanged.
// Latency: read data on rdata_o in the cycle after the read request.
// Handshakes: none; one access per cycle, every cycle.
// Technology mapping: with AMP_ASAP7_MACROS defined, an array of more than FlopMaxBits bits
//   is tiled from the ASAP7 one-port fakeram7 macros. A constant function picks, among the
//   shapes needing at most MaxTiles macros, the one with the least total macro area; width
//   tiles sit side by side, depth tiles are selected by the upper address bits, a registered
//   row index steers the output multiplexer, and a capture register keeps rdata_o stable
//   after the read cycle. Elaboration stops with an error when no shape fits in MaxTiles.
//   Smaller arrays, and all arrays without the define, use the behavioural array below.
// Contents are not reset; a read of a never-written word returns an unknown value.
module amp_ram_1p #(
    parameter int unsigned Words = 256,
    parameter int unsigned DataW = 32
) (
    // Clock
    input  logic                                       clk_i,
    // Access port
    input  logic                                       req_i,
    input  logic                                       we_i,
    input  logic [(Words > 1 ? $clog2(Words) : 1)-1:0] addr_i,
    input  logic [                          DataW-1:0] wdata_i,
    output logic [                          DataW-1:0] rdata_o
);

  localparam int unsigned NumShapes = 9;

  if (Words < 1 || DataW < 1) begin : gen_check_size
    $fatal(1, "amp_ram_1p: Words and DataW must be at least 1");
  end

  // Shape table of the one-port macros: depth, width and area (square micrometres, rounded).
  function automatic int unsigned shape_depth(input int unsigned k);
    case (k)
      0: return 256;  // fakeram7_256x256
      1: return 64;  // fakeram7_64x256
      2: return 2048;  // fakeram7_2048x39
      3: return 256;  // fakeram7_256x32
      4: return 256;  // fakeram7_256x34
      5: return 128;  // fakeram7_128x64
      6: return 64;  // fakeram7_64x21
      7: return 64;  // fakeram7_64x25
      default: return 64;  // fakeram7_64x28
    endcase
  endfunction

  function automatic int unsigned shape_width(input int unsigned k);
    case (k)
      0: return 256;
      1: return 256;
      2: return 39;
      3: return 32;
      4: return 34;
      5: return 64;
      6: return 21;
      7: return 25;
      default: return 28;
    endcase
  endfunction

  function automatic int unsigned shape_area(input int unsigned k);
    case (k)
      0: return 2752;
      1: return 1517;
      2: return 3354;
      3: return 344;
      4: return 365;
      5: return 344;
      6: return 56;
      7: return 67;
      default: return 75;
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
          "amp_ram_1p: %0d x %0d bits needs %0d macros (limit %0d); split it in banks",
          Words,
          DataW,
          NumRows * NumCols,
          MaxTiles
      );
    end

    logic [   ExtW-1:0]           addr_ext;
    logic [ TileAW-1:0]           tile_addr;
    logic [   RowW-1:0]           row_sel;
    logic [   RowW-1:0]           rd_row_q;
    logic                         rd_pending_q;
    logic [   PadW-1:0]           wdata_pad;
    logic [NumRows-1:0]           row_ce;
    logic [NumRows-1:0][PadW-1:0] row_rdata;
    logic [  DataW-1:0]           macro_rdata;
    logic [  DataW-1:0]           rdata_hold_q;
    logic                         rd_req;

    always_comb begin
      addr_ext  = ExtW'(addr_i);
      tile_addr = addr_ext[TileAW-1:0];
      row_sel   = (NumRows > 1) ? addr_ext[ExtW-1:TileAW] : '0;
      wdata_pad = PadW'(wdata_i);
      rd_req    = req_i && !we_i;
    end

    for (genvar r = 0; r < NumRows; r++) begin : gen_row
      assign row_ce[r] = req_i && (row_sel == RowW'(r));
      for (genvar c = 0; c < NumCols; c++) begin : gen_col
        logic [TileW-1:0] tile_wd;
        logic [TileW-1:0] tile_rd;
        assign tile_wd = wdata_pad[c*TileW+:TileW];
        assign row_rdata[r][c*TileW+:TileW] = tile_rd;
        if (Shape == 0) begin : gen_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce[r]),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wd),
              .rd_out (tile_rd)
          );
        end else if (Shape == 1) begin : gen_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce[r]),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wd),
              .rd_out (tile_rd)
          );
        end else if (Shape == 2) begin : gen_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce[r]),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wd),
              .rd_out (tile_rd)
          );
        end else if (Shape == 3) begin : gen_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce[r]),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wd),
              .rd_out (tile_rd)
          );
        end else if (Shape == 4) begin : gen_256x34
          fakeram7_256x34 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce[r]),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wd),
              .rd_out (tile_rd)
          );
        end else if (Shape == 5) begin : gen_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce[r]),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wd),
              .rd_out (tile_rd)
          );
        end else if (Shape == 6) begin : gen_64x21
          fakeram7_64x21 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce[r]),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wd),
              .rd_out (tile_rd)
          );
        end else if (Shape == 7) begin : gen_64x25
          fakeram7_64x25 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce[r]),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wd),
              .rd_out (tile_rd)
          );
        end else begin : gen_64x28
          fakeram7_64x28 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce[r]),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wd),
              .rd_out (tile_rd)
          );
        end
      end
    end

    // Row of the last read, and whether the macro outputs carry a fresh read this cycle.
    // The wrapper has no reset: rd_pending_q is rewritten every cycle, so it is known one
    // cycle after the read enable is.
    always_ff @(posedge clk_i) begin
      if (rd_req) rd_row_q <= row_sel;
    end

    always_ff @(posedge clk_i) begin
      rd_pending_q <= rd_req;
    end

    always_comb begin
      macro_rdata = row_rdata[rd_row_q][DataW-1:0];
      rdata_o     = rd_pending_q ? macro_rdata : rdata_hold_q;
    end

    always_ff @(posedge clk_i) begin
      if (rd_pending_q) rdata_hold_q <= macro_rdata;
    end
`endif
  end else begin : gen_flop
    logic [DataW-1:0] mem_q[Words];
    logic [DataW-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) mem_q[addr_i] <= wdata_i;
    end

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) rdata_q <= mem_q[addr_i];
    end

    assign rdata_o = rdata_q;
  end

endmodule
