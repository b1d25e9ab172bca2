// AXI write side: AW issue, W beats with WLAST, B responses
//
// Up to eight bursts are outstanding on ID 0. A burst's length enters the W
// queue when its AW is presented, and W beats only follow lengths from that
// queue, so no data is ever sent for an address that abort could hold back.
// The store's last beat marks its last burst on the way through W, because a
// burst can end before the splitter knows whether later rows add beats. An
// error response taken in the cycle that abort arrives, or before it, is
// still reported, and one taken later is not.
module fnp_dma_write
  import fnp_pkg::*;
  import fnp_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush_rst_n,
    input logic i_abort,

    // Store bursts
    input  logic                       i_burst_valid,
    output logic                       o_burst_ready,
    input  dram_addr_t                 i_burst_addr,
    input  logic       [AXI_LEN_W-1:0] i_burst_len,

    // Store beats
    input  logic                  i_beat_valid,
    output logic                  o_beat_ready,
    input  logic [AXI_DATA_W-1:0] i_beat_data,
    input  logic [AXI_STRB_W-1:0] i_beat_strb,
    input  logic                  i_beat_cmd_last,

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

    // Store commands in flight
    input  logic      i_info_valid,
    output logic      o_info_next,
    input  dma_info_t i_info,

    // Completion and errors
    output logic             o_done,
    output sb_tag_t          o_done_tag,
    output logic             o_err_valid,
    input  logic             i_err_space,
    output logic       [1:0] o_err_resp,
    output cmd_index_t       o_err_index,

    output logic o_idle
);

  localparam int unsigned BURSTS = AXI_MAX_WRITES;
  localparam int unsigned BURST_COUNT_W = $clog2(BURSTS + 1);
  localparam int unsigned WRITE_BEAT_W = $clog2(AXI_WRITE_BURST_MAX);

  typedef logic [BURST_COUNT_W-1:0] burst_count_t;
  typedef logic [WRITE_BEAT_W-1:0] write_beat_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic last;
  } w_beat_t;

  // Address issue
  logic aw_valid_r;
  burst_count_t outstanding_r;
  logic aw_load;
  logic b_take;

  assign aw_load = i_burst_valid && (!aw_valid_r || i_awready) &&
      (outstanding_r != burst_count_t'(BURSTS)) && !i_abort;
  assign o_burst_ready = aw_load;
  assign b_take = i_bvalid && o_bready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
      outstanding_r <= '0;
    end else begin
      if (aw_load) begin
        aw_valid_r <= 1'b1;
      end else if (i_awready) begin
        aw_valid_r <= 1'b0;
      end
      outstanding_r <= outstanding_r + burst_count_t'(aw_load) - burst_count_t'(b_take);
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_load) begin
      o_awaddr <= i_burst_addr;
      o_awlen  <= i_burst_len;
    end
  end

  assign o_awvalid = aw_valid_r && i_rst_n;
  assign o_awid = '0;
  assign o_awsize = AXI_SIZE_BEAT;
  assign o_awburst = AXI_BURST_INCR;
  assign o_awcache = AXI_CACHE_NORMAL;
  assign o_awprot = '0;

  // Lengths of presented bursts for W, and last-of-command flags of bursts
  // whose last beat has gone to W, for B
  logic w_burst_valid;
  logic [AXI_LEN_W-1:0] w_burst_len;
  logic w_burst_push_ready;
  logic w_burst_pop;
  logic [BURST_COUNT_W-1:0] w_burst_count;
  logic w_cmd_last;
  logic b_cmd_last;
  logic b_entry_valid;
  logic b_push_ready;
  logic [BURST_COUNT_W-1:0] b_count;

  fnp_fifo #(
      .DEPTH(BURSTS),
      .WIDTH(AXI_LEN_W)
  ) u_w_burst_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(aw_load),
      .o_ready(w_burst_push_ready),
      .i_data (i_burst_len),
      .o_valid(w_burst_valid),
      .i_ready(w_burst_pop),
      .o_data (w_burst_len),
      .o_count(w_burst_count)
  );

  fnp_fifo #(
      .DEPTH(BURSTS),
      .WIDTH(1)
  ) u_b_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(w_burst_pop),
      .o_ready(b_push_ready),
      .i_data (w_cmd_last),
      .o_valid(b_entry_valid),
      .i_ready(b_take),
      .o_data (b_cmd_last),
      .o_count(b_count)
  );

  // W beats. After abort, beats not yet presented go out with no strobes.
  write_beat_t w_beat_r;
  logic w_source_valid;
  logic w_take;
  logic w_space;
  w_beat_t w_new;

  assign w_source_valid = i_abort || i_beat_valid;
  assign w_take = w_burst_valid && w_source_valid && w_space;
  assign w_burst_pop = w_take && w_new.last;
  assign o_beat_ready = w_take && !i_abort;

  assign w_new.data = i_abort ? '0 : i_beat_data;
  assign w_new.strb = i_abort ? '0 : i_beat_strb;
  assign w_new.last = (AXI_LEN_W'(w_beat_r) == w_burst_len);
  assign w_cmd_last = !i_abort && i_beat_cmd_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_beat_r <= '0;
    end else if (w_burst_pop) begin
      w_beat_r <= '0;
    end else if (w_take) begin
      w_beat_r <= w_beat_r + 1'b1;
    end
  end

  // Output register and skid entry, so WREADY reaches no further than here
  logic w_valid_r;
  logic w_valid_nxt;
  w_beat_t w_out_r;
  w_beat_t w_out_nxt;
  logic w_skid_valid_r;
  logic w_skid_valid_nxt;
  w_beat_t w_skid_r;
  w_beat_t w_skid_nxt;
  logic w_out_free;

  assign w_space = !w_skid_valid_r;
  assign w_out_free = !w_valid_r || i_wready;

  always_comb begin
    w_valid_nxt = w_valid_r;
    w_out_nxt = w_out_r;
    w_skid_valid_nxt = w_skid_valid_r;
    w_skid_nxt = w_skid_r;

    if (w_out_free) begin
      if (w_skid_valid_r) begin
        w_valid_nxt = 1'b1;
        w_out_nxt = w_skid_r;
        w_skid_valid_nxt = w_take;
        w_skid_nxt = w_new;
      end else begin
        w_valid_nxt = w_take;
        w_out_nxt   = w_new;
      end
    end else if (w_take) begin
      w_skid_valid_nxt = 1'b1;
      w_skid_nxt = w_new;
    end

    // A beat already on the bus keeps its strobes, because AXI holds the
    // payload until WREADY. The beat behind it is sent blank.
    if (i_abort) begin
      w_skid_nxt.strb = '0;
      if (w_out_free) begin
        w_out_nxt.strb = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_valid_r <= 1'b0;
      w_skid_valid_r <= 1'b0;
    end else begin
      w_valid_r <= w_valid_nxt;
      w_skid_valid_r <= w_skid_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    w_out_r  <= w_out_nxt;
    w_skid_r <= w_skid_nxt;
  end

  assign o_wvalid = w_valid_r && i_rst_n;
  assign o_wdata  = w_out_r.data;
  assign o_wstrb  = w_out_r.strb;
  assign o_wlast  = w_out_r.last;

  // Responses
  logic bready_r;
  logic err_reported_r;
  logic b_error;
  logic b_cmd_end;

  assign o_bready = bready_r && i_rst_n && i_err_space;
  assign b_error = b_take && i_flush_rst_n && i_bresp[1] && !err_reported_r;
  assign b_cmd_end = b_take && !i_abort && b_cmd_last;
  assign o_info_next = b_cmd_end;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bready_r <= 1'b0;
      err_reported_r <= 1'b0;
      o_done <= 1'b0;
      o_err_valid <= 1'b0;
    end else begin
      bready_r <= 1'b1;
      if (b_cmd_end || !i_flush_rst_n) begin
        err_reported_r <= 1'b0;
      end else if (b_error) begin
        err_reported_r <= 1'b1;
      end
      o_done <= b_cmd_end;
      o_err_valid <= b_error;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_cmd_end) begin
      o_done_tag <= i_info.tag;
    end
    if (b_error) begin
      o_err_resp  <= i_bresp;
      o_err_index <= i_info.index;
    end
  end

  assign o_idle = (outstanding_r == '0) && !aw_valid_r && !w_burst_valid && !w_valid_r &&
      !w_skid_valid_r && !o_err_valid;

`ifndef SYNTHESIS
  // Checks
  logic [2*BURST_COUNT_W-1:0] unused_counts;
  assign unused_counts = {w_burst_count, b_count};

  // Edge that took a reset, which the checks across two cycles excuse
  logic reset_taken_r;

  always_ff @(posedge i_clk) begin
    reset_taken_r <= !i_rst_n;
  end

  a_awvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_awvalid && !i_awready |=> reset_taken_r || (o_awvalid && $stable(
      {o_awaddr, o_awlen}
  )))
  else $error("fnp_dma_write: AW dropped or changed before it was taken");

  // Shadow of presented AW lengths, kept apart from the W queue, for WLAST
  localparam int unsigned SHADOW_DEPTH = 16;
  logic [AXI_LEN_W-1:0] shadow_len_r[SHADOW_DEPTH];
  logic [$clog2(SHADOW_DEPTH)-1:0] shadow_head_r;
  logic [$clog2(SHADOW_DEPTH)-1:0] shadow_tail_r;
  logic [AXI_LEN_W-1:0] shadow_beat_r;
  logic aw_shown_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_head_r <= '0;
      shadow_tail_r <= '0;
      shadow_beat_r <= '0;
      aw_shown_r <= 1'b0;
    end else begin
      aw_shown_r <= o_awvalid && !i_awready;
      if (o_awvalid && !aw_shown_r) begin
        shadow_len_r[shadow_tail_r] <= o_awlen;
        shadow_tail_r <= shadow_tail_r + 1'b1;
      end
      if (o_wvalid && i_wready) begin
        if (o_wlast) begin
          shadow_beat_r <= '0;
          shadow_head_r <= shadow_head_r + 1'b1;
        end else begin
          shadow_beat_r <= shadow_beat_r + 1'b1;
        end
      end
    end
  end

  a_w_after_aw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wvalid |-> shadow_head_r != shadow_tail_r)
  else $error("fnp_dma_write: W beat with no write address presented for it");

  a_wlast_placed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wvalid |-> o_wlast == (shadow_beat_r == shadow_len_r[shadow_head_r]))
  else
    $error(
        "fnp_dma_write: WLAST %0d on beat %0d of a %0d-beat burst",
        $sampled(
            o_wlast
        ),
        $sampled(
            shadow_beat_r
        ),
        $sampled(
            shadow_len_r[shadow_head_r]
        ) + 1'b1
    );

  a_wvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wvalid && !i_wready |=> reset_taken_r || (o_wvalid && $stable(
      {o_wdata, o_wstrb, o_wlast}
  )))
  else $error("fnp_dma_write: W beat dropped or changed before it was taken");

  a_aw_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_awvalid |-> int'(o_awlen) < AXI_WRITE_BURST_MAX)
  else $error("fnp_dma_write: AWLEN %0d too long", o_awlen);

  a_aw_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_awvalid |-> int'(o_awaddr[11:BEAT_OFFSET_W]) + int'(o_awlen) < PAGE_BEATS &&
      o_awaddr[BEAT_OFFSET_W-1:0] == '0)
  else $error("fnp_dma_write: AW at %h crosses a 4 KiB page", o_awaddr);

  a_outstanding_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) outstanding_r <= burst_count_t'(BURSTS))
  else $error("fnp_dma_write: %0d write bursts outstanding", outstanding_r);

  a_b_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_take |-> !$isunknown(
      i_bid
  ) && i_bid == '0 && b_entry_valid)
  else $error("fnp_dma_write: write response for ID %0d with no burst outstanding", i_bid);

  a_fifo_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_load |-> w_burst_push_ready)
  else $error("fnp_dma_write: burst queue full at AW issue");

  a_b_fifo_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_burst_pop |-> b_push_ready)
  else $error("fnp_dma_write: response queue full at a burst's last beat");

  a_cmd_last_ends_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_take && w_cmd_last |-> w_new.last)
  else $error("fnp_dma_write: a store's last beat is not the last beat of its burst");

  a_info_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_take && i_flush_rst_n |-> i_info_valid)
  else $error("fnp_dma_write: write response with no store command in flight");

  a_no_aw_on_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_abort |-> !aw_load)
  else $error("fnp_dma_write: AW issued during abort");
`endif

endmodule
