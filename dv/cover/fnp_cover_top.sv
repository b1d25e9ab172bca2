// Cover points of abort and reset at the top level
module fnp_cover_top (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_abort,
    input logic i_idle,
    input logic i_acc_quiet,

    input logic i_aw_take,
    input logic i_b_take,
    input logic i_ar_take,
    input logic i_r_last_take
);

  localparam int COUNT_W = 5;

  logic [COUNT_W-1:0] reads_r;
  logic [COUNT_W-1:0] writes_r;
  logic bursts;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reads_r  <= '0;
      writes_r <= '0;
    end else begin
      reads_r  <= reads_r + COUNT_W'(i_ar_take) - COUNT_W'(i_r_last_take);
      writes_r <= writes_r + COUNT_W'(i_aw_take) - COUNT_W'(i_b_take);
    end
  end

  assign bursts = reads_r != '0 || writes_r != '0;

  int cycles_since_reset;

  fnp_cycles_since_reset u_since_reset (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_cycles(cycles_since_reset)
  );

  // Abort in the first cycle of its level
  cover_abort_bursts_in_flight :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_abort ##1 i_abort && bursts && cycles_since_reset >= 1);

  cover_abort_accumulations_in_flight :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_abort ##1 i_abort && !i_acc_quiet && cycles_since_reset >= 1);

  cover_abort_bursts_and_accumulations :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_abort ##1 i_abort && bursts && !i_acc_quiet && cycles_since_reset >= 1);

  // Reset while a command runs with bursts outstanding. Not disabled by
  // reset, and the first term keeps the random start state out.
  cover_reset_under_load :
  cover property (@(posedge i_clk) i_rst_n && !i_idle && bursts ##1 !i_rst_n);

endmodule
