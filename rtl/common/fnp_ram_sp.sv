// Single-port RAM wrapper, one access a cycle, read data one cycle later
//
// Arrays of 4,096 bits and more are tiled from the PDK's single-port macros
// (256 words of 64 or 128 bits), with the upper address bits choosing the
// macro row. Smaller arrays, and every array when FNP_RAM_GENERIC is defined,
// are a flop array. Read data stays on o_rdata until the next read, also
// across writes.
module fnp_ram_sp #(
    parameter int WORDS = 256,
    parameter int WIDTH = 32,
    parameter int ADDR_WIDTH = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic                  i_clk,
    input  logic                  i_en,
    input  logic                  i_we,
    input  logic [ADDR_WIDTH-1:0] i_addr,
    input  logic [     WIDTH-1:0] i_wdata,
    output logic [     WIDTH-1:0] o_rdata
);

  localparam int BITS = WORDS * WIDTH;
  localparam int MACRO_THRESHOLD_BITS = 4096;
`ifdef FNP_RAM_GENERIC
  localparam bit USE_MACRO = 1'b0;
`else
  localparam bit USE_MACRO = (BITS >= MACRO_THRESHOLD_BITS);
`endif

  if (USE_MACRO) begin : g_macro
    localparam int MACRO_WORDS = 256;
    localparam int MACRO_ADDR_WIDTH = 8;
    localparam int MACRO_WIDTH = (WIDTH <= 64) ? 64 : 128;
    localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROWS = (WORDS + MACRO_WORDS - 1) / MACRO_WORDS;
    localparam int ROW_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int TILE_WIDTH = COLUMNS * MACRO_WIDTH;
    localparam int ROW_SLOTS = 2 ** ROW_WIDTH;

    logic [31:0] full_addr;
    logic [MACRO_ADDR_WIDTH-1:0] macro_addr;
    logic [ROW_WIDTH-1:0] row;
    logic [ROW_WIDTH-1:0] read_row_r;
    logic [TILE_WIDTH-1:0] tile_wdata;
    logic [TILE_WIDTH-1:0] tile_rdata[ROW_SLOTS];

    assign full_addr = 32'(i_addr);
    assign macro_addr = full_addr[MACRO_ADDR_WIDTH-1:0];
    assign row = ROW_WIDTH'(full_addr >> MACRO_ADDR_WIDTH);

    always_comb begin
      tile_wdata = '0;
      tile_wdata[WIDTH-1:0] = i_wdata;
    end

    // Row of the last read, to pick its macro's held output
    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) begin
        read_row_r <= row;
      end
    end

    assign o_rdata = tile_rdata[read_row_r][WIDTH-1:0];

    // Row numbers past the last macro row read zero, so the mux has a power-of-two size
    for (genvar unused_row = ROWS; unused_row < ROW_SLOTS; unused_row++) begin : g_unused_row
      assign tile_rdata[unused_row] = '0;
    end

    for (genvar macro_row = 0; macro_row < ROWS; macro_row++) begin : g_row
      localparam logic [ROW_WIDTH-1:0] ROW_INDEX = macro_row;
      logic row_enable;
      assign row_enable = i_en && (row == ROW_INDEX);

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        if (MACRO_WIDTH == 128) begin : g_wide
          fakeram_256x128 u_macro (
              .clk    (i_clk),
              .ce_in  (row_enable),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (tile_rdata[macro_row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_narrow
          fakeram_256x64 u_macro (
              .clk    (i_clk),
              .ce_in  (row_enable),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (tile_rdata[macro_row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end
  end else begin : g_flops
    logic [WIDTH-1:0] storage_r[WORDS];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          storage_r[i_addr] <= i_wdata;
        end else begin
          rdata_r <= storage_r[i_addr];
        end
      end
    end

    assign o_rdata = rdata_r;
  end

`ifndef SYNTHESIS
  // Checks
  a_enable_known :
  assert property (@(posedge i_clk) !$isunknown(i_en))
  else $error("fnp_ram_sp: enable is unknown");

  a_access_known :
  assert property (@(posedge i_clk) i_en |-> !$isunknown({i_we, i_addr}))
  else $error("fnp_ram_sp: access with unknown address or write enable");

  a_address_in_range :
  assert property (@(posedge i_clk) i_en |-> int'(i_addr) < WORDS)
  else $error("fnp_ram_sp: address %0d past %0d words", i_addr, WORDS);
`endif

endmodule
