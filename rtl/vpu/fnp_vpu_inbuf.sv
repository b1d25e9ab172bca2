// Vector unit input buffers, one per input operand, with conversion to FP32
//
// Each buffer holds the raw words of up to BUFFER_SLOTS beats. A read returns the
// beat one cycle later as LANES FP32 lanes, converted from the operand's format
// (BF16 and INT8 values are exact in FP32).
module fnp_vpu_inbuf
  import fnp_pkg::*;
#(
    parameter int BUFFER_SLOTS = VPU_SLOTS,
    parameter int SLOT_W = $clog2(BUFFER_SLOTS),
    parameter int LANES = VPU_LANES_MAX,
    parameter int BEAT_W = UMEM_WORD_W * VPU_PORT_WORDS
) (
    input logic i_clk,

    // Writes from the load side
    input logic [VEC_INPUTS-1:0]             i_we,
    input logic [    SLOT_W-1:0]             i_wslot,
    input logic [VEC_INPUTS-1:0][BEAT_W-1:0] i_wdata,

    // Reads from the schedule
    input  logic  [VEC_INPUTS-1:0]                         i_re,
    input  logic  [VEC_INPUTS-1:0][SLOT_W-1:0]             i_rslot,
    input  prec_e [VEC_INPUTS-1:0]                         i_fmt,
    output logic  [VEC_INPUTS-1:0][ LANES-1:0][FP32_W-1:0] o_lanes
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

  // A build with fewer lanes keeps only the words its lanes read. FP32 lanes
  // read the most, so LANES words of FP32 cover every format.
  localparam int STORED_W = (LANES * FP32_W < BEAT_W) ? LANES * FP32_W : BEAT_W;

  if (STORED_W < BEAT_W) begin : g_unused_words
    logic unused_words;
    always_comb begin
      unused_words = 1'b0;
      for (int operand = 0; operand < VEC_INPUTS; operand++) begin
        unused_words = unused_words ^ (^i_wdata[operand][BEAT_W-1:STORED_W]);
      end
    end
  end

  for (genvar operand = 0; operand < VEC_INPUTS; operand++) begin : g_operand
    logic [STORED_W-1:0] raw;

    fnp_ram_1r1w #(
        .WORDS(BUFFER_SLOTS),
        .WIDTH(STORED_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_ren  (i_re[operand]),
        .i_raddr(i_rslot[operand]),
        .o_rdata(raw),
        .i_wen  (i_we[operand]),
        .i_waddr(i_wslot),
        .i_wdata(i_wdata[operand][STORED_W-1:0])
    );

    // Format of the beat being read
    prec_e fmt_r;

    always_ff @(posedge i_clk) begin
      fmt_r <= i_fmt[operand];
    end

    always_comb begin
      for (int lane = 0; lane < LANES; lane++) begin
        case (fmt_r)
          PREC_INT8: o_lanes[operand][lane] = int8_to_fp32(raw[8*lane+:8]);
          PREC_BF16: o_lanes[operand][lane] = {raw[BF16_W*lane+:BF16_W], 16'd0};
          default:   o_lanes[operand][lane] = raw[FP32_W*lane+:FP32_W];
        endcase
      end
    end
  end

endmodule
