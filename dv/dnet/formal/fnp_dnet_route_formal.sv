// Proof top: the routing pipeline at 16 lanes with free inputs
module fnp_dnet_route_formal (
    input logic i_clk,
    input logic i_rst_n,

    input logic                                                             i_valid,
    input logic            [                     15:0][fnp_pkg::BF16_W-1:0] i_lanes,
    input fnp_pkg::route_t                                                  i_route,
    input logic            [ fnp_pkg::ROWS_LOG2_W-1:0]                      i_rows_log2,
    input logic            [fnp_pkg::VALID_ROWS_W-1:0]                      i_rows_valid,
    input logic            [fnp_pkg::VALID_COLS_W-1:0]                      i_cols_valid
);

  localparam int LANES = 16;

  logic out_valid;
  logic [LANES-1:0][fnp_pkg::BF16_W-1:0] out_lanes;
  logic [LANES-1:0] out_present;

  // Reset in the first cycle
  logic started_r = 1'b0;
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  fnp_dnet_route #(
      .LANES(LANES)
  ) u_route (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (i_valid),
      .i_lanes     (i_lanes),
      .i_route     (i_route),
      .i_rows_log2 (i_rows_log2),
      .i_rows_valid(i_rows_valid),
      .i_cols_valid(i_cols_valid),
      .o_valid     (out_valid),
      .o_lanes     (out_lanes),
      .o_present   (out_present)
  );

  fnp_dnet_route_check #(
      .LANES(LANES)
  ) u_check (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (i_valid),
      .i_lanes     (i_lanes),
      .i_route     (i_route),
      .i_rows_log2 (i_rows_log2),
      .i_rows_valid(i_rows_valid),
      .i_cols_valid(i_cols_valid),
      .o_valid     (out_valid),
      .o_lanes     (out_lanes),
      .o_present   (out_present)
  );

endmodule
