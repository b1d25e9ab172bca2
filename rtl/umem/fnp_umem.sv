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
    output logic                                                            o_fetch_idle,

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
  localparam int NUM_FETCH = 2;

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

  logic [NUM_FETCH-1:0][NUM_BANKS-1:0][FETCH_TAG_W-1:0] fetch_bank_age;
  logic [NUM_BANKS-1:0][NARROW_TAG_W-1:0] dr_age_unused;
  logic [NUM_BANKS-1:0][NARROW_TAG_W-1:0] vp_age;
  logic [NUM_FETCH-1:0][NUM_BANKS-1:0] fetch_queued;
  logic [NUM_BANKS-1:0] dr_queued_unused;
  logic [NUM_BANKS-1:0] vp_queued;
  logic [NUM_FETCH-1:0] fetch_collision;
  logic dr_collision_unused;
  logic dr_busy_unused;
  logic vp_busy_unused;
  logic [NUM_FETCH-1:0] fetch_busy;
  logic vp_collision_unused;

  // Fetch ports, indexed by their requester numbers
  logic [NUM_FETCH-1:0] fetch_valid;
  fetch_req_t [NUM_FETCH-1:0] fetch_req;
  logic [NUM_FETCH-1:0] fetch_ready;
  logic [NUM_FETCH-1:0] fetch_block_valid;
  logic [NUM_FETCH-1:0][BLOCK_WORDS_P-1:0][UMEM_WORD_W-1:0] fetch_block;
  logic [NUM_FETCH-1:0] fetch_conflict;
  logic [NUM_FETCH-1:0] fetch_dma_loss;
  logic [NUM_FETCH-1:0] gen_valid;
  logic [NUM_FETCH-1:0] gen_ready;
  logic [NUM_FETCH-1:0][BLOCK_WORDS_P-1:0][UMEM_ADDR_W-1:0] gen_addr;

  // Write buffers, each word with its bank
  typedef logic [BANK_W-1:0] bank_t;

  localparam int WB_HEAD_W = WB_WORDS_P * (BANK_W + 1);
  localparam int WB_BUFFER_W = WB_WORDS_P * (UMEM_ADDR_W + UMEM_WORD_W);
  localparam int DW_HEAD_W = DMA_PORT_WORDS * (BANK_W + 1);
  localparam int DW_BUFFER_W = DMA_PORT_WORDS * (UMEM_ADDR_W + UMEM_WORD_W);
  localparam int VP_HEAD_W = 1 + VPU_PORT_WORDS * (UMEM_ADDR_W + BANK_W + 1);
  localparam int VP_BUFFER_W = VPU_PORT_WORDS * UMEM_WORD_W;

  bank_t [WB_WORDS_P-1:0] wb_bank;
  logic wb_out_valid;
  logic wb_buffer_ready;
  logic [WB_HEAD_W-1:0] wb_head;
  logic [WB_BUFFER_W-1:0] wb_out;
  logic [WB_WORDS_P-1:0][UMEM_ADDR_W-1:0] wb_buffer_addr;
  bank_t [WB_WORDS_P-1:0] wb_buffer_bank;
  logic [WB_WORDS_P-1:0] wb_buffer_en;
  logic [WB_WORDS_P-1:0][UMEM_WORD_W-1:0] wb_buffer_data;

  bank_t [DMA_PORT_WORDS-1:0] dw_bank;
  logic dw_buffer_valid;
  logic dw_buffer_ready;
  logic [DW_HEAD_W-1:0] dw_head;
  logic [DW_BUFFER_W-1:0] dw_buffer;
  logic [DMA_PORT_WORDS-1:0][UMEM_ADDR_W-1:0] dw_buffer_addr;
  bank_t [DMA_PORT_WORDS-1:0] dw_buffer_bank;
  logic [DMA_PORT_WORDS-1:0] dw_buffer_en;
  logic [DMA_PORT_WORDS-1:0][UMEM_WORD_W-1:0] dw_buffer_data;

  bank_t [VPU_PORT_WORDS-1:0] vp_bank;
  logic vp_buffer_valid;
  logic vp_buffer_ready;
  logic [VP_HEAD_W-1:0] vp_head;
  logic [VP_BUFFER_W-1:0] vp_buffer;
  logic vp_buffer_write;
  logic [VPU_PORT_WORDS-1:0][UMEM_ADDR_W-1:0] vp_buffer_addr;
  bank_t [VPU_PORT_WORDS-1:0] vp_buffer_bank;
  logic [VPU_PORT_WORDS-1:0] vp_buffer_en;
  logic [VPU_PORT_WORDS-1:0][UMEM_WORD_W-1:0] vp_buffer_data;
  logic [1:0][VP_HEAD_W-1:0] vp_slot_head;
  logic [1:0] vp_head_slot;
  logic [1:0][VPU_PORT_WORDS-1:0][UMEM_ADDR_W-1:0] vp_slot_addr;
  bank_t [1:0][VPU_PORT_WORDS-1:0] vp_slot_bank;
  logic [1:0] vp_slot_write_unused;
  logic [1:0][VPU_PORT_WORDS-1:0] vp_slot_en_unused;
  logic [1:0][WB_HEAD_W-1:0] wb_slot_head_unused;
  logic [1:0] wb_head_slot_unused;
  logic [1:0][DW_HEAD_W-1:0] dw_slot_head_unused;
  logic [1:0] dw_head_slot_unused;

  // Bank map of the written words, ahead of the buffers so that a buffered
  // request reaches the bank arbitration without the hash
  always_comb begin
    for (int word = 0; word < WB_WORDS_P; word++) begin
      wb_bank[word] = bank_t'(fnp_umem_pkg::bank_of(i_wb_addr[word], BANK_W, ROW_W));
    end
    for (int word = 0; word < DMA_PORT_WORDS; word++) begin
      dw_bank[word] = bank_t'(fnp_umem_pkg::bank_of(i_dw_addr[word], BANK_W, ROW_W));
    end
    for (int word = 0; word < VPU_PORT_WORDS; word++) begin
      vp_bank[word] = bank_t'(fnp_umem_pkg::bank_of(i_vp_addr[word], BANK_W, ROW_W));
    end
  end

  // Reuse of the previous block, off after any write
  localparam int BLOCK_IDX_W = (BLOCK_WORDS_P > 1) ? $clog2(BLOCK_WORDS_P) : 1;
  logic write_grant;
  logic write_grant_r;
  logic [NUM_FETCH-1:0] gen_reuse;
  logic [NUM_FETCH-1:0][BLOCK_IDX_W-1:0] gen_reuse_shift;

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
  logic [NUM_FETCH-1:0] fetch_done_unused;
  logic dr_done_unused;
  logic vp_write_done_unused;
  logic [NUM_FETCH-1:0] fetch_write_allowed_unused;
  logic dr_write_allowed_unused;
  logic [NUM_FETCH-1:0][BLOCK_WORDS_P-1:0] fetch_write_hold_unused;
  logic [DMA_PORT_WORDS-1:0] dr_write_hold_unused;

  // Fetch ports A and B
  assign fetch_valid[PORT_FA] = i_fa_valid;
  assign fetch_valid[PORT_FB] = i_fb_valid;
  assign fetch_req[PORT_FA] = i_fa_req;
  assign fetch_req[PORT_FB] = i_fb_req;
  assign o_fa_ready = fetch_ready[PORT_FA];
  assign o_fb_ready = fetch_ready[PORT_FB];
  assign o_fa_block_valid = fetch_block_valid[PORT_FA];
  assign o_fb_block_valid = fetch_block_valid[PORT_FB];
  assign o_fa_block = fetch_block[PORT_FA];
  assign o_fb_block = fetch_block[PORT_FB];
  assign o_fa_conflict = fetch_conflict[PORT_FA];
  assign o_fb_conflict = fetch_conflict[PORT_FB];
  assign o_fa_dma_loss = fetch_dma_loss[PORT_FA];
  assign o_fb_dma_loss = fetch_dma_loss[PORT_FB];

  for (genvar fetch = 0; fetch < NUM_FETCH; fetch++) begin : g_fetch
    fnp_umem_fetch_gen #(
        .BLOCK_WORDS_P(BLOCK_WORDS_P)
    ) u_gen (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_valid      (fetch_valid[fetch]),
        .o_ready      (fetch_ready[fetch]),
        .i_req        (fetch_req[fetch]),
        .o_valid      (gen_valid[fetch]),
        .i_ready      (gen_ready[fetch]),
        .o_addr       (gen_addr[fetch]),
        .o_reuse      (gen_reuse[fetch]),
        .o_reuse_shift(gen_reuse_shift[fetch]),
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
    ) u_port (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_valid        (gen_valid[fetch]),
        .o_ready        (gen_ready[fetch]),
        .i_addr         (gen_addr[fetch]),
        .i_en           ('1),
        .i_reuse        (gen_reuse[fetch]),
        .i_reuse_shift  (gen_reuse_shift[fetch]),
        .o_write_allowed(fetch_write_allowed_unused[fetch]),
        .i_write_accept (1'b0),
        .i_write_slot   ('0),
        .i_write_addr   ('0),
        .i_write_bank   ('0),
        .o_write_hold   (fetch_write_hold_unused[fetch]),
        .o_data_valid   (fetch_block_valid[fetch]),
        .o_data         (fetch_block[fetch]),
        .o_done         (fetch_done_unused[fetch]),
        .o_collision    (fetch_collision[fetch]),
        .o_busy         (fetch_busy[fetch]),
        .o_bank_req     (port_req[fetch]),
        .o_bank_row     (port_row[fetch]),
        .o_bank_age     (fetch_bank_age[fetch]),
        .o_bank_queued  (fetch_queued[fetch]),
        .i_bank_grant   (port_grant[fetch]),
        .i_bank_rdata   (bank_rdata)
    );

    assign port_we[fetch] = '0;
    assign port_wdata[fetch] = '0;
  end

  // Writeback buffer. Words of one request can share a bank, and the port
  // writes them one after another.
  fnp_umem_write_buffer #(
      .HEAD_W   (WB_HEAD_W),
      .PAYLOAD_W(WB_BUFFER_W)
  ) u_wb_buffer (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (i_wb_valid),
      .o_ready    (o_wb_ready),
      .i_head     ({wb_bank, i_wb_en}),
      .i_payload  ({i_wb_addr, i_wb_data}),
      .o_valid    (wb_out_valid),
      .i_ready    (wb_buffer_ready),
      .o_head     (wb_head),
      .o_payload  (wb_out),
      .o_slot_head(wb_slot_head_unused),
      .o_head_slot(wb_head_slot_unused)
  );

  assign {wb_buffer_bank, wb_buffer_en}   = wb_head;
  assign {wb_buffer_addr, wb_buffer_data} = wb_out;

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
      .i_bank      (wb_buffer_bank),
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
      .i_write_slot   ('0),
      .i_write_addr   ('0),
      .i_write_bank   ('0),
      .o_write_hold   (dr_write_hold_unused),
      .o_data_valid   (o_dr_data_valid),
      .o_data         (o_dr_data),
      .o_done         (dr_done_unused),
      .o_collision    (dr_collision_unused),
      .o_busy         (dr_busy_unused),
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
  fnp_umem_write_buffer #(
      .HEAD_W   (DW_HEAD_W),
      .PAYLOAD_W(DW_BUFFER_W)
  ) u_dw_buffer (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (i_dw_valid),
      .o_ready    (o_dw_ready),
      .i_head     ({dw_bank, i_dw_en}),
      .i_payload  ({i_dw_addr, i_dw_data}),
      .o_valid    (dw_buffer_valid),
      .i_ready    (dw_buffer_ready),
      .o_head     (dw_head),
      .o_payload  (dw_buffer),
      .o_slot_head(dw_slot_head_unused),
      .o_head_slot(dw_head_slot_unused)
  );

  assign {dw_buffer_bank, dw_buffer_en}   = dw_head;
  assign {dw_buffer_addr, dw_buffer_data} = dw_buffer;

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
      .i_bank      (dw_buffer_bank),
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
  // queued. The addresses ride with the head fields, since the row check
  // and the read side both start from them.
  fnp_umem_write_buffer #(
      .HEAD_W   (VP_HEAD_W),
      .PAYLOAD_W(VP_BUFFER_W)
  ) u_vp_buffer (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (i_vp_valid),
      .o_ready    (o_vp_ready),
      .i_head     ({i_vp_write, i_vp_addr, vp_bank, i_vp_en}),
      .i_payload  (i_vp_data),
      .o_valid    (vp_buffer_valid),
      .i_ready    (vp_buffer_ready),
      .o_head     (vp_head),
      .o_payload  (vp_buffer),
      .o_slot_head(vp_slot_head),
      .o_head_slot(vp_head_slot)
  );

  assign {vp_buffer_write, vp_buffer_addr, vp_buffer_bank, vp_buffer_en} = vp_head;
  assign vp_buffer_data = vp_buffer;

  // The row check reads both slots, each from its own registers
  for (genvar slot = 0; slot < 2; slot++) begin : g_vp_slot
    assign {vp_slot_write_unused[slot], vp_slot_addr[slot], vp_slot_bank[slot],
            vp_slot_en_unused[slot]} = vp_slot_head[slot];
  end

  assign vp_read_valid   = vp_buffer_valid && !vp_buffer_write;
  assign vp_write_valid  = vp_buffer_valid && vp_buffer_write && vp_write_allowed;
  assign vp_buffer_ready = vp_buffer_write ? vp_write_ready : vp_read_ready;

  fnp_umem_read_port #(
      .NUM_BANKS  (NUM_BANKS),
      .BANK_WORDS (BANK_WORDS),
      .WORDS      (VPU_PORT_WORDS),
      .TAGS       (NARROW_TAGS),
      .QUEUE_DEPTH(NARROW_QUEUE_DEPTH),
      .WAYS       (NARROW_WAYS),
      .LANES      (NARROW_LANES),
      .HAS_WRITE  (1'b1),
      .WRITE_SLOTS(2)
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
      .i_write_slot   (vp_head_slot),
      .i_write_addr   (vp_slot_addr),
      .i_write_bank   (vp_slot_bank),
      .o_write_hold   (vp_write_hold),
      .o_data_valid   (o_vp_data_valid),
      .o_data         (o_vp_data),
      .o_done         (o_vp_done),
      .o_collision    (vp_collision_unused),
      .o_busy         (vp_busy_unused),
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
      .i_bank      (vp_buffer_bank),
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

    assign fetch_age[PORT_FA] = fetch_bank_age[PORT_FA][bank];
    assign fetch_age[PORT_FB] = fetch_bank_age[PORT_FB][bank];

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
  logic [NUM_BANKS-1:0] dma_won;

  assign dma_won = port_grant[PORT_DR] | port_grant[PORT_DW];

  for (genvar fetch = 0; fetch < NUM_FETCH; fetch++) begin : g_fetch_flags
    logic [NUM_BANKS-1:0] lost;
    logic conflict_r;
    logic dma_loss_r;

    assign lost = fetch_queued[fetch] & ~port_grant[fetch];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        conflict_r <= 1'b0;
        dma_loss_r <= 1'b0;
      end else begin
        conflict_r <= (lost != '0) || fetch_collision[fetch];
        dma_loss_r <= (lost & dma_won) != '0;
      end
    end

    assign fetch_conflict[fetch] = conflict_r;
    assign fetch_dma_loss[fetch] = dma_loss_r;
  end

  // Fetch idle
  // A request taken in this cycle counts as busy, so that the flag is never
  // high while a block it asked for can still come out.
  logic [NUM_FETCH-1:0] fetch_accept;
  logic fetch_idle_r;

  assign fetch_accept = fetch_valid & fetch_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_idle_r <= 1'b1;
    end else begin
      fetch_idle_r <= (fetch_accept | gen_valid | ~fetch_ready | fetch_busy) == '0;
    end
  end

  assign o_fetch_idle = fetch_idle_r;

  // Keep the one-way outputs of the shared port modules visible to lint as
  // intentionally unused
  logic unused_ok;
  assign unused_ok = ^{fetch_done_unused, dr_done_unused, vp_write_done_unused,
                       fetch_write_allowed_unused, dr_write_allowed_unused,
                       fetch_write_hold_unused, dr_write_hold_unused,
                       dr_age_unused, dr_queued_unused, dr_collision_unused,
                       vp_collision_unused, dr_busy_unused, vp_busy_unused,
                       vp_slot_write_unused, vp_slot_en_unused, wb_slot_head_unused,
                       wb_head_slot_unused, dw_slot_head_unused, dw_head_slot_unused};

`ifndef SYNTHESIS
  // Checks
  initial begin
    if (NUM_BANKS < 2 || (1 << BANK_W) != NUM_BANKS || BANK_W + ROW_W > UMEM_ADDR_W) begin
      $fatal(1, "fnp_umem: %0d banks of %0d words do not fit the bank map", NUM_BANKS, BANK_WORDS);
    end
  end

  int cycles_since_reset;

  fnp_cycles_since_reset u_since_reset (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_cycles(cycles_since_reset)
  );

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
      i_wb_valid && !o_wb_ready ##1 cycles_since_reset >= 1 |-> i_abort || (i_wb_valid && $stable(
      {i_wb_addr, i_wb_en, i_wb_data}
  )))
  else $error("fnp_umem: writeback request dropped or changed before it was taken");

  a_dw_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dw_valid && !o_dw_ready ##1 cycles_since_reset >= 1 |-> i_abort || (i_dw_valid && $stable(
      {i_dw_addr, i_dw_en, i_dw_data}
  )))
  else $error("fnp_umem: DMA write request dropped or changed before it was taken");

  a_vp_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_vp_valid && !o_vp_ready ##1 cycles_since_reset >= 1 |-> i_abort || (i_vp_valid && $stable(
      {i_vp_write, i_vp_addr, i_vp_en, i_vp_data}
  )))
  else $error("fnp_umem: vector request dropped or changed before it was taken");

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_vp_check
    a_vp_write_behind_reads :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        vp_take_write[bank] && vp_queued[bank] |-> vp_write_row[bank] != vp_read_row[bank])
    else $error("fnp_umem: vector write passes a queued vector read at bank %0d", bank);
  end

  // Fetch blocks after idle
  logic fetch_idle_held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_idle_held_r <= 1'b0;
    end else begin
      fetch_idle_held_r <= (o_fetch_idle || fetch_idle_held_r) && fetch_accept == '0;
    end
  end

  a_no_block_after_fetch_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fetch_idle || fetch_idle_held_r |-> fetch_block_valid == '0)
  else $error("fnp_umem: fetch block after the fetch ports were idle, with no request since");
`endif

endmodule
