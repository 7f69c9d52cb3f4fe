// =============================================================================
// ccd_ram_1r1w.sv
// One-read one-write RAM on flops or fakeregfile macros
// =============================================================================

// A read and a write to the same address in one cycle return the old word.
module ccd_ram_1r1w #(
    parameter  int DEPTH        = 32,
    parameter  int WIDTH        = 32,
    localparam int AddressWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    writer_ram_enable_s0,
    input  logic [AddressWidth-1:0] writer_ram_address_s0,
    input  logic [       WIDTH-1:0] writer_ram_data_s0,
    input  logic                    reader_ram_enable_s0,
    input  logic [AddressWidth-1:0] reader_ram_address_s0,
    output logic [       WIDTH-1:0] ram_reader_data_s1
);

  // ---------------------------------------------------------------------------
  // Macro shapes
  // ---------------------------------------------------------------------------

  typedef enum int {
    Shape128x64,
    Shape64x64,
    Shape32x46,
    ShapeFlops
  } shape_e;

  localparam int FlopBitsMax = 4096;
  localparam int ShapeCount = ShapeFlops;

  // Words, bits and the LEF footprint in units of 10 nm
  localparam int ShapeDepth[ShapeCount] = '{128, 64, 32};
  localparam int ShapeWidth[ShapeCount] = '{64, 64, 46};
  localparam int ShapeSizeX[ShapeCount] = '{836, 836, 608};
  localparam int ShapeSizeY[ShapeCount] = '{3360, 2800, 1680};

  // Tiling rule as in the single-port wrapper: least total cost, each macro
  // costing its footprint grown by a 2 um halo plus 100 um2 for its pins.
  localparam int HaloSize = 400;
  localparam int MacroOverhead = 100;

  function automatic shape_e pick_shape(int depth, int width);
    int     rows;
    int     columns;
    int     footprint;
    int     cost;
    int     best_cost;
    shape_e best_shape;
    best_shape = ShapeFlops;
    best_cost  = 0;
    if (depth * width > FlopBitsMax) begin
      for (int shape = 0; shape < ShapeCount; shape++) begin
        rows = (depth + ShapeDepth[shape] - 1) / ShapeDepth[shape];
        columns = (width + ShapeWidth[shape] - 1) / ShapeWidth[shape];
        footprint = (ShapeSizeX[shape] + HaloSize) * (ShapeSizeY[shape] + HaloSize) / 10_000;
        cost = rows * columns * (footprint + MacroOverhead);
        if (best_shape == ShapeFlops || cost < best_cost) begin
          best_shape = shape_e'(shape);
          best_cost  = cost;
        end
      end
    end
    return best_shape;
  endfunction

  localparam shape_e Shape = pick_shape(DEPTH, WIDTH);

  // ---------------------------------------------------------------------------
  // Flop array
  // ---------------------------------------------------------------------------

  if (Shape == ShapeFlops) begin : g_flops
    logic [WIDTH-1:0] memory[DEPTH];

    always_ff @(posedge clk) begin
      if (writer_ram_enable_s0) begin
        memory[writer_ram_address_s0] <= writer_ram_data_s0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ram_reader_data_s1 <= '0;
      end else if (reader_ram_enable_s0) begin
        ram_reader_data_s1 <= memory[reader_ram_address_s0];
      end
    end

    // -------------------------------------------------------------------------
    // Macro tiles
    // -------------------------------------------------------------------------

  end else begin : g_macros
    localparam int MacroDepth = ShapeDepth[Shape];
    localparam int MacroWidth = ShapeWidth[Shape];
    localparam int MacroAddressWidth = $clog2(MacroDepth);
    localparam int Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
    localparam int Columns = (WIDTH + MacroWidth - 1) / MacroWidth;
    localparam int RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int TileWidth = Columns * MacroWidth;
    localparam int RowSlots = 2 ** RowWidth;

    logic [RowWidth+MacroAddressWidth-1:0]                writer_ram_full_address_s0;
    logic [RowWidth+MacroAddressWidth-1:0]                reader_ram_full_address_s0;
    logic [                  RowWidth-1:0]                writer_ram_row_s0;
    logic [                  RowWidth-1:0]                reader_ram_row_s0;
    logic [         MacroAddressWidth-1:0]                write_address_s0;
    logic [         MacroAddressWidth-1:0]                read_address_s0;
    logic [                 TileWidth-1:0]                macro_write_data_s0;
    logic [                  RowSlots-1:0][TileWidth-1:0] macro_read_data_s1;
    logic [                  RowWidth-1:0]                read_row_s1;
    logic                                                 read_seen_s1;
    logic [                 TileWidth-1:0]                read_tile_s1;

    assign writer_ram_full_address_s0 = (RowWidth + MacroAddressWidth)'(writer_ram_address_s0);
    assign reader_ram_full_address_s0 = (RowWidth + MacroAddressWidth)'(reader_ram_address_s0);
    assign writer_ram_row_s0 = writer_ram_full_address_s0[MacroAddressWidth+:RowWidth];
    assign reader_ram_row_s0 = reader_ram_full_address_s0[MacroAddressWidth+:RowWidth];
    assign write_address_s0 = writer_ram_full_address_s0[MacroAddressWidth-1:0];
    assign read_address_s0 = reader_ram_full_address_s0[MacroAddressWidth-1:0];
    assign macro_write_data_s0 = TileWidth'(writer_ram_data_s0);

    // Rows past the last macro read as zero, so the row mux has no open input
    for (genvar row = Rows; row < RowSlots; row++) begin : g_spare_row
      assign macro_read_data_s1[row] = '0;
    end

    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic write_enable_s0;
      logic read_enable_s0;

      assign write_enable_s0 = writer_ram_enable_s0 && (writer_ram_row_s0 == RowWidth'(row));
      assign read_enable_s0  = reader_ram_enable_s0 && (reader_ram_row_s0 == RowWidth'(row));

      for (genvar column = 0; column < Columns; column++) begin : g_column
        logic [MacroWidth-1:0] write_data_s0;
        logic [MacroWidth-1:0] read_data_s1;

        assign write_data_s0 = macro_write_data_s0[column*MacroWidth+:MacroWidth];
        assign macro_read_data_s1[row][column*MacroWidth+:MacroWidth] = read_data_s1;

        case (Shape)
          Shape128x64: begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (read_enable_s0),
                .wen_in   (write_enable_s0),
                .raddr_in (read_address_s0),
                .waddr_in (write_address_s0),
                .wdata_in (write_data_s0),
                .wmask_in ({MacroWidth{1'b1}}),
                .rdata_out(read_data_s1)
            );
          end
          Shape64x64: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (read_enable_s0),
                .wen_in   (write_enable_s0),
                .raddr_in (read_address_s0),
                .waddr_in (write_address_s0),
                .wdata_in (write_data_s0),
                .wmask_in ({MacroWidth{1'b1}}),
                .rdata_out(read_data_s1)
            );
          end
          default:
          begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (read_enable_s0),
                .wen_in   (write_enable_s0),
                .raddr_in (read_address_s0),
                .waddr_in (write_address_s0),
                .wdata_in (write_data_s0),
                .wmask_in ({MacroWidth{1'b1}}),
                .rdata_out(read_data_s1)
            );
          end
        endcase
      end
    end

    // Read row
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_row_s1 <= '0;
      end else if (reader_ram_enable_s0) begin
        read_row_s1 <= reader_ram_row_s0;
      end
    end

    // The macro output is unknown until its first read, so it is masked to zero
    // until then, as the flop array returns after reset.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_seen_s1 <= 1'b0;
      end else if (reader_ram_enable_s0) begin
        read_seen_s1 <= 1'b1;
      end
    end

    assign read_tile_s1 = macro_read_data_s1[read_row_s1];
    assign ram_reader_data_s1 = read_seen_s1 ? read_tile_s1[WIDTH-1:0] : '0;
  end

endmodule
