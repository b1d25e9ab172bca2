// Cuts rows into AXI bursts of at most MAX_BEATS beats
//
// A row's bursts cover every beat that holds one of its bytes, so an
// unaligned row reads or writes whole beats at both ends. Bursts end on
// MAX_BEATS boundaries, which keeps them inside a 4 KiB page and keeps every
// burst of a long row at full length after the first.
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
    output logic                       o_burst_cmd_last,

    output logic o_idle
);

  localparam int unsigned BURST_BEAT_W = $clog2(MAX_BEATS);

  typedef logic [BEAT_ADDR_W-1:0] beat_addr_t;
  typedef logic [BURST_BEAT_W:0] burst_beats_t;

  logic busy_r;
  logic busy_nxt;
  beat_addr_t beat_r;
  beat_addr_t beat_nxt;
  row_beats_t left_r;
  row_beats_t left_nxt;
  logic cmd_last_r;

  logic burst_valid_r;
  logic burst_valid_nxt;
  beat_addr_t burst_beat_r;
  logic [AXI_LEN_W-1:0] burst_len_r;
  logic burst_cmd_last_r;

  burst_beats_t to_boundary;
  row_beats_t burst_beats;
  logic out_free;
  logic emit;
  logic take_row;

  assign out_free = !burst_valid_r || i_burst_ready;
  assign emit = busy_r && out_free;
  assign take_row = i_row_valid && (!busy_r || (emit && left_r == burst_beats));
  assign o_row_next = take_row;

  // Burst length: to the row end or the next burst boundary
  always_comb begin
    to_boundary = burst_beats_t'(MAX_BEATS) - burst_beats_t'(beat_r[BURST_BEAT_W-1:0]);
    burst_beats = ROW_BEATS_W'(to_boundary);
    if (left_r < burst_beats) begin
      burst_beats = left_r;
    end
  end

  always_comb begin
    busy_nxt = busy_r;
    beat_nxt = beat_r;
    left_nxt = left_r;
    burst_valid_nxt = burst_valid_r && !i_burst_ready;

    if (emit) begin
      burst_valid_nxt = 1'b1;
      beat_nxt = beat_r + BEAT_ADDR_W'(burst_beats);
      left_nxt = left_r - burst_beats;
      busy_nxt = (left_r != burst_beats);
    end

    // The next row follows in the cycle of the last burst
    if (take_row) begin
      busy_nxt = 1'b1;
      beat_nxt = i_row.dram_addr[AXI_ADDR_W-1:BEAT_OFFSET_W];
      left_nxt = row_beats(i_row.dram_addr[BEAT_OFFSET_W-1:0], i_row.row_bytes);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      burst_valid_r <= 1'b0;
      left_r <= '0;
      cmd_last_r <= 1'b0;
    end else begin
      busy_r <= busy_nxt;
      burst_valid_r <= burst_valid_nxt;
      left_r <= left_nxt;
      if (take_row) begin
        cmd_last_r <= i_row.last;
      end
    end
  end

  // Addresses and the burst register, not reset
  always_ff @(posedge i_clk) begin
    beat_r <= beat_nxt;
    if (emit) begin
      burst_beat_r <= beat_r;
      burst_len_r <= AXI_LEN_W'(burst_beats - 1'b1);
      burst_cmd_last_r <= cmd_last_r && (left_r == burst_beats);
    end
  end

  assign o_burst_valid = burst_valid_r;
  assign o_burst_addr = {burst_beat_r, BEAT_OFFSET_W'(0)};
  assign o_burst_len = burst_len_r;
  assign o_burst_cmd_last = burst_cmd_last_r;
  assign o_idle = !busy_r && !burst_valid_r;

  logic unused_row_umem;
  assign unused_row_umem = ^i_row.umem_addr;

`ifndef SYNTHESIS
  // Checks
  a_burst_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_burst_valid && !i_burst_ready |=> o_burst_valid && $stable(
      {o_burst_addr, o_burst_len, o_burst_cmd_last}
  ))
  else $error("fnp_dma_split: burst dropped or changed before it was taken");

  a_burst_in_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_burst_valid |-> int'(o_burst_addr[PAGE_BEAT_W+BEAT_OFFSET_W-1:BEAT_OFFSET_W]) +
      int'(o_burst_len) < PAGE_BEATS && int'(o_burst_len) < MAX_BEATS)
  else $error("fnp_dma_split: burst crosses a 4 KiB page or exceeds %0d beats", MAX_BEATS);

  a_boundary_in_page :
  assert property (@(posedge i_clk) PAGE_BEATS % MAX_BEATS == 0)
  else $error("fnp_dma_split: %0d beats do not divide a 4 KiB page", MAX_BEATS);

  a_row_has_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r |-> left_r != '0)
  else $error("fnp_dma_split: busy with no beats left");
`endif

endmodule
