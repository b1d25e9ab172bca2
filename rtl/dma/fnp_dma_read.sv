// AXI read side: read IDs, landing buffer and the in-order drain
//
// Load bursts and command fetches share the 16 read IDs. Before an AR goes
// out we take a free ID and reserve a whole landing slot for the burst, so
// returning data always has a place to go and RREADY never falls. Beats land
// by ID, and the drain reads them back in AR order, beat by beat, into a
// small beat FIFO for the realigner or the command fetcher. A load burst's
// error response is reported when the drain finishes its slot, with the
// number of its command. Abort stops new ARs and nothing else here, so every
// response taken before it still reaches the drain.
module fnp_dma_read
  import fnp_pkg::*;
  import fnp_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush_rst_n,
    input logic i_abort,

    // Command fetch requests
    input  logic             i_fetch_valid,
    input  dram_addr_t       i_fetch_addr,
    input  logic       [2:0] i_fetch_count,
    output logic             o_fetch_ready,

    // Load bursts
    input  logic                       i_burst_valid,
    output logic                       o_burst_ready,
    input  dram_addr_t                 i_burst_addr,
    input  logic       [AXI_LEN_W-1:0] i_burst_len,
    input  cmd_seq_t                   i_burst_seq,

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

    // Beats in AR order
    output logic                  o_beat_valid,
    input  logic                  i_beat_ready,
    output logic [AXI_DATA_W-1:0] o_beat_data,
    output logic [           1:0] o_beat_resp,
    output logic                  o_beat_fetch,
    output logic                  o_beat_last,

    // Load errors, one report per command
    output logic           o_err_valid,
    output logic     [1:0] o_err_resp,
    output cmd_seq_t       o_err_seq,

    output logic o_idle
);

  localparam int unsigned IDS = AXI_MAX_READS;
  localparam int unsigned BEAT_FIFO_DEPTH = 4;
  localparam int unsigned BEAT_FIFO_COUNT_W = $clog2(BEAT_FIFO_DEPTH + 1);

  typedef logic [AXI_ID_W-1:0] id_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [SLOT_BEAT_W-1:0] slot_beat_t;
  typedef logic [SLOT_W:0] slot_count_t;
  typedef logic [SLOT_BEAT_W:0] landed_t;

  typedef struct packed {
    logic [1:0] resp;
    logic fetch;
    logic last;
  } beat_meta_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    beat_meta_t meta;
  } beat_t;

  logic ar_valid_r;
  logic [1:0] ar_request;
  logic [1:0] ar_grant;
  logic ar_grant_index;
  logic ar_pick_fetch;
  logic ar_space;
  logic ar_load;
  logic [IDS-1:0] id_free;
  logic [IDS-1:0] id_pick_onehot;
  id_t id_pick;
  logic [AXI_LEN_W-1:0] ar_len_pick;

  // Fetch request register
  logic fetch_valid_r;
  dram_addr_t fetch_addr_r;
  logic [AXI_LEN_W-1:0] fetch_len_r;
  logic take_fetch;

  assign o_fetch_ready = !fetch_valid_r && !i_abort && i_rst_n;
  assign take_fetch = i_fetch_valid && o_fetch_ready;

  always_ff @(posedge i_clk) begin
    if (!i_flush_rst_n) begin
      fetch_valid_r <= 1'b0;
    end else if (take_fetch) begin
      fetch_valid_r <= 1'b1;
    end else if (ar_load && ar_pick_fetch) begin
      fetch_valid_r <= 1'b0;
    end
  end

  // Two beats for every 64-byte command
  always_ff @(posedge i_clk) begin
    if (take_fetch) begin
      fetch_addr_r <= i_fetch_addr;
      fetch_len_r  <= AXI_LEN_W'({i_fetch_count, 1'b0} - 1'b1);
    end
  end

  // Read ID and landing slot state
  logic [IDS-1:0] id_busy_r;
  slot_t id_slot_r[IDS];
  slot_beat_t id_beat_r[IDS];
  landed_t landed_r[LANDING_SLOTS];
  logic [1:0] slot_resp_r[LANDING_SLOTS];
  slot_beat_t slot_len_r[LANDING_SLOTS];
  logic [LANDING_SLOTS-1:0] slot_fetch_r;
  cmd_seq_t slot_seq_r[LANDING_SLOTS];
  slot_t slot_tail_r;
  slot_t slot_head_r;
  slot_count_t slots_used_r;
  slot_beat_t drain_beat_r;

  // AR arbitration and issue

  assign id_free = ~id_busy_r;
  assign id_pick_onehot = id_free & (~id_free + 1'b1);
  assign ar_space = (id_free != '0) && (slots_used_r != slot_count_t'(LANDING_SLOTS));
  assign ar_request = {fetch_valid_r, i_burst_valid} & {2{ar_space && !i_abort}};
  assign ar_load = (ar_request != '0) && (!ar_valid_r || i_arready);
  assign ar_pick_fetch = ar_grant[1];
  assign o_burst_ready = ar_load && ar_grant[0];
  assign ar_len_pick = ar_pick_fetch ? fetch_len_r : i_burst_len;

  always_comb begin
    id_pick = '0;
    for (int id = 0; id < IDS; id++) begin
      if (id_pick_onehot[id]) begin
        id_pick = id_pick | id_t'(id);
      end
    end
  end

  fnp_rr_arb #(
      .N(2)
  ) u_ar_arb (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_req   (ar_request),
      .i_accept(ar_load),
      .o_grant (ar_grant),
      .o_index (ar_grant_index)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
    end else if (ar_load) begin
      ar_valid_r <= 1'b1;
    end else if (i_arready) begin
      ar_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_load) begin
      o_arid   <= id_pick;
      o_araddr <= ar_pick_fetch ? fetch_addr_r : i_burst_addr;
      o_arlen  <= ar_len_pick;
    end
  end

  assign o_arvalid = ar_valid_r && i_rst_n;
  assign o_arsize  = AXI_SIZE_BEAT;
  assign o_arburst = AXI_BURST_INCR;
  assign o_arcache = AXI_CACHE_NORMAL;
  assign o_arprot  = '0;

  // Registered R channel. RREADY stays high out of reset. A response taken
  // after the cycle in which abort arrived carries no error.
  logic rready_r;
  logic r_valid_r;
  id_t r_id_r;
  logic [AXI_DATA_W-1:0] r_data_r;
  logic [1:0] r_resp_r;
  logic r_last_r;
  slot_t r_slot;
  slot_beat_t r_beat;

  assign o_rready = rready_r && i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rready_r  <= 1'b0;
      r_valid_r <= 1'b0;
    end else begin
      rready_r  <= 1'b1;
      r_valid_r <= i_rvalid && o_rready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rvalid && o_rready) begin
      r_id_r   <= i_rid;
      r_data_r <= i_rdata;
      r_resp_r <= i_flush_rst_n ? i_rresp : AXI_RESP_OKAY;
      r_last_r <= i_rlast;
    end
  end

  assign r_slot = id_slot_r[r_id_r];
  assign r_beat = id_beat_r[r_id_r];

  // Drain in AR order
  logic [BEAT_FIFO_COUNT_W-1:0] beat_count;
  logic read_pending_r;
  logic drain_ready;
  logic drain_read;
  logic drain_slot_done;
  beat_meta_t beat_meta_r;
  beat_t beat_in;
  logic [AXI_DATA_W-1:0] landing_rdata;

  assign drain_ready = (BEAT_FIFO_COUNT_W + 1)'(beat_count) +
      (BEAT_FIFO_COUNT_W + 1)'(read_pending_r) < (BEAT_FIFO_COUNT_W + 1)'(BEAT_FIFO_DEPTH);
  assign drain_read = (landed_r[slot_head_r] > landed_t'(drain_beat_r)) && drain_ready;
  assign drain_slot_done = drain_read && (drain_beat_r == slot_len_r[slot_head_r]);

  // Landing state updates
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      id_busy_r <= '0;
      slot_tail_r <= '0;
      slot_head_r <= '0;
      slots_used_r <= '0;
      drain_beat_r <= '0;
      for (int slot = 0; slot < LANDING_SLOTS; slot++) begin
        landed_r[slot] <= '0;
        slot_resp_r[slot] <= '0;
      end
    end else begin
      if (ar_load) begin
        id_busy_r[id_pick] <= 1'b1;
        slot_tail_r <= slot_tail_r + 1'b1;
      end
      if (r_valid_r && r_last_r) begin
        id_busy_r[r_id_r] <= 1'b0;
      end
      slots_used_r <= slots_used_r + slot_count_t'(ar_load) - slot_count_t'(drain_slot_done);

      // A slot is reserved at AR time, so its beats never meet the drain's clear
      if (r_valid_r) begin
        landed_r[r_slot] <= landed_r[r_slot] + 1'b1;
        if (r_resp_r[1] && !slot_resp_r[r_slot][1]) begin
          slot_resp_r[r_slot] <= r_resp_r;
        end
      end

      if (drain_slot_done) begin
        landed_r[slot_head_r] <= '0;
        slot_resp_r[slot_head_r] <= '0;
        slot_head_r <= slot_head_r + 1'b1;
        drain_beat_r <= '0;
      end else if (drain_read) begin
        drain_beat_r <= drain_beat_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_load) begin
      id_slot_r[id_pick] <= slot_tail_r;
      id_beat_r[id_pick] <= '0;
      slot_len_r[slot_tail_r] <= SLOT_BEAT_W'(ar_len_pick);
      slot_fetch_r[slot_tail_r] <= ar_pick_fetch;
      slot_seq_r[slot_tail_r] <= i_burst_seq;
    end
    if (r_valid_r) begin
      id_beat_r[r_id_r] <= r_beat + 1'b1;
    end
  end

  // Enables are held off in reset, because the flops behind them are still
  // unknown at the first reset edge
  fnp_ram_1r1w #(
      .WORDS(LANDING_WORDS),
      .WIDTH(AXI_DATA_W)
  ) u_landing (
      .i_clk  (i_clk),
      .i_ren  (drain_read && i_rst_n),
      .i_raddr({slot_head_r, drain_beat_r}),
      .o_rdata(landing_rdata),
      .i_wen  (r_valid_r && i_rst_n),
      .i_waddr({r_slot, r_beat}),
      .i_wdata(r_data_r)
  );

  // Beat FIFO, space kept for the read in flight. It runs on through an
  // abort, where the engine top drops the load beats.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_pending_r <= 1'b0;
    end else begin
      read_pending_r <= drain_read;
    end
  end

  always_ff @(posedge i_clk) begin
    if (drain_read) begin
      beat_meta_r.resp  <= slot_resp_r[slot_head_r];
      beat_meta_r.fetch <= slot_fetch_r[slot_head_r];
      beat_meta_r.last  <= (drain_beat_r == slot_len_r[slot_head_r]);
    end
  end

  assign beat_in.data = landing_rdata;
  assign beat_in.meta = beat_meta_r;

  beat_t beat_out;
  logic  beat_push_ready;

  fnp_fifo #(
      .DEPTH(BEAT_FIFO_DEPTH),
      .WIDTH($bits(beat_t))
  ) u_beat_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(read_pending_r),
      .o_ready(beat_push_ready),
      .i_data (beat_in),
      .o_valid(o_beat_valid),
      .i_ready(i_beat_ready),
      .o_data (beat_out),
      .o_count(beat_count)
  );

  assign o_beat_data  = beat_out.data;
  assign o_beat_resp  = beat_out.meta.resp;
  assign o_beat_fetch = beat_out.meta.fetch;
  assign o_beat_last  = beat_out.meta.last;

  // Load errors. A slot's response is final when the drain takes its last
  // beat, and the slots of one command follow each other, so a command is
  // reported at its first failing slot. Abort restarts the command numbers,
  // so the last number is forgotten once the slots are empty under abort.
  logic load_slot_done;
  logic same_cmd;
  logic err_report;
  logic last_seq_valid_r;
  logic last_reported_r;
  cmd_seq_t last_seq_r;

  assign load_slot_done = drain_slot_done && !slot_fetch_r[slot_head_r];
  assign same_cmd = last_seq_valid_r && (slot_seq_r[slot_head_r] == last_seq_r);
  assign err_report = load_slot_done && slot_resp_r[slot_head_r][1] &&
      !(same_cmd && last_reported_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_seq_valid_r <= 1'b0;
      last_reported_r <= 1'b0;
      o_err_valid <= 1'b0;
    end else begin
      o_err_valid <= err_report;
      if (load_slot_done) begin
        last_seq_valid_r <= 1'b1;
        last_reported_r  <= err_report || (same_cmd && last_reported_r);
      end else if (!i_flush_rst_n && slots_used_r == '0) begin
        last_seq_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_slot_done) begin
      last_seq_r <= slot_seq_r[slot_head_r];
    end
    if (err_report) begin
      o_err_resp <= slot_resp_r[slot_head_r];
      o_err_seq  <= slot_seq_r[slot_head_r];
    end
  end

  assign o_idle = (id_busy_r == '0) && (slots_used_r == '0) && !ar_valid_r && !fetch_valid_r &&
      !read_pending_r && !o_beat_valid && !r_valid_r && !o_err_valid;

`ifndef SYNTHESIS
  // Checks
  logic unused_grant_index;
  assign unused_grant_index = ar_grant_index;

  // Edge that took a reset, which the checks across two cycles excuse
  logic reset_taken_r;

  always_ff @(posedge i_clk) begin
    reset_taken_r <= !i_rst_n;
  end

  a_arvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_arvalid && !i_arready |=> reset_taken_r || (o_arvalid && $stable(
      {o_arid, o_araddr, o_arlen}
  )))
  else $error("fnp_dma_read: AR dropped or changed before it was taken");

  a_ar_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_arvalid |-> int'(o_arlen) < AXI_READ_BURST_MAX)
  else $error("fnp_dma_read: ARLEN %0d too long", o_arlen);

  a_ar_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_arvalid |-> int'(o_araddr[11:BEAT_OFFSET_W]) + int'(o_arlen) < PAGE_BEATS &&
      o_araddr[BEAT_OFFSET_W-1:0] == '0)
  else $error("fnp_dma_read: AR at %h crosses a 4 KiB page", o_araddr);

  a_rid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rvalid && o_rready |-> !$isunknown(
      i_rid
  ) && id_busy_r[i_rid])
  else $error("fnp_dma_read: read data for ID %0d with no burst outstanding", i_rid);

  a_rlast_placed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      r_valid_r |-> r_last_r == (r_beat == slot_len_r[r_slot]))
  else $error("fnp_dma_read: RLAST on beat %0d of a burst of %0d", r_beat, slot_len_r[r_slot] + 1);

  a_slot_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slots_used_r <= slot_count_t'(LANDING_SLOTS))
  else $error("fnp_dma_read: %0d landing slots in use", slots_used_r);

  a_beat_fifo_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_pending_r |-> beat_push_ready)
  else $error("fnp_dma_read: beat FIFO full when landing data arrived");

  a_id_slot_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ar_load |-> slots_used_r < slot_count_t'(LANDING_SLOTS) && id_free != '0)
  else $error("fnp_dma_read: AR issued without a free ID and slot");

  a_rready_high :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rready_r |=> reset_taken_r || o_rready)
  else $error("fnp_dma_read: RREADY fell out of reset");

  a_err_is_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_err_valid |-> o_err_resp[1])
  else $error("fnp_dma_read: load error report without an error response");
`endif

endmodule
