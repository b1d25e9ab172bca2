// Cover points of the commands the vector unit takes
module fnp_cover_vpu (
    input logic i_clk,
    input logic i_rst_n,

    input logic            i_start,
    input logic [3:0]      i_op,
    input logic [6:0]      i_used,
    input logic [6:0][1:0] i_formats
);

  localparam int INPUTS = 4;
  localparam int OPERANDS = 7;

  localparam logic [1:0] FORMAT_BF16 = 2'd0;
  localparam logic [1:0] FORMAT_FP32 = 2'd1;
  localparam logic [1:0] FORMAT_INT8 = 2'd2;

  localparam logic [3:0] OP_COPY = 4'd0;
  localparam logic [3:0] OP_ADD = 4'd1;
  localparam logic [3:0] OP_SUB = 4'd2;
  localparam logic [3:0] OP_MUL = 4'd3;
  localparam logic [3:0] OP_FMA = 4'd4;
  localparam logic [3:0] OP_MIN = 4'd5;
  localparam logic [3:0] OP_MAX = 4'd6;
  localparam logic [3:0] OP_SCALE = 4'd7;
  localparam logic [3:0] OP_AXPY = 4'd8;
  localparam logic [3:0] OP_DIV = 4'd9;
  localparam logic [3:0] OP_SQRT = 4'd10;
  localparam logic [3:0] OP_QUANT = 4'd11;
  localparam logic [3:0] OP_DEQUANT = 4'd12;
  localparam logic [3:0] OP_SGD = 4'd13;
  localparam logic [3:0] OP_ADAMW = 4'd14;

  // Formats among the used inputs and outputs
  logic [2:0] input_seen;
  logic [2:0] output_seen;

  always_comb begin
    input_seen  = '0;
    output_seen = '0;
    for (int operand = 0; operand < OPERANDS; operand++) begin
      if (i_used[operand] && operand < INPUTS) begin
        input_seen[i_formats[operand]] = 1'b1;
      end
      if (i_used[operand] && operand >= INPUTS) begin
        output_seen[i_formats[operand]] = 1'b1;
      end
    end
  end

  // Operations
  cover_vector_copy :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_start && i_op == OP_COPY);

  cover_vector_add :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_start && i_op == OP_ADD);

  cover_vector_sub :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_start && i_op == OP_SUB);

  cover_vector_mul :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_start && i_op == OP_MUL);

  cover_vector_fma :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_start && i_op == OP_FMA);

  cover_vector_min :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_start && i_op == OP_MIN);

  cover_vector_max :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_start && i_op == OP_MAX);

  cover_vector_scale :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_start && i_op == OP_SCALE);

  cover_vector_axpy :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_start && i_op == OP_AXPY);

  cover_vector_div :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_start && i_op == OP_DIV);

  cover_vector_sqrt :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_start && i_op == OP_SQRT);

  cover_vector_quant :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_start && i_op == OP_QUANT);

  cover_vector_dequant :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_start && i_op == OP_DEQUANT);

  cover_vector_sgd :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_start && i_op == OP_SGD);

  cover_vector_adamw :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_start && i_op == OP_ADAMW);

  // Load and store conversions
  cover_vector_input_bf16 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_start && input_seen[FORMAT_BF16]);

  cover_vector_input_fp32 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_start && input_seen[FORMAT_FP32]);

  cover_vector_input_int8 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_start && input_seen[FORMAT_INT8]);

  cover_vector_output_bf16 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_start && output_seen[FORMAT_BF16]);

  cover_vector_output_fp32 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_start && output_seen[FORMAT_FP32]);

  cover_vector_output_int8 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_start && output_seen[FORMAT_INT8]);

endmodule
