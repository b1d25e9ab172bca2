// Vector unit input buffers, one per input operand, with conversion to FP32
//
// Each buffer holds the raw words of whole beats in up to BUFFER_SLOTS slots.
// A read returns one pass of the beat a cycle later, LANES columns from
// column pass * LANES, converted to FP32 from the operand's format (BF16 and
// INT8 values are exact in FP32). The group maximum of QUANT needs every
// column of X at once, so the X buffer also gives the whole beat.
module fnp_vpu_inbuf
  import fnp_pkg::*;
  import fnp_vpu_program_pkg::PASS_W;
#(
    parameter int BUFFER_SLOTS = VPU_SLOTS,
    parameter int SLOT_W = $clog2(BUFFER_SLOTS),
    parameter int LANES = VPU_LANES_MAX,
    parameter int PASSES = VPU_LANES_MAX / LANES,
    parameter int BEAT_W = UMEM_WORD_W * VPU_PORT_WORDS
) (
    input logic i_clk,

    // Writes from the load side
    input logic [VEC_INPUTS-1:0]             i_we,
    input logic [    SLOT_W-1:0]             i_wslot,
    input logic [VEC_INPUTS-1:0][BEAT_W-1:0] i_wdata,

    // Reads from the schedule
    input  logic  [   VEC_INPUTS-1:0]                         i_re,
    input  logic  [   VEC_INPUTS-1:0][SLOT_W-1:0]             i_rslot,
    input  prec_e [   VEC_INPUTS-1:0]                         i_fmt,
    input  logic  [   VEC_INPUTS-1:0][PASS_W-1:0]             i_pass,
    output logic  [   VEC_INPUTS-1:0][ LANES-1:0][FP32_W-1:0] o_lanes,
    output logic  [VPU_LANES_MAX-1:0][FP32_W-1:0]             o_beat_x
);

  function automatic logic [FP32_W-1:0] int8_to_fp32(input logic [7:0] code);
    logic [7:0] magnitude;
    logic [FP32_W-1:0] result;
    int top;
    magnitude = code[7] ? 8'(-code) : code;
    top = 0;
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      if (magnitude[bit_index]) top = bit_index;
    end
    result = '0;
    if (magnitude != '0) begin
      result[31] = code[7];
      result[30:23] = 8'(127 + top);
      result[22:0] = 23'({magnitude, 23'd0} >> top);
    end
    return result;
  endfunction

  for (genvar operand = 0; operand < VEC_INPUTS; operand++) begin : g_operand
    logic [BEAT_W-1:0] raw;

    fnp_ram_1r1w #(
        .WORDS(BUFFER_SLOTS),
        .WIDTH(BEAT_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_ren  (i_re[operand]),
        .i_raddr(i_rslot[operand]),
        .o_rdata(raw),
        .i_wen  (i_we[operand]),
        .i_waddr(i_wslot),
        .i_wdata(i_wdata[operand])
    );

    // Format and pass of the beat being read
    prec_e fmt_r;
    logic [PASS_W-1:0] pass_r;

    always_ff @(posedge i_clk) begin
      fmt_r <= i_fmt[operand];
    end

    if (PASSES > 1) begin : g_pass
      always_ff @(posedge i_clk) begin
        pass_r <= i_pass[operand];
      end
    end else begin : g_one_pass
      logic unused_pass;
      assign unused_pass = ^i_pass[operand];
      assign pass_r = '0;
    end

    // The pass's columns in each format
    logic [LANES-1:0][7:0] pass_int8;
    logic [LANES-1:0][BF16_W-1:0] pass_bf16;
    logic [LANES-1:0][FP32_W-1:0] pass_fp32;

    always_comb begin
      pass_int8 = '0;
      pass_bf16 = '0;
      pass_fp32 = '0;
      for (int pass = 0; pass < PASSES; pass++) begin
        if (int'(pass_r) == pass) begin
          for (int lane = 0; lane < LANES; lane++) begin
            pass_int8[lane] = raw[8*(pass*LANES+lane)+:8];
            pass_bf16[lane] = raw[BF16_W*(pass*LANES+lane)+:BF16_W];
            pass_fp32[lane] = raw[FP32_W*(pass*LANES+lane)+:FP32_W];
          end
        end
      end
    end

    always_comb begin
      for (int lane = 0; lane < LANES; lane++) begin
        case (fmt_r)
          PREC_INT8: o_lanes[operand][lane] = int8_to_fp32(pass_int8[lane]);
          PREC_BF16: o_lanes[operand][lane] = {pass_bf16[lane], 16'd0};
          default:   o_lanes[operand][lane] = pass_fp32[lane];
        endcase
      end
    end

    // Every column of X for the group maximum. QUANT takes X only in BF16 or
    // FP32, so no INT8 converters are spent on the columns of other passes.
    if (operand == VOPND_X) begin : g_beat
      if (PASSES > 1) begin : g_columns
        always_comb begin
          for (int column = 0; column < VPU_LANES_MAX; column++) begin
            o_beat_x[column] = (fmt_r == PREC_BF16) ? {raw[BF16_W*column+:BF16_W], 16'd0}
                : raw[FP32_W*column+:FP32_W];
          end
        end
      end else begin : g_lanes
        assign o_beat_x = o_lanes[operand];
      end
    end
  end

endmodule
