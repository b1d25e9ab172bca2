// RAM wrapper with one read and one write port, read data one cycle later
//
// A read and a write of the same word in one cycle return the old word
// (read-old). Arrays of 4,096 bits and more are tiled from the PDK's 1R1W
// register-file macros (128 or 64 words of 64 bits). Smaller arrays, and
// every array when FNP_RAM_GENERIC is defined, are a flop array. Read data
// stays on o_rdata until the next read.
module fnp_ram_1r1w #(
    parameter int WORDS = 128,
    parameter int WIDTH = 64,
    parameter int ADDR_WIDTH = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input logic i_clk,

    // Read port
    input  logic                  i_ren,
    input  logic [ADDR_WIDTH-1:0] i_raddr,
    output logic [     WIDTH-1:0] o_rdata,

    // Write port
    input logic                  i_wen,
    input logic [ADDR_WIDTH-1:0] i_waddr,
    input logic [     WIDTH-1:0] i_wdata
);

  localparam int BITS = WORDS * WIDTH;
  localparam int MACRO_THRESHOLD_BITS = 4096;
`ifdef FNP_RAM_GENERIC
  localparam bit USE_MACRO = 1'b0;
`else
  localparam bit USE_MACRO = (BITS >= MACRO_THRESHOLD_BITS);
`endif

  if (USE_MACRO) begin : g_macro
    localparam int MACRO_WORDS = (WORDS >= 128) ? 128 : 64;
    localparam int MACRO_ADDR_WIDTH = $clog2(MACRO_WORDS);
    localparam int MACRO_WIDTH = 64;
    localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROWS = (WORDS + MACRO_WORDS - 1) / MACRO_WORDS;
    localparam int ROW_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int TILE_WIDTH = COLUMNS * MACRO_WIDTH;
    localparam int ROW_SLOTS = 2 ** ROW_WIDTH;

    logic [31:0] full_raddr;
    logic [31:0] full_waddr;
    logic [MACRO_ADDR_WIDTH-1:0] macro_raddr;
    logic [MACRO_ADDR_WIDTH-1:0] macro_waddr;
    logic [ROW_WIDTH-1:0] read_row;
    logic [ROW_WIDTH-1:0] write_row;
    logic [ROW_WIDTH-1:0] read_row_r;
    logic [TILE_WIDTH-1:0] tile_wdata;
    logic [TILE_WIDTH-1:0] tile_rdata[ROW_SLOTS];

    assign full_raddr = 32'(i_raddr);
    assign full_waddr = 32'(i_waddr);
    assign macro_raddr = full_raddr[MACRO_ADDR_WIDTH-1:0];
    assign macro_waddr = full_waddr[MACRO_ADDR_WIDTH-1:0];
    assign read_row = ROW_WIDTH'(full_raddr >> MACRO_ADDR_WIDTH);
    assign write_row = ROW_WIDTH'(full_waddr >> MACRO_ADDR_WIDTH);

    always_comb begin
      tile_wdata = '0;
      tile_wdata[WIDTH-1:0] = i_wdata;
    end

    // Row of the last read, to pick its macro's held output
    always_ff @(posedge i_clk) begin
      if (i_ren) begin
        read_row_r <= read_row;
      end
    end

    assign o_rdata = tile_rdata[read_row_r][WIDTH-1:0];

    // Row numbers past the last macro row read zero, so the mux has a power-of-two size
    for (genvar unused_row = ROWS; unused_row < ROW_SLOTS; unused_row++) begin : g_unused_row
      assign tile_rdata[unused_row] = '0;
    end

    for (genvar macro_row = 0; macro_row < ROWS; macro_row++) begin : g_row
      localparam logic [ROW_WIDTH-1:0] ROW_INDEX = macro_row;
      logic row_read;
      logic row_write;
      assign row_read  = i_ren && (read_row == ROW_INDEX);
      assign row_write = i_wen && (write_row == ROW_INDEX);

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        if (MACRO_WORDS == 128) begin : g_deep
          fakeregfile_128x64 u_macro (
              .rclk     (i_clk),
              .ren_in   (row_read),
              .raddr_in (macro_raddr),
              .rdata_out(tile_rdata[macro_row][column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (i_clk),
              .wen_in   (row_write),
              .waddr_in (macro_waddr),
              .wdata_in (tile_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end else begin : g_shallow
          fakeregfile_64x64 u_macro (
              .rclk     (i_clk),
              .ren_in   (row_read),
              .raddr_in (macro_raddr),
              .rdata_out(tile_rdata[macro_row][column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (i_clk),
              .wen_in   (row_write),
              .waddr_in (macro_waddr),
              .wdata_in (tile_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end
      end
    end
  end else begin : g_flops
    logic [WIDTH-1:0] storage_r[WORDS];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_wen) begin
        storage_r[i_waddr] <= i_wdata;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_ren) begin
        rdata_r <= storage_r[i_raddr];
      end
    end

    assign o_rdata = rdata_r;
  end

`ifndef SYNTHESIS
  // Checks
  a_enables_known :
  assert property (@(posedge i_clk) !$isunknown({i_ren, i_wen}))
  else $error("fnp_ram_1r1w: read or write enable is unknown");

  a_read_known :
  assert property (@(posedge i_clk) i_ren |-> !$isunknown(i_raddr) && int'(i_raddr) < WORDS)
  else $error("fnp_ram_1r1w: read address %0d unknown or past %0d words", i_raddr, WORDS);

  a_write_known :
  assert property (@(posedge i_clk) i_wen |-> !$isunknown(i_waddr) && int'(i_waddr) < WORDS)
  else $error("fnp_ram_1r1w: write address %0d unknown or past %0d words", i_waddr, WORDS);
`endif

endmodule
