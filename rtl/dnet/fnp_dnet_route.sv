// Routing pipeline of a distribution network: transpose, butterfly, mask
//
// Output lane o receives source lane T(q(o)). Butterfly stage k decides on
// the lane x it outputs whether x takes its partner x ^ 2^k. Bit k of q(o) is
// a bit of the offset, the same bit of o, or (grid) bit k + S of o, and the
// stage bits are decoded from the pattern in the transpose cycle and carried
// with the data. The present bit of a source lane comes from its place in the
// block and travels with the lane. Three register stages.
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
  localparam int TRANSPOSE_CHOICES = 1 << LOG2_FIELD_W;
  // Butterfly stages in the cycle after the transpose, highest stride first
  localparam int EARLY_STAGES = LANE_BITS / 2;

  typedef logic [LANE_BITS-1:0] lane_t;
  // Grid copies by stage: bit [k][s - 1] set when stage k copies output bit k + s
  typedef logic [LANE_BITS-1:0][LANE_BITS-2:0] copy_select_t;

  typedef struct packed {
    logic [BF16_W-1:0] value;
    logic present;
  } lane_data_t;

  // Source lane present by its row and column in the block
  logic [ROWS_LOG2_W-1:0] block_rows_log2;
  logic [LANES-1:0] source_present;

  // Transpose of the lanes viewed as 2^t rows
  lane_data_t [LANES-1:0] transposed;

  // Stage bits. Bit k of take_if_clear (take_if_set) is the stage bit of
  // the lanes whose bit k is 0 (1), where the offset gives the source bit.
  lane_t fixed_mask;
  lane_t offset;
  lane_t take_if_clear;
  lane_t take_if_set;
  copy_select_t copy_select;

  // Stage registers
  logic transposed_valid_r;
  lane_data_t [LANES-1:0] transposed_r;
  lane_t take_if_clear_r;
  lane_t take_if_set_r;
  copy_select_t copy_select_r;
  logic early_valid_r;
  lane_data_t [LANES-1:0] early_r;
  lane_t take_if_clear_early_r;
  lane_t take_if_set_early_r;
  copy_select_t copy_select_early_r;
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

  // Transpose layer: lane p = c * R + r takes source lane r * C + c. Every
  // code of the field has a candidate, so that the select stays inside the
  // array in builds below 128 lanes. Codes above log2 LANES are illegal and
  // act as log2 LANES.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_transpose
    lane_data_t [TRANSPOSE_CHOICES-1:0] candidate;

    for (genvar code = 0; code < TRANSPOSE_CHOICES; code++) begin : g_shape
      localparam int ROWS_LOG2 = (code > LANE_BITS) ? LANE_BITS : code;
      localparam int ROW = lane & ((1 << ROWS_LOG2) - 1);
      localparam int COLUMN = lane >> ROWS_LOG2;
      localparam int SOURCE = (ROW << (LANE_BITS - ROWS_LOG2)) | COLUMN;
      assign candidate[code].value   = i_lanes[SOURCE];
      assign candidate[code].present = source_present[SOURCE];
    end

    assign transposed[lane] = candidate[i_route.transpose_log2];
  end

  // Pattern to stage bits. Band takes the S offset bits above the low L
  // bits, grid takes the top S offset bits and copies output bit k + S into
  // bit k between them.
  always_comb begin
    lane_t group_mask;
    lane_t skip_mask;
    lane_t top_mask;
    lane_t copy_mask;
    group_mask = (int'(i_route.group_log2) >= LANE_BITS) ? '1 :
        lane_t'((1 << i_route.group_log2) - 1);
    skip_mask = (int'(i_route.skip_log2) >= LANE_BITS) ? '1 : lane_t'((1 << i_route.skip_log2) - 1);
    top_mask = ~(lane_t'('1) >> i_route.skip_log2);
    copy_mask = '0;
    case (i_route.pattern)
      ROUTE_BROADCAST: fixed_mask = '1;
      ROUTE_ROW_MCAST: fixed_mask = ~group_mask;
      ROUTE_COL_MCAST: fixed_mask = group_mask;
      ROUTE_BAND:      fixed_mask = skip_mask << i_route.group_log2;
      ROUTE_GRID: begin
        fixed_mask = top_mask;
        copy_mask  = ~top_mask & ~group_mask;
      end
      default:         fixed_mask = '0;
    endcase
    for (int stage_bit = 0; stage_bit < LANE_BITS; stage_bit++) begin
      for (int distance = 1; distance < LANE_BITS; distance++) begin
        copy_select[stage_bit][distance-1] = copy_mask[stage_bit]
            && (int'(i_route.skip_log2) == distance) && (stage_bit + distance < LANE_BITS);
      end
    end
  end

  assign offset = lane_t'(i_route.offset);
  assign take_if_clear = fixed_mask & offset;
  assign take_if_set = fixed_mask & ~offset;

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
    take_if_clear_r <= take_if_clear;
    take_if_set_r <= take_if_set;
    copy_select_r <= copy_select;
  end

  // Stage bit of a lane. Along the path of output lane o, the lane bits from
  // the stage's own bit up are still those of o, so a copy of output bit
  // k + s compares two constant bits of the lane position.
  function automatic logic take_partner(int lane, int stage_bit, lane_t take_clear, lane_t take_set,
                                        copy_select_t copy);
    logic [LANE_BITS-2:0] differs;
    for (int distance = 1; distance < LANE_BITS; distance++) begin
      differs[distance-1] = (lane[stage_bit] != lane[stage_bit+distance]);
    end
    return (lane[stage_bit] ? take_set[stage_bit] : take_clear[stage_bit])
        || ((copy[stage_bit] & differs) != '0);
  endfunction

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
        if (take_partner(lane, stage_bit, take_if_clear_r, take_if_set_r, copy_select_r)) begin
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
    early_r               <= early_out;
    take_if_clear_early_r <= take_if_clear_r;
    take_if_set_early_r   <= take_if_set_r;
    copy_select_early_r   <= copy_select_r;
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
        if (take_partner(
                lane, stage_bit, take_if_clear_early_r, take_if_set_early_r, copy_select_early_r
            )) begin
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

  a_route_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> int'(i_route.pattern) <= int'(ROUTE_GRID)
      && (!(i_route.pattern inside {ROUTE_BAND, ROUTE_GRID})
          || int'(i_route.group_log2) + int'(i_route.skip_log2) <= LANE_BITS))
  else $error("fnp_dnet_route: step with an illegal pattern or skip size");

  a_route_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown(
      {i_route, i_rows_log2, i_rows_valid, i_cols_valid}
  ))
  else $error("fnp_dnet_route: step with unknown route fields");
`endif

endmodule
