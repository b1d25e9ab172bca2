// Cover points of the two issue ports of the sequencer
module fnp_cover_issue (
    input logic i_clk,
    input logic i_rst_n,

    input logic       i_compute_valid,
    input logic [1:0] i_compute_mode,
    input logic       i_preload_valid,
    input logic       i_engines_busy
);

  localparam logic [1:0] MODE_OS = 2'd0;

  // Mode of the last compute step that reached the engines
  logic [1:0] last_mode_r;
  logic known_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      known_r <= 1'b0;
      last_mode_r <= MODE_OS;
    end else if (i_compute_valid) begin
      known_r <= 1'b1;
      last_mode_r <= i_compute_mode;
    end
  end

  logic mode_change;

  assign mode_change = i_compute_valid && known_r && i_compute_mode != last_mode_r
      && i_engines_busy;

  // Preload and compute step in one cycle
  cover_preload_beside_compute :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_compute_valid && i_preload_valid);

  // A step of a new mode while the engines still hold results of the old one
  cover_mode_change_after_os :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) mode_change && last_mode_r == MODE_OS);

  cover_mode_change_after_stationary :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) mode_change && last_mode_r != MODE_OS);

endmodule
