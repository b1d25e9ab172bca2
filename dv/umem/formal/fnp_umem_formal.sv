// Proof top: the unified memory with two banks and free requesters
module fnp_umem_formal (
    input logic i_clk,
    input logic i_rst_n,

    input logic                                                i_dw_valid,
    input logic                [1:0][fnp_pkg::UMEM_ADDR_W-1:0] i_dw_addr,
    input logic                [1:0]                           i_dw_en,
    input logic                [1:0][fnp_pkg::UMEM_WORD_W-1:0] i_dw_data,
    input logic                                                i_dr_valid,
    input logic                [1:0][fnp_pkg::UMEM_ADDR_W-1:0] i_dr_addr,
    input logic                [1:0]                           i_dr_en,
    input logic                                                i_fa_valid,
    input fnp_pkg::fetch_req_t                                 i_fa_req,
    input logic                                                i_fb_valid,
    input fnp_pkg::fetch_req_t                                 i_fb_req,
    input logic                                                i_wb_valid,
    input logic                [1:0][fnp_pkg::UMEM_ADDR_W-1:0] i_wb_addr,
    input logic                [1:0]                           i_wb_en,
    input logic                [1:0][fnp_pkg::UMEM_WORD_W-1:0] i_wb_data,
    input logic                                                i_vp_valid,
    input logic                                                i_vp_write,
    input logic                [7:0][fnp_pkg::UMEM_ADDR_W-1:0] i_vp_addr,
    input logic                [7:0]                           i_vp_en,
    input logic                [7:0][fnp_pkg::UMEM_WORD_W-1:0] i_vp_data,
    input logic                                                i_abort
);

  localparam int NUM_BANKS = 2;
  localparam int BANK_WORDS = 4;
  localparam int NUM_PORTS = 6;
  localparam int SLACK = 10;

  logic dw_ready;
  logic dw_done;
  logic dr_ready;
  logic dr_data_valid;
  logic [1:0][fnp_pkg::UMEM_WORD_W-1:0] dr_data;
  logic fa_ready;
  logic fa_block_valid;
  logic [0:0][fnp_pkg::UMEM_WORD_W-1:0] fa_block;
  logic fa_conflict;
  logic fa_dma_loss;
  logic fb_ready;
  logic fb_block_valid;
  logic [0:0][fnp_pkg::UMEM_WORD_W-1:0] fb_block;
  logic fb_conflict;
  logic fb_dma_loss;
  logic wb_ready;
  logic wb_done;
  logic vp_ready;
  logic vp_data_valid;
  logic [7:0][fnp_pkg::UMEM_WORD_W-1:0] vp_data;
  logic vp_done;

  // Reset in the first cycle, and requests held until taken
  logic started_r = 1'b0;
  logic rst_n_r = 1'b0;
  logic dw_hold_r = 1'b0;
  logic dr_hold_r = 1'b0;
  logic fa_hold_r = 1'b0;
  logic fb_hold_r = 1'b0;
  logic wb_hold_r = 1'b0;
  logic vp_hold_r = 1'b0;
  logic [1:0][fnp_pkg::UMEM_ADDR_W-1:0] dw_addr_r;
  logic [1:0] dw_en_r;
  logic [1:0][fnp_pkg::UMEM_ADDR_W-1:0] dr_addr_r;
  logic [1:0] dr_en_r;
  fnp_pkg::fetch_req_t fa_req_r;
  fnp_pkg::fetch_req_t fb_req_r;
  logic [1:0][fnp_pkg::UMEM_ADDR_W-1:0] wb_addr_r;
  logic [1:0] wb_en_r;
  logic vp_write_r;
  logic [7:0][fnp_pkg::UMEM_ADDR_W-1:0] vp_addr_r;
  logic [7:0] vp_en_r;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    rst_n_r <= i_rst_n;
    dw_hold_r <= i_rst_n && i_dw_valid && !dw_ready;
    dr_hold_r <= i_rst_n && i_dr_valid && !dr_ready;
    fa_hold_r <= i_rst_n && i_fa_valid && !fa_ready;
    fb_hold_r <= i_rst_n && i_fb_valid && !fb_ready;
    wb_hold_r <= i_rst_n && i_wb_valid && !wb_ready;
    vp_hold_r <= i_rst_n && i_vp_valid && !vp_ready;
    dw_addr_r <= i_dw_addr;
    dw_en_r <= i_dw_en;
    dr_addr_r <= i_dr_addr;
    dr_en_r <= i_dr_en;
    fa_req_r <= i_fa_req;
    fb_req_r <= i_fb_req;
    wb_addr_r <= i_wb_addr;
    wb_en_r <= i_wb_en;
    vp_write_r <= i_vp_write;
    vp_addr_r <= i_vp_addr;
    vp_en_r <= i_vp_en;
  end

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (started_r) assume (i_rst_n || !rst_n_r);
    if (dw_hold_r) assume (i_dw_valid && i_dw_addr == dw_addr_r && i_dw_en == dw_en_r);
    if (dr_hold_r) assume (i_dr_valid && i_dr_addr == dr_addr_r && i_dr_en == dr_en_r);
    if (fa_hold_r) assume (i_fa_valid && i_fa_req == fa_req_r);
    if (fb_hold_r) assume (i_fb_valid && i_fb_req == fb_req_r);
    if (wb_hold_r) assume (i_wb_valid && i_wb_addr == wb_addr_r && i_wb_en == wb_en_r);
    if (vp_hold_r)
      assume (i_vp_valid && i_vp_write == vp_write_r && i_vp_addr == vp_addr_r
                           && i_vp_en == vp_en_r);
  end

  fnp_umem #(
      .NUM_BANKS (NUM_BANKS),
      .BANK_WORDS(BANK_WORDS)
  ) u_umem (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_dw_valid      (i_dw_valid),
      .i_dw_addr       (i_dw_addr),
      .i_dw_en         (i_dw_en),
      .i_dw_data       (i_dw_data),
      .o_dw_ready      (dw_ready),
      .o_dw_done       (dw_done),
      .i_dr_valid      (i_dr_valid),
      .i_dr_addr       (i_dr_addr),
      .i_dr_en         (i_dr_en),
      .o_dr_ready      (dr_ready),
      .o_dr_data_valid (dr_data_valid),
      .o_dr_data       (dr_data),
      .i_fa_valid      (i_fa_valid),
      .i_fa_req        (i_fa_req),
      .o_fa_ready      (fa_ready),
      .o_fa_block_valid(fa_block_valid),
      .o_fa_block      (fa_block),
      .o_fa_conflict   (fa_conflict),
      .o_fa_dma_loss   (fa_dma_loss),
      .i_fb_valid      (i_fb_valid),
      .i_fb_req        (i_fb_req),
      .o_fb_ready      (fb_ready),
      .o_fb_block_valid(fb_block_valid),
      .o_fb_block      (fb_block),
      .o_fb_conflict   (fb_conflict),
      .o_fb_dma_loss   (fb_dma_loss),
      .i_wb_valid      (i_wb_valid),
      .i_wb_addr       (i_wb_addr),
      .i_wb_en         (i_wb_en),
      .i_wb_data       (i_wb_data),
      .o_wb_ready      (wb_ready),
      .o_wb_done       (wb_done),
      .i_vp_valid      (i_vp_valid),
      .i_vp_write      (i_vp_write),
      .i_vp_addr       (i_vp_addr),
      .i_vp_en         (i_vp_en),
      .i_vp_data       (i_vp_data),
      .o_vp_ready      (vp_ready),
      .o_vp_data_valid (vp_data_valid),
      .o_vp_data       (vp_data),
      .o_vp_done       (vp_done),
      .i_abort         (i_abort)
  );

  fnp_umem_check #(
      .BOUND(1 * NUM_PORTS + SLACK)
  ) u_check_fa (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_accept  (i_fa_valid && fa_ready),
      .i_complete(fa_block_valid)
  );

  fnp_umem_check #(
      .BOUND(1 * NUM_PORTS + SLACK)
  ) u_check_fb (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_accept  (i_fb_valid && fb_ready),
      .i_complete(fb_block_valid)
  );

  fnp_umem_check #(
      .BOUND(2 * NUM_PORTS + SLACK)
  ) u_check_wb (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_accept  (i_wb_valid && wb_ready),
      .i_complete(wb_done)
  );

  fnp_umem_check #(
      .BOUND(2 * NUM_PORTS + SLACK)
  ) u_check_dr (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_accept  (i_dr_valid && dr_ready),
      .i_complete(dr_data_valid)
  );

  fnp_umem_check #(
      .BOUND(2 * NUM_PORTS + SLACK)
  ) u_check_dw (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_accept  (i_dw_valid && dw_ready),
      .i_complete(dw_done)
  );

  fnp_umem_check #(
      .BOUND(8 * NUM_PORTS + SLACK)
  ) u_check_vp (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_accept  (i_vp_valid && vp_ready),
      .i_complete(vp_data_valid || vp_done)
  );

  // Read data and conflict flags are outside these properties
  logic unused_ok;
  assign unused_ok = ^{dr_data, fa_block, fb_block, vp_data, fa_conflict, fa_dma_loss, fb_conflict,
                       fb_dma_loss};

endmodule
