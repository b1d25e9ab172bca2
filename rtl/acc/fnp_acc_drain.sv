// Drain of an accumulation row into one writeback block
//
// The first stage moves row lane 8 * lane_offset + x down to lane x and
// forms the first address of every drain segment. The second converts the
// lanes that are present in the draining update to BF16 or FP32, writes +0 in
// the others and packs the block, 8 BF16 or 4 FP32 values a word, with an
// enable for every word that holds a present lane. Segments are whole words,
// so word k belongs to one segment and its address is that segment's first
// address plus the position of the word in the segment.
module fnp_acc_drain
  import fnp_pkg::*;
#(
    parameter int LANES = MAX_LANES,
    parameter int WB_WORDS = LANES / 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                                        i_valid,
    input logic       [         LANES-1:0][FP32_W-1:0] i_row,
    input logic       [         LANES-1:0]             i_present,
    input logic       [ACC_BANK_IDX_W-1:0]             i_lane_offset,
    input logic                                        i_fp32,
    input umem_addr_t                                  i_addr,
    input logic       [  LOG2_FIELD_W-1:0]             i_reduce_log2,
    input logic       [  LOG2_FIELD_W-1:0]             i_segments_log2,
    input umem_addr_t                                  i_segment_stride,
    input sb_tag_t                                     i_tag,
    input logic                                        i_abort,

    output logic                                    o_valid,
    output logic    [WB_WORDS-1:0][UMEM_ADDR_W-1:0] o_addr,
    output logic    [WB_WORDS-1:0]                  o_en,
    output logic    [WB_WORDS-1:0][UMEM_WORD_W-1:0] o_data,
    output sb_tag_t                                 o_tag,
    output logic                                    o_nan,
    output sb_tag_t                                 o_nan_tag,
    output logic                                    o_busy
);

  localparam int BANKS = LANES / ACC_LANES_PER_BANK;
  localparam int FP32_PER_WORD = UMEM_WORD_W / FP32_W;
  localparam int BF16_PER_WORD = UMEM_WORD_W / BF16_W;
  localparam int BF16_WORDS = LANES / BF16_PER_WORD;
  localparam int FP32_MAN_W = 23;
  localparam int LANE_LOG2 = $clog2(LANES);
  localparam int WORD_IDX_W = $clog2(WB_WORDS);
  localparam int SHIFT_W = $clog2(WORD_IDX_W + 1);
  localparam logic [7:0] EXP_ONES = '1;

  function automatic logic is_nan(input logic [FP32_W-2:0] magnitude);
    return (magnitude[FP32_W-2:FP32_MAN_W] == EXP_ONES) && (magnitude[FP32_MAN_W-1:0] != '0);
  endfunction

  // Round to nearest even on the 16 bits dropped; a carry reaches infinity
  function automatic logic [BF16_W-1:0] to_bf16(input logic [FP32_W-1:0] value);
    logic round_up;
    if (is_nan(value[FP32_W-2:0])) begin
      return BF16_CANONICAL_NAN;
    end
    round_up = value[BF16_W-1] && ((value[BF16_W-2:0] != '0) || value[BF16_W]);
    return value[FP32_W-1:BF16_W] + BF16_W'(round_up);
  endfunction

  // -----------------------------------------------------------------------
  // Lane offset

  logic [LANES-1:0][FP32_W-1:0] shifted;

  always_comb begin
    shifted = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int offset = 0; offset < BANKS - bank; offset++) begin
        if (int'(i_lane_offset) == offset) begin
          shifted[bank*ACC_LANES_PER_BANK+:ACC_LANES_PER_BANK] =
              i_row[(bank+offset)*ACC_LANES_PER_BANK+:ACC_LANES_PER_BANK];
        end
      end
    end
  end

  // -----------------------------------------------------------------------
  // Segment addresses

  // Words of one segment, log2. Without segments the whole block is one
  // segment, whatever the reduction leaves of it.
  logic [SHIFT_W-1:0] segment_shift;
  umem_addr_t [WB_WORDS-1:0] segment_base;

  always_comb begin
    int words_log2;
    words_log2 = LANE_LOG2 - int'(i_reduce_log2) - int'(i_segments_log2) - (i_fp32 ? 2 : 3);
    if (i_segments_log2 == '0) begin
      segment_shift = SHIFT_W'(WORD_IDX_W);
    end else if (words_log2 <= 0) begin
      segment_shift = '0;
    end else begin
      segment_shift = SHIFT_W'(words_log2);
    end
  end

  // A multiply by a constant, which synthesis builds from shifts and adds
  always_comb begin
    for (int segment = 0; segment < WB_WORDS; segment++) begin
      segment_base[segment] = i_addr + UMEM_ADDR_W'(segment) * i_segment_stride;
    end
  end

  typedef struct packed {
    logic drain_fp32;
    logic [SHIFT_W-1:0] segment_shift;
    sb_tag_t tag;
  } drain_info_t;

  drain_info_t drain_info;
  logic d1_valid_r;

  assign drain_info.drain_fp32 = i_fp32;
  assign drain_info.segment_shift = segment_shift;
  assign drain_info.tag = i_tag;

  drain_info_t d1_update_r;
  umem_addr_t [WB_WORDS-1:0] d1_segment_base_r;
  logic [LANES-1:0][FP32_W-1:0] d1_lanes_r;
  logic [LANES-1:0] d1_present_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d1_valid_r <= 1'b0;
    end else begin
      d1_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      d1_update_r <= drain_info;
      d1_segment_base_r <= segment_base;
      d1_lanes_r <= shifted;
      d1_present_r <= i_present;
    end
  end

  // -----------------------------------------------------------------------
  // Convert and pack

  logic [LANES-1:0][FP32_W-1:0] fp32_lanes;
  logic [LANES-1:0][BF16_W-1:0] bf16_lanes;
  logic [LANES-1:0] lane_nan;
  logic [WB_WORDS-1:0][UMEM_WORD_W-1:0] block;
  logic [WB_WORDS-1:0] word_en;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_nan[lane]   = d1_present_r[lane] && is_nan(d1_lanes_r[lane][FP32_W-2:0]);
      fp32_lanes[lane] = '0;
      bf16_lanes[lane] = '0;
      if (d1_present_r[lane]) begin
        fp32_lanes[lane] = lane_nan[lane] ? FP32_CANONICAL_NAN : d1_lanes_r[lane];
        bf16_lanes[lane] = to_bf16(d1_lanes_r[lane]);
      end
    end
  end

  always_comb begin
    if (d1_update_r.drain_fp32) begin
      block = fp32_lanes;
      for (int word = 0; word < WB_WORDS; word++) begin
        word_en[word] = |d1_present_r[word*FP32_PER_WORD+:FP32_PER_WORD];
      end
    end else begin
      block = '0;
      block[BF16_WORDS-1:0] = bf16_lanes;
      word_en = '0;
      for (int word = 0; word < BF16_WORDS; word++) begin
        word_en[word] = |d1_present_r[word*BF16_PER_WORD+:BF16_PER_WORD];
      end
    end
  end

  // Word k is word k mod 2^shift of segment k >> shift
  umem_addr_t [WB_WORDS-1:0] word_addr;

  always_comb begin
    for (int word = 0; word < WB_WORDS; word++) begin
      int shift;
      shift = int'(d1_update_r.segment_shift);
      word_addr[word] = d1_segment_base_r[word>>shift] + UMEM_ADDR_W'(word & ((1 << shift) - 1));
    end
  end

  logic d2_valid_r;
  logic d2_nan_r;
  umem_addr_t [WB_WORDS-1:0] d2_addr_r;
  sb_tag_t d2_tag_r;
  logic [WB_WORDS-1:0] d2_en_r;
  logic [WB_WORDS-1:0][UMEM_WORD_W-1:0] d2_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d2_valid_r <= 1'b0;
    end else begin
      d2_valid_r <= d1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (d1_valid_r) begin
      d2_nan_r  <= |lane_nan;
      d2_addr_r <= word_addr;
      d2_tag_r  <= d1_update_r.tag;
      d2_en_r   <= word_en;
      d2_data_r <= block;
    end
  end

  assign o_valid = d2_valid_r;
  assign o_addr = d2_addr_r;
  assign o_en = d2_en_r;
  assign o_data = d2_data_r;
  assign o_tag = d2_tag_r;
  assign o_nan = d2_valid_r && d2_nan_r && !i_abort;
  assign o_nan_tag = d2_tag_r;
  assign o_busy = d1_valid_r || d2_valid_r;

endmodule
