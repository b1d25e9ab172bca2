// Unified memory: XOR-hashed banks shared by six requesters
//
// Each requester splits its request into words, maps every word to its bank
// and queues it there. Every bank grants one queue head a cycle round-robin,
// and each requester collects its finished words in order. Read data and
// write done pulses come six cycles after a request that meets no conflict.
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
    input  logic                                                      i_wb_valid,
    input  logic [fnp_pkg::UMEM_ADDR_W-1:0]                           i_wb_addr,
    input  logic [           NUM_BANKS-1:0]                           i_wb_en,
    input  logic [           NUM_BANKS-1:0][fnp_pkg::UMEM_WORD_W-1:0] i_wb_data,
    output logic                                                      o_wb_ready,
    output logic                                                      o_wb_done,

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

  // Requesters in arbiter order
  localparam int NUM_PORTS = 6;
  localparam int PORT_FA = 0;
  localparam int PORT_FB = 1;
  localparam int PORT_WB = 2;
  localparam int PORT_DR = 3;
  localparam int PORT_DW = 4;
  localparam int PORT_VP = 5;

  // Queue and tracking depths
  localparam int FETCH_QUEUE_DEPTH = 16;
  localparam int FETCH_TRACK_DEPTH = 32;
  localparam int NARROW_QUEUE_DEPTH = 2;
  localparam int NARROW_TRACK_DEPTH = 4;

  // Words of one request that can enter or leave a bank queue in one cycle.
  // Four covers the worst aligned block of the bank map.
  localparam int FETCH_WAYS = 4;
  localparam int NARROW_WAYS = 2;

  typedef logic [ROW_W-1:0] row_t;
  typedef logic [UMEM_WORD_W-1:0] word_t;

  // Port side of every bank, indexed [port][bank]
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0] port_req;
  row_t [NUM_PORTS-1:0][NUM_BANKS-1:0] port_row;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0] port_we;
  word_t [NUM_PORTS-1:0][NUM_BANKS-1:0] port_wdata;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0] port_grant;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0] port_fill;
  word_t [NUM_BANKS-1:0] bank_rdata;

  logic [NUM_PORTS-1:0] port_collision;

  // Fetch address stages
  logic fa_gen_valid;
  logic fa_gen_ready;
  logic [BLOCK_WORDS_P-1:0][UMEM_ADDR_W-1:0] fa_gen_addr;
  logic fb_gen_valid;
  logic fb_gen_ready;
  logic [BLOCK_WORDS_P-1:0][UMEM_ADDR_W-1:0] fb_gen_addr;

  logic [WB_WORDS_P-1:0][UMEM_ADDR_W-1:0] wb_addr;

  // Unused completions of one-way ports
  logic fa_done_unused;
  logic fb_done_unused;
  logic wb_data_valid_unused;
  logic dr_done_unused;
  logic dw_data_valid_unused;
  logic [WB_WORDS_P-1:0][UMEM_WORD_W-1:0] wb_data_unused;
  logic [DMA_PORT_WORDS-1:0][UMEM_WORD_W-1:0] dw_data_unused;

  // Fetch A
  fnp_umem_fetch_gen #(
      .BLOCK_WORDS_P(BLOCK_WORDS_P)
  ) u_fa_gen (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_fa_valid),
      .o_ready(o_fa_ready),
      .i_req  (i_fa_req),
      .o_valid(fa_gen_valid),
      .i_ready(fa_gen_ready),
      .o_addr (fa_gen_addr)
  );

  fnp_umem_port #(
      .NUM_BANKS  (NUM_BANKS),
      .BANK_WORDS (BANK_WORDS),
      .WORDS      (BLOCK_WORDS_P),
      .QUEUE_DEPTH(FETCH_QUEUE_DEPTH),
      .WAYS       (FETCH_WAYS),
      .TRACK_DEPTH(FETCH_TRACK_DEPTH),
      .WAIT_PORTS (NUM_PORTS),
      .HAS_READ   (1'b1),
      .HAS_WRITE  (1'b0)
  ) u_fa_port (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (fa_gen_valid),
      .o_ready     (fa_gen_ready),
      .i_write     (1'b0),
      .i_addr      (fa_gen_addr),
      .i_en        ('1),
      .i_wdata     ('0),
      .o_data_valid(o_fa_block_valid),
      .o_data      (o_fa_block),
      .o_done      (fa_done_unused),
      .o_collision (port_collision[PORT_FA]),
      .o_bank_req  (port_req[PORT_FA]),
      .o_bank_row  (port_row[PORT_FA]),
      .o_bank_we   (port_we[PORT_FA]),
      .o_bank_wdata(port_wdata[PORT_FA]),
      .i_bank_grant(port_grant[PORT_FA]),
      .i_bank_fill (port_fill[PORT_FA]),
      .i_bank_rdata(bank_rdata)
  );

  // Fetch B
  fnp_umem_fetch_gen #(
      .BLOCK_WORDS_P(BLOCK_WORDS_P)
  ) u_fb_gen (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_fb_valid),
      .o_ready(o_fb_ready),
      .i_req  (i_fb_req),
      .o_valid(fb_gen_valid),
      .i_ready(fb_gen_ready),
      .o_addr (fb_gen_addr)
  );

  fnp_umem_port #(
      .NUM_BANKS  (NUM_BANKS),
      .BANK_WORDS (BANK_WORDS),
      .WORDS      (BLOCK_WORDS_P),
      .QUEUE_DEPTH(FETCH_QUEUE_DEPTH),
      .WAYS       (FETCH_WAYS),
      .TRACK_DEPTH(FETCH_TRACK_DEPTH),
      .WAIT_PORTS (NUM_PORTS),
      .HAS_READ   (1'b1),
      .HAS_WRITE  (1'b0)
  ) u_fb_port (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (fb_gen_valid),
      .o_ready     (fb_gen_ready),
      .i_write     (1'b0),
      .i_addr      (fb_gen_addr),
      .i_en        ('1),
      .i_wdata     ('0),
      .o_data_valid(o_fb_block_valid),
      .o_data      (o_fb_block),
      .o_done      (fb_done_unused),
      .o_collision (port_collision[PORT_FB]),
      .o_bank_req  (port_req[PORT_FB]),
      .o_bank_row  (port_row[PORT_FB]),
      .o_bank_we   (port_we[PORT_FB]),
      .o_bank_wdata(port_wdata[PORT_FB]),
      .i_bank_grant(port_grant[PORT_FB]),
      .i_bank_fill (port_fill[PORT_FB]),
      .i_bank_rdata(bank_rdata)
  );

  // Writeback, word k at the first address plus k
  for (genvar word = 0; word < WB_WORDS_P; word++) begin : g_wb_addr
    assign wb_addr[word] = i_wb_addr + UMEM_ADDR_W'(word);
  end

  fnp_umem_port #(
      .NUM_BANKS  (NUM_BANKS),
      .BANK_WORDS (BANK_WORDS),
      .WORDS      (WB_WORDS_P),
      .QUEUE_DEPTH(NARROW_QUEUE_DEPTH),
      .WAYS       (NARROW_WAYS),
      .TRACK_DEPTH(NARROW_TRACK_DEPTH),
      .WAIT_PORTS (NUM_PORTS),
      .HAS_READ   (1'b0),
      .HAS_WRITE  (1'b1)
  ) u_wb_port (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (i_wb_valid),
      .o_ready     (o_wb_ready),
      .i_write     (1'b1),
      .i_addr      (wb_addr),
      .i_en        (i_wb_en),
      .i_wdata     (i_wb_data),
      .o_data_valid(wb_data_valid_unused),
      .o_data      (wb_data_unused),
      .o_done      (o_wb_done),
      .o_collision (port_collision[PORT_WB]),
      .o_bank_req  (port_req[PORT_WB]),
      .o_bank_row  (port_row[PORT_WB]),
      .o_bank_we   (port_we[PORT_WB]),
      .o_bank_wdata(port_wdata[PORT_WB]),
      .i_bank_grant(port_grant[PORT_WB]),
      .i_bank_fill (port_fill[PORT_WB]),
      .i_bank_rdata(bank_rdata)
  );

  // DMA read
  fnp_umem_port #(
      .NUM_BANKS  (NUM_BANKS),
      .BANK_WORDS (BANK_WORDS),
      .WORDS      (DMA_PORT_WORDS),
      .QUEUE_DEPTH(NARROW_QUEUE_DEPTH),
      .WAYS       (NARROW_WAYS),
      .TRACK_DEPTH(NARROW_TRACK_DEPTH),
      .WAIT_PORTS (NUM_PORTS),
      .HAS_READ   (1'b1),
      .HAS_WRITE  (1'b0)
  ) u_dr_port (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (i_dr_valid),
      .o_ready     (o_dr_ready),
      .i_write     (1'b0),
      .i_addr      (i_dr_addr),
      .i_en        (i_dr_en),
      .i_wdata     ('0),
      .o_data_valid(o_dr_data_valid),
      .o_data      (o_dr_data),
      .o_done      (dr_done_unused),
      .o_collision (port_collision[PORT_DR]),
      .o_bank_req  (port_req[PORT_DR]),
      .o_bank_row  (port_row[PORT_DR]),
      .o_bank_we   (port_we[PORT_DR]),
      .o_bank_wdata(port_wdata[PORT_DR]),
      .i_bank_grant(port_grant[PORT_DR]),
      .i_bank_fill (port_fill[PORT_DR]),
      .i_bank_rdata(bank_rdata)
  );

  // DMA write
  fnp_umem_port #(
      .NUM_BANKS  (NUM_BANKS),
      .BANK_WORDS (BANK_WORDS),
      .WORDS      (DMA_PORT_WORDS),
      .QUEUE_DEPTH(NARROW_QUEUE_DEPTH),
      .WAYS       (NARROW_WAYS),
      .TRACK_DEPTH(NARROW_TRACK_DEPTH),
      .WAIT_PORTS (NUM_PORTS),
      .HAS_READ   (1'b0),
      .HAS_WRITE  (1'b1)
  ) u_dw_port (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (i_dw_valid),
      .o_ready     (o_dw_ready),
      .i_write     (1'b1),
      .i_addr      (i_dw_addr),
      .i_en        (i_dw_en),
      .i_wdata     (i_dw_data),
      .o_data_valid(dw_data_valid_unused),
      .o_data      (dw_data_unused),
      .o_done      (o_dw_done),
      .o_collision (port_collision[PORT_DW]),
      .o_bank_req  (port_req[PORT_DW]),
      .o_bank_row  (port_row[PORT_DW]),
      .o_bank_we   (port_we[PORT_DW]),
      .o_bank_wdata(port_wdata[PORT_DW]),
      .i_bank_grant(port_grant[PORT_DW]),
      .i_bank_fill (port_fill[PORT_DW]),
      .i_bank_rdata(bank_rdata)
  );

  // Vector unit
  fnp_umem_port #(
      .NUM_BANKS  (NUM_BANKS),
      .BANK_WORDS (BANK_WORDS),
      .WORDS      (VPU_PORT_WORDS),
      .QUEUE_DEPTH(NARROW_QUEUE_DEPTH),
      .WAYS       (NARROW_WAYS),
      .TRACK_DEPTH(NARROW_TRACK_DEPTH),
      .WAIT_PORTS (NUM_PORTS),
      .HAS_READ   (1'b1),
      .HAS_WRITE  (1'b1)
  ) u_vp_port (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (i_vp_valid),
      .o_ready     (o_vp_ready),
      .i_write     (i_vp_write),
      .i_addr      (i_vp_addr),
      .i_en        (i_vp_en),
      .i_wdata     (i_vp_data),
      .o_data_valid(o_vp_data_valid),
      .o_data      (o_vp_data),
      .o_done      (o_vp_done),
      .o_collision (port_collision[PORT_VP]),
      .o_bank_req  (port_req[PORT_VP]),
      .o_bank_row  (port_row[PORT_VP]),
      .o_bank_we   (port_we[PORT_VP]),
      .o_bank_wdata(port_wdata[PORT_VP]),
      .i_bank_grant(port_grant[PORT_VP]),
      .i_bank_fill (port_fill[PORT_VP]),
      .i_bank_rdata(bank_rdata)
  );

  // Banks
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    logic  [NUM_PORTS-1:0] req;
    row_t  [NUM_PORTS-1:0] row;
    logic  [NUM_PORTS-1:0] we;
    word_t [NUM_PORTS-1:0] wdata;
    logic  [NUM_PORTS-1:0] grant;
    logic  [NUM_PORTS-1:0] fill;

    for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
      assign req[port] = port_req[port][bank];
      assign row[port] = port_row[port][bank];
      assign we[port] = port_we[port][bank];
      assign wdata[port] = port_wdata[port][bank];
      assign port_grant[port][bank] = grant[port];
      assign port_fill[port][bank] = fill[port];
    end

    fnp_umem_bank #(
        .NUM_PORTS (NUM_PORTS),
        .BANK_WORDS(BANK_WORDS),
        .DATA_W    (UMEM_WORD_W)
    ) u_bank (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_req  (req),
        .i_row  (row),
        .i_we   (we),
        .i_wdata(wdata),
        .o_grant(grant),
        .o_fill (fill),
        .o_rdata(bank_rdata[bank]),
        .i_abort(i_abort)
    );
  end

  // Lost banks of the fetch ports, own collisions included
  logic [NUM_BANKS-1:0] fa_lost;
  logic [NUM_BANKS-1:0] fb_lost;
  logic [NUM_BANKS-1:0] dma_won;
  logic fa_conflict_r;
  logic fa_dma_loss_r;
  logic fb_conflict_r;
  logic fb_dma_loss_r;

  assign fa_lost = port_req[PORT_FA] & ~port_grant[PORT_FA];
  assign fb_lost = port_req[PORT_FB] & ~port_grant[PORT_FB];
  assign dma_won = port_grant[PORT_DR] | port_grant[PORT_DW];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fa_conflict_r <= 1'b0;
      fa_dma_loss_r <= 1'b0;
      fb_conflict_r <= 1'b0;
      fb_dma_loss_r <= 1'b0;
    end else begin
      fa_conflict_r <= (fa_lost != '0) || port_collision[PORT_FA];
      fa_dma_loss_r <= (fa_lost & dma_won) != '0;
      fb_conflict_r <= (fb_lost != '0) || port_collision[PORT_FB];
      fb_dma_loss_r <= (fb_lost & dma_won) != '0;
    end
  end

  assign o_fa_conflict = fa_conflict_r;
  assign o_fa_dma_loss = fa_dma_loss_r;
  assign o_fb_conflict = fb_conflict_r;
  assign o_fb_dma_loss = fb_dma_loss_r;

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

  a_fetch_no_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (port_we[PORT_FA] & port_req[PORT_FA]) == '0 && (port_we[PORT_FB] & port_req[PORT_FB]) == '0)
  else $error("fnp_umem: fetch port presents a write");

  a_write_ports_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (port_req[PORT_WB] & ~port_we[PORT_WB]) == '0 && (port_req[PORT_DW] & ~port_we[PORT_DW]) == '0)
  else $error("fnp_umem: write port presents a read");
`endif

  // Keep the one-way completions visible to lint as intentionally unused
  logic unused_ok;
  assign unused_ok = ^{fa_done_unused, fb_done_unused, wb_data_valid_unused, dr_done_unused,
                       dw_data_valid_unused, wb_data_unused, dw_data_unused};

endmodule
