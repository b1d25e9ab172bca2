// Route checker: each output lane against src(o) of the step three cycles back
//
// Used as the proof's top-level property and bound into the simulation. Every
// property is one clocked expression, the form the proof flow accepts.
module fnp_dnet_route_check #(
    parameter int LANES = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                                                             i_valid,
    input logic            [                LANES-1:0][fnp_pkg::BF16_W-1:0] i_lanes,
    input fnp_pkg::route_t                                                  i_route,
    input logic            [ fnp_pkg::ROWS_LOG2_W-1:0]                      i_rows_log2,
    input logic            [fnp_pkg::VALID_ROWS_W-1:0]                      i_rows_valid,
    input logic            [fnp_pkg::VALID_COLS_W-1:0]                      i_cols_valid,

    input logic                                  o_valid,
    input logic [LANES-1:0][fnp_pkg::BF16_W-1:0] o_lanes,
    input logic [LANES-1:0]                      o_present
);

  import fnp_pkg::*;

  localparam int LANE_BITS = $clog2(LANES);
  localparam int STAGES = 3;

  // Inputs of the last three cycles, newest first
  logic [STAGES-1:0] valid_r;
  logic [STAGES-1:0] reset_done_r;
  logic [STAGES-1:0][LANES-1:0][BF16_W-1:0] lanes_r;
  route_t [STAGES-1:0] route_r;
  logic [STAGES-1:0][ROWS_LOG2_W-1:0] rows_log2_r;
  logic [STAGES-1:0][VALID_ROWS_W-1:0] rows_valid_r;
  logic [STAGES-1:0][VALID_COLS_W-1:0] cols_valid_r;

  always_ff @(posedge i_clk) begin
    valid_r      <= {valid_r[STAGES-2:0], i_valid && i_rst_n};
    reset_done_r <= {reset_done_r[STAGES-2:0], i_rst_n};
    lanes_r      <= {lanes_r[STAGES-2:0], i_lanes};
    route_r      <= {route_r[STAGES-2:0], i_route};
    rows_log2_r  <= {rows_log2_r[STAGES-2:0], i_rows_log2};
    rows_valid_r <= {rows_valid_r[STAGES-2:0], i_rows_valid};
    cols_valid_r <= {cols_valid_r[STAGES-2:0], i_cols_valid};
  end

  // Only legal steps are compared: known patterns, and shapes, groups, skips
  // and transposes within the lanes
  logic legal;
  assign legal = int'(route_r[STAGES-1].pattern) <= int'(ROUTE_GRID)
      && int'(route_r[STAGES-1].group_log2) <= LANE_BITS
      && int'(route_r[STAGES-1].transpose_log2) <= LANE_BITS
      && int'(rows_log2_r[STAGES-1]) <= LANE_BITS - 3
      && (!(route_r[STAGES-1].pattern inside {ROUTE_BAND, ROUTE_GRID})
          || int'(route_r[STAGES-1].group_log2) + int'(route_r[STAGES-1].skip_log2) <= LANE_BITS);

  // src(o) = T(q(o)) as the specification writes it, in lane-index width
  // with shifts for the powers of two, which keeps the proof small
  typedef logic [LANE_BITS-1:0] lane_t;

  logic [LANES-1:0][BF16_W-1:0] expected_lanes;
  logic [LANES-1:0] expected_present;

  always_comb begin
    route_t route;
    int group_log2;
    int skip_log2;
    int transpose_log2;
    int column_bits;
    lane_t group_mask;
    lane_t band_mask;
    lane_t top_mask;
    lane_t offset;
    route = route_r[STAGES-1];
    group_log2 = int'(route.group_log2);
    skip_log2 = int'(route.skip_log2);
    transpose_log2 = int'(route.transpose_log2);
    column_bits = LANE_BITS - int'(rows_log2_r[STAGES-1]);
    group_mask = lane_t'((1 << group_log2) - 1);
    band_mask = lane_t'(((1 << skip_log2) - 1) << group_log2);
    top_mask = lane_t'(((1 << skip_log2) - 1) << (LANE_BITS - skip_log2));
    offset = lane_t'(route.offset);
    for (int o = 0; o < LANES; o++) begin
      lane_t lane;
      lane_t q;
      lane_t source;
      lane_t row;
      lane_t column;
      lane = lane_t'(o);
      case (route.pattern)
        ROUTE_IDENTITY:  q = lane;
        ROUTE_BROADCAST: q = offset;
        ROUTE_ROW_MCAST: q = (offset & ~group_mask) | (lane & group_mask);
        ROUTE_COL_MCAST: q = (lane & ~group_mask) | (offset & group_mask);
        ROUTE_BAND:      q = (lane & ~band_mask) | (offset & band_mask);
        default: begin
          q = (offset & top_mask) | ((lane >> (group_log2 + skip_log2)) << group_log2)
              | (lane & group_mask);
        end
      endcase
      // Lane c * R + r of the transposed R x C view is source lane r * C + c
      if (transpose_log2 == 0) begin
        source = q;
      end else begin
        source = ((q & lane_t'((1 << transpose_log2) - 1)) << (LANE_BITS - transpose_log2))
            | (q >> transpose_log2);
      end
      row = source >> column_bits;
      column = source & lane_t'((1 << column_bits) - 1);
      expected_present[o] = int'(row) < int'(rows_valid_r[STAGES-1])
          && int'(column) < int'(cols_valid_r[STAGES-1]);
      expected_lanes[o] = expected_present[o] ? lanes_r[STAGES-1][source] : '0;
    end
  end

  p_valid_follows_step :
  assert property (@(posedge i_clk) !(i_rst_n && reset_done_r == '1) || o_valid == valid_r[STAGES-1]);

  p_lanes_match :
  assert property (@(posedge i_clk)
      !(i_rst_n && reset_done_r == '1 && o_valid && legal) || o_lanes == expected_lanes);

  p_present_match :
  assert property (@(posedge i_clk)
      !(i_rst_n && reset_done_r == '1 && o_valid && legal) || o_present == expected_present);

endmodule
