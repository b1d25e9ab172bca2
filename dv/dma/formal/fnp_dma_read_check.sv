// Read-return checker of fnp_dma_read, bound into every instance by fnp_dma_read_bind.sv
//
// A scoreboard keeps every accepted AR in AXI order with the data its beats
// brought back, and the beat stream must replay exactly that: each burst
// once, whole, in AR order and with its requester's destination flag. The
// scoreboard runs through aborts, because the read side still delivers every
// burst whose AR was taken, and the engine top drops the load beats.
module fnp_dma_read_check
  import fnp_pkg::*;
  import fnp_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,

    input logic                       i_fetch_valid,
    input dram_addr_t                 i_fetch_addr,
    input logic       [          2:0] i_fetch_count,
    input logic                       o_fetch_ready,
    input logic                       o_burst_ready,
    input dram_addr_t                 i_burst_addr,
    input logic       [AXI_LEN_W-1:0] i_burst_len,

    input logic       [ AXI_ID_W-1:0] o_arid,
    input dram_addr_t                 o_araddr,
    input logic       [AXI_LEN_W-1:0] o_arlen,
    input logic                       o_arvalid,
    input logic                       i_arready,

    input logic [  AXI_ID_W-1:0] i_rid,
    input logic [AXI_DATA_W-1:0] i_rdata,
    input logic                  i_rlast,
    input logic                  i_rvalid,
    input logic                  o_rready,

    input logic                  o_beat_valid,
    input logic                  i_beat_ready,
    input logic [AXI_DATA_W-1:0] o_beat_data,
    input logic                  o_beat_fetch,
    input logic                  o_beat_last,

    input logic o_idle
);

  localparam int unsigned IDS = AXI_MAX_READS;
  localparam int unsigned ENTRIES = 64;
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);

  typedef logic [ENTRY_W-1:0] entry_t;
  typedef logic [SLOT_BEAT_W-1:0] beat_index_t;
  typedef logic [SLOT_BEAT_W:0] beat_count_t;

  logic ar_take;
  logic r_take;
  logic beat_take;

  assign ar_take = o_arvalid && i_arready;
  assign r_take = i_rvalid && o_rready;
  assign beat_take = o_beat_valid && i_beat_ready;

  // Outstanding IDs from the AXI handshakes
  logic [IDS-1:0] outstanding_r;
  logic out_of_reset_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r  <= '0;
      out_of_reset_r <= 1'b0;
    end else begin
      out_of_reset_r <= 1'b1;
      if (r_take && i_rlast) begin
        outstanding_r[i_rid] <= 1'b0;
      end
      if (ar_take) begin
        outstanding_r[o_arid] <= 1'b1;
      end
    end
  end

  // Requester of each AR. An AR loaded in the cycle of o_burst_ready is a
  // load burst, any other new AR a command fetch.
  logic burst_taken_r;
  dram_addr_t burst_addr_r;
  logic [AXI_LEN_W-1:0] burst_len_r;
  logic ar_stall_r;
  logic ar_fetch_r;
  dram_addr_t fetch_addr_r;
  logic [AXI_LEN_W-1:0] fetch_len_r;
  logic ar_new;
  logic ar_fetch;

  always_ff @(posedge i_clk) begin
    burst_taken_r <= i_rst_n && o_burst_ready;
    burst_addr_r <= i_burst_addr;
    burst_len_r <= i_burst_len;
    ar_stall_r <= i_rst_n && o_arvalid && !i_arready;
    if (ar_new) begin
      ar_fetch_r <= ar_fetch;
    end
    if (i_fetch_valid && o_fetch_ready) begin
      fetch_addr_r <= i_fetch_addr;
      fetch_len_r  <= AXI_LEN_W'(2 * int'(i_fetch_count) - 1);
    end
  end

  assign ar_new   = o_arvalid && !ar_stall_r;
  assign ar_fetch = ar_new ? !burst_taken_r : ar_fetch_r;

  // Scoreboard
  logic scoring;

  assign scoring = i_rst_n;

  entry_t head_r;
  entry_t tail_r;
  entry_t id_entry_r[IDS];
  beat_index_t entry_length_r[ENTRIES];
  logic entry_fetch_r[ENTRIES];
  beat_count_t entry_returned_r[ENTRIES];
  logic [AXI_DATA_W-1:0] entry_data_r[ENTRIES][AXI_READ_BURST_MAX];
  beat_index_t delivered_r;
  entry_t r_entry;
  entry_t open_count;

  assign r_entry = id_entry_r[i_rid];
  assign open_count = tail_r - head_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !scoring) begin
      head_r <= '0;
      tail_r <= '0;
      delivered_r <= '0;
    end else begin
      if (ar_take) begin
        tail_r <= tail_r + 1'b1;
      end
      if (beat_take && o_beat_last) begin
        head_r <= head_r + 1'b1;
        delivered_r <= '0;
      end else if (beat_take) begin
        delivered_r <= delivered_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (scoring && ar_take) begin
      id_entry_r[o_arid] <= tail_r;
      entry_length_r[tail_r] <= SLOT_BEAT_W'(o_arlen);
      entry_fetch_r[tail_r] <= ar_fetch;
      entry_returned_r[tail_r] <= '0;
    end
    if (scoring && r_take) begin
      entry_data_r[r_entry][SLOT_BEAT_W'(entry_returned_r[r_entry])] <= i_rdata;
      entry_returned_r[r_entry] <= entry_returned_r[r_entry] + 1'b1;
    end
  end

  // Expected beat at the head of AR order
  logic head_open;
  logic head_landed;
  logic [AXI_DATA_W-1:0] head_data;
  logic head_fetch;
  logic head_last;

  assign head_open   = open_count != '0;
  assign head_landed = entry_returned_r[head_r] > beat_count_t'(delivered_r);
  assign head_data   = entry_data_r[head_r][delivered_r];
  assign head_fetch  = entry_fetch_r[head_r];
  assign head_last   = delivered_r == entry_length_r[head_r];

  // Read IDs
  a_id_not_reissued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_take |-> !outstanding_r[o_arid])
  else $error("fnp_dma_read_check: AR on ID %0d while its burst is outstanding", o_arid);

  a_r_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_take |-> outstanding_r[i_rid])
  else $error("fnp_dma_read_check: read data on ID %0d with no burst outstanding", i_rid);

  // AR channel
  a_no_ar_after_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_abort) |-> !ar_new)
  else $error("fnp_dma_read_check: new AR after abort");

  a_ar_from_fetch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ar_new && !burst_taken_r |-> o_araddr == fetch_addr_r && o_arlen == fetch_len_r)
  else
    $error("fnp_dma_read_check: fetch AR %h len %0d does not match its request", o_araddr, o_arlen);

  a_ar_from_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ar_new && burst_taken_r |-> o_araddr == burst_addr_r && o_arlen == burst_len_r)
  else $error("fnp_dma_read_check: load AR %h len %0d does not match its burst", o_araddr, o_arlen);

  // Landing space
  a_rready_high :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_of_reset_r |-> o_rready)
  else $error("fnp_dma_read_check: RREADY low out of reset");

  // Returns
  a_beat_expected :
  assert property (@(posedge i_clk) disable iff (!scoring) beat_take |-> head_open && head_landed)
  else $error("fnp_dma_read_check: beat delivered with no landed beat at the head of AR order");

  a_beat_data :
  assert property (@(posedge i_clk) disable iff (!scoring) beat_take |-> o_beat_data == head_data)
  else
    $error(
        "fnp_dma_read_check: beat %0d of entry %0d delivered with other data", delivered_r, head_r
    );

  a_beat_destination :
  assert property (@(posedge i_clk) disable iff (!scoring) beat_take |-> o_beat_fetch == head_fetch)
  else $error("fnp_dma_read_check: beat sent to the wrong destination");

  a_beat_last :
  assert property (@(posedge i_clk) disable iff (!scoring) beat_take |-> o_beat_last == head_last)
  else
    $error(
        "fnp_dma_read_check: last flag on beat %0d of a burst of %0d",
        delivered_r,
        entry_length_r[head_r] + 1
    );

  a_beat_held :
  assert property (@(posedge i_clk) disable iff (!scoring)
      o_beat_valid && !i_beat_ready |=> o_beat_valid && $stable(
      {o_beat_data, o_beat_fetch, o_beat_last}
  ))
  else $error("fnp_dma_read_check: beat dropped or changed before it was taken");

  a_idle_delivered :
  assert property (@(posedge i_clk) disable iff (!scoring)
      o_idle |-> !head_open && outstanding_r == '0)
  else $error("fnp_dma_read_check: idle with %0d bursts not delivered", open_count);

  a_scoreboard_bound :
  assert property (@(posedge i_clk) disable iff (!scoring) int'(open_count) < ENTRIES - 1)
  else $error("fnp_dma_read_check: more bursts in flight than the scoreboard holds");

endmodule
