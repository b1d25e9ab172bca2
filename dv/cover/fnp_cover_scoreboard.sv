// Cover points of the scoreboard and of the contractions it issues
module fnp_cover_scoreboard #(
    parameter int ENTRIES = 8,
    parameter int COUNT_W = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [COUNT_W-1:0] i_live,
    input logic               i_item_valid,

    // Contraction queue
    input logic       i_contract_go,
    input logic [1:0] i_mode,
    input logic [2:0] i_a_pattern,
    input logic [2:0] i_b_pattern,
    input logic [2:0] i_a_transpose_log2,
    input logic [2:0] i_b_transpose_log2
);

  localparam logic [1:0] MODE_OS = 2'd0;
  localparam logic [1:0] MODE_WS = 2'd1;
  localparam logic [1:0] MODE_IS = 2'd2;

  localparam logic [2:0] PATTERN_IDENTITY = 3'd0;
  localparam logic [2:0] PATTERN_BROADCAST = 3'd1;
  localparam logic [2:0] PATTERN_ROW_MULTICAST = 3'd2;
  localparam logic [2:0] PATTERN_COLUMN_MULTICAST = 3'd3;
  localparam logic [2:0] PATTERN_BAND = 3'd4;
  localparam logic [2:0] PATTERN_GRID = 3'd5;

  logic identity;
  logic broadcast;
  logic row_multicast;
  logic column_multicast;
  logic band;
  logic grid;
  logic transpose;

  assign identity = i_a_pattern == PATTERN_IDENTITY || i_b_pattern == PATTERN_IDENTITY;
  assign broadcast = i_a_pattern == PATTERN_BROADCAST || i_b_pattern == PATTERN_BROADCAST;
  assign row_multicast = i_a_pattern == PATTERN_ROW_MULTICAST
      || i_b_pattern == PATTERN_ROW_MULTICAST;
  assign column_multicast = i_a_pattern == PATTERN_COLUMN_MULTICAST
      || i_b_pattern == PATTERN_COLUMN_MULTICAST;
  assign band = i_a_pattern == PATTERN_BAND || i_b_pattern == PATTERN_BAND;
  assign grid = i_a_pattern == PATTERN_GRID || i_b_pattern == PATTERN_GRID;
  assign transpose = i_a_transpose_log2 != '0 || i_b_transpose_log2 != '0;

  int cycles_since_reset;

  fnp_cycles_since_reset u_since_reset (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_cycles(cycles_since_reset)
  );

  // Occupancy
  cover_scoreboard_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_live == COUNT_W'(ENTRIES) && i_item_valid);

  cover_scoreboard_empty :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_live != '0 ##1 i_live == '0 && cycles_since_reset >= 1);

  // Output-stationary contractions
  cover_os_identity :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_contract_go && i_mode == MODE_OS && identity);

  cover_os_broadcast :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_contract_go && i_mode == MODE_OS && broadcast);

  cover_os_row_multicast :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_contract_go && i_mode == MODE_OS && row_multicast);

  cover_os_column_multicast :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_contract_go && i_mode == MODE_OS && column_multicast);

  cover_os_band :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_contract_go && i_mode == MODE_OS && band);

  cover_os_grid :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_contract_go && i_mode == MODE_OS && grid);

  cover_os_transpose :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_contract_go && i_mode == MODE_OS && transpose);

  // Weight-stationary contractions
  cover_ws_identity :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_contract_go && i_mode == MODE_WS && identity);

  cover_ws_broadcast :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_contract_go && i_mode == MODE_WS && broadcast);

  cover_ws_row_multicast :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_contract_go && i_mode == MODE_WS && row_multicast);

  cover_ws_column_multicast :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_contract_go && i_mode == MODE_WS && column_multicast);

  cover_ws_band :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_contract_go && i_mode == MODE_WS && band);

  cover_ws_grid :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_contract_go && i_mode == MODE_WS && grid);

  cover_ws_transpose :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_contract_go && i_mode == MODE_WS && transpose);

  // Input-stationary contractions
  cover_is_identity :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_contract_go && i_mode == MODE_IS && identity);

  cover_is_broadcast :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_contract_go && i_mode == MODE_IS && broadcast);

  cover_is_row_multicast :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_contract_go && i_mode == MODE_IS && row_multicast);

  cover_is_column_multicast :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_contract_go && i_mode == MODE_IS && column_multicast);

  cover_is_band :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_contract_go && i_mode == MODE_IS && band);

  cover_is_grid :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_contract_go && i_mode == MODE_IS && grid);

  cover_is_transpose :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_contract_go && i_mode == MODE_IS && transpose);

endmodule
