// Unified memory: XOR-hashed banks shared by six requesters
//
// Reading requesters queue only the addresses and tags of their words at the
// banks, and each bank's read data goes straight into the block assembly of
// its requester. A writing requester hands its request to a buffer register
// with a skid register behind it, and the banks take the buffered words.
// Every ready that leaves the unit comes from a flop, so no other unit waits
// on the bank arbitration. Read data comes six cycles after a request that
// meets no conflict, and a write's done pulse three cycles after its
// acceptance.
module fnp_umem #(
    parameter int NUM_BANKS  = 32,
    parameter int BANK_WORDS = 2048
) (
    input logic i_clk,
    input logic i_rst_n,

    // DMA write
    input  logic                                                         i_dw_valid,
    input  logic [fnp_pkg::DMA_PORT_WORDS-1:0][fnp_pkg::UMEM_ADDR_W-1:0] i_dw_addr,
    input  logic [fnp_pkg::DMA_PORT_WORDS-1:0]                           i_dw_en,
    input  logic [fnp_pkg::DMA_PORT_WORDS-1:0][fnp_pkg::UMEM_WORD_W-1:0] i_dw_data,
    output logic                                                         o_dw_ready,
    output logic                                                         o_dw_done,

    // DMA read
    input  logic                                                         i_dr_valid,
    input  logic [fnp_pkg::DMA_PORT_WORDS-1:0][fnp_pkg::UMEM_ADDR_W-1:0] i_dr_addr,
    input  logic [fnp_pkg::DMA_PORT_WORDS-1:0]                           i_dr_en,
    output logic                                                         o_dr_ready,
    output logic                                                         o_dr_data_valid,
    output logic [fnp_pkg::DMA_PORT_WORDS-1:0][fnp_pkg::UMEM_WORD_W-1:0] o_dr_data,

    // Operand fetch A
    input  logic                                                            i_fa_valid,
    input  fnp_pkg::fetch_req_t                                             i_fa_req,
    output logic                                                            o_fa_ready,
    output logic                                                            o_fa_block_valid,
    output logic                [NUM_BANKS/2-1:0][fnp_pkg::UMEM_WORD_W-1:0] o_fa_block,
    output logic                                                            o_fa_conflict,
    output logic                                                            o_fa_dma_loss,

    // Operand fetch B
    input  logic                                                            i_fb_valid,
    input  fnp_pkg::fetch_req_t                                             i_fb_req,
    output logic                                                            o_fb_ready,
    output logic                                                            o_fb_block_valid,
    output logic                [NUM_BANKS/2-1:0][fnp_pkg::UMEM_WORD_W-1:0] o_fb_block,
    output logic                                                            o_fb_conflict,
    output logic                                                            o_fb_dma_loss,

    // Writeback
    input  logic                                           i_wb_valid,
    input  logic [NUM_BANKS-1:0][fnp_pkg::UMEM_ADDR_W-1:0] i_wb_addr,
    input  logic [NUM_BANKS-1:0]                           i_wb_en,
    input  logic [NUM_BANKS-1:0][fnp_pkg::UMEM_WORD_W-1:0] i_wb_data,
    output logic                                           o_wb_ready,
    output logic                                           o_wb_done,

    // Vector unit
    input  logic                                                         i_vp_valid,
    input  logic                                                         i_vp_write,
    input  logic [fnp_pkg::VPU_PORT_WORDS-1:0][fnp_pkg::UMEM_ADDR_W-1:0] i_vp_addr,
    input  logic [fnp_pkg::VPU_PORT_WORDS-1:0]                           i_vp_en,
    input  logic [fnp_pkg::VPU_PORT_WORDS-1:0][fnp_pkg::UMEM_WORD_W-1:0] i_vp_data,
    output logic                                                         o_vp_ready,
    output logic                                                         o_vp_data_valid,
    output logic [fnp_pkg::VPU_PORT_WORDS-1:0][fnp_pkg::UMEM_WORD_W-1:0] o_vp_data,
    output logic                                                         o_vp_done,

    input logic i_abort
);

  import fnp_pkg::*;

  localparam int LANES = 4 * NUM_BANKS;
  localparam int BLOCK_WORDS_P = LANES / 8;
  localparam int WB_WORDS_P = LANES / 4;
  localparam int ROW_W = $clog2(BANK_WORDS);
  localparam int BANK_W = $clog2(NUM_BANKS);

  // Requesters in arbiter order, the fetch ports first
  localparam int NUM_PORTS = 6;
  localparam int PORT_FA = 0;
  localparam int PORT_FB = 1;
  localparam int PORT_WB = 2;
  localparam int PORT_DR = 3;
  localparam int PORT_DW = 4;
  localparam int PORT_VP = 5;

  // Tags, queue depths and lanes of the reading ports
  localparam int FETCH_TAGS = 32;
  localparam int FETCH_QUEUE_DEPTH = 16;
  localparam int FETCH_WAYS = 4;
  localparam int FETCH_LANES = 2;
  localparam int NARROW_TAGS = 8;
  localparam int NARROW_QUEUE_DEPTH = 4;
  localparam int NARROW_WAYS = 2;
  localparam int NARROW_LANES = 1;
  localparam int FETCH_TAG_W = $clog2(FETCH_TAGS);
  localparam int NARROW_TAG_W = $clog2(NARROW_TAGS);

  typedef logic [ROW_W-1:0] row_t;
  typedef logic [UMEM_WORD_W-1:0] word_t;

  // Port side of every bank, indexed [port][bank]
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0] port_req;
  row_t [NUM_PORTS-1:0][NUM_BANKS-1:0] port_row;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0] port_we;
  word_t [NUM_PORTS-1:0][NUM_BANKS-1:0] port_wdata;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0] port_grant;
  word_t [NUM_BANKS-1:0] bank_rdata;

  logic [NUM_BANKS-1:0][FETCH_TAG_W-1:0] fa_age;
  logic [NUM_BANKS-1:0][FETCH_TAG_W-1:0] fb_age;
  logic [NUM_BANKS-1:0][NARROW_TAG_W-1:0] dr_age_unused;
  logic [NUM_BANKS-1:0][NARROW_TAG_W-1:0] vp_age;
  logic [NUM_BANKS-1:0] fa_queued;
  logic [NUM_BANKS-1:0] fb_queued;
  logic [NUM_BANKS-1:0] dr_queued_unused;
  logic [NUM_BANKS-1:0] vp_queued;
  logic fa_collision;
  logic fb_collision;
  logic dr_collision_unused;
  logic vp_collision_unused;

  // Fetch address stages
  logic fa_gen_valid;
  logic fa_gen_ready;
  logic [BLOCK_WORDS_P-1:0][UMEM_ADDR_W-1:0] fa_gen_addr;
  logic fb_gen_valid;
  logic fb_gen_ready;
  logic [BLOCK_WORDS_P-1:0][UMEM_ADDR_W-1:0] fb_gen_addr;

  // Write buffers
  localparam int WB_BUFFER_W = WB_WORDS_P * (UMEM_ADDR_W + 1 + UMEM_WORD_W);
  localparam int DW_BUFFER_W = DMA_PORT_WORDS * (UMEM_ADDR_W + 1 + UMEM_WORD_W);
  localparam int VP_BUFFER_W = 1 + VPU_PORT_WORDS * (UMEM_ADDR_W + 1 + UMEM_WORD_W);

  logic wb_out_valid;
  logic wb_buffer_ready;
  logic [WB_BUFFER_W-1:0] wb_out;
  logic [WB_WORDS_P-1:0][UMEM_ADDR_W-1:0] wb_buffer_addr;
  logic [WB_WORDS_P-1:0] wb_buffer_en;
  logic [WB_WORDS_P-1:0][UMEM_WORD_W-1:0] wb_buffer_data;

  logic dw_buffer_valid;
  logic dw_buffer_ready;
  logic [DW_BUFFER_W-1:0] dw_buffer;
  logic [DMA_PORT_WORDS-1:0][UMEM_ADDR_W-1:0] dw_buffer_addr;
  logic [DMA_PORT_WORDS-1:0] dw_buffer_en;
  logic [DMA_PORT_WORDS-1:0][UMEM_WORD_W-1:0] dw_buffer_data;

  logic vp_buffer_valid;
  logic vp_buffer_ready;
  logic [VP_BUFFER_W-1:0] vp_buffer;
  logic vp_buffer_write;
  logic [VPU_PORT_WORDS-1:0][UMEM_ADDR_W-1:0] vp_buffer_addr;
  logic [VPU_PORT_WORDS-1:0] vp_buffer_en;
  logic [VPU_PORT_WORDS-1:0][UMEM_WORD_W-1:0] vp_buffer_data;

  // Reuse of the previous block, off after any write
  localparam int BLOCK_IDX_W = (BLOCK_WORDS_P > 1) ? $clog2(BLOCK_WORDS_P) : 1;
  logic write_grant;
  logic write_grant_r;
  logic fa_reuse;
  logic [BLOCK_IDX_W-1:0] fa_reuse_shift;
  logic fb_reuse;
  logic [BLOCK_IDX_W-1:0] fb_reuse_shift;

  // Vector port, split into its reading and writing sides
  logic vp_read_valid;
  logic vp_read_ready;
  logic vp_write_valid;
  logic vp_write_ready;
  logic vp_write_allowed;
  logic [VPU_PORT_WORDS-1:0] vp_write_hold;
  logic [NUM_BANKS-1:0] vp_take_write;
  logic [NUM_BANKS-1:0] vp_read_req;
  row_t [NUM_BANKS-1:0] vp_read_row;
  logic [NUM_BANKS-1:0] vp_write_req;
  row_t [NUM_BANKS-1:0] vp_write_row;
  word_t [NUM_BANKS-1:0] vp_write_wdata;

  // Unused completions of one-way ports
  logic fa_done_unused;
  logic fb_done_unused;
  logic dr_done_unused;
  logic vp_write_done_unused;
  logic fa_write_allowed_unused;
  logic fb_write_allowed_unused;
  logic dr_write_allowed_unused;
  logic [BLOCK_WORDS_P-1:0] fa_write_hold_unused;
  logic [BLOCK_WORDS_P-1:0] fb_write_hold_unused;
  logic [DMA_PORT_WORDS-1:0] dr_write_hold_unused;

  // Fetch A
  fnp_umem_fetch_gen #(
      .BLOCK_WORDS_P(BLOCK_WORDS_P)
  ) u_fa_gen (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (i_fa_valid),
      .o_ready      (o_fa_ready),
      .i_req        (i_fa_req),
      .o_valid      (fa_gen_valid),
      .i_ready      (fa_gen_ready),
      .o_addr       (fa_gen_addr),
      .o_reuse      (fa_reuse),
      .o_reuse_shift(fa_reuse_shift),
      .i_write_grant(write_grant_r),
      .i_abort      (i_abort)
  );

  fnp_umem_read_port #(
      .NUM_BANKS  (NUM_BANKS),
      .BANK_WORDS (BANK_WORDS),
      .WORDS      (BLOCK_WORDS_P),
      .TAGS       (FETCH_TAGS),
      .QUEUE_DEPTH(FETCH_QUEUE_DEPTH),
      .WAYS       (FETCH_WAYS),
      .LANES      (FETCH_LANES),
      .HAS_WRITE  (1'b0),
      .HAS_REUSE  (1'b1)
  ) u_fa_port (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_valid        (fa_gen_valid),
      .o_ready        (fa_gen_ready),
      .i_addr         (fa_gen_addr),
      .i_en           ('1),
      .i_reuse        (fa_reuse),
      .i_reuse_shift  (fa_reuse_shift),
      .o_write_allowed(fa_write_allowed_unused),
      .i_write_accept (1'b0),
      .i_write_addr   ('0),
      .o_write_hold   (fa_write_hold_unused),
      .o_data_valid   (o_fa_block_valid),
      .o_data         (o_fa_block),
      .o_done         (fa_done_unused),
      .o_collision    (fa_collision),
      .o_bank_req     (port_req[PORT_FA]),
      .o_bank_row     (port_row[PORT_FA]),
      .o_bank_age     (fa_age),
      .o_bank_queued  (fa_queued),
      .i_bank_grant   (port_grant[PORT_FA]),
      .i_bank_rdata   (bank_rdata)
  );

  // Fetch B
  fnp_umem_fetch_gen #(
      .BLOCK_WORDS_P(BLOCK_WORDS_P)
  ) u_fb_gen (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (i_fb_valid),
      .o_ready      (o_fb_ready),
      .i_req        (i_fb_req),
      .o_valid      (fb_gen_valid),
      .i_ready      (fb_gen_ready),
      .o_addr       (fb_gen_addr),
      .o_reuse      (fb_reuse),
      .o_reuse_shift(fb_reuse_shift),
      .i_write_grant(write_grant_r),
      .i_abort      (i_abort)
  );

  fnp_umem_read_port #(
      .NUM_BANKS  (NUM_BANKS),
      .BANK_WORDS (BANK_WORDS),
      .WORDS      (BLOCK_WORDS_P),
      .TAGS       (FETCH_TAGS),
      .QUEUE_DEPTH(FETCH_QUEUE_DEPTH),
      .WAYS       (FETCH_WAYS),
      .LANES      (FETCH_LANES),
      .HAS_WRITE  (1'b0),
      .HAS_REUSE  (1'b1)
  ) u_fb_port (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_valid        (fb_gen_valid),
      .o_ready        (fb_gen_ready),
      .i_addr         (fb_gen_addr),
      .i_en           ('1),
      .i_reuse        (fb_reuse),
      .i_reuse_shift  (fb_reuse_shift),
      .o_write_allowed(fb_write_allowed_unused),
      .i_write_accept (1'b0),
      .i_write_addr   ('0),
      .o_write_hold   (fb_write_hold_unused),
      .o_data_valid   (o_fb_block_valid),
      .o_data         (o_fb_block),
      .o_done         (fb_done_unused),
      .o_collision    (fb_collision),
      .o_bank_req     (port_req[PORT_FB]),
      .o_bank_row     (port_row[PORT_FB]),
      .o_bank_age     (fb_age),
      .o_bank_queued  (fb_queued),
      .i_bank_grant   (port_grant[PORT_FB]),
      .i_bank_rdata   (bank_rdata)
  );

  assign port_we[PORT_FA] = '0;
  assign port_we[PORT_FB] = '0;
  assign port_wdata[PORT_FA] = '0;
  assign port_wdata[PORT_FB] = '0;

  // Writeback buffer, a two-entry FIFO in two named registers, because the
  // request is too wide for a flop array. The late grants only move the read
  // pointer and the count, and never the enables of the wide data registers.
  // Words of one request can share a bank, and the port writes them one
  // after another.
  logic [WB_BUFFER_W-1:0] wb_slot0_r;
  logic [WB_BUFFER_W-1:0] wb_slot1_r;
  logic wb_write_ptr_r;
  logic wb_read_ptr_r;
  logic [1:0] wb_count_r;
  logic wb_push;
  logic wb_pop;

  assign o_wb_ready = wb_count_r != 2'd2;
  assign wb_out_valid = wb_count_r != 2'd0;
  assign wb_out = wb_read_ptr_r ? wb_slot1_r : wb_slot0_r;
  assign wb_push = i_wb_valid && o_wb_ready;
  assign wb_pop = wb_out_valid && wb_buffer_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_write_ptr_r <= 1'b0;
      wb_read_ptr_r <= 1'b0;
      wb_count_r <= 2'd0;
    end else begin
      wb_write_ptr_r <= wb_write_ptr_r ^ wb_push;
      wb_read_ptr_r <= wb_read_ptr_r ^ wb_pop;
      wb_count_r <= wb_count_r + 2'(wb_push) - 2'(wb_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (wb_push && !wb_write_ptr_r) begin
      wb_slot0_r <= {i_wb_addr, i_wb_en, i_wb_data};
    end
    if (wb_push && wb_write_ptr_r) begin
      wb_slot1_r <= {i_wb_addr, i_wb_en, i_wb_data};
    end
  end

  assign {wb_buffer_addr, wb_buffer_en, wb_buffer_data} = wb_out;

  fnp_umem_write_port #(
      .NUM_BANKS (NUM_BANKS),
      .BANK_WORDS(BANK_WORDS),
      .WORDS     (WB_WORDS_P)
  ) u_wb_port (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (wb_out_valid),
      .o_ready     (wb_buffer_ready),
      .i_addr      (wb_buffer_addr),
      .i_en        (wb_buffer_en),
      .i_data      (wb_buffer_data),
      .o_done      (o_wb_done),
      .i_word_hold ('0),
      .o_bank_req  (port_req[PORT_WB]),
      .o_bank_row  (port_row[PORT_WB]),
      .o_bank_wdata(port_wdata[PORT_WB]),
      .i_bank_grant(port_grant[PORT_WB])
  );

  assign port_we[PORT_WB] = '1;

  // DMA read
  fnp_umem_read_port #(
      .NUM_BANKS  (NUM_BANKS),
      .BANK_WORDS (BANK_WORDS),
      .WORDS      (DMA_PORT_WORDS),
      .TAGS       (NARROW_TAGS),
      .QUEUE_DEPTH(NARROW_QUEUE_DEPTH),
      .WAYS       (NARROW_WAYS),
      .LANES      (NARROW_LANES),
      .HAS_WRITE  (1'b0),
      .INPUT_SKID (1'b1)
  ) u_dr_port (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_valid        (i_dr_valid),
      .o_ready        (o_dr_ready),
      .i_addr         (i_dr_addr),
      .i_en           (i_dr_en),
      .i_reuse        (1'b0),
      .i_reuse_shift  ('0),
      .o_write_allowed(dr_write_allowed_unused),
      .i_write_accept (1'b0),
      .i_write_addr   ('0),
      .o_write_hold   (dr_write_hold_unused),
      .o_data_valid   (o_dr_data_valid),
      .o_data         (o_dr_data),
      .o_done         (dr_done_unused),
      .o_collision    (dr_collision_unused),
      .o_bank_req     (port_req[PORT_DR]),
      .o_bank_row     (port_row[PORT_DR]),
      .o_bank_age     (dr_age_unused),
      .o_bank_queued  (dr_queued_unused),
      .i_bank_grant   (port_grant[PORT_DR]),
      .i_bank_rdata   (bank_rdata)
  );

  assign port_we[PORT_DR] = '0;
  assign port_wdata[PORT_DR] = '0;

  // DMA write buffer
  // The fill level is not needed beside valid and ready
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] dw_buffer_count;
  /* verilator lint_on UNUSEDSIGNAL */

  fnp_fifo #(
      .DEPTH(2),
      .WIDTH(DW_BUFFER_W)
  ) u_dw_buffer (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_dw_valid),
      .o_ready(o_dw_ready),
      .i_data ({i_dw_addr, i_dw_en, i_dw_data}),
      .o_valid(dw_buffer_valid),
      .i_ready(dw_buffer_ready),
      .o_data (dw_buffer),
      .o_count(dw_buffer_count)
  );

  assign {dw_buffer_addr, dw_buffer_en, dw_buffer_data} = dw_buffer;

  fnp_umem_write_port #(
      .NUM_BANKS (NUM_BANKS),
      .BANK_WORDS(BANK_WORDS),
      .WORDS     (DMA_PORT_WORDS)
  ) u_dw_port (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (dw_buffer_valid),
      .o_ready     (dw_buffer_ready),
      .i_addr      (dw_buffer_addr),
      .i_en        (dw_buffer_en),
      .i_data      (dw_buffer_data),
      .o_done      (o_dw_done),
      .i_word_hold ('0),
      .o_bank_req  (port_req[PORT_DW]),
      .o_bank_row  (port_row[PORT_DW]),
      .o_bank_wdata(port_wdata[PORT_DW]),
      .i_bank_grant(port_grant[PORT_DW])
  );

  assign port_we[PORT_DW] = '1;

  // Vector unit buffer. Reads and writes share one tag ring, and a write word
  // waits while a read of this port for the same bank row is pending or
  // queued.
  // The fill level is not needed beside valid and ready
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] vp_buffer_count;
  /* verilator lint_on UNUSEDSIGNAL */

  fnp_fifo #(
      .DEPTH(2),
      .WIDTH(VP_BUFFER_W)
  ) u_vp_buffer (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_vp_valid),
      .o_ready(o_vp_ready),
      .i_data ({i_vp_write, i_vp_addr, i_vp_en, i_vp_data}),
      .o_valid(vp_buffer_valid),
      .i_ready(vp_buffer_ready),
      .o_data (vp_buffer),
      .o_count(vp_buffer_count)
  );

  assign {vp_buffer_write, vp_buffer_addr, vp_buffer_en, vp_buffer_data} = vp_buffer;

  assign vp_read_valid = vp_buffer_valid && !vp_buffer_write;
  assign vp_write_valid = vp_buffer_valid && vp_buffer_write && vp_write_allowed;
  assign vp_buffer_ready = vp_buffer_write ? vp_write_ready : vp_read_ready;

  fnp_umem_read_port #(
      .NUM_BANKS  (NUM_BANKS),
      .BANK_WORDS (BANK_WORDS),
      .WORDS      (VPU_PORT_WORDS),
      .TAGS       (NARROW_TAGS),
      .QUEUE_DEPTH(NARROW_QUEUE_DEPTH),
      .WAYS       (NARROW_WAYS),
      .LANES      (NARROW_LANES),
      .HAS_WRITE  (1'b1)
  ) u_vp_read (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_valid        (vp_read_valid),
      .o_ready        (vp_read_ready),
      .i_addr         (vp_buffer_addr),
      .i_en           (vp_buffer_en),
      .i_reuse        (1'b0),
      .i_reuse_shift  ('0),
      .o_write_allowed(vp_write_allowed),
      .i_write_accept (vp_write_ready),
      .i_write_addr   (vp_buffer_addr),
      .o_write_hold   (vp_write_hold),
      .o_data_valid   (o_vp_data_valid),
      .o_data         (o_vp_data),
      .o_done         (o_vp_done),
      .o_collision    (vp_collision_unused),
      .o_bank_req     (vp_read_req),
      .o_bank_row     (vp_read_row),
      .o_bank_age     (vp_age),
      .o_bank_queued  (vp_queued),
      .i_bank_grant   (port_grant[PORT_VP] & ~vp_take_write),
      .i_bank_rdata   (bank_rdata)
  );

  fnp_umem_write_port #(
      .NUM_BANKS (NUM_BANKS),
      .BANK_WORDS(BANK_WORDS),
      .WORDS     (VPU_PORT_WORDS)
  ) u_vp_write (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (vp_write_valid),
      .o_ready     (vp_write_ready),
      .i_addr      (vp_buffer_addr),
      .i_en        (vp_buffer_en),
      .i_data      (vp_buffer_data),
      .o_done      (vp_write_done_unused),
      .i_word_hold (vp_write_hold),
      .o_bank_req  (vp_write_req),
      .o_bank_row  (vp_write_row),
      .o_bank_wdata(vp_write_wdata),
      .i_bank_grant(port_grant[PORT_VP] & vp_take_write)
  );

  // Vector slot of each bank. A write word goes ahead of the read head unless
  // the head belongs to the oldest request of the port. Every queued read is
  // older than the presented write, and the port accepts nothing behind the
  // write until all of its words are granted, so the loads of later beats
  // no longer hold back an in-place write. The row check has already held
  // back a write word that an older read of the same row must precede.
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_vp_bank
    assign vp_take_write[bank] = vp_write_req[bank] && !(vp_read_req[bank] && vp_age[bank] == '0);
    assign port_req[PORT_VP][bank] = vp_read_req[bank] || vp_write_req[bank];
    assign port_row[PORT_VP][bank] = vp_take_write[bank] ? vp_write_row[bank] : vp_read_row[bank];
  end

  assign port_we[PORT_VP] = vp_take_write;
  assign port_wdata[PORT_VP] = vp_write_wdata;

  // Reuse sees a write one cycle after its grant. A block taken in the grant
  // cycle reads its other words after the write lands, so it is no different
  // from a block taken just before the write.
  assign write_grant = (port_grant[PORT_WB] | port_grant[PORT_DW] | (port_grant[PORT_VP] & vp_take_write))
      != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_grant_r <= 1'b0;
    end else begin
      write_grant_r <= write_grant;
    end
  end

  // Banks
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    logic  [NUM_PORTS-1:0]                  req;
    row_t  [NUM_PORTS-1:0]                  row;
    logic  [NUM_PORTS-1:0]                  we;
    word_t [NUM_PORTS-1:0]                  wdata;
    logic  [NUM_PORTS-1:0]                  grant;
    logic  [          1:0][FETCH_TAG_W-1:0] fetch_age;

    for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
      assign req[port] = port_req[port][bank];
      assign row[port] = port_row[port][bank];
      assign we[port] = port_we[port][bank];
      assign wdata[port] = port_wdata[port][bank];
      assign port_grant[port][bank] = grant[port];
    end

    assign fetch_age[PORT_FA] = fa_age[bank];
    assign fetch_age[PORT_FB] = fb_age[bank];

    fnp_umem_bank #(
        .NUM_PORTS (NUM_PORTS),
        .BANK_WORDS(BANK_WORDS),
        .DATA_W    (UMEM_WORD_W),
        .AGE_W     (FETCH_TAG_W)
    ) u_bank (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (req),
        .i_row      (row),
        .i_we       (we),
        .i_wdata    (wdata),
        .i_fetch_age(fetch_age),
        .o_grant    (grant),
        .o_rdata    (bank_rdata[bank]),
        .i_abort    (i_abort)
    );
  end

  // Lost banks of the fetch ports, own collisions and lane waits included
  logic [NUM_BANKS-1:0] fa_lost;
  logic [NUM_BANKS-1:0] fb_lost;
  logic [NUM_BANKS-1:0] dma_won;
  logic fa_conflict_r;
  logic fa_dma_loss_r;
  logic fb_conflict_r;
  logic fb_dma_loss_r;

  assign fa_lost = fa_queued & ~port_grant[PORT_FA];
  assign fb_lost = fb_queued & ~port_grant[PORT_FB];
  assign dma_won = port_grant[PORT_DR] | port_grant[PORT_DW];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fa_conflict_r <= 1'b0;
      fa_dma_loss_r <= 1'b0;
      fb_conflict_r <= 1'b0;
      fb_dma_loss_r <= 1'b0;
    end else begin
      fa_conflict_r <= (fa_lost != '0) || fa_collision;
      fa_dma_loss_r <= (fa_lost & dma_won) != '0;
      fb_conflict_r <= (fb_lost != '0) || fb_collision;
      fb_dma_loss_r <= (fb_lost & dma_won) != '0;
    end
  end

  assign o_fa_conflict = fa_conflict_r;
  assign o_fa_dma_loss = fa_dma_loss_r;
  assign o_fb_conflict = fb_conflict_r;
  assign o_fb_dma_loss = fb_dma_loss_r;

  // Keep the one-way outputs of the shared port modules visible to lint as
  // intentionally unused
  logic unused_ok;
  assign unused_ok = ^{fa_done_unused, fb_done_unused, dr_done_unused, vp_write_done_unused,
                       fa_write_allowed_unused, fb_write_allowed_unused, dr_write_allowed_unused,
                       fa_write_hold_unused, fb_write_hold_unused, dr_write_hold_unused,
                       dr_age_unused, dr_queued_unused, dr_collision_unused,
                       vp_collision_unused};

`ifndef SYNTHESIS
  // Checks
  initial begin
    if (NUM_BANKS < 2 || (1 << BANK_W) != NUM_BANKS || BANK_W + ROW_W > UMEM_ADDR_W) begin
      $fatal(1, "fnp_umem: %0d banks of %0d words do not fit the bank map", NUM_BANKS, BANK_WORDS);
    end
  end

  // One implication per property. Verilator drops disable iff on an and of
  // two implications, so a combined property would fire during reset.
  a_fa_dma_loss_is_conflict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fa_dma_loss |-> o_fa_conflict)
  else $error("fnp_umem: DMA loss without a conflict on fetch A");

  a_fb_dma_loss_is_conflict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fb_dma_loss |-> o_fb_conflict)
  else $error("fnp_umem: DMA loss without a conflict on fetch B");

  a_vp_read_granted_to_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (port_grant[PORT_VP] & ~vp_take_write & ~vp_read_req) == '0)
  else $error("fnp_umem: vector slot granted to a read without a head");

  // A requester holds a request until it is taken, except under abort
  a_wb_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_wb_valid && !o_wb_ready |=> i_abort || (i_wb_valid && $stable(
      {i_wb_addr, i_wb_en, i_wb_data}
  )))
  else $error("fnp_umem: writeback request dropped or changed before it was taken");

  a_wb_count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wb_count_r <= 2'd2)
  else $error("fnp_umem: writeback buffer count %0d past two entries", wb_count_r);

  a_wb_pointers_track :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (wb_write_ptr_r ^ wb_read_ptr_r) == wb_count_r[0])
  else $error("fnp_umem: writeback buffer pointers disagree with the count");

  a_wb_buffer_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wb_out_valid && !wb_buffer_ready |=> wb_out_valid && $stable(
      wb_out
  ))
  else $error("fnp_umem: writeback buffer changed before the port took it");

  a_dw_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_dw_valid && !o_dw_ready |=> i_abort || (i_dw_valid && $stable(
      {i_dw_addr, i_dw_en, i_dw_data}
  )))
  else $error("fnp_umem: DMA write request dropped or changed before it was taken");

  a_vp_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_vp_valid && !o_vp_ready |=> i_abort || (i_vp_valid && $stable(
      {i_vp_write, i_vp_addr, i_vp_en, i_vp_data}
  )))
  else $error("fnp_umem: vector request dropped or changed before it was taken");

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_vp_check
    a_vp_write_behind_reads :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        vp_take_write[bank] && vp_queued[bank] |-> vp_write_row[bank] != vp_read_row[bank])
    else $error("fnp_umem: vector write passes a queued vector read at bank %0d", bank);
  end
`endif

endmodule
