// =============================================================================
// ccd_ram_sp.sv
// Single-port RAM on flops or fakeram7 macros
// =============================================================================

module ccd_ram_sp #(
    parameter  int DEPTH        = 64,
    parameter  int WIDTH        = 32,
    localparam int AddressWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    client_ram_enable_s0,
    input  logic                    client_ram_write_s0,
    input  logic [AddressWidth-1:0] client_ram_address_s0,
    input  logic [       WIDTH-1:0] client_ram_write_data_s0,
    output logic [       WIDTH-1:0] ram_client_read_data_s1
);

  // ---------------------------------------------------------------------------
  // Macro shapes
  // ---------------------------------------------------------------------------

  typedef enum int {
    Shape256x32,
    Shape256x34,
    Shape2048x39,
    Shape64x21,
    Shape64x25,
    Shape64x28,
    Shape64x256,
    Shape256x256,
    Shape128x64,
    ShapeFlops
  } shape_e;

  localparam int FlopBitsMax = 4096;
  localparam int ShapeCount = ShapeFlops;

  // Words, bits and the LEF footprint in units of 10 nm
  localparam int ShapeDepth[ShapeCount] = '{256, 256, 2048, 64, 64, 64, 64, 256, 128};
  localparam int ShapeWidth[ShapeCount] = '{32, 34, 39, 21, 25, 28, 256, 256, 64};
  localparam int ShapeSizeX[ShapeCount] = '{836, 893, 2033, 551, 1311, 1463, 3325, 3325, 1672};
  localparam int ShapeSizeY[ShapeCount] = '{4200, 4200, 16660, 1120, 600, 600, 4680, 8400, 2160};

  // Tiling rule: the shape of least total cost wins, where each macro costs its
  // footprint grown by a 2 um halo on every side plus 100 um2 for its pin
  // channel. The fixed part steers wide arrays away from many narrow macros.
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
    logic [WIDTH-1:0] memory             [DEPTH];
    logic             client_ram_read_s0;

    assign client_ram_read_s0 = client_ram_enable_s0 && !client_ram_write_s0;

    always_ff @(posedge clk) begin
      if (client_ram_enable_s0 && client_ram_write_s0) begin
        memory[client_ram_address_s0] <= client_ram_write_data_s0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ram_client_read_data_s1 <= '0;
      end else if (client_ram_read_s0) begin
        ram_client_read_data_s1 <= memory[client_ram_address_s0];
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

    logic [RowWidth+MacroAddressWidth-1:0]                client_ram_full_address_s0;
    logic [                  RowWidth-1:0]                client_ram_row_s0;
    logic [         MacroAddressWidth-1:0]                macro_address_s0;
    logic [                 TileWidth-1:0]                macro_write_data_s0;
    logic                                                 client_ram_read_s0;
    logic [                  RowSlots-1:0][TileWidth-1:0] macro_read_data_s1;
    logic [                  RowWidth-1:0]                read_row_s1;
    logic                                                 read_valid_s1;
    logic [                 TileWidth-1:0]                read_tile_s1;
    logic [                     WIDTH-1:0]                read_hold_s1;

    assign client_ram_full_address_s0 = (RowWidth + MacroAddressWidth)'(client_ram_address_s0);
    assign client_ram_row_s0 = client_ram_full_address_s0[MacroAddressWidth+:RowWidth];
    assign macro_address_s0 = client_ram_full_address_s0[MacroAddressWidth-1:0];
    assign macro_write_data_s0 = TileWidth'(client_ram_write_data_s0);
    assign client_ram_read_s0 = client_ram_enable_s0 && !client_ram_write_s0;

    // Rows past the last macro read as zero, so the row mux has no open input
    for (genvar row = Rows; row < RowSlots; row++) begin : g_spare_row
      assign macro_read_data_s1[row] = '0;
    end

    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic row_enable_s0;

      assign row_enable_s0 = client_ram_enable_s0 && (client_ram_row_s0 == RowWidth'(row));

      for (genvar column = 0; column < Columns; column++) begin : g_column
        logic [MacroWidth-1:0] write_data_s0;
        logic [MacroWidth-1:0] read_data_s1;

        assign write_data_s0 = macro_write_data_s0[column*MacroWidth+:MacroWidth];
        assign macro_read_data_s1[row][column*MacroWidth+:MacroWidth] = read_data_s1;

        case (Shape)
          Shape256x32: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (row_enable_s0),
                .we_in  (client_ram_write_s0),
                .addr_in(macro_address_s0),
                .wd_in  (write_data_s0),
                .rd_out (read_data_s1)
            );
          end
          Shape256x34: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk),
                .ce_in  (row_enable_s0),
                .we_in  (client_ram_write_s0),
                .addr_in(macro_address_s0),
                .wd_in  (write_data_s0),
                .rd_out (read_data_s1)
            );
          end
          Shape2048x39: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (row_enable_s0),
                .we_in  (client_ram_write_s0),
                .addr_in(macro_address_s0),
                .wd_in  (write_data_s0),
                .rd_out (read_data_s1)
            );
          end
          Shape64x21: begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk),
                .ce_in  (row_enable_s0),
                .we_in  (client_ram_write_s0),
                .addr_in(macro_address_s0),
                .wd_in  (write_data_s0),
                .rd_out (read_data_s1)
            );
          end
          Shape64x25: begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk),
                .ce_in  (row_enable_s0),
                .we_in  (client_ram_write_s0),
                .addr_in(macro_address_s0),
                .wd_in  (write_data_s0),
                .rd_out (read_data_s1)
            );
          end
          Shape64x28: begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk),
                .ce_in  (row_enable_s0),
                .we_in  (client_ram_write_s0),
                .addr_in(macro_address_s0),
                .wd_in  (write_data_s0),
                .rd_out (read_data_s1)
            );
          end
          Shape64x256: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (row_enable_s0),
                .we_in  (client_ram_write_s0),
                .addr_in(macro_address_s0),
                .wd_in  (write_data_s0),
                .rd_out (read_data_s1)
            );
          end
          Shape256x256: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (row_enable_s0),
                .we_in  (client_ram_write_s0),
                .addr_in(macro_address_s0),
                .wd_in  (write_data_s0),
                .rd_out (read_data_s1)
            );
          end
          default:
          begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (row_enable_s0),
                .we_in  (client_ram_write_s0),
                .addr_in(macro_address_s0),
                .wd_in  (write_data_s0),
                .rd_out (read_data_s1)
            );
          end
        endcase
      end
    end

    // Read row and hold
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_valid_s1 <= 1'b0;
      end else begin
        read_valid_s1 <= client_ram_read_s0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_row_s1 <= '0;
      end else if (client_ram_read_s0) begin
        read_row_s1 <= client_ram_row_s0;
      end
    end

    assign read_tile_s1 = macro_read_data_s1[read_row_s1];

    // The macro output is not defined after a write cycle, so the word of the
    // last read is copied into flops and served from there until the next read.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_hold_s1 <= '0;
      end else if (read_valid_s1) begin
        read_hold_s1 <= read_tile_s1[WIDTH-1:0];
      end
    end

    assign ram_client_read_data_s1 = read_valid_s1 ? read_tile_s1[WIDTH-1:0] : read_hold_s1;
  end

endmodule
