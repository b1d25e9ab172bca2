// Cover point of the DMA landing buffer
module fnp_cover_landing #(
    parameter int SLOTS = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [$clog2(SLOTS):0] i_slots_used
);

  cover_landing_buffer_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) int'(i_slots_used) == SLOTS);

endmodule
