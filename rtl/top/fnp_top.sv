// Fulvetta-NPU top level.
// The sequencer fetches commands through the DMA engine, moves tensors with
// it and streams contraction steps through the two distribution networks into
// the engine array. Partial sums leave the engines through the reduction
// network into the accumulation memory, which drains finished rows back into
// the unified memory. The vector unit works on the unified memory through
// its own port.
module fnp_top
  import fnp_pkg::*;
#(
    parameter int unsigned NUM_ENGINES = 32,
    parameter int unsigned UMEM_BANK_WORDS = 2048,
    parameter int unsigned ACC_ROWS = 512,
    parameter int unsigned VPU_LANES = 32
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    // APB4 completer
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    input  logic [           2:0] i_pprot,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,
    output logic                  o_irq,
    // AXI4 manager, write address
    output logic [  AXI_ID_W-1:0] o_awid,
    output logic [AXI_ADDR_W-1:0] o_awaddr,
    output logic [ AXI_LEN_W-1:0] o_awlen,
    output logic [           2:0] o_awsize,
    output logic [           1:0] o_awburst,
    output logic [           3:0] o_awcache,
    output logic [           2:0] o_awprot,
    output logic                  o_awvalid,
    input  logic                  i_awready,
    // write data
    output logic [AXI_DATA_W-1:0] o_wdata,
    output logic [AXI_STRB_W-1:0] o_wstrb,
    output logic                  o_wlast,
    output logic                  o_wvalid,
    input  logic                  i_wready,
    // write response
    input  logic [  AXI_ID_W-1:0] i_bid,
    input  logic [           1:0] i_bresp,
    input  logic                  i_bvalid,
    output logic                  o_bready,
    // read address
    output logic [  AXI_ID_W-1:0] o_arid,
    output logic [AXI_ADDR_W-1:0] o_araddr,
    output logic [ AXI_LEN_W-1:0] o_arlen,
    output logic [           2:0] o_arsize,
    output logic [           1:0] o_arburst,
    output logic [           3:0] o_arcache,
    output logic [           2:0] o_arprot,
    output logic                  o_arvalid,
    input  logic                  i_arready,
    // read data
    input  logic [  AXI_ID_W-1:0] i_rid,
    input  logic [AXI_DATA_W-1:0] i_rdata,
    input  logic [           1:0] i_rresp,
    input  logic                  i_rlast,
    input  logic                  i_rvalid,
    output logic                  o_rready
);

  localparam int unsigned LANES = PE_DIM * NUM_ENGINES;
  localparam int unsigned UMEM_BANKS = NUM_ENGINES;
  localparam int unsigned BLOCK_WORDS_P = LANES / UMEM_BF16_PER_WORD;
  localparam int unsigned WB_WORDS_P = LANES / 4;

  // Sequencer and register block
  logic enable;
  logic abort_set;
  logic ctrl_clear;
  dram_addr_t ring_base;
  logic [16:0] ring_size;
  cmd_index_t ring_head;
  logic tail_write;
  cmd_index_t tail_wdata;
  cmd_index_t ring_tail;
  logic prec_write;
  prec_cfg_t prec_wdata;
  prec_cfg_t prec;
  logic idle;
  logic stopped;
  logic aborting;
  logic abort_done;
  logic [3:0] err_code;
  cmd_index_t err_index;
  cmd_index_t err_next;
  logic err_event;
  logic abort_done_event;
  logic nan_event;
  cmd_index_t nan_index;
  logic barrier_event;
  cmd_index_t barrier_index;
  logic barrier_irq;
  logic mac_busy;
  logic conflict;
  logic dma_stall;

  fnp_csr u_csr (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_psel            (i_psel),
      .i_penable         (i_penable),
      .i_pwrite          (i_pwrite),
      .i_paddr           (i_paddr),
      .i_pwdata          (i_pwdata),
      .i_pstrb           (i_pstrb),
      .i_pprot           (i_pprot),
      .o_prdata          (o_prdata),
      .o_pready          (o_pready),
      .o_pslverr         (o_pslverr),
      .o_irq             (o_irq),
      .o_enable          (enable),
      .o_abort_set       (abort_set),
      .o_ctrl_clear      (ctrl_clear),
      .o_ring_base       (ring_base),
      .o_ring_size       (ring_size),
      .o_ring_head       (ring_head),
      .o_tail_write      (tail_write),
      .o_tail_wdata      (tail_wdata),
      .i_ring_tail       (ring_tail),
      .o_prec_write      (prec_write),
      .o_prec_wdata      (prec_wdata),
      .i_prec            (prec),
      .i_idle            (idle),
      .i_stopped         (stopped),
      .i_aborting        (aborting),
      .i_abort_done      (abort_done),
      .i_err_code        (err_code),
      .i_err_index       (err_index),
      .i_err_next        (err_next),
      .i_err_event       (err_event),
      .i_abort_done_event(abort_done_event),
      .i_nan_event       (nan_event),
      .i_nan_index       (nan_index),
      .i_barrier_event   (barrier_event),
      .i_barrier_index   (barrier_index),
      .i_barrier_irq     (barrier_irq),
      .i_mac_busy        (mac_busy),
      .i_conflict        (conflict),
      .i_dma_stall       (dma_stall)
  );

  // Command fetch, DMA queues and completions
  logic abort;
  logic dma_quiet;
  logic acc_quiet;
  logic umem_fetch_idle;
  logic fetch_valid;
  dram_addr_t fetch_addr;
  logic [2:0] fetch_count;
  logic fetch_ready;
  logic fetch_data_valid;
  logic [AXI_DATA_W-1:0] fetch_data;
  logic [1:0] fetch_data_resp;
  logic fetch_data_last;
  logic fetch_data_ready;
  logic load_valid;
  dma_cmd_t load_cmd;
  logic load_ready;
  logic store_valid;
  dma_cmd_t store_cmd;
  logic store_ready;
  logic load_done;
  sb_tag_t load_done_tag;
  logic store_done;
  sb_tag_t store_done_tag;
  logic dma_err;
  logic [1:0] dma_err_resp;
  cmd_index_t dma_err_index;

  // Operand fetch and steps
  logic fetch_a_valid;
  fetch_req_t fetch_a;
  logic fetch_a_ready;
  logic fetch_b_valid;
  fetch_req_t fetch_b;
  logic fetch_b_ready;
  logic block_a_valid;
  logic block_b_valid;
  logic [BLOCK_WORDS_P-1:0][UMEM_WORD_W-1:0] block_a;
  logic [BLOCK_WORDS_P-1:0][UMEM_WORD_W-1:0] block_b;
  logic fetch_a_conflict;
  logic fetch_b_conflict;
  logic fetch_a_dma_loss;
  logic fetch_b_dma_loss;
  logic step_a_valid;
  logic step_b_valid;
  operand_step_t step_a;
  operand_step_t step_b;
  logic invalidate_a;
  logic invalidate_b;
  logic ce_valid;
  ce_ctl_t ce_ctl;
  logic ce_load_valid;
  ce_ctl_t ce_load;

  // Vector queue and completions
  logic vpu_valid;
  vpu_cmd_t vpu_cmd;
  logic vpu_ready;
  logic vpu_done;
  sb_tag_t vpu_done_tag;
  logic vpu_nan;
  sb_tag_t vpu_nan_tag;
  logic vpu_idle;

  // Accumulation completions
  logic landed;
  sb_tag_t landed_tag;
  logic acc_nan;
  sb_tag_t acc_nan_tag;
  logic wb_credit;

  fnp_cmd #(
      .NUM_ENGINES(NUM_ENGINES)
  ) u_cmd (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_enable          (enable),
      .i_abort_set       (abort_set),
      .i_ctrl_clear      (ctrl_clear),
      .i_ring_base       (ring_base),
      .i_ring_size       (ring_size),
      .i_ring_head       (ring_head),
      .i_tail_write      (tail_write),
      .i_tail_wdata      (tail_wdata),
      .o_ring_tail       (ring_tail),
      .i_prec_write      (prec_write),
      .i_prec_wdata      (prec_wdata),
      .o_prec            (prec),
      .o_idle            (idle),
      .o_stopped         (stopped),
      .o_aborting        (aborting),
      .o_abort_done      (abort_done),
      .o_err_code        (err_code),
      .o_err_index       (err_index),
      .o_err_next        (err_next),
      .o_err_event       (err_event),
      .o_abort_done_event(abort_done_event),
      .o_nan_event       (nan_event),
      .o_nan_index       (nan_index),
      .o_barrier_event   (barrier_event),
      .o_barrier_index   (barrier_index),
      .o_barrier_irq     (barrier_irq),
      .o_mac_busy        (mac_busy),
      .o_conflict        (conflict),
      .o_dma_stall       (dma_stall),
      .o_abort           (abort),
      .i_dma_quiet       (dma_quiet),
      .i_datapath_quiet  (acc_quiet && umem_fetch_idle),
      .o_fetch_valid     (fetch_valid),
      .o_fetch_addr      (fetch_addr),
      .o_fetch_count     (fetch_count),
      .i_fetch_ready     (fetch_ready),
      .i_fetch_data_valid(fetch_data_valid),
      .i_fetch_data      (fetch_data),
      .i_fetch_data_resp (fetch_data_resp),
      .i_fetch_data_last (fetch_data_last),
      .o_fetch_data_ready(fetch_data_ready),
      .o_load_valid      (load_valid),
      .o_load_cmd        (load_cmd),
      .i_load_ready      (load_ready),
      .o_store_valid     (store_valid),
      .o_store_cmd       (store_cmd),
      .i_store_ready     (store_ready),
      .i_load_done       (load_done),
      .i_load_done_tag   (load_done_tag),
      .i_store_done      (store_done),
      .i_store_done_tag  (store_done_tag),
      .i_dma_err         (dma_err),
      .i_dma_err_resp    (dma_err_resp),
      .i_dma_err_index   (dma_err_index),
      .o_vpu_valid       (vpu_valid),
      .o_vpu_cmd         (vpu_cmd),
      .i_vpu_ready       (vpu_ready),
      .i_vpu_done        (vpu_done),
      .i_vpu_done_tag    (vpu_done_tag),
      .i_vpu_nan         (vpu_nan),
      .i_vpu_nan_tag     (vpu_nan_tag),
      .i_vpu_idle        (vpu_idle),
      .o_fetch_a_valid   (fetch_a_valid),
      .o_fetch_a         (fetch_a),
      .i_fetch_a_ready   (fetch_a_ready),
      .o_fetch_b_valid   (fetch_b_valid),
      .o_fetch_b         (fetch_b),
      .i_fetch_b_ready   (fetch_b_ready),
      .i_block_a_valid   (block_a_valid),
      .i_block_b_valid   (block_b_valid),
      .i_fetch_a_conflict(fetch_a_conflict),
      .i_fetch_b_conflict(fetch_b_conflict),
      .i_fetch_a_dma_loss(fetch_a_dma_loss),
      .i_fetch_b_dma_loss(fetch_b_dma_loss),
      .o_step_a_valid    (step_a_valid),
      .o_step_a          (step_a),
      .o_invalidate_a    (invalidate_a),
      .o_step_b_valid    (step_b_valid),
      .o_step_b          (step_b),
      .o_invalidate_b    (invalidate_b),
      .o_ce_valid        (ce_valid),
      .o_ce_ctl          (ce_ctl),
      .o_ce_load_valid   (ce_load_valid),
      .o_ce_load         (ce_load),
      .i_landed          (landed),
      .i_landed_tag      (landed_tag),
      .i_nan             (acc_nan),
      .i_nan_tag         (acc_nan_tag),
      .i_wb_credit       (wb_credit)
  );

  // DMA engine and its unified-memory ports
  logic uw_valid;
  logic [DMA_PORT_WORDS-1:0][UMEM_ADDR_W-1:0] uw_addr;
  logic [DMA_PORT_WORDS-1:0] uw_en;
  logic [DMA_PORT_WORDS-1:0][UMEM_WORD_W-1:0] uw_data;
  logic uw_ready;
  logic uw_done;
  logic ur_valid;
  logic [DMA_PORT_WORDS-1:0][UMEM_ADDR_W-1:0] ur_addr;
  logic [DMA_PORT_WORDS-1:0] ur_en;
  logic ur_ready;
  logic ur_data_valid;
  logic [DMA_PORT_WORDS-1:0][UMEM_WORD_W-1:0] ur_data;

  fnp_dma u_dma (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .o_awid            (o_awid),
      .o_awaddr          (o_awaddr),
      .o_awlen           (o_awlen),
      .o_awsize          (o_awsize),
      .o_awburst         (o_awburst),
      .o_awcache         (o_awcache),
      .o_awprot          (o_awprot),
      .o_awvalid         (o_awvalid),
      .i_awready         (i_awready),
      .o_wdata           (o_wdata),
      .o_wstrb           (o_wstrb),
      .o_wlast           (o_wlast),
      .o_wvalid          (o_wvalid),
      .i_wready          (i_wready),
      .i_bid             (i_bid),
      .i_bresp           (i_bresp),
      .i_bvalid          (i_bvalid),
      .o_bready          (o_bready),
      .o_arid            (o_arid),
      .o_araddr          (o_araddr),
      .o_arlen           (o_arlen),
      .o_arsize          (o_arsize),
      .o_arburst         (o_arburst),
      .o_arcache         (o_arcache),
      .o_arprot          (o_arprot),
      .o_arvalid         (o_arvalid),
      .i_arready         (i_arready),
      .i_rid             (i_rid),
      .i_rdata           (i_rdata),
      .i_rresp           (i_rresp),
      .i_rlast           (i_rlast),
      .i_rvalid          (i_rvalid),
      .o_rready          (o_rready),
      .i_fetch_valid     (fetch_valid),
      .i_fetch_addr      (fetch_addr),
      .i_fetch_count     (fetch_count),
      .o_fetch_ready     (fetch_ready),
      .o_fetch_data_valid(fetch_data_valid),
      .o_fetch_data      (fetch_data),
      .o_fetch_data_resp (fetch_data_resp),
      .o_fetch_data_last (fetch_data_last),
      .i_fetch_data_ready(fetch_data_ready),
      .i_load_valid      (load_valid),
      .i_load_cmd        (load_cmd),
      .o_load_ready      (load_ready),
      .i_store_valid     (store_valid),
      .i_store_cmd       (store_cmd),
      .o_store_ready     (store_ready),
      .o_load_done       (load_done),
      .o_load_done_tag   (load_done_tag),
      .o_store_done      (store_done),
      .o_store_done_tag  (store_done_tag),
      .o_err             (dma_err),
      .o_err_resp        (dma_err_resp),
      .o_err_index       (dma_err_index),
      .o_uw_valid        (uw_valid),
      .o_uw_addr         (uw_addr),
      .o_uw_en           (uw_en),
      .o_uw_data         (uw_data),
      .i_uw_ready        (uw_ready),
      .i_uw_done         (uw_done),
      .o_ur_valid        (ur_valid),
      .o_ur_addr         (ur_addr),
      .o_ur_en           (ur_en),
      .i_ur_ready        (ur_ready),
      .i_ur_data_valid   (ur_data_valid),
      .i_ur_data         (ur_data),
      .i_abort           (abort),
      .o_quiet           (dma_quiet)
  );

  // Unified memory
  logic wb_valid;
  logic [WB_WORDS_P-1:0][UMEM_ADDR_W-1:0] wb_addr;
  logic [WB_WORDS_P-1:0] wb_en;
  logic [WB_WORDS_P-1:0][UMEM_WORD_W-1:0] wb_data;
  logic wb_ready;
  logic wb_done;

  // Vector unit on its own unified-memory port
  logic vp_valid;
  logic vp_write;
  logic [VPU_PORT_WORDS-1:0][UMEM_ADDR_W-1:0] vp_addr;
  logic [VPU_PORT_WORDS-1:0] vp_en;
  logic [VPU_PORT_WORDS-1:0][UMEM_WORD_W-1:0] vp_wdata;
  logic vp_ready;
  logic vp_data_valid;
  logic [VPU_PORT_WORDS-1:0][UMEM_WORD_W-1:0] vp_rdata;
  logic vp_done;

  fnp_vpu #(
      .LANES(VPU_LANES)
  ) u_vpu (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_abort        (abort),
      .i_cmd_valid    (vpu_valid),
      .i_cmd          (vpu_cmd),
      .o_cmd_ready    (vpu_ready),
      .o_done         (vpu_done),
      .o_done_tag     (vpu_done_tag),
      .o_nan          (vpu_nan),
      .o_nan_tag      (vpu_nan_tag),
      .o_idle         (vpu_idle),
      .o_vp_valid     (vp_valid),
      .o_vp_write     (vp_write),
      .o_vp_addr      (vp_addr),
      .o_vp_en        (vp_en),
      .o_vp_data      (vp_wdata),
      .i_vp_ready     (vp_ready),
      .i_vp_data_valid(vp_data_valid),
      .i_vp_data      (vp_rdata),
      .i_vp_done      (vp_done)
  );

  fnp_umem #(
      .NUM_BANKS (UMEM_BANKS),
      .BANK_WORDS(UMEM_BANK_WORDS)
  ) u_umem (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_dw_valid      (uw_valid),
      .i_dw_addr       (uw_addr),
      .i_dw_en         (uw_en),
      .i_dw_data       (uw_data),
      .o_dw_ready      (uw_ready),
      .o_dw_done       (uw_done),
      .i_dr_valid      (ur_valid),
      .i_dr_addr       (ur_addr),
      .i_dr_en         (ur_en),
      .o_dr_ready      (ur_ready),
      .o_dr_data_valid (ur_data_valid),
      .o_dr_data       (ur_data),
      .i_fa_valid      (fetch_a_valid),
      .i_fa_req        (fetch_a),
      .o_fa_ready      (fetch_a_ready),
      .o_fa_block_valid(block_a_valid),
      .o_fa_block      (block_a),
      .o_fa_conflict   (fetch_a_conflict),
      .o_fa_dma_loss   (fetch_a_dma_loss),
      .i_fb_valid      (fetch_b_valid),
      .i_fb_req        (fetch_b),
      .o_fb_ready      (fetch_b_ready),
      .o_fb_block_valid(block_b_valid),
      .o_fb_block      (block_b),
      .o_fb_conflict   (fetch_b_conflict),
      .o_fb_dma_loss   (fetch_b_dma_loss),
      .o_fetch_idle    (umem_fetch_idle),
      .i_wb_valid      (wb_valid),
      .i_wb_addr       (wb_addr),
      .i_wb_en         (wb_en),
      .i_wb_data       (wb_data),
      .o_wb_ready      (wb_ready),
      .o_wb_done       (wb_done),
      .i_vp_valid      (vp_valid),
      .i_vp_write      (vp_write),
      .i_vp_addr       (vp_addr),
      .i_vp_en         (vp_en),
      .i_vp_data       (vp_wdata),
      .o_vp_ready      (vp_ready),
      .o_vp_data_valid (vp_data_valid),
      .o_vp_data       (vp_rdata),
      .o_vp_done       (vp_done),
      .i_abort         (abort)
  );

  // Distribution networks
  logic a_valid;
  logic [LANES-1:0][BF16_W-1:0] a_lanes;
  logic [LANES-1:0] a_present;
  logic b_valid;
  logic [LANES-1:0][BF16_W-1:0] b_lanes;
  logic [LANES-1:0] b_present;

  fnp_dnet #(
      .LANES(LANES)
  ) u_dnet_a (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_block_valid(block_a_valid),
      .i_block      (block_a),
      .i_step_valid (step_a_valid),
      .i_step       (step_a),
      .i_invalidate (invalidate_a),
      .i_abort      (abort),
      .o_valid      (a_valid),
      .o_lanes      (a_lanes),
      .o_present    (a_present)
  );

  fnp_dnet #(
      .LANES(LANES)
  ) u_dnet_b (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_block_valid(block_b_valid),
      .i_block      (block_b),
      .i_step_valid (step_b_valid),
      .i_step       (step_b),
      .i_invalidate (invalidate_b),
      .i_abort      (abort),
      .o_valid      (b_valid),
      .o_lanes      (b_lanes),
      .o_present    (b_present)
  );

  // Engine array. Every engine carries the same update sideband, and the
  // reduction network takes engine 0's copy.
  logic [NUM_ENGINES-1:0] engine_valid;
  logic [LANES-1:0][FP32_W-1:0] engine_sum;
  logic [LANES-1:0] engine_present;
  acc_update_t [NUM_ENGINES-1:0] engine_update;

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_engine
    fnp_ce u_ce (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_ctl_valid (ce_valid),
        .i_ctl       (ce_ctl),
        .i_load_valid(ce_load_valid),
        .i_load      (ce_load),
        .i_a_valid   (a_valid),
        .i_a         (a_lanes[PE_DIM*engine+:PE_DIM]),
        .i_a_present (a_present[PE_DIM*engine+:PE_DIM]),
        .i_b_valid   (b_valid),
        .i_b         (b_lanes[PE_DIM*engine+:PE_DIM]),
        .i_b_present (b_present[PE_DIM*engine+:PE_DIM]),
        .o_valid     (engine_valid[engine]),
        .o_sum       (engine_sum[PE_DIM*engine+:PE_DIM]),
        .o_present   (engine_present[PE_DIM*engine+:PE_DIM]),
        .o_update    (engine_update[engine])
    );
  end

  // Reduction network and accumulation memory
  logic reduced_valid;
  logic [LANES-1:0][FP32_W-1:0] reduced_sum;
  logic [LANES-1:0] reduced_present;
  acc_update_t reduced_update;

  fnp_rnet #(
      .LANES(LANES)
  ) u_rnet (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_abort  (abort),
      .i_valid  (engine_valid[0]),
      .i_lanes  (engine_sum),
      .i_present(engine_present),
      .i_update (engine_update[0]),
      .o_valid  (reduced_valid),
      .o_lanes  (reduced_sum),
      .o_present(reduced_present),
      .o_update (reduced_update)
  );

  fnp_acc #(
      .LANES   (LANES),
      .ACC_ROWS(ACC_ROWS)
  ) u_acc (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (reduced_valid),
      .i_lanes     (reduced_sum),
      .i_present   (reduced_present),
      .i_update    (reduced_update),
      .o_wb_valid  (wb_valid),
      .o_wb_addr   (wb_addr),
      .o_wb_en     (wb_en),
      .o_wb_data   (wb_data),
      .i_wb_ready  (wb_ready),
      .i_wb_done   (wb_done),
      .o_landed    (landed),
      .o_landed_tag(landed_tag),
      .o_nan       (acc_nan),
      .o_nan_tag   (acc_nan_tag),
      .o_wb_credit (wb_credit),
      .i_abort     (abort),
      .o_quiet     (acc_quiet)
  );

  // Engine outputs that the reduction network does not read
  logic unused_signals;
  assign unused_signals = ^{engine_valid[NUM_ENGINES-1:1], engine_update[NUM_ENGINES-1:1]};

  // Assertions
