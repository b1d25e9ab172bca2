// Routing pipeline of a distribution network: transpose, butterfly, mask
//
// Output lane o receives source lane T(q(o)). Each bit of q(o) is either
// the same bit of o or a bit of the route offset, so butterfly stage k only
// swaps lane o with lane o ^ 2^k when bit k is taken from the offset and
// differs from it. The present bit of a source lane comes from its place in
// the block and travels with the lane. Three register stages.
module fnp_dnet_route #(
    parameter int LANES = 128
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                                                             i_valid,
    input logic            [                LANES-1:0][fnp_pkg::BF16_W-1:0] i_lanes,
    input fnp_pkg::route_t                                                  i_route,
    input logic            [ fnp_pkg::ROWS_LOG2_W-1:0]                      i_rows_log2,
    input logic            [fnp_pkg::VALID_ROWS_W-1:0]                      i_rows_valid,
    input logic            [fnp_pkg::VALID_COLS_W-1:0]                      i_cols_valid,

    output logic                                  o_valid,
    output logic [LANES-1:0][fnp_pkg::BF16_W-1:0] o_lanes,
    output logic [LANES-1:0]                      o_present
);

  import fnp_pkg::*;

  localparam int LANE_BITS = $clog2(LANES);
  localparam int BLOCK_ROWS_LOG2_MAX = LANE_BITS - 3;
  // Butterfly stages in the cycle after the transpose, highest stride first
  localparam int EARLY_STAGES = LANE_BITS / 2;

  typedef logic [LANE_BITS-1:0] lane_t;

  typedef struct packed {
    logic [BF16_W-1:0] value;
    logic present;
  } lane_data_t;

  // Source lane present by its row and column in the block
  logic [ROWS_LOG2_W-1:0] block_rows_log2;
  logic [LANES-1:0] source_present;

  // Transpose of the lanes viewed as 2^t rows
  logic [2:0] transpose_log2;
  lane_data_t [LANES-1:0] transposed;

  // Offset bits that replace lane bits
  lane_t fixed_mask;
  lane_t offset;

  // Stage registers
  logic transposed_valid_r;
  lane_data_t [LANES-1:0] transposed_r;
  lane_t fixed_mask_r;
  lane_t offset_r;
  logic early_valid_r;
  lane_data_t [LANES-1:0] early_r;
  lane_t fixed_mask_early_r;
  lane_t offset_early_r;
  logic out_valid_r;
  lane_data_t [LANES-1:0] out_r;

  lane_data_t [LANES-1:0] early_out;
  lane_data_t [LANES-1:0] late_out;

  // Block shape
  assign block_rows_log2 = (int'(i_rows_log2) > BLOCK_ROWS_LOG2_MAX) ?
      ROWS_LOG2_W'(BLOCK_ROWS_LOG2_MAX) : i_rows_log2;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      int column_bits;
      int row;
      int column;
      column_bits = LANE_BITS - int'(block_rows_log2);
      row = lane >> column_bits;
      column = lane & ((1 << column_bits) - 1);
      source_present[lane] = (row < int'(i_rows_valid)) && (column < int'(i_cols_valid));
    end
  end

  // Transpose layer: lane p = c * R + r takes source lane r * C + c
  assign transpose_log2 = (int'(i_route.transpose_log2) > LANE_BITS) ?
      3'(LANE_BITS) : i_route.transpose_log2;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_transpose
    lane_data_t [LANE_BITS:0] candidate;

    for (genvar rows_log2 = 0; rows_log2 <= LANE_BITS; rows_log2++) begin : g_shape
      localparam int ROW = lane & ((1 << rows_log2) - 1);
      localparam int COLUMN = lane >> rows_log2;
      localparam int SOURCE = (ROW << (LANE_BITS - rows_log2)) | COLUMN;
      assign candidate[rows_log2].value   = i_lanes[SOURCE];
      assign candidate[rows_log2].present = source_present[SOURCE];
    end

    assign transposed[lane] = candidate[transpose_log2];
  end

  // Pattern to fixed bits
  always_comb begin
    lane_t group_mask;
    group_mask = (int'(i_route.group_log2) >= LANE_BITS) ? '1 :
        lane_t'((1 << i_route.group_log2) - 1);
    case (i_route.pattern)
      ROUTE_BROADCAST: fixed_mask = '1;
      ROUTE_ROW_MCAST: fixed_mask = ~group_mask;
      ROUTE_COL_MCAST: fixed_mask = group_mask;
      default:         fixed_mask = '0;
    endcase
  end

  assign offset = lane_t'(i_route.offset);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      transposed_valid_r <= 1'b0;
      early_valid_r      <= 1'b0;
      out_valid_r        <= 1'b0;
    end else begin
      transposed_valid_r <= i_valid;
      early_valid_r      <= transposed_valid_r;
      out_valid_r        <= early_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    transposed_r <= transposed;
    fixed_mask_r <= fixed_mask;
    offset_r     <= offset;
  end

  // Butterfly, highest stride first. The stages of each cycle are one
  // sequential block, because stages chained through one array by continuous
  // assignments look like a combinational loop to Verilator (UNOPTFLAT).
  always_comb begin
    lane_data_t [LANES-1:0] stage_in;
    lane_data_t [LANES-1:0] stage_out;
    stage_in = transposed_r;
    for (int stage = 0; stage < EARLY_STAGES; stage++) begin
      int stage_bit;
      stage_bit = LANE_BITS - 1 - stage;
      for (int lane = 0; lane < LANES; lane++) begin
        if (fixed_mask_r[stage_bit] && (offset_r[stage_bit] != lane[stage_bit])) begin
          stage_out[lane] = stage_in[lane^(1<<stage_bit)];
        end else begin
          stage_out[lane] = stage_in[lane];
        end
      end
      stage_in = stage_out;
    end
    early_out = stage_in;
  end

  always_ff @(posedge i_clk) begin
    early_r            <= early_out;
    fixed_mask_early_r <= fixed_mask_r;
    offset_early_r     <= offset_r;
  end

  // Lower strides
  always_comb begin
    lane_data_t [LANES-1:0] stage_in;
    lane_data_t [LANES-1:0] stage_out;
    stage_in = early_r;
    for (int stage = EARLY_STAGES; stage < LANE_BITS; stage++) begin
      int stage_bit;
      stage_bit = LANE_BITS - 1 - stage;
      for (int lane = 0; lane < LANES; lane++) begin
        if (fixed_mask_early_r[stage_bit] && (offset_early_r[stage_bit] != lane[stage_bit])) begin
          stage_out[lane] = stage_in[lane^(1<<stage_bit)];
        end else begin
          stage_out[lane] = stage_in[lane];
        end
      end
      stage_in = stage_out;
    end
    late_out = stage_in;
  end

  // Extra stage: absent lanes carry zero
  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      out_r[lane].present <= late_out[lane].present;
      out_r[lane].value   <= late_out[lane].present ? late_out[lane].value : '0;
    end
  end

  assign o_valid = out_valid_r;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_out
    assign o_lanes[lane]   = out_r[lane].value;
    assign o_present[lane] = out_r[lane].present;
  end

`ifndef SYNTHESIS
  // Checks
  a_absent_is_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> (o_lanes[0] == '0 || o_present[0]))
  else $error("fnp_dnet_route: absent lane 0 carries data");

  a_route_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown(
      {i_route, i_rows_log2, i_rows_valid, i_cols_valid}
  ))
  else $error("fnp_dnet_route: step with unknown route fields");
`endif

endmodule
