// Load realigner: DRAM beats in, whole unified-memory word pairs out
//
// Row byte b goes to word b/16, so pair j of a row is the 32 bytes that
// start at the row's byte offset within beat j. We keep the previous beat
// and shift the two-beat window down by that offset, one pair a cycle. A row
// that starts inside the beat where the row before it ended begins with that
// beat already in the window. A command is done when the umem reports that
// its last pair has landed.
module fnp_dma_load_align
  import fnp_pkg::*;
  import fnp_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,

    // Rows of the load queue and their commands
    input  logic     i_row_valid,
    output logic     o_row_next,
    input  dma_row_t i_row,
    input  logic     i_info_valid,
    output logic     o_info_next,
    input  sb_tag_t  i_info_tag,

    // Load beats in AR order
    input  logic                  i_beat_valid,
    output logic                  o_beat_ready,
    input  logic [AXI_DATA_W-1:0] i_beat_data,

    // Unified-memory write port
    output logic                                             o_uw_valid,
    output umem_addr_t [DMA_PORT_WORDS-1:0]                  o_uw_addr,
    output logic       [DMA_PORT_WORDS-1:0]                  o_uw_en,
    output logic       [DMA_PORT_WORDS-1:0][UMEM_WORD_W-1:0] o_uw_data,
    input  logic                                             i_uw_ready,
    input  logic                                             i_uw_done,

    // Completion
    output logic    o_done,
    output sb_tag_t o_done_tag,

    output logic o_idle
);

  localparam int unsigned DONE_DEPTH = SB_ENTRIES;
  localparam int unsigned SEQ_W = 16;
  localparam int unsigned HALF_PAIR_BYTES = BEAT_BYTES / 2;
  localparam logic [BEAT_BYTES-1:0] LOWEST_BYTE = 1;

  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [BEAT_OFFSET_W-1:0] offset_t;

  typedef struct packed {
    sb_tag_t tag;
    seq_t seq;
  } done_entry_t;

  // Row state
  logic row_active_r;
  offset_t offset_r;
  offset_t tail_r;
  logic extra_r;
  logic first_r;
  logic flush_r;
  logic row_last_r;
  row_beats_t beats_left_r;
  row_beats_t pairs_left_r;
  umem_addr_t umem_r;
  logic [AXI_DATA_W-1:0] prev_r;

  // Output register
  logic uw_valid_r;
  umem_addr_t [DMA_PORT_WORDS-1:0] uw_addr_r;
  logic [DMA_PORT_WORDS-1:0] uw_en_r;
  logic [PAIR_W-1:0] uw_data_r;
  logic uw_cmd_last_r;
  sb_tag_t uw_tag_r;

  logic uw_take;
  logic out_free;
  logic take_row;
  logic beat_pop;
  logic emit;
  logic last_pair;
  logic row_end;
  logic shared;
  row_beats_t take_beats;

  assign uw_take = o_uw_valid && i_uw_ready;
  assign out_free = !uw_valid_r || uw_take;
  assign take_row = i_row_valid && (!row_active_r || row_end);
  assign beat_pop = row_active_r && !flush_r && i_beat_valid && out_free;
  assign emit = (flush_r && out_free) || (beat_pop && !first_r);
  assign last_pair = (pairs_left_r == row_beats_t'(1));
  assign row_end = (flush_r && out_free) || (beat_pop && beats_left_r == row_beats_t'(1) && extra_r);

  assign shared = i_row.joins_prev && (i_row.dram_addr[BEAT_OFFSET_W-1:0] != '0);
  assign take_beats = row_beats(i_row.dram_addr[BEAT_OFFSET_W-1:0], i_row.row_bytes);

  assign o_beat_ready = beat_pop;
  assign o_row_next = take_row;
  assign o_info_next = row_end && row_last_r;

  // Pair assembly: window shift and tail clear
  logic [2*AXI_DATA_W-1:0] window;
  logic [PAIR_W-1:0] pair_data;
  logic [BEAT_BYTES-1:0] byte_keep;

  assign window = {(flush_r ? AXI_DATA_W'(0) : i_beat_data), prev_r};

  always_comb begin
    byte_keep = '1;
    if (last_pair && tail_r != '0) begin
      byte_keep = (LOWEST_BYTE << tail_r) - 1'b1;
    end
    pair_data = PAIR_W'(window >> {offset_r, 3'b000});
    for (int byte_index = 0; byte_index < BEAT_BYTES; byte_index++) begin
      if (!byte_keep[byte_index]) begin
        pair_data[8*byte_index+:8] = '0;
      end
    end
  end

  // Row control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_active_r <= 1'b0;
      flush_r <= 1'b0;
    end else begin
      if (take_row) begin
        row_active_r <= 1'b1;
      end else if (row_end) begin
        row_active_r <= 1'b0;
      end

      // A shared row that lies inside its first beat has nothing to pop
      if (take_row) begin
        flush_r <= shared && (take_beats == row_beats_t'(1));
      end else if (row_end) begin
        flush_r <= 1'b0;
      end else if (beat_pop && beats_left_r == row_beats_t'(1)) begin
        flush_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_r <= 1'b0;
      extra_r <= 1'b0;
      row_last_r <= 1'b0;
      beats_left_r <= '0;
      pairs_left_r <= '0;
    end else if (take_row) begin
      first_r <= !shared;
      extra_r <= row_has_extra_beat(
          i_row.dram_addr[BEAT_OFFSET_W-1:0], i_row.row_bytes[BEAT_OFFSET_W-1:0]
      );
      row_last_r <= i_row.last;
      beats_left_r <= take_beats - row_beats_t'(shared);
      pairs_left_r <= row_pairs(i_row.row_bytes);
    end else begin
      if (beat_pop) begin
        first_r <= 1'b0;
        beats_left_r <= beats_left_r - 1'b1;
      end
      if (emit) begin
        pairs_left_r <= pairs_left_r - 1'b1;
      end
    end
  end

  // Row data, not reset. The last beat of a row stays in the window for a
  // shared row after it, so it is kept also in the cycle a row is taken.
  always_ff @(posedge i_clk) begin
    if (beat_pop) begin
      prev_r <= i_beat_data;
    end
    if (take_row) begin
      offset_r <= i_row.dram_addr[BEAT_OFFSET_W-1:0];
      tail_r   <= i_row.row_bytes[BEAT_OFFSET_W-1:0];
      umem_r   <= i_row.umem_addr;
    end else if (emit) begin
      umem_r <= umem_r + umem_addr_t'(DMA_PORT_WORDS);
    end
  end

  // Write port register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      uw_valid_r <= 1'b0;
    end else if (emit) begin
      uw_valid_r <= 1'b1;
    end else if (uw_take) begin
      uw_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (emit) begin
      uw_addr_r[0] <= umem_r;
      uw_addr_r[1] <= umem_r + 1'b1;
      uw_en_r[0] <= 1'b1;
      uw_en_r[1] <= !(last_pair && tail_r != '0 && tail_r <= offset_t'(HALF_PAIR_BYTES));
      uw_data_r <= pair_data;
      uw_cmd_last_r <= last_pair && row_last_r;
      uw_tag_r <= i_info_tag;
    end
  end

  // Abort blocks the write in the cycle it is seen
  assign o_uw_valid = uw_valid_r && !i_abort;
  assign o_uw_addr = uw_addr_r;
  assign o_uw_en = uw_en_r;
  assign o_uw_data = uw_data_r;

  // Completion: the write count at each command's last pair, matched
  // against landed writes
  seq_t accepted_r;
  seq_t landed_r;
  logic done_push_ready;
  logic done_head_valid;
  logic done_pop;
  done_entry_t done_head;
  done_entry_t done_entry;
  logic [$clog2(DONE_DEPTH+1)-1:0] done_count;

  assign done_entry.tag = uw_tag_r;
  assign done_entry.seq = accepted_r + 1'b1;
  assign done_pop = done_head_valid && (done_head.seq == landed_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accepted_r <= '0;
      landed_r <= '0;
      o_done <= 1'b0;
    end else begin
      accepted_r <= accepted_r + seq_t'(uw_take);
      landed_r <= landed_r + seq_t'(i_uw_done && !i_abort);
      o_done <= done_pop && !i_abort;
    end
  end

  always_ff @(posedge i_clk) begin
    if (done_pop) begin
      o_done_tag <= done_head.tag;
    end
  end

  fnp_fifo #(
      .DEPTH(DONE_DEPTH),
      .WIDTH($bits(done_entry_t))
  ) u_done_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(uw_take && uw_cmd_last_r),
      .o_ready(done_push_ready),
      .i_data (done_entry),
      .o_valid(done_head_valid),
      .i_ready(done_pop),
      .o_data (done_head),
      .o_count(done_count)
  );

  assign o_idle = !row_active_r && !uw_valid_r && !done_head_valid && (accepted_r == landed_r);

  logic unused_joins_next;
  assign unused_joins_next = i_row.joins_next;

`ifndef SYNTHESIS
  // Checks
  logic [$clog2(DONE_DEPTH+1)-1:0] unused_done_count;
  assign unused_done_count = done_count;

  // Edge that took a reset, which the hold check excuses
  logic reset_taken_r;

  always_ff @(posedge i_clk) begin
    reset_taken_r <= !i_rst_n;
  end

  a_uw_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      o_uw_valid && !i_uw_ready |=> reset_taken_r || ((o_uw_valid || i_abort) && $stable(
      {o_uw_addr, o_uw_en, o_uw_data}
  )))
  else $error("fnp_dma_load_align: umem write dropped or changed before it was taken");

  a_done_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      uw_take && uw_cmd_last_r |-> done_push_ready)
  else $error("fnp_dma_load_align: more than %0d loads waiting to land", DONE_DEPTH);

  a_no_extra_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_uw_done && !i_abort |-> landed_r != accepted_r)
  else $error("fnp_dma_load_align: umem write done with no write outstanding");

  a_info_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) row_active_r |-> i_info_valid)
  else $error("fnp_dma_load_align: row without its command");

  a_no_write_on_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_abort |-> !o_uw_valid)
  else $error("fnp_dma_load_align: umem write during abort");
`endif

endmodule
