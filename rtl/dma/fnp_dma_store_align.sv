// Store realigner: word pairs in, DRAM beats with exact byte strobes out
//
// Beat k of a row holds row bytes from 32k minus the row's start offset, so
// it is the current pair shifted up by the offset with the top of the
// previous pair below it. The first and last beats of a row carry partial
// strobes, and a row whose bytes spill past its last pair takes one beat more.
// When the next row starts inside a row's last beat, we hold that beat back
// and merge it into the next row's first beat, so it goes out once.
module fnp_dma_store_align
  import fnp_pkg::*;
  import fnp_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Rows of the store queue
    input  logic     i_row_valid,
    output logic     o_row_next,
    input  dma_row_t i_row,

    // Word pairs in row order
    input  logic              i_pair_valid,
    output logic              o_pair_ready,
    input  logic [PAIR_W-1:0] i_pair_data,

    // Beats out
    output logic                  o_beat_valid,
    input  logic                  i_beat_ready,
    output logic [AXI_DATA_W-1:0] o_beat_data,
    output logic [AXI_STRB_W-1:0] o_beat_strb,
    output logic                  o_beat_cmd_last,

    output logic o_idle
);

  localparam logic [AXI_STRB_W-1:0] LOWEST_BYTE = 1;

  typedef logic [BEAT_OFFSET_W-1:0] offset_t;

  logic row_active_r;
  offset_t offset_r;
  offset_t end_r;
  logic extra_r;
  logic first_r;
  logic flush_r;
  logic row_last_r;
  logic joins_next_r;
  row_beats_t beats_left_r;
  row_beats_t pairs_left_r;
  logic [PAIR_W-1:0] prev_r;

  logic beat_valid_r;
  logic [AXI_DATA_W-1:0] beat_data_r;
  logic [AXI_STRB_W-1:0] beat_strb_r;
  logic beat_cmd_last_r;

  // Beat shared with the next row
  logic held_valid_r;
  logic [AXI_DATA_W-1:0] held_data_r;
  logic [AXI_STRB_W-1:0] held_strb_r;

  logic out_free;
  logic take_row;
  logic pair_pop;
  logic emit;
  logic last_beat;
  logic row_end;
  logic hold;

  assign out_free = !beat_valid_r || i_beat_ready;
  assign take_row = i_row_valid && (!row_active_r || row_end);
  assign pair_pop = row_active_r && !flush_r && i_pair_valid && out_free;
  assign emit = pair_pop || (flush_r && out_free);
  assign last_beat = (beats_left_r == row_beats_t'(1));
  assign row_end = emit && last_beat;
  assign hold = last_beat && joins_next_r && (end_r != '0);

  assign o_pair_ready = pair_pop;
  assign o_row_next = take_row;

  // Beat assembly
  logic [  2*PAIR_W-1:0] window;
  logic [AXI_DATA_W-1:0] shifted;
  logic [AXI_STRB_W-1:0] strb;

  assign window  = {(flush_r ? PAIR_W'(0) : i_pair_data), (first_r ? PAIR_W'(0) : prev_r)};
  assign shifted = AXI_DATA_W'((window << {offset_r, 3'b000}) >> PAIR_W);

  always_comb begin
    strb = '1;
    if (first_r) begin
      strb = strb & ~((LOWEST_BYTE << offset_r) - 1'b1);
    end
    if (last_beat && end_r != '0) begin
      strb = strb & ((LOWEST_BYTE << end_r) - 1'b1);
    end
  end

  // The held bytes lie below this row's offset, where the new beat has none
  logic [AXI_DATA_W-1:0] merged_data;
  logic [AXI_STRB_W-1:0] merged_strb;

  always_comb begin
    merged_data = shifted;
    merged_strb = strb;
    if (held_valid_r) begin
      merged_strb = strb | held_strb_r;
      for (int byte_index = 0; byte_index < AXI_STRB_W; byte_index++) begin
        if (held_strb_r[byte_index]) begin
          merged_data[8*byte_index+:8] = held_data_r[8*byte_index+:8];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_active_r <= 1'b0;
      flush_r <= 1'b0;
      beat_valid_r <= 1'b0;
      held_valid_r <= 1'b0;
    end else begin
      if (take_row) begin
        row_active_r <= 1'b1;
      end else if (row_end) begin
        row_active_r <= 1'b0;
      end

      if (row_end) begin
        flush_r <= 1'b0;
      end else if (pair_pop && pairs_left_r == row_beats_t'(1)) begin
        flush_r <= 1'b1;
      end

      if (emit && !hold) begin
        beat_valid_r <= 1'b1;
      end else if (i_beat_ready) begin
        beat_valid_r <= 1'b0;
      end

      if (emit) begin
        held_valid_r <= hold;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_r <= 1'b0;
      extra_r <= 1'b0;
      row_last_r <= 1'b0;
      joins_next_r <= 1'b0;
      beats_left_r <= '0;
      pairs_left_r <= '0;
    end else if (take_row) begin
      first_r <= 1'b1;
      row_last_r <= i_row.last;
      joins_next_r <= i_row.joins_next;
      extra_r <= row_has_extra_beat(
          i_row.dram_addr[BEAT_OFFSET_W-1:0], i_row.row_bytes[BEAT_OFFSET_W-1:0]
      );
      beats_left_r <= row_beats(i_row.dram_addr[BEAT_OFFSET_W-1:0], i_row.row_bytes);
      pairs_left_r <= row_pairs(i_row.row_bytes);
    end else begin
      if (pair_pop) begin
        pairs_left_r <= pairs_left_r - 1'b1;
      end
      if (emit) begin
        first_r <= 1'b0;
        beats_left_r <= beats_left_r - 1'b1;
      end
    end
  end

  // Row data and the beat register, not reset
  always_ff @(posedge i_clk) begin
    if (take_row) begin
      offset_r <= i_row.dram_addr[BEAT_OFFSET_W-1:0];
      end_r <= i_row.dram_addr[BEAT_OFFSET_W-1:0] + i_row.row_bytes[BEAT_OFFSET_W-1:0];
    end else if (pair_pop) begin
      prev_r <= i_pair_data;
    end
    if (emit && !hold) begin
      beat_data_r <= merged_data;
      beat_strb_r <= merged_strb;
      beat_cmd_last_r <= last_beat && row_last_r;
    end
    if (emit && hold) begin
      held_data_r <= merged_data;
      held_strb_r <= merged_strb;
    end
  end

  assign o_beat_valid = beat_valid_r;
  assign o_beat_data = beat_data_r;
  assign o_beat_strb = beat_strb_r;
  assign o_beat_cmd_last = beat_cmd_last_r;
  assign o_idle = !row_active_r && !beat_valid_r && !held_valid_r;

  logic unused_row_fields;
  assign unused_row_fields = ^{i_row.joins_prev, i_row.umem_addr};

`ifndef SYNTHESIS
  // Checks
  logic unused_extra;
  assign unused_extra = extra_r;

  // Edge that took a reset, which the hold check excuses
  logic reset_taken_r;

  always_ff @(posedge i_clk) begin
    reset_taken_r <= !i_rst_n;
  end

  a_beat_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_beat_valid && !i_beat_ready |=> reset_taken_r || (o_beat_valid && $stable(
      {o_beat_data, o_beat_strb}
  )))
  else $error("fnp_dma_store_align: beat dropped or changed before it was taken");

  a_held_disjoint :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      emit && held_valid_r |-> (strb & held_strb_r) == '0 && first_r)
  else $error("fnp_dma_store_align: held beat overlaps the next row's bytes");

  a_held_joins :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_row && (row_active_r ? hold : held_valid_r) |-> i_row.joins_prev &&
      i_row.dram_addr[BEAT_OFFSET_W-1:0] == end_r)
  else $error("fnp_dma_store_align: held beat before a row that does not continue it");

  a_pairs_match_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      row_end |-> pairs_left_r == '0 || (pair_pop && pairs_left_r == row_beats_t'(1)))
  else $error("fnp_dma_store_align: row ended with pairs left");

  a_extra_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pair_pop && pairs_left_r == row_beats_t'(1) |-> extra_r == !last_beat)
  else $error("fnp_dma_store_align: beat and pair counts disagree");
`endif

endmodule
