// 1R1W RAM wrapper

module chx_ram_1r1w #(
    parameter int unsigned DEPTH = 128,
    parameter int unsigned WIDTH = 512,
    localparam int unsigned AddressWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    write_i,
    input  logic [AddressWidth-1:0] write_address_i,
    input  logic [       WIDTH-1:0] write_data_i,
    input  logic                    read_i,
    input  logic [AddressWidth-1:0] read_address_i,
    output logic [       WIDTH-1:0] read_data_o
);

  // A read and a write of one address in one cycle return the old word, in the flops and in the
  // macros alike. Users forward the new word themselves where they need it.

  // Macro choice
  localparam int unsigned FlopBitLimit = 4096;
  localparam int unsigned MacroCountLimit = 16;
  localparam int unsigned KindFlops = 0;
  localparam int unsigned KindRegfile128x64 = 1;
  localparam int unsigned KindRegfile64x64 = 2;
  localparam int unsigned KindRegfile32x46 = 3;

  function automatic int unsigned macro_kind(int unsigned depth, int unsigned width);
    if (depth * width <= FlopBitLimit) return KindFlops;
    if (depth >= 128) return KindRegfile128x64;
    if (depth > 32) return KindRegfile64x64;
    return KindRegfile32x46;
  endfunction

  localparam int unsigned MacroKind = macro_kind(DEPTH, WIDTH);
  localparam int unsigned MacroWords = (MacroKind == KindRegfile128x64) ? 128 :
      (MacroKind == KindRegfile64x64) ? 64 : (MacroKind == KindRegfile32x46) ? 32 : DEPTH;
  localparam int unsigned MacroBits = (MacroKind == KindFlops) ? WIDTH :
      (MacroKind == KindRegfile32x46) ? 46 : 64;
  localparam int unsigned MacroAddressWidth = $clog2(MacroWords);
  localparam int unsigned Columns = (WIDTH + MacroBits - 1) / MacroBits;
  localparam int unsigned Rows = (DEPTH + MacroWords - 1) / MacroWords;
  localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned RowSlots = 2 ** RowWidth;
  localparam int unsigned PaddedAddressWidth = MacroAddressWidth + RowWidth;
  localparam int unsigned PaddedWidth = Columns * MacroBits;

  if (DEPTH < 2 || WIDTH == 0) begin : gen_bad_size
    $fatal(1, "chx_ram_1r1w: DEPTH %0d and WIDTH %0d are not supported", DEPTH, WIDTH);
  end

  if (MacroKind == KindFlops) begin : gen_flops

    // Flop array, storage not reset
    logic [WIDTH-1:0] storage_q[DEPTH];
    logic [WIDTH-1:0] read_data_q;
    logic [WIDTH-1:0] storage_read_data;

    // Read through a compare per word, so an address wider than the depth never reads past the end
    always_comb begin
      storage_read_data = '0;
      for (int unsigned word = 0; word < DEPTH; word++) begin
        if (read_address_i == AddressWidth'(word)) begin
          storage_read_data = storage_q[word];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (write_i) begin
        storage_q[write_address_i] <= write_data_i;
      end
      if (read_i) begin
        read_data_q <= storage_read_data;
      end
    end

    assign read_data_o = read_data_q;

  end else begin : gen_macros

    if (Rows * Columns > MacroCountLimit) begin : gen_too_many
      $fatal(
          1,
          "chx_ram_1r1w: %0dx%0d needs %0d macros, above the limit of %0d",
          DEPTH,
          WIDTH,
          Rows * Columns,
          MacroCountLimit
      );
    end

    logic [PaddedAddressWidth-1:0] write_address_padded;
    logic [PaddedAddressWidth-1:0] read_address_padded;
    logic [MacroAddressWidth-1:0] macro_write_address;
    logic [MacroAddressWidth-1:0] macro_read_address;
    logic [RowWidth-1:0] write_row;
    logic [RowWidth-1:0] read_row;
    logic [RowWidth-1:0] read_row_q;
    logic [PaddedWidth-1:0] write_data_padded;
    logic [PaddedWidth-1:0] row_read_data[RowSlots];
    logic [PaddedWidth-1:0] read_data_padded;

    // Split the addresses into row and macro word
    assign write_address_padded = PaddedAddressWidth'(write_address_i);
    assign read_address_padded = PaddedAddressWidth'(read_address_i);
    assign macro_write_address = write_address_padded[MacroAddressWidth-1:0];
    assign macro_read_address = read_address_padded[MacroAddressWidth-1:0];
    assign write_row =
        (Rows > 1) ? write_address_padded[PaddedAddressWidth-1:MacroAddressWidth] : '0;
    assign read_row = (Rows > 1) ? read_address_padded[PaddedAddressWidth-1:MacroAddressWidth] : '0;
    assign write_data_padded = PaddedWidth'(write_data_i);

    // Remember the row of the last read for the output mux
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_row_q <= '0;
      end else if (read_i) begin
        read_row_q <= read_row;
      end
    end

    for (genvar row = 0; row < Rows; row++) begin : gen_row
      logic row_write;
      logic row_read;

      assign row_write = write_i && (write_row == RowWidth'(row));
      assign row_read  = read_i && (read_row == RowWidth'(row));

      for (genvar column = 0; column < Columns; column++) begin : gen_column
        logic [MacroBits-1:0] macro_write_data;
        logic [MacroBits-1:0] macro_read_data;

        assign macro_write_data = write_data_padded[column*MacroBits+:MacroBits];
        assign row_read_data[row][column*MacroBits+:MacroBits] = macro_read_data;

        if (MacroKind == KindRegfile128x64) begin : gen_128x64
          fakeregfile_128x64 u_macro (
              .wclk(clk_i),
              .rclk(clk_i),
              .wen_in(row_write),
              .ren_in(row_read),
              .waddr_in(macro_write_address),
              .raddr_in(macro_read_address),
              .wdata_in(macro_write_data),
              .wmask_in('1),
              .rdata_out(macro_read_data)
          );
        end else if (MacroKind == KindRegfile64x64) begin : gen_64x64
          fakeregfile_64x64 u_macro (
              .wclk(clk_i),
              .rclk(clk_i),
              .wen_in(row_write),
              .ren_in(row_read),
              .waddr_in(macro_write_address),
              .raddr_in(macro_read_address),
              .wdata_in(macro_write_data),
              .wmask_in('1),
              .rdata_out(macro_read_data)
          );
        end else begin : gen_32x46
          fakeregfile_32x46 u_macro (
              .wclk(clk_i),
              .rclk(clk_i),
              .wen_in(row_write),
              .ren_in(row_read),
              .waddr_in(macro_write_address),
              .raddr_in(macro_read_address),
              .wdata_in(macro_write_data),
              .wmask_in('1),
              .rdata_out(macro_read_data)
          );
        end
      end
    end

    // Tie off the row slots past the last row so the mux never reads past its end
    for (genvar row = Rows; row < RowSlots; row++) begin : gen_empty_row
      assign row_read_data[row] = '0;
    end

    // Select the row read in the previous cycle
    assign read_data_padded = row_read_data[read_row_q];
    assign read_data_o = read_data_padded[WIDTH-1:0];

  end

endmodule
