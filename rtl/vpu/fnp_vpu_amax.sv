// Largest magnitude of a beat for QUANT, a pipelined tree over the lanes
//
// Magnitudes are compared as integers of their low 31 bits, which orders NaN
// above infinity above every finite value. Lanes past the beat's last column
// count as zero. The maximum and the small-group flag (nonzero and below
// 2^-120) are registered two cycles after the fire.
module fnp_vpu_amax
  import fnp_pkg::*;
#(
    parameter int LANES = VPU_LANES_MAX
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                         i_fire,
    input logic [      4:0]             i_cols_m1,
    input logic [LANES-1:0][FP32_W-1:0] i_lanes,

    output logic [FP32_W-1:0] o_amax,
    output logic              o_tiny
);

  localparam int MAG_W = FP32_W - 1;
  localparam int FIRST_LEVELS = 3;
  localparam int PARTIALS = LANES >> FIRST_LEVELS;
  localparam logic [MAG_W-1:0] TINY_LIMIT = 31'h0380_0000;

  function automatic logic [MAG_W-1:0] larger(input logic [MAG_W-1:0] a, input logic [MAG_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  logic [LANES-1:0][MAG_W-1:0] magnitude;
  logic [FIRST_LEVELS:0][LANES-1:0][MAG_W-1:0] level;
  logic [PARTIALS-1:0][MAG_W-1:0] partial_r;
  logic [PARTIALS-1:0][MAG_W-1:0] upper;
  logic [MAG_W-1:0] maximum;
  logic [MAG_W-1:0] amax_r;
  logic tiny_r;

  // Masked magnitudes and the first three levels of pairs
  always_comb begin
    level = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      magnitude[lane] = (lane <= int'(i_cols_m1)) ? i_lanes[lane][MAG_W-1:0] : '0;
    end
    level[0] = magnitude;
    for (int depth = 1; depth <= FIRST_LEVELS; depth++) begin
      for (int pair = 0; pair < (LANES >> depth); pair++) begin
        level[depth][pair] = larger(level[depth-1][2*pair], level[depth-1][2*pair+1]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_fire) begin
      partial_r <= level[FIRST_LEVELS][PARTIALS-1:0];
    end
  end

  // Remaining levels
  always_comb begin
    upper = partial_r;
    for (int width = PARTIALS >> 1; width >= 1; width = width >> 1) begin
      for (int pair = 0; pair < width; pair++) begin
        upper[pair] = larger(upper[2*pair], upper[2*pair+1]);
      end
    end
    maximum = upper[0];
  end

  // The small-group flag is taken from the partials beside the tree, because
  // the maximum is nonzero when any partial is and below the limit when all
  // are, and a compare behind the tree's last level left too little slack.
  logic [PARTIALS-1:0] partial_nonzero;
  logic [PARTIALS-1:0] partial_below;

  always_comb begin
    for (int part = 0; part < PARTIALS; part++) begin
      partial_nonzero[part] = partial_r[part] != '0;
      partial_below[part]   = partial_r[part] < TINY_LIMIT;
    end
  end

  logic fire_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fire_r <= 1'b0;
    end else begin
      fire_r <= i_fire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fire_r) begin
      amax_r <= maximum;
      tiny_r <= (partial_nonzero != '0) && (&partial_below);
    end
  end

  assign o_amax = {1'b0, amax_r};
  assign o_tiny = tiny_r;

`ifndef SYNTHESIS
  // Checks
  //
  // A reset of one cycle has ended by the time the properties sample, so the
  // ones that span cycles also wait out the first cycle after a reset
  logic started_r;

  always_ff @(posedge i_clk) begin
    started_r <= i_rst_n;
  end

  a_tiny_from_maximum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !started_r)
      fire_r |=> tiny_r == (amax_r != '0 && amax_r < TINY_LIMIT))
  else $error("fnp_vpu_amax: small-group flag differs from the maximum");
`endif

endmodule
