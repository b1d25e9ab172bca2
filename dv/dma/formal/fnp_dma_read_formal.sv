// Proof harness of fnp_dma_read against a free AXI read subordinate
//
// The subordinate answers only outstanding IDs, ends each burst with RLAST on
// its last beat and interleaves IDs at will. One beat is watched: any AR order
// number and beat number, chosen freely and fixed for the trace. Its data bit
// is 1 and every other beat's is 0, so the beat stream can be checked one
// position at a time: the watched beat must come out at its own position and
// nowhere else, with its burst's last flag and destination.
//
// With ABORTS the abort and reset inputs are free and only the ID, AR and
// RREADY checks run, because the engine discards read data during an abort.
// Without it the engine is reset once at the start, and STRUCTURE chooses
// between proving the strengthening invariants and assuming them to prove
// the return properties.
//
// AR order numbers wrap at ORDER_W bits, which must exceed the bursts that
// can lie between the beat output and the AR channel: every landing slot,
// five in the beat FIFO and the read in flight, and the AR still waiting.
module fnp_dma_read_formal
  import fnp_pkg::*;
  import fnp_dma_pkg::*;
#(
    parameter bit ABORTS = 1'b0,
    parameter bit STRUCTURE = 1'b0,
    parameter int unsigned ORDER_W = $clog2(LANDING_SLOTS + 6) + 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort_request,

    // Requesters
    input logic                       i_fetch_valid,
    input dram_addr_t                 i_fetch_addr,
    input logic       [          2:0] i_fetch_count,
    input logic                       i_burst_valid,
    input dram_addr_t                 i_burst_addr,
    input logic       [AXI_LEN_W-1:0] i_burst_len,
    input cmd_seq_t                   i_burst_seq,

    // Subordinate choices
    input logic                i_arready,
    input logic [AXI_ID_W-1:0] i_rid,
    input logic [         1:0] i_rresp,
    input logic                i_rlast,
    input logic                i_rvalid,

    input logic i_beat_ready,

    // Watched beat, held for the whole trace
    input logic [ORDER_W-1:0] i_watch_order,
    input logic [SLOT_BEAT_W-1:0] i_watch_beat
);

  localparam int unsigned IDS = AXI_MAX_READS;

  typedef logic [AXI_ID_W-1:0] id_t;
  typedef logic [SLOT_BEAT_W-1:0] beat_index_t;
  typedef logic [ORDER_W-1:0] order_t;

  // Abort as the engine top drives it
  logic abort;
  logic abort_r;
  logic flush_rst_n;

  assign abort = ABORTS && i_abort_request;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abort_r <= 1'b0;
    end else begin
      abort_r <= abort;
    end
  end

  assign flush_rst_n = i_rst_n && !abort_r;

  // Design under proof
  logic fetch_ready;
  logic burst_ready;
  id_t arid;
  dram_addr_t araddr;
  logic [AXI_LEN_W-1:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic arvalid;
  logic [AXI_DATA_W-1:0] rdata;
  logic rready;
  logic beat_valid;
  logic [AXI_DATA_W-1:0] beat_data;
  logic [1:0] beat_resp;
  logic beat_fetch;
  logic beat_last;
  logic err_valid;
  logic [1:0] err_resp;
  cmd_seq_t err_seq;
  logic idle;

  fnp_dma_read u_read (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush_rst_n(flush_rst_n),
      .i_abort      (abort),
      .i_fetch_valid(i_fetch_valid),
      .i_fetch_addr (i_fetch_addr),
      .i_fetch_count(i_fetch_count),
      .o_fetch_ready(fetch_ready),
      .i_burst_valid(i_burst_valid),
      .o_burst_ready(burst_ready),
      .i_burst_addr (i_burst_addr),
      .i_burst_len  (i_burst_len),
      .i_burst_seq  (i_burst_seq),
      .o_arid       (arid),
      .o_araddr     (araddr),
      .o_arlen      (arlen),
      .o_arsize     (arsize),
      .o_arburst    (arburst),
      .o_arcache    (arcache),
      .o_arprot     (arprot),
      .o_arvalid    (arvalid),
      .i_arready    (i_arready),
      .i_rid        (i_rid),
      .i_rdata      (rdata),
      .i_rresp      (i_rresp),
      .i_rlast      (i_rlast),
      .i_rvalid     (i_rvalid),
      .o_rready     (rready),
      .o_beat_valid (beat_valid),
      .i_beat_ready (i_beat_ready),
      .o_beat_data  (beat_data),
      .o_beat_resp  (beat_resp),
      .o_beat_fetch (beat_fetch),
      .o_beat_last  (beat_last),
      .o_err_valid  (err_valid),
      .o_err_resp   (err_resp),
      .o_err_seq    (err_seq),
      .o_idle       (idle)
  );

  // The landing buffer keeps every data bit alike, and only bit 0 carries
  // the watched flag, so the proof builds it one bit wide.
  defparam u_read.u_landing.WIDTH = 1;

  // Start in reset
  logic started_r = 1'b0;
  logic out_of_reset_r;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    out_of_reset_r <= i_rst_n;
  end

  logic checking;
  assign checking = started_r && i_rst_n;

  // Handshakes
  logic ar_take;
  logic r_take;
  logic beat_take;
  logic fetch_take;

  assign ar_take = arvalid && i_arready;
  assign r_take = i_rvalid && rready;
  assign beat_take = beat_valid && i_beat_ready;
  assign fetch_take = i_fetch_valid && fetch_ready;

  // Subordinate state per ID
  logic [IDS-1:0] outstanding_r;
  beat_index_t length_r[IDS];
  beat_index_t returned_r[IDS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
    end else begin
      if (r_take && i_rlast) begin
        outstanding_r[i_rid] <= 1'b0;
      end
      if (ar_take) begin
        outstanding_r[arid] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_take) begin
      returned_r[i_rid] <= returned_r[i_rid] + 1'b1;
    end
    if (ar_take) begin
      length_r[arid]   <= SLOT_BEAT_W'(arlen);
      returned_r[arid] <= '0;
    end
  end

  // R payload held while RREADY is low
  logic r_stall_r;
  id_t rid_r;
  logic [AXI_DATA_W-1:0] rdata_r;
  logic [1:0] rresp_r;
  logic rlast_r;

  always_ff @(posedge i_clk) begin
    r_stall_r <= i_rst_n && i_rvalid && !rready;
    rid_r <= i_rid;
    rdata_r <= rdata;
    rresp_r <= i_rresp;
    rlast_r <= i_rlast;
  end

  // Requests as the DMA top presents them
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    if (started_r && !ABORTS) begin
      assume (i_rst_n);
    end
    if (i_fetch_valid) begin
      assume (i_fetch_count != '0 && i_fetch_count <= 3'd4);
    end
    if (i_burst_valid) begin
      assume (int'(i_burst_len) < AXI_READ_BURST_MAX);
    end
  end

  // AXI read subordinate. A reduced build has fewer read IDs than the ID
  // field can name, and the subordinate answers only those.
  always_comb begin
    if (i_rvalid) begin
      assume (int'(i_rid) < IDS && outstanding_r[i_rid]);
      assume (i_rlast == (returned_r[i_rid] == length_r[i_rid]));
    end
    if (r_stall_r) begin
      assume (i_rvalid && i_rid == rid_r && rdata == rdata_r && i_rresp == rresp_r &&
              i_rlast == rlast_r);
    end
  end

  // Which requester each AR came from. An AR loaded in the cycle of
  // o_burst_ready is a load burst, any other new AR a fetch.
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
    burst_taken_r <= i_rst_n && burst_ready;
    burst_addr_r <= i_burst_addr;
    burst_len_r <= i_burst_len;
    ar_stall_r <= i_rst_n && arvalid && !i_arready;
    if (ar_new) begin
      ar_fetch_r <= ar_fetch;
    end
    if (fetch_take) begin
      fetch_addr_r <= i_fetch_addr;
      fetch_len_r  <= AXI_LEN_W'(2 * int'(i_fetch_count) - 1);
    end
  end

  assign ar_new   = arvalid && !ar_stall_r;
  assign ar_fetch = ar_new ? !burst_taken_r : ar_fetch_r;

  // Watched beat
  order_t watch_order_r;
  beat_index_t watch_beat_r;
  beat_index_t watch_length_r;
  logic watch_fetch_r;

  // Held by an assumption rather than by a register that reloads itself,
  // which synthesis would take for an undriven net.
  always_ff @(posedge i_clk) begin
    watch_order_r <= i_watch_order;
    watch_beat_r  <= i_watch_beat;
  end

  always_comb begin
    if (started_r) begin
      assume (i_watch_order == watch_order_r && i_watch_beat == watch_beat_r);
    end
  end

  // AR order number of each outstanding burst, and the next beat expected
  order_t ar_order_r;
  order_t id_order_r[IDS];
  order_t expect_order_r;
  beat_index_t expect_beat_r;
  logic r_watched;
  logic beat_watched;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_order_r <= '0;
      expect_order_r <= '0;
      expect_beat_r <= '0;
    end else begin
      if (ar_take) begin
        ar_order_r <= ar_order_r + 1'b1;
      end
      if (beat_take && beat_last) begin
        expect_order_r <= expect_order_r + 1'b1;
        expect_beat_r  <= '0;
      end else if (beat_take) begin
        expect_beat_r <= expect_beat_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_take) begin
      id_order_r[arid] <= ar_order_r;
    end
    if (ar_take && ar_order_r == watch_order_r) begin
      watch_length_r <= SLOT_BEAT_W'(arlen);
      watch_fetch_r  <= ar_fetch;
    end
  end

  assign r_watched = id_order_r[i_rid] == watch_order_r && returned_r[i_rid] == watch_beat_r;
  assign rdata = AXI_DATA_W'(r_watched);
  assign beat_watched = beat_data[0];

  // A beat that was not accepted is repeated as it was
  logic beat_stall_r;
  logic beat_watched_r;
  logic beat_fetch_r;
  logic beat_last_r;

  always_ff @(posedge i_clk) begin
    beat_stall_r <= flush_rst_n && beat_valid && !i_beat_ready;
    beat_watched_r <= beat_watched;
    beat_fetch_r <= beat_fetch;
    beat_last_r <= beat_last;
  end

  // AR matches its request and holds until taken
  id_t arid_r;
  dram_addr_t araddr_r;
  logic [AXI_LEN_W-1:0] arlen_r;

  always_ff @(posedge i_clk) begin
    arid_r   <= arid;
    araddr_r <= araddr;
    arlen_r  <= arlen;
  end

  // Induction strengthening of the return proof. It names registers of the
  // read side, so it changes with them. Slot s holds the burst of AR order
  // head_order + (s - slot_head). The beats between the drain and the output
  // follow each other in AR order, so their positions follow from their last
  // flags, and only the watched beat carries the flag.
  localparam int unsigned META_W = 4;
  localparam int unsigned FIFO_DEPTH = 4;

  typedef struct packed {
    order_t order;
    beat_index_t beat;
  } position_t;

  function automatic position_t next_position(position_t position, logic last);
    position_t next;
    next.order = last ? position.order + 1'b1 : position.order;
    next.beat  = last ? '0 : position.beat + 1'b1;
    return next;
  endfunction

  order_t head_order;
  logic [SLOT_W:0] slots_used;
  logic [SLOT_W:0] slots_issued;
  order_t watch_distance;
  logic watch_issued;
  logic [SLOT_W-1:0] watch_slot;
  logic stream_consistent;
  logic ring_consistent;
  logic id_consistent;
  logic stream_watched;
  logic ring_watched;
  logic id_watched;
  logic fifo_watched[FIFO_DEPTH];
  logic [META_W-1:0] fifo_meta[FIFO_DEPTH];

  assign slots_used = u_read.slots_used_r;
  assign head_order = ar_order_r + order_t'(u_read.ar_valid_r) - order_t'(slots_used);

  // Slots of bursts whose AR was taken, and where the watched one lies
  assign slots_issued = slots_used - (SLOT_W + 1)'(u_read.ar_valid_r);
  assign watch_distance = watch_order_r - head_order;
  assign watch_issued = watch_distance < order_t'(slots_issued);
  assign watch_slot = u_read.slot_head_r + SLOT_W'(watch_distance);

  for (genvar entry = 0; entry < FIFO_DEPTH; entry++) begin : g_fifo_entry
    logic [1:0] pointer;
    assign pointer = u_read.u_beat_fifo.read_ptr_r + 2'(entry);
    assign fifo_watched[entry] = u_read.u_beat_fifo.slot_r[pointer][META_W];
    assign fifo_meta[entry] = u_read.u_beat_fifo.slot_r[pointer][META_W-1:0];
  end

  // Beat FIFO and the read in flight, then the drain position
  always_comb begin
    int count;
    position_t position;
    logic watched;
    logic [META_W-1:0] meta;

    stream_consistent = 1'b1;
    stream_watched = 1'b1;
    watched = 1'b0;
    meta = '0;
    count = int'(u_read.u_beat_fifo.count_r);
    stream_consistent &= count + int'(u_read.read_pending_r) <= FIFO_DEPTH;
    stream_consistent &= u_read.u_beat_fifo.count_r[1:0] ==
        u_read.u_beat_fifo.write_ptr_r - u_read.u_beat_fifo.read_ptr_r;
    position.order = expect_order_r;
    position.beat  = expect_beat_r;
    for (int entry = 0; entry <= FIFO_DEPTH; entry++) begin
      if (entry < count || (entry == count && u_read.read_pending_r)) begin
        if (entry < count) begin
          watched = fifo_watched[entry];
          meta = fifo_meta[entry];
        end else begin
          watched = u_read.landing_rdata[0];
          meta = META_W'(u_read.beat_meta_r);
        end
        stream_watched &= watched ==
            (position.order == watch_order_r && position.beat == watch_beat_r);
        if (position.order == watch_order_r) begin
          stream_watched &= meta[1] == watch_fetch_r && meta[0] ==
              (position.beat == watch_length_r) && position.beat <= watch_length_r;
        end
        position = next_position(position, meta[0]);
      end
    end
    stream_consistent &= position.order == head_order && position.beat == u_read.drain_beat_r;
  end

  // Slot ring and the landing buffer
  always_comb begin
    logic [SLOT_W-1:0] slot;
    logic [SLOT_W-1:0] distance;
    logic used;
    logic owned;
    logic stored;

    ring_consistent = 1'b1;
    ring_watched = 1'b1;
    owned = 1'b0;
    stored = 1'b0;
    ring_consistent &= slots_used <= (SLOT_W + 1)'(LANDING_SLOTS);
    ring_consistent &= u_read.slot_tail_r == u_read.slot_head_r + SLOT_W'(slots_used);
    if (slots_used == '0) begin
      ring_consistent &= u_read.drain_beat_r == '0;
    end else begin
      ring_consistent &= (SLOT_BEAT_W + 1)'(u_read.drain_beat_r) <=
          u_read.landed_r[u_read.slot_head_r];
      ring_consistent &= u_read.drain_beat_r <= u_read.slot_len_r[u_read.slot_head_r];
    end
    if (watch_issued) begin
      ring_watched &= u_read.slot_len_r[watch_slot] == watch_length_r &&
          u_read.slot_fetch_r[watch_slot] == watch_fetch_r;
    end
    if (watch_issued && watch_slot == u_read.slot_head_r) begin
      ring_watched &= u_read.drain_beat_r <= watch_length_r;
    end

    for (int index = 0; index < LANDING_SLOTS; index++) begin
      slot = SLOT_W'(index);
      distance = slot - u_read.slot_head_r;
      used = (SLOT_W + 1)'(distance) < slots_used;
      if (!used) begin
        ring_consistent &= u_read.landed_r[slot] == '0;
      end else begin
        ring_consistent &= u_read.landed_r[slot] <=
            (SLOT_BEAT_W + 1)'(u_read.slot_len_r[slot]) + 1'b1;
        owned = 1'b0;
        for (int id = 0; id < IDS; id++) begin
          owned |= u_read.id_busy_r[id] && u_read.id_slot_r[id] == slot;
        end
        if (!owned) begin
          ring_consistent &= u_read.landed_r[slot] ==
              (SLOT_BEAT_W + 1)'(u_read.slot_len_r[slot]) + 1'b1;
        end
        for (int beat = 0; beat < AXI_READ_BURST_MAX; beat++) begin
          stored = u_read.u_landing.g_flops.storage_r[{slot, SLOT_BEAT_W'(beat)}][0];
          if ((SLOT_BEAT_W + 1)'(beat) < u_read.landed_r[slot]) begin
            ring_watched &= stored == (watch_issued && slot == watch_slot &&
                                          SLOT_BEAT_W'(beat) == watch_beat_r);
          end
        end
      end
    end
  end

  // Busy IDs own distinct used slots, and the bursts in flight on the bus
  always_comb begin
    logic [SLOT_W-1:0] slot;
    logic [SLOT_W-1:0] distance;

    id_consistent = 1'b1;
    id_watched = 1'b1;
    for (int id = 0; id < IDS; id++) begin
      slot = u_read.id_slot_r[id];
      distance = slot - u_read.slot_head_r;
      if (outstanding_r[id]) begin
        id_consistent &= u_read.id_busy_r[id];
        id_consistent &= id_order_r[id] == head_order + order_t'(distance);
        id_consistent &= length_r[id] == u_read.slot_len_r[slot];
        id_consistent &= returned_r[id] <= length_r[id];
        id_consistent &= (SLOT_BEAT_W + 1)'(returned_r[id]) ==
            (SLOT_BEAT_W + 1)'(u_read.id_beat_r[id]) +
            (SLOT_BEAT_W + 1)'(u_read.r_valid_r && u_read.r_id_r == id_t'(id));
      end
      if (u_read.id_busy_r[id]) begin
        id_consistent &= (SLOT_W + 1)'(distance) < slots_used;
        id_consistent &= u_read.landed_r[slot] == (SLOT_BEAT_W + 1)'(u_read.id_beat_r[id]);
        id_consistent &= u_read.id_beat_r[id] <= u_read.slot_len_r[slot];
        id_consistent &= outstanding_r[id] ||
            (u_read.ar_valid_r && arid == id_t'(id)) ||
            (u_read.r_valid_r && u_read.r_last_r && u_read.r_id_r == id_t'(id));
        for (int other = 0; other < IDS; other++) begin
          if (other != id && u_read.id_busy_r[other]) begin
            id_consistent &= u_read.id_slot_r[other] != slot;
          end
        end
      end
    end

    // AR waiting for its handshake
    if (u_read.ar_valid_r) begin
      slot = u_read.id_slot_r[arid];
      id_consistent &= int'(arid) < IDS;
      id_consistent &= u_read.id_busy_r[arid] && !outstanding_r[arid];
      id_consistent &= !(u_read.r_valid_r && u_read.r_id_r == arid);
      id_consistent &= slot == u_read.slot_tail_r - 1'b1;
      id_consistent &= u_read.id_beat_r[arid] == '0;
      id_consistent &= int'(arlen) < AXI_READ_BURST_MAX;
      id_consistent &= u_read.slot_len_r[slot] == SLOT_BEAT_W'(arlen);
      id_consistent &= u_read.slot_fetch_r[slot] == ar_fetch;
    end
    if (u_read.fetch_valid_r) begin
      id_consistent &= u_read.fetch_len_r < AXI_LEN_W'(8);
    end

    // Beat between the R channel and the landing buffer
    if (u_read.r_valid_r) begin
      slot = u_read.id_slot_r[u_read.r_id_r];
      distance = slot - u_read.slot_head_r;
      id_consistent &= int'(u_read.r_id_r) < IDS;
      id_consistent &= u_read.id_busy_r[u_read.r_id_r];
      id_watched &= u_read.r_data_r[0] == (head_order + order_t'(distance) == watch_order_r &&
                                              u_read.id_beat_r[u_read.r_id_r] == watch_beat_r);
      id_consistent &= u_read.r_last_r ==
          (u_read.id_beat_r[u_read.r_id_r] == u_read.slot_len_r[slot]);
      id_consistent &= u_read.r_last_r || outstanding_r[u_read.r_id_r];
      id_consistent &= !u_read.r_last_r || !outstanding_r[u_read.r_id_r];
    end
  end

  // Properties
  always_ff @(posedge i_clk) begin
    if (checking && ABORTS) begin
      // Read IDs
      if (ar_take) begin
        assert (!outstanding_r[arid]);
      end

      // AR channel
      if (ar_stall_r) begin
        assert (arvalid && arid == arid_r && araddr == araddr_r && arlen == arlen_r);
      end
      if (arvalid) begin
        assert (int'(arlen) < AXI_READ_BURST_MAX);
        assert (arsize == AXI_SIZE_BEAT && arburst == AXI_BURST_INCR);
        assert (arcache == AXI_CACHE_NORMAL && arprot == '0);
      end
      if (ar_new && !burst_taken_r) begin
        assert (araddr == fetch_addr_r && arlen == fetch_len_r);
      end
      if (ar_new && burst_taken_r) begin
        assert (araddr == burst_addr_r && arlen == burst_len_r);
      end

      // Landing space
      if (out_of_reset_r) begin
        assert (rready);
      end
    end

    // Induction strengthening. These name registers of the read side, so
    // they change with it.
    if (checking && ABORTS) begin
      for (int id = 0; id < IDS; id++) begin
        if (outstanding_r[id]) begin
          assert (u_read.id_busy_r[id]);
        end
      end
      if (u_read.ar_valid_r) begin
        assert (u_read.id_busy_r[arid] && !outstanding_r[arid]);
        assert (int'(arlen) < AXI_READ_BURST_MAX);
      end
      if (u_read.r_valid_r && u_read.r_last_r) begin
        assert (!outstanding_r[u_read.r_id_r]);
      end
      if (u_read.fetch_valid_r) begin
        assert (u_read.fetch_addr_r == fetch_addr_r && u_read.fetch_len_r == fetch_len_r);
        assert (fetch_len_r < AXI_LEN_W'(8));
      end
      assert (u_read.rready_r == out_of_reset_r);
    end

    // The structure of the ID table, the slot ring and the beat stream is
    // proved on its own, and the return proof takes it as given.
    if (checking && !ABORTS && STRUCTURE) begin
      assert (!abort_r);
      assert (!r_stall_r);
      assert (u_read.rready_r == out_of_reset_r);
      assert (out_of_reset_r || outstanding_r == '0);
      assert (stream_consistent);
      assert (ring_consistent);
      assert (id_consistent);
    end
    if (checking && !ABORTS && !STRUCTURE) begin
      assume (!abort_r);
      assume (!r_stall_r);
      assume (u_read.rready_r == out_of_reset_r);
      assume (out_of_reset_r || outstanding_r == '0);
      assume (stream_consistent);
      assume (ring_consistent);
      assume (id_consistent);
      assert (stream_watched);
      assert (ring_watched);
      assert (id_watched);
    end

    if (checking && !ABORTS && !STRUCTURE) begin
      // Beat stream
      if (beat_stall_r) begin
        assert (beat_valid && beat_watched == beat_watched_r && beat_fetch == beat_fetch_r &&
                beat_last == beat_last_r);
      end

      // The watched beat at its own position and nowhere else, and its
      // burst's last flag and destination
      if (beat_take) begin
        assert (beat_watched == (expect_order_r == watch_order_r && expect_beat_r == watch_beat_r));
      end
      if (beat_take && expect_order_r == watch_order_r) begin
        assert (beat_fetch == watch_fetch_r);
        assert (beat_last == (expect_beat_r == watch_length_r));
      end

      // Every burst delivered once idle
      if (idle) begin
        assert (expect_order_r == ar_order_r && expect_beat_r == '0 && outstanding_r == '0);
      end
    end
  end

  logic unused_ok;
  assign unused_ok = ^{beat_resp, beat_data[AXI_DATA_W-1:1], err_valid, err_resp, err_seq};

endmodule
