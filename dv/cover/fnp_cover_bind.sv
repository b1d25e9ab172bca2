// Cover modules bound into the design

bind fnp_cmd_decode fnp_cover_decode u_cover_decode (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_consume  (consume),
    .i_opcode   (w[0][3:0]),
    .i_item_push(o_item_valid && i_item_ready),
    .i_item_err (o_item.err)
);

bind fnp_cmd_scoreboard fnp_cover_scoreboard #(
    .ENTRIES(SB_ENTRIES),
    .COUNT_W(PTR_W)
) u_cover_scoreboard (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_live            (alloc_ptr_r - free_ptr_r),
    .i_item_valid      (i_item_valid),
    .i_contract_go     (o_contract_valid && i_contract_ready),
    .i_mode            (o_contract.setup.mode),
    .i_a_pattern       (o_contract.setup.a_route.pattern),
    .i_b_pattern       (o_contract.setup.b_route.pattern),
    .i_a_transpose_log2(o_contract.setup.a_route.transpose_log2),
    .i_b_transpose_log2(o_contract.setup.b_route.transpose_log2)
);

bind fnp_cmd fnp_cover_issue u_cover_issue (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_compute_valid(o_ce_valid),
    .i_compute_mode (o_ce_ctl.mode),
    .i_preload_valid(o_ce_load_valid),
    .i_engines_busy (issue_busy)
);

bind fnp_dnet fnp_cover_dnet #(
    .LANES(LANES)
) u_cover_dnet (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_valid         (o_valid),
    .i_present       (o_present),
    .i_step_valid    (i_step_valid),
    .i_pattern       (i_step.route.pattern),
    .i_skip_log2     (i_step.route.skip_log2),
    .i_transpose_log2(i_step.route.transpose_log2)
);

bind fnp_rnet fnp_cover_rnet #(
    .LANES(LANES)
) u_cover_rnet (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_valid      (i_valid),
    .i_lanes      (i_lanes),
    .i_present    (i_present),
    .i_reduce_log2(i_update.reduce_log2),
    .i_reduce_pos (i_update.reduce_pos),
    .i_pair       (i_update.pair),
    .i_pair_second(i_update.pair_second),
    .i_abort      (i_abort)
);

bind fnp_acc fnp_cover_acc #(
    .LANES(LANES)
) u_cover_acc (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_valid        (i_valid),
    .i_present      (i_present),
    .i_op           (i_update.op),
    .i_drain        (i_update.drain),
    .i_drain_fp32   (i_update.drain_fp32),
    .i_out_lanes    (i_update.out_lanes),
    .i_segments_log2(i_update.segments_log2),
    .i_wb_valid     (o_wb_valid),
    .i_wb_ready     (i_wb_ready),
    .i_wb_addr      (o_wb_addr),
    .i_wb_en        (o_wb_en)
);

bind fnp_vpu fnp_cover_vpu u_cover_vpu (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_start(i_cmd_valid && o_cmd_ready),
    .i_op(i_cmd.op),
    .i_used({
      i_cmd.operand[6].used,
      i_cmd.operand[5].used,
      i_cmd.operand[4].used,
      i_cmd.operand[3].used,
      i_cmd.operand[2].used,
      i_cmd.operand[1].used,
      i_cmd.operand[0].used
    }),
    .i_formats({
      i_cmd.operand[6].fmt,
      i_cmd.operand[5].fmt,
      i_cmd.operand[4].fmt,
      i_cmd.operand[3].fmt,
      i_cmd.operand[2].fmt,
      i_cmd.operand[1].fmt,
      i_cmd.operand[0].fmt
    })
);

bind fnp_vpu_amax fnp_cover_quant #(
    .LANES(LANES)
) u_cover_quant (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_fire   (i_fire),
    .i_cols_m1(i_cols_m1),
    .i_lanes  (i_lanes)
);

bind fnp_dma fnp_cover_axi u_cover_axi (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_aw_take(o_awvalid && i_awready),
    .i_b_take (i_bvalid && o_bready),
    .i_bresp  (i_bresp),
    .i_ar_take(o_arvalid && i_arready),
    .i_r_take (i_rvalid && o_rready),
    .i_rlast  (i_rlast),
    .i_rresp  (i_rresp)
);

bind fnp_dma_read fnp_cover_landing #(
    .SLOTS(LANDING_SLOTS)
) u_cover_landing (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_slots_used(slots_used_r)
);

bind fnp_top fnp_cover_top u_cover_top (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_abort      (abort),
    .i_idle       (idle),
    .i_acc_quiet  (acc_quiet),
    .i_aw_take    (o_awvalid && i_awready),
    .i_b_take     (i_bvalid && o_bready),
    .i_ar_take    (o_arvalid && i_arready),
    .i_r_last_take(i_rvalid && o_rready && i_rlast)
);
