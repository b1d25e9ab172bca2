// Address walker of one vector-unit output, advanced once per stored beat
//
// The walk is the same row and beat order as the load side. In scale mode
// (the scales of QUANT) a beat is one group and four groups share a word.
module fnp_vpu_store_walk
  import fnp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Command
    input logic                         i_start,
    input logic         [VEC_DIM_W-1:0] i_cols,
    input logic                         i_scale,
    input vec_operand_t                 i_operand,

    input  logic             i_advance,
    output umem_addr_t       o_addr,
    output logic       [2:0] o_words_m1,
    output logic       [4:0] o_cols_m1,
    output prec_e            o_fmt
);

  localparam int BEAT_INDEX_W = VEC_DIM_W - 5;

  logic scale_r;
  prec_e fmt_r;
  umem_addr_t pitch_r;
  logic [BEAT_INDEX_W-1:0] beats_m1_r;
  logic [4:0] last_cols_m1_r;
  logic [BEAT_INDEX_W-1:0] beat_r;
  umem_addr_t row_base_r;
  logic beat_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scale_r <= 1'b0;
      fmt_r <= PREC_FP32;
      pitch_r <= '0;
      beats_m1_r <= '0;
      last_cols_m1_r <= '0;
    end else if (i_start) begin
      scale_r <= i_scale;
      fmt_r <= i_operand.fmt;
      pitch_r <= i_operand.pitch;
      beats_m1_r <= BEAT_INDEX_W'((i_cols - VEC_DIM_W'(1)) >> 5);
      last_cols_m1_r <= 5'(i_cols - VEC_DIM_W'(1));
    end
  end

  assign beat_last = beat_r == beats_m1_r;

  logic unused_used;
  assign unused_used = i_operand.used;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r <= '0;
      row_base_r <= '0;
    end else if (i_start) begin
      beat_r <= '0;
      row_base_r <= i_operand.base;
    end else if (i_advance) begin
      if (beat_last) begin
        beat_r <= '0;
        row_base_r <= row_base_r + pitch_r;
      end else begin
        beat_r <= beat_r + BEAT_INDEX_W'(1);
      end
    end
  end

  assign o_cols_m1 = beat_last ? last_cols_m1_r : 5'd31;
  assign o_fmt = fmt_r;

  always_comb begin
    if (scale_r) begin
      o_addr = row_base_r + (umem_addr_t'(beat_r) >> 2);
      o_words_m1 = '0;
    end else begin
      case (fmt_r)
        PREC_INT8: begin
          o_addr = row_base_r + (umem_addr_t'(beat_r) << 1);
          o_words_m1 = 3'(o_cols_m1 >> 4);
        end
        PREC_BF16: begin
          o_addr = row_base_r + (umem_addr_t'(beat_r) << 2);
          o_words_m1 = 3'(o_cols_m1 >> 3);
        end
        default: begin
          o_addr = row_base_r + (umem_addr_t'(beat_r) << 3);
          o_words_m1 = 3'(o_cols_m1 >> 2);
        end
      endcase
    end
  end

endmodule
