// Cover points of a distribution network output
module fnp_cover_dnet #(
    parameter int LANES = 128
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic             i_valid,
    input logic [LANES-1:0] i_present
);

  // Padded operand lanes next to present ones in one step
  cover_padded_operand_lanes :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_present != '0 && i_present != '1);

endmodule
