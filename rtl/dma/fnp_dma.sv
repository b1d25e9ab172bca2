// DMA engine: 4-D strided loads and stores between DRAM and the unified memory
//
// Each queue walks its command into rows and its rows into AXI bursts, which
// run on across rows that follow each other in DRAM. Loads share the read IDs
// and the landing buffer with command fetches and are realigned into whole
// word pairs for the umem write port. Stores read word pairs, realign them
// into DRAM beats with byte strobes and complete on the last write response.
// Abort resets the command side at once and keeps only what is needed to
// retire the AXI transactions already started and to report every error
// response taken up to the cycle in which abort arrives.
module fnp_dma
  import fnp_pkg::*;
  import fnp_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // AXI write address
    output logic       [ AXI_ID_W-1:0] o_awid,
    output dram_addr_t                 o_awaddr,
    output logic       [AXI_LEN_W-1:0] o_awlen,
    output logic       [          2:0] o_awsize,
    output logic       [          1:0] o_awburst,
    output logic       [          3:0] o_awcache,
    output logic       [          2:0] o_awprot,
    output logic                       o_awvalid,
    input  logic                       i_awready,

    // AXI write data
    output logic [AXI_DATA_W-1:0] o_wdata,
    output logic [AXI_STRB_W-1:0] o_wstrb,
    output logic                  o_wlast,
    output logic                  o_wvalid,
    input  logic                  i_wready,

    // AXI write response
    input  logic [AXI_ID_W-1:0] i_bid,
    input  logic [         1:0] i_bresp,
    input  logic                i_bvalid,
    output logic                o_bready,

    // AXI read address
    output logic       [ AXI_ID_W-1:0] o_arid,
    output dram_addr_t                 o_araddr,
    output logic       [AXI_LEN_W-1:0] o_arlen,
    output logic       [          2:0] o_arsize,
    output logic       [          1:0] o_arburst,
    output logic       [          3:0] o_arcache,
    output logic       [          2:0] o_arprot,
    output logic                       o_arvalid,
    input  logic                       i_arready,

    // AXI read data
    input  logic [  AXI_ID_W-1:0] i_rid,
    input  logic [AXI_DATA_W-1:0] i_rdata,
    input  logic [           1:0] i_rresp,
    input  logic                  i_rlast,
    input  logic                  i_rvalid,
    output logic                  o_rready,

    // Command fetch
    input  logic                        i_fetch_valid,
    input  dram_addr_t                  i_fetch_addr,
    input  logic       [           2:0] i_fetch_count,
    output logic                        o_fetch_ready,
    output logic                        o_fetch_data_valid,
    output logic       [AXI_DATA_W-1:0] o_fetch_data,
    output logic       [           1:0] o_fetch_data_resp,
    output logic                        o_fetch_data_last,
    input  logic                        i_fetch_data_ready,

    // Load and store queues
    input  logic     i_load_valid,
    input  dma_cmd_t i_load_cmd,
    output logic     o_load_ready,
    input  logic     i_store_valid,
    input  dma_cmd_t i_store_cmd,
    output logic     o_store_ready,

    // Completion and errors
    output logic             o_load_done,
    output sb_tag_t          o_load_done_tag,
    output logic             o_store_done,
    output sb_tag_t          o_store_done_tag,
    output logic             o_err,
    output logic       [1:0] o_err_resp,
    output cmd_index_t       o_err_index,

    // Unified-memory write port
    output logic                                             o_uw_valid,
    output umem_addr_t [DMA_PORT_WORDS-1:0]                  o_uw_addr,
    output logic       [DMA_PORT_WORDS-1:0]                  o_uw_en,
    output logic       [DMA_PORT_WORDS-1:0][UMEM_WORD_W-1:0] o_uw_data,
    input  logic                                             i_uw_ready,
    input  logic                                             i_uw_done,

    // Unified-memory read port
    output logic                                             o_ur_valid,
    output umem_addr_t [DMA_PORT_WORDS-1:0]                  o_ur_addr,
    output logic       [DMA_PORT_WORDS-1:0]                  o_ur_en,
    input  logic                                             i_ur_ready,
    input  logic                                             i_ur_data_valid,
    input  logic       [DMA_PORT_WORDS-1:0][UMEM_WORD_W-1:0] i_ur_data,

    input  logic i_abort,
    output logic o_quiet
);

  localparam int unsigned INFO_DEPTH = DMA_CMDS;
  localparam int unsigned LOAD_ROWS = 32;
  localparam int unsigned STORE_ROWS = 32;
  localparam int unsigned ERR_DEPTH = 4;
  localparam int unsigned ERR_COUNT_W = $clog2(ERR_DEPTH + 1);

  // Load readers: realigner, splitter. Store readers: realigner, umem reads, splitter.
  localparam int unsigned LOAD_READERS = 2;
  localparam int unsigned STORE_READERS = 3;
  localparam int unsigned ALIGN_READER = 0;
  localparam int unsigned UMEM_READER = 1;
  localparam int unsigned LOAD_SPLIT_READER = 1;
  localparam int unsigned STORE_SPLIT_READER = 2;

  typedef struct packed {
    logic [1:0] resp;
    cmd_index_t index;
  } err_entry_t;

  // Abort flush: everything that holds no AXI state restarts empty
  logic abort_r;
  logic flush_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abort_r <= 1'b0;
    end else begin
      abort_r <= i_abort;
    end
  end

  assign flush_rst_n = i_rst_n && !abort_r;

  // Load command intake: tags in order for completion, and indices by
  // command number for error reports
  logic load_info_ready;
  logic load_info_valid;
  logic load_info_next;
  sb_tag_t load_info_tag;
  logic load_walk_ready;
  logic load_take;
  logic [$clog2(INFO_DEPTH+1)-1:0] load_info_count;

  assign o_load_ready = load_walk_ready && load_info_ready && !i_abort && i_rst_n;
  assign load_take = i_load_valid && o_load_ready;

  fnp_fifo #(
      .DEPTH(INFO_DEPTH),
      .WIDTH($bits(sb_tag_t))
  ) u_load_info (
      .i_clk  (i_clk),
      .i_rst_n(flush_rst_n),
      .i_valid(load_take),
      .o_ready(load_info_ready),
      .i_data (i_load_cmd.tag),
      .o_valid(load_info_valid),
      .i_ready(load_info_next),
      .o_data (load_info_tag),
      .o_count(load_info_count)
  );

  // A command's index stays in its entry while the command is in the info
  // FIFO, which is as long as any of its read slots is in use. Abort takes no
  // command, so the entries outlive the flush until the slots have drained.
  cmd_seq_t   load_seq_r;
  cmd_index_t load_index_r[DMA_CMDS];

  always_ff @(posedge i_clk) begin
    if (!flush_rst_n) begin
      load_seq_r <= '0;
    end else if (load_take) begin
      load_seq_r <= load_seq_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_take) begin
      load_index_r[load_seq_r] <= i_load_cmd.index;
    end
  end

  logic load_row_valid;
  logic load_row_ready;
  dma_row_t load_row;
  logic load_walk_idle;

  fnp_dma_walk u_load_walk (
      .i_clk      (i_clk),
      .i_rst_n    (flush_rst_n),
      .i_cmd_valid(i_load_valid && load_info_ready && !i_abort),
      .o_cmd_ready(load_walk_ready),
      .i_cmd      (i_load_cmd.xfer),
      .o_row_valid(load_row_valid),
      .i_row_ready(load_row_ready),
      .o_row      (load_row),
      .o_idle     (load_walk_idle)
  );

  logic [LOAD_READERS-1:0] load_rows_valid;
  logic [LOAD_READERS-1:0] load_rows_next;
  dma_row_t [LOAD_READERS-1:0] load_rows;
  logic load_rows_empty;

  fnp_dma_row_queue #(
      .DEPTH  (LOAD_ROWS),
      .WIDTH  ($bits(dma_row_t)),
      .READERS(LOAD_READERS)
  ) u_load_rows (
      .i_clk  (i_clk),
      .i_rst_n(flush_rst_n),
      .i_valid(load_row_valid),
      .o_ready(load_row_ready),
      .i_data (load_row),
      .o_valid(load_rows_valid),
      .i_next (load_rows_next),
      .o_data (load_rows),
      .o_empty(load_rows_empty)
  );

  logic load_burst_valid;
  logic load_burst_ready;
  dram_addr_t load_burst_addr;
  logic [AXI_LEN_W-1:0] load_burst_len;
  cmd_seq_t load_burst_seq;
  logic load_split_idle;

  fnp_dma_split #(
      .MAX_BEATS(AXI_READ_BURST_MAX)
  ) u_load_split (
      .i_clk        (i_clk),
      .i_rst_n      (flush_rst_n),
      .i_row_valid  (load_rows_valid[LOAD_SPLIT_READER]),
      .o_row_next   (load_rows_next[LOAD_SPLIT_READER]),
      .i_row        (load_rows[LOAD_SPLIT_READER]),
      .o_burst_valid(load_burst_valid),
      .i_burst_ready(load_burst_ready),
      .o_burst_addr (load_burst_addr),
      .o_burst_len  (load_burst_len),
      .o_burst_seq  (load_burst_seq),
      .o_idle       (load_split_idle)
  );

  // Read side
  logic beat_valid;
  logic beat_ready;
  logic [AXI_DATA_W-1:0] beat_data;
  logic [1:0] beat_resp;
  logic beat_fetch;
  logic beat_last;
  logic read_err_valid;
  logic [1:0] read_err_resp;
  cmd_seq_t read_err_seq;
  logic read_idle;

  fnp_dma_read u_read (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush_rst_n(flush_rst_n),
      .i_abort      (i_abort),
      .i_fetch_valid(i_fetch_valid),
      .i_fetch_addr (i_fetch_addr),
      .i_fetch_count(i_fetch_count),
      .o_fetch_ready(o_fetch_ready),
      .i_burst_valid(load_burst_valid),
      .o_burst_ready(load_burst_ready),
      .i_burst_addr (load_burst_addr),
      .i_burst_len  (load_burst_len),
      .i_burst_seq  (load_burst_seq),
      .o_arid       (o_arid),
      .o_araddr     (o_araddr),
      .o_arlen      (o_arlen),
      .o_arsize     (o_arsize),
      .o_arburst    (o_arburst),
      .o_arcache    (o_arcache),
      .o_arprot     (o_arprot),
      .o_arvalid    (o_arvalid),
      .i_arready    (i_arready),
      .i_rid        (i_rid),
      .i_rdata      (i_rdata),
      .i_rresp      (i_rresp),
      .i_rlast      (i_rlast),
      .i_rvalid     (i_rvalid),
      .o_rready     (o_rready),
      .o_beat_valid (beat_valid),
      .i_beat_ready (beat_ready),
      .o_beat_data  (beat_data),
      .o_beat_resp  (beat_resp),
      .o_beat_fetch (beat_fetch),
      .o_beat_last  (beat_last),
      .o_err_valid  (read_err_valid),
      .o_err_resp   (read_err_resp),
      .o_err_seq    (read_err_seq),
      .o_idle       (read_idle)
  );

  // Fetch beats go straight to the command fetcher, also under abort, so that
  // it sees the error responses taken before the abort. Load beats are
  // dropped once the flush has emptied the realigner.
  logic load_beat_ready;

  assign o_fetch_data_valid = beat_valid && beat_fetch;
  assign o_fetch_data = beat_data;
  assign o_fetch_data_resp = beat_resp;
  assign o_fetch_data_last = beat_last;
  assign beat_ready = beat_fetch ? i_fetch_data_ready : (load_beat_ready || abort_r);

  // Load realigner
  logic load_align_idle;

  fnp_dma_load_align u_load_align (
      .i_clk       (i_clk),
      .i_rst_n     (flush_rst_n),
      .i_abort     (i_abort),
      .i_row_valid (load_rows_valid[ALIGN_READER]),
      .o_row_next  (load_rows_next[ALIGN_READER]),
      .i_row       (load_rows[ALIGN_READER]),
      .i_info_valid(load_info_valid),
      .o_info_next (load_info_next),
      .i_info_tag  (load_info_tag),
      .i_beat_valid(beat_valid && !beat_fetch),
      .o_beat_ready(load_beat_ready),
      .i_beat_data (beat_data),
      .o_uw_valid  (o_uw_valid),
      .o_uw_addr   (o_uw_addr),
      .o_uw_en     (o_uw_en),
      .o_uw_data   (o_uw_data),
      .i_uw_ready  (i_uw_ready),
      .i_uw_done   (i_uw_done),
      .o_done      (o_load_done),
      .o_done_tag  (o_load_done_tag),
      .o_idle      (load_align_idle)
  );

  // Store command intake
  logic store_info_ready;
  logic store_info_valid;
  logic store_info_next;
  dma_info_t store_info_in;
  dma_info_t store_info;
  logic store_walk_ready;
  logic store_take;
  logic [$clog2(INFO_DEPTH+1)-1:0] store_info_count;

  assign o_store_ready = store_walk_ready && store_info_ready && !i_abort && i_rst_n;
  assign store_take = i_store_valid && o_store_ready;
  assign store_info_in.index = i_store_cmd.index;
  assign store_info_in.tag = i_store_cmd.tag;

  fnp_fifo #(
      .DEPTH(INFO_DEPTH),
      .WIDTH($bits(dma_info_t))
  ) u_store_info (
      .i_clk  (i_clk),
      .i_rst_n(flush_rst_n),
      .i_valid(store_take),
      .o_ready(store_info_ready),
      .i_data (store_info_in),
      .o_valid(store_info_valid),
      .i_ready(store_info_next),
      .o_data (store_info),
      .o_count(store_info_count)
  );

  logic store_row_valid;
  logic store_row_ready;
  dma_row_t store_row;
  logic store_walk_idle;

  fnp_dma_walk u_store_walk (
      .i_clk      (i_clk),
      .i_rst_n    (flush_rst_n),
      .i_cmd_valid(i_store_valid && store_info_ready && !i_abort),
      .o_cmd_ready(store_walk_ready),
      .i_cmd      (i_store_cmd.xfer),
      .o_row_valid(store_row_valid),
      .i_row_ready(store_row_ready),
      .o_row      (store_row),
      .o_idle     (store_walk_idle)
  );

  logic [STORE_READERS-1:0] store_rows_valid;
  logic [STORE_READERS-1:0] store_rows_next;
  dma_row_t [STORE_READERS-1:0] store_rows;
  logic store_rows_empty;

  fnp_dma_row_queue #(
      .DEPTH  (STORE_ROWS),
      .WIDTH  ($bits(dma_row_t)),
      .READERS(STORE_READERS)
  ) u_store_rows (
      .i_clk  (i_clk),
      .i_rst_n(flush_rst_n),
      .i_valid(store_row_valid),
      .o_ready(store_row_ready),
      .i_data (store_row),
      .o_valid(store_rows_valid),
      .i_next (store_rows_next),
      .o_data (store_rows),
      .o_empty(store_rows_empty)
  );

  logic store_burst_valid;
  logic store_burst_ready;
  dram_addr_t store_burst_addr;
  logic [AXI_LEN_W-1:0] store_burst_len;
  cmd_seq_t store_burst_seq;
  logic store_split_idle;

  fnp_dma_split #(
      .MAX_BEATS(AXI_WRITE_BURST_MAX)
  ) u_store_split (
      .i_clk        (i_clk),
      .i_rst_n      (flush_rst_n),
      .i_row_valid  (store_rows_valid[STORE_SPLIT_READER]),
      .o_row_next   (store_rows_next[STORE_SPLIT_READER]),
      .i_row        (store_rows[STORE_SPLIT_READER]),
      .o_burst_valid(store_burst_valid),
      .i_burst_ready(store_burst_ready),
      .o_burst_addr (store_burst_addr),
      .o_burst_len  (store_burst_len),
      .o_burst_seq  (store_burst_seq),
      .o_idle       (store_split_idle)
  );

  // Store errors come in order with the write responses
  logic unused_store_seq;
  assign unused_store_seq = ^store_burst_seq;

  // Store data path
  logic pair_valid;
  logic pair_ready;
  logic [PAIR_W-1:0] pair_data;
  logic umem_read_idle;

  fnp_dma_umem_read u_umem_read (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush_rst_n  (flush_rst_n),
      .i_abort        (i_abort),
      .i_row_valid    (store_rows_valid[UMEM_READER]),
      .o_row_next     (store_rows_next[UMEM_READER]),
      .i_row          (store_rows[UMEM_READER]),
      .o_ur_valid     (o_ur_valid),
      .o_ur_addr      (o_ur_addr),
      .o_ur_en        (o_ur_en),
      .i_ur_ready     (i_ur_ready),
      .i_ur_data_valid(i_ur_data_valid),
      .i_ur_data      (i_ur_data),
      .o_pair_valid   (pair_valid),
      .i_pair_ready   (pair_ready),
      .o_pair_data    (pair_data),
      .o_idle         (umem_read_idle)
  );

  logic store_beat_valid;
  logic store_beat_ready;
  logic [AXI_DATA_W-1:0] store_beat_data;
  logic [AXI_STRB_W-1:0] store_beat_strb;
  logic store_beat_cmd_last;
  logic store_align_idle;

  fnp_dma_store_align u_store_align (
      .i_clk          (i_clk),
      .i_rst_n        (flush_rst_n),
      .i_row_valid    (store_rows_valid[ALIGN_READER]),
      .o_row_next     (store_rows_next[ALIGN_READER]),
      .i_row          (store_rows[ALIGN_READER]),
      .i_pair_valid   (pair_valid),
      .o_pair_ready   (pair_ready),
      .i_pair_data    (pair_data),
      .o_beat_valid   (store_beat_valid),
      .i_beat_ready   (store_beat_ready),
      .o_beat_data    (store_beat_data),
      .o_beat_strb    (store_beat_strb),
      .o_beat_cmd_last(store_beat_cmd_last),
      .o_idle         (store_align_idle)
  );

  // Write side
  logic store_err_valid;
  logic store_err_space;
  err_entry_t store_err;
  logic write_idle;

  fnp_dma_write u_write (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush_rst_n  (flush_rst_n),
      .i_abort        (i_abort),
      .i_burst_valid  (store_burst_valid),
      .o_burst_ready  (store_burst_ready),
      .i_burst_addr   (store_burst_addr),
      .i_burst_len    (store_burst_len),
      .i_beat_valid   (store_beat_valid),
      .o_beat_ready   (store_beat_ready),
      .i_beat_data    (store_beat_data),
      .i_beat_strb    (store_beat_strb),
      .i_beat_cmd_last(store_beat_cmd_last),
      .o_awid         (o_awid),
      .o_awaddr       (o_awaddr),
      .o_awlen        (o_awlen),
      .o_awsize       (o_awsize),
      .o_awburst      (o_awburst),
      .o_awcache      (o_awcache),
      .o_awprot       (o_awprot),
      .o_awvalid      (o_awvalid),
      .i_awready      (i_awready),
      .o_wdata        (o_wdata),
      .o_wstrb        (o_wstrb),
      .o_wlast        (o_wlast),
      .o_wvalid       (o_wvalid),
      .i_wready       (i_wready),
      .i_bid          (i_bid),
      .i_bresp        (i_bresp),
      .i_bvalid       (i_bvalid),
      .o_bready       (o_bready),
      .i_info_valid   (store_info_valid),
      .o_info_next    (store_info_next),
      .i_info         (store_info),
      .o_done         (o_store_done),
      .o_done_tag     (o_store_done_tag),
      .o_err_valid    (store_err_valid),
      .i_err_space    (store_err_space),
      .o_err_resp     (store_err.resp),
      .o_err_index    (store_err.index),
      .o_idle         (write_idle)
  );

  // Error reports, loads first. The store side stalls while its queue is half
  // full, which leaves room for the report already on its way, and the load
  // side never waits, because at most one report a cycle arrives and the
  // head leaves in the cycle after. Abort does not flush the reports.
  logic load_err_valid;
  err_entry_t load_err;
  logic load_err_head_valid;
  logic store_err_head_valid;
  logic load_err_pop;
  logic store_err_pop;
  logic load_err_push_ready;
  logic store_err_push_ready;
  err_entry_t load_err_head;
  err_entry_t store_err_head;
  logic [ERR_COUNT_W-1:0] load_err_count;
  logic [ERR_COUNT_W-1:0] store_err_count;

  assign load_err_valid = read_err_valid;
  assign load_err.resp = read_err_resp;
  assign load_err.index = load_index_r[read_err_seq];
  assign store_err_space = store_err_count < ERR_COUNT_W'(ERR_DEPTH / 2);
  assign load_err_pop = load_err_head_valid;
  assign store_err_pop = store_err_head_valid && !load_err_head_valid;

  fnp_fifo #(
      .DEPTH(ERR_DEPTH),
      .WIDTH($bits(err_entry_t))
  ) u_load_err (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(load_err_valid),
      .o_ready(load_err_push_ready),
      .i_data (load_err),
      .o_valid(load_err_head_valid),
      .i_ready(load_err_pop),
      .o_data (load_err_head),
      .o_count(load_err_count)
  );

  fnp_fifo #(
      .DEPTH(ERR_DEPTH),
      .WIDTH($bits(err_entry_t))
  ) u_store_err (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(store_err_valid),
      .o_ready(store_err_push_ready),
      .i_data (store_err),
      .o_valid(store_err_head_valid),
      .i_ready(store_err_pop),
      .o_data (store_err_head),
      .o_count(store_err_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_err <= 1'b0;
    end else begin
      o_err <= load_err_pop || store_err_pop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_err_pop) begin
      o_err_resp  <= load_err_head.resp;
      o_err_index <= load_err_head.index;
    end else if (store_err_pop) begin
      o_err_resp  <= store_err_head.resp;
      o_err_index <= store_err_head.index;
    end
  end

  // Quiet: no AXI transaction, umem access or command left anywhere
  logic quiet_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quiet_r <= 1'b0;
    end else begin
      quiet_r <= read_idle && write_idle && umem_read_idle && load_walk_idle && store_walk_idle &&
          load_split_idle && store_split_idle && load_align_idle && store_align_idle &&
          load_rows_empty && store_rows_empty && !load_info_valid && !store_info_valid &&
          !load_err_head_valid && !store_err_head_valid && !o_err;
    end
  end

  assign o_quiet = quiet_r;

`ifndef SYNTHESIS
  // Checks. The realigners and the umem reads name the two words of a pair.
  if (DMA_PORT_WORDS != 2) begin : g_pair_check
    $error("fnp_dma: %0d words a umem access, the engine moves word pairs", DMA_PORT_WORDS);
  end

  logic unused_checks;
  assign unused_checks = ^{load_info_count, store_info_count, load_err_count};

  // One implication per property, because Verilator drops disable iff on an
  // and of two implications
  a_load_err_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_err_valid |-> load_err_push_ready)
  else $error("fnp_dma: load error report queue overflow");

  a_store_err_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) store_err_valid |-> store_err_push_ready)
  else $error("fnp_dma: store error report queue overflow");

  a_no_done_on_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      abort_r |-> !o_load_done && !o_store_done)
  else $error("fnp_dma: command done during abort");

  a_quiet_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_quiet |-> !o_arvalid && !o_awvalid && !o_wvalid)
  else $error("fnp_dma: quiet with an AXI request pending");
`endif

endmodule
