// Monitors of DMA bursts and of the vector unit, switched on by files of the case
bind tb_fnp_top fnp_tb_burst_watch u_burst_watch (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_done(done),
    .i_awaddr(awaddr),
    .i_awlen(awlen),
    .i_awvalid(awvalid),
    .i_awready(awready),
    .i_wstrb(wstrb),
    .i_wvalid(wvalid),
    .i_wready(wready),
    .i_arid(arid),
    .i_araddr(araddr),
    .i_arlen(arlen),
    .i_arvalid(arvalid),
    .i_arready(arready),
    .i_rid(rid),
    .i_rresp(rresp),
    .i_rvalid(rvalid),
    .i_rready(rready)
);

bind fnp_vpu fnp_tb_vpu_watch #(
    .LANES(LANES)
) u_vpu_watch (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_abort(i_abort),
    .i_cmd_valid(i_cmd_valid),
    .o_cmd_ready(o_cmd_ready),
    .o_done(o_done),
    .o_nan(o_nan),
    .o_vp_valid(o_vp_valid),
    .o_vp_write(o_vp_write),
    .o_vp_addr(o_vp_addr),
    .o_vp_en(o_vp_en),
    .i_vp_ready(i_vp_ready)
);
