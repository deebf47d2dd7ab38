// ============================================================================
// hce_ram_1r1w.v  One read, one write port RAM wrapper
// ============================================================================

module hce_ram_1r1w #(
    parameter DEPTH = 128,
    parameter WIDTH = 64
) (
    input  wire                     clk,
    input  wire                     wr_en,
    input  wire [$clog2(DEPTH)-1:0] wr_addr,
    input  wire [        WIDTH-1:0] wr_data,
    input  wire                     rd_en,
    input  wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [        WIDTH-1:0] rd_data
);

  localparam ADDR_WIDTH = $clog2(DEPTH);
  localparam FLOP_BITS_MAX = 4096;
  localparam TILE_DEPTH = 128;
  localparam TILE_WIDTH = 64;
  localparam TILE_ADDR_WIDTH = 7;
  localparam TILE_ROWS = DEPTH / TILE_DEPTH;
  localparam TILE_COLUMNS = WIDTH / TILE_WIDTH;
  localparam USE_TILES = (DEPTH * WIDTH) > FLOP_BITS_MAX;
  localparam TILE_SHAPE_OK = ((DEPTH % TILE_DEPTH) == 0) && ((WIDTH % TILE_WIDTH) == 0);

  generate
    if (USE_TILES && !TILE_SHAPE_OK) begin : gen_bad_shape

      // Refuse the shape at elaboration, because no tile grid covers it.
      hce_ram_1r1w_shape_not_tileable u_shape_not_tileable ();

    end else if (USE_TILES) begin : gen_tiles

      // ----------------------------------------------------------------------
      // Grid of register file macros
      // ----------------------------------------------------------------------
      wire [TILE_ROWS*WIDTH-1:0] tile_rd_data;
      wire [      TILE_ROWS-1:0] tile_wr_sel;
      wire [      TILE_ROWS-1:0] tile_rd_sel;
      genvar row;
      genvar column;

      for (row = 0; row < TILE_ROWS; row = row + 1) begin : gen_row
        if (TILE_ROWS == 1) begin : gen_single
          assign tile_wr_sel[row] = 1'b1;
          assign tile_rd_sel[row] = 1'b1;
        end else begin : gen_multi
          assign tile_wr_sel[row] = (wr_addr[ADDR_WIDTH-1:TILE_ADDR_WIDTH] == row);
          assign tile_rd_sel[row] = (rd_addr[ADDR_WIDTH-1:TILE_ADDR_WIDTH] == row);
        end

        for (column = 0; column < TILE_COLUMNS; column = column + 1) begin : gen_column
          fakeregfile_128x64 u_tile (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (rd_en && tile_rd_sel[row]),
              .raddr_in (rd_addr[TILE_ADDR_WIDTH-1:0]),
              .rdata_out(tile_rd_data[row*WIDTH+column*TILE_WIDTH+:TILE_WIDTH]),
              .wen_in   (wr_en && tile_wr_sel[row]),
              .waddr_in (wr_addr[TILE_ADDR_WIDTH-1:0]),
              .wdata_in (wr_data[column*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}})
          );
        end
      end

      // ----------------------------------------------------------------------
      // Read row select
      // ----------------------------------------------------------------------
      if (TILE_ROWS == 1) begin : gen_single_row
        assign rd_data = tile_rd_data;
      end else begin : gen_row_mux
        localparam ROW_SEL_WIDTH = ADDR_WIDTH - TILE_ADDR_WIDTH;
        reg  [  ROW_SEL_WIDTH-1:0] rd_row_q;
        wire [TILE_ROWS*WIDTH-1:0] row_gated;

        // The select follows the macro outputs, which hold between reads.
        always @(posedge clk) begin
          if (rd_en) begin
            rd_row_q <= rd_addr[ADDR_WIDTH-1:TILE_ADDR_WIDTH];
          end
        end

        // AND-OR select, because the row count need not be a power of two.
        assign row_gated[WIDTH-1:0] = tile_rd_data[WIDTH-1:0] & {WIDTH{rd_row_q == 0}};
        for (row = 1; row < TILE_ROWS; row = row + 1) begin : gen_row_or
          assign row_gated[row*WIDTH+:WIDTH] = row_gated[(row-1)*WIDTH+:WIDTH] |
              (tile_rd_data[row*WIDTH+:WIDTH] & {WIDTH{rd_row_q == row}});
        end

        assign rd_data = row_gated[(TILE_ROWS-1)*WIDTH+:WIDTH];
      end

    end else begin : gen_flops

      // ----------------------------------------------------------------------
      // Flop array
      // ----------------------------------------------------------------------
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_q;

      always @(posedge clk) begin
        if (wr_en) begin
          mem[wr_addr] <= wr_data;
        end
      end

      always @(posedge clk) begin
        if (rd_en) begin
`ifdef HCE_SIM
          // Match the macros in simulation, so that no design relies on the
          // flop array's read-during-write result.
          if (wr_en && (wr_addr == rd_addr)) begin
            rd_data_q <= {WIDTH{1'bx}};
          end else begin
            rd_data_q <= mem[rd_addr];
          end
`else
          rd_data_q <= mem[rd_addr];
`endif
        end
      end

      assign rd_data = rd_data_q;

    end
  endgenerate

endmodule