`ifndef SYNTHESIS
  property p_engines_in_step;
    @(posedge i_clk) disable iff (!i_rst_n) (engine_valid == '0) || (engine_valid == '1);
  endproperty
  a_engines_in_step :
  assert property (p_engines_in_step)
  else $error("engines out of step");

  // A network's lanes arrive exactly with the engine control of the steps that use them
  property p_a_lanes_with_control;
    @(posedge i_clk) disable iff (!i_rst_n || abort)
        a_valid == ((ce_valid && ce_ctl.mode != MODE_IS) || (ce_load_valid && ce_load.mode == MODE_IS));
  endproperty
  a_a_lanes_with_control :
  assert property (p_a_lanes_with_control)
  else $error("network A lanes without engine control that uses them");

  property p_b_lanes_with_control;
    @(posedge i_clk) disable iff (!i_rst_n || abort)
        b_valid == ((ce_valid && ce_ctl.mode != MODE_WS) || (ce_load_valid && ce_load.mode == MODE_WS));
  endproperty
  a_b_lanes_with_control :
  assert property (p_b_lanes_with_control)
  else $error("network B lanes without engine control that uses them");

  // Once the abort is done, no update is left to reach the accumulation memory
  property p_abort_done_still;
    @(posedge i_clk) disable iff (!i_rst_n)
        abort_done |-> !reduced_valid && acc_quiet && umem_fetch_idle && dma_quiet && vpu_idle;
  endproperty
  a_abort_done_still :
  assert property (p_abort_done_still)
  else $error("datapath or memory traffic after abort done");
`endif

endmodule
