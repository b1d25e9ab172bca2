// Cuts rows into AXI bursts of at most MAX_BEATS beats
//
// A run of rows that join each other is one byte range, and its bursts cover
// every beat that holds one of its bytes, so unaligned ends read or write
// whole beats. A beat shared by two rows counts once, in the earlier row. A
// burst stays open across rows and closes at the run's end, on a MAX_BEATS
// boundary (which keeps it inside a 4 KiB page) or after MERGE_ROWS rows.
// Each burst also carries the number of its command, counted in last rows.
module fnp_dma_split
  import fnp_pkg::*;
  import fnp_dma_pkg::*;
#(
    parameter int MAX_BEATS = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // Rows in
    input  logic     i_row_valid,
    output logic     o_row_next,
    input  dma_row_t i_row,

    // Bursts out
    output logic                       o_burst_valid,
    input  logic                       i_burst_ready,
    output dram_addr_t                 o_burst_addr,
    output logic       [AXI_LEN_W-1:0] o_burst_len,
    output cmd_seq_t                   o_burst_seq,

    output logic o_idle
);

  localparam int unsigned BURST_BEAT_W = $clog2(MAX_BEATS);

  typedef logic [BEAT_ADDR_W-1:0] beat_addr_t;
  typedef logic [BURST_BEAT_W:0] burst_beats_t;
  typedef logic [MERGE_ROWS_W-1:0] merge_rows_t;

  // Current row
  logic busy_r;
  beat_addr_t beat_r;
  row_beats_t left_r;
  logic joins_next_r;

  // Open burst: from open_beat_r up to beat_r
  logic open_r;
  beat_addr_t open_beat_r;
  burst_beats_t open_beats_r;
  merge_rows_t rows_r;

  logic burst_valid_r;
  beat_addr_t burst_beat_r;
  logic [AXI_LEN_W-1:0] burst_len_r;
  cmd_seq_t burst_seq_r;

  // Command of the current row and of the next row taken
  cmd_seq_t row_seq_r;
  cmd_seq_t next_seq_r;

  burst_beats_t to_boundary;
  burst_beats_t chunk;
  burst_beats_t burst_beats;
  logic row_done;
  logic at_boundary;
  logic may_continue;
  logic close;
  logic out_free;
  logic step;
  logic take_row;
  logic stays_open;
  logic shared;
  logic [BEAT_OFFSET_W-1:0] row_offset;
  row_beats_t row_beats_total;

  assign out_free = !burst_valid_r || i_burst_ready;

  // This cycle's share of the row: up to the row end or the next boundary
  always_comb begin
    to_boundary = burst_beats_t'(MAX_BEATS) - burst_beats_t'(beat_r[BURST_BEAT_W-1:0]);
    if (left_r < row_beats_t'(to_boundary)) begin
      chunk = burst_beats_t'(left_r);
      row_done = 1'b1;
      at_boundary = 1'b0;
    end else begin
      chunk = to_boundary;
      row_done = (left_r == row_beats_t'(to_boundary));
      at_boundary = 1'b1;
    end
  end

  // Beat after this cycle's share. The share never passes the boundary, so
  // only the window bits add, and the rest steps only at the boundary. Both
  // come from registers alone, because the step that selects them arrives
  // late from the read side's ready.
  beat_addr_t beat_advanced;
  row_beats_t left_advanced;

  always_comb begin
    beat_advanced = beat_r;
    if (at_boundary) begin
      beat_advanced = {beat_r[BEAT_ADDR_W-1:BURST_BEAT_W] + 1'b1, BURST_BEAT_W'(0)};
    end else begin
      beat_advanced[BURST_BEAT_W-1:0] = beat_r[BURST_BEAT_W-1:0] + chunk[BURST_BEAT_W-1:0];
    end
  end

  assign left_advanced = left_r - row_beats_t'(chunk);

  assign burst_beats = (open_r ? open_beats_r : '0) + chunk;
  assign may_continue = joins_next_r && (rows_r != merge_rows_t'(MERGE_ROWS));
  assign close = busy_r && (at_boundary || (row_done && !may_continue && burst_beats != '0));
  assign step = busy_r && (!close || out_free);
  assign take_row = i_row_valid && (!busy_r || (step && row_done));
  assign stays_open = busy_r ? (!close && (open_r || chunk != '0)) : open_r;
  assign o_row_next = take_row;

  // A row that starts inside the beat where the previous row ended skips it
  assign row_offset = i_row.dram_addr[BEAT_OFFSET_W-1:0];
  assign shared = i_row.joins_prev && (row_offset != '0);
  assign row_beats_total = row_beats(row_offset, i_row.row_bytes);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      open_r <= 1'b0;
      rows_r <= '0;
      burst_valid_r <= 1'b0;
      next_seq_r <= '0;
    end else begin
      if (take_row && i_row.last) begin
        next_seq_r <= next_seq_r + 1'b1;
      end

      if (close && step) begin
        burst_valid_r <= 1'b1;
      end else if (i_burst_ready) begin
        burst_valid_r <= 1'b0;
      end

      if (take_row) begin
        busy_r <= 1'b1;
      end else if (step && row_done) begin
        busy_r <= 1'b0;
      end

      if (step) begin
        if (close) begin
          open_r <= 1'b0;
        end else if (chunk != '0) begin
          open_r <= 1'b1;
        end
      end

      // Rows of the burst that the current row's next beats belong to
      if (take_row) begin
        rows_r <= stays_open ? rows_r + 1'b1 : merge_rows_t'(1);
      end else if (step && close) begin
        rows_r <= merge_rows_t'(1);
      end
    end
  end

  // Addresses, counts and the burst register, not reset
  always_ff @(posedge i_clk) begin
    if (take_row) begin
      beat_r <= i_row.dram_addr[AXI_ADDR_W-1:BEAT_OFFSET_W] + BEAT_ADDR_W'(shared);
      left_r <= row_beats_total - row_beats_t'(shared);
      joins_next_r <= i_row.joins_next;
      row_seq_r <= next_seq_r;
    end else if (step) begin
      beat_r <= beat_advanced;
      left_r <= left_advanced;
    end

    if (step && !close && chunk != '0) begin
      if (!open_r) begin
        open_beat_r <= beat_r;
      end
      open_beats_r <= burst_beats;
    end

    if (step && close) begin
      burst_beat_r <= open_r ? open_beat_r : beat_r;
      burst_len_r  <= AXI_LEN_W'(burst_beats - 1'b1);
      burst_seq_r  <= row_seq_r;
    end
  end

  assign o_burst_valid = burst_valid_r;
  assign o_burst_addr = {burst_beat_r, BEAT_OFFSET_W'(0)};
  assign o_burst_len = burst_len_r;
  assign o_burst_seq = burst_seq_r;
  assign o_idle = !busy_r && !open_r && !burst_valid_r;

  logic unused_row_fields;
  assign unused_row_fields = ^i_row.umem_addr;

`ifndef SYNTHESIS
  // Checks. A flop beside the state marks the edge that took a reset, so the
  // hold check forgets a burst that a reset of one cycle emptied.
  logic reset_taken_r;

  always_ff @(posedge i_clk) begin
    reset_taken_r <= !i_rst_n;
  end

  a_burst_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_burst_valid && !i_burst_ready |=> reset_taken_r || (o_burst_valid && $stable(
      {o_burst_addr, o_burst_len, o_burst_seq}
  )))
  else $error("fnp_dma_split: burst dropped or changed before it was taken");

  a_burst_in_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_burst_valid |-> int'(o_burst_addr[PAGE_BEAT_W+BEAT_OFFSET_W-1:BEAT_OFFSET_W]) +
      int'(o_burst_len) < PAGE_BEATS && int'(o_burst_len) < MAX_BEATS)
  else $error("fnp_dma_split: burst crosses a 4 KiB page or exceeds %0d beats", MAX_BEATS);

  a_burst_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_burst_valid |-> int'(o_burst_addr[BURST_BEAT_W+BEAT_OFFSET_W-1:BEAT_OFFSET_W]) +
      int'(o_burst_len) < MAX_BEATS)
  else $error("fnp_dma_split: burst crosses a %0d-beat boundary", MAX_BEATS);

  a_boundary_in_page :
  assert property (@(posedge i_clk) PAGE_BEATS % MAX_BEATS == 0)
  else $error("fnp_dma_split: %0d beats do not divide a 4 KiB page", MAX_BEATS);

  a_open_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      open_r |-> open_beats_r != '0 && open_beats_r < burst_beats_t'(MAX_BEATS) &&
      beat_r == open_beat_r + BEAT_ADDR_W'(open_beats_r))
  else $error("fnp_dma_split: open burst out of step with the row");

  a_rows_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rows_r <= merge_rows_t'(MERGE_ROWS))
  else $error("fnp_dma_split: burst spans %0d rows", rows_r);

  a_open_joins :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_r && !busy_r |-> joins_next_r)
  else $error("fnp_dma_split: burst left open after the end of a run");
`endif

endmodule
