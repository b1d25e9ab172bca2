// Cover points of the accumulation memory input
module fnp_cover_acc #(
    parameter int LANES = 128
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic             i_valid,
    input logic [LANES-1:0] i_present,
    input logic [      1:0] i_op,
    input logic             i_drain,
    input logic             i_drain_fp32,
    input logic [      7:0] i_out_lanes
);

  localparam logic [1:0] OP_OVERWRITE = 2'd0;
  localparam logic [1:0] OP_ACCUMULATE = 2'd1;

  // Present lanes among the update's output lanes
  logic [LANES-1:0] in_range;
  logic [LANES-1:0] present;
  logic some_present;
  logic padded;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      in_range[lane] = lane < int'(i_out_lanes);
    end
    present = i_present & in_range;
    some_present = present != '0;
    padded = some_present && present != in_range;
  end

  // Update operations
  cover_acc_overwrite :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_op == OP_OVERWRITE && some_present);

  cover_acc_accumulate :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_op == OP_ACCUMULATE && some_present);

  // Drain formats
  cover_drain_bf16 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_drain && !i_drain_fp32 && some_present);

  cover_drain_fp32 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_drain && i_drain_fp32 && some_present);

  // Padded lanes next to present ones in one update
  cover_padded_update_lanes :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && padded);

endmodule
