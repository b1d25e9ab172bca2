// Clock edges since the last reset, for checks that look back
`ifndef SYNTHESIS
module fnp_cycles_since_reset (
    input  logic i_clk,
    input  logic i_rst_n,
    output int   o_cycles
);

  // Deepest look-back served
  localparam int LIMIT = 255;

  // A flop, so it takes the reset at the same edge as the design's flops
  // however a testbench drives i_rst_n. Checks read it in the property, where
  // it is sampled, and not in disable iff, which some simulators read unsampled.
  int cycles_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycles_r <= 0;
    end else if (cycles_r < LIMIT) begin
      cycles_r <= cycles_r + 1;
    end
  end

  assign o_cycles = cycles_r;

endmodule
`endif
