// Cover points of command decode
module fnp_cover_decode (
    input logic i_clk,
    input logic i_rst_n,

    input logic       i_consume,
    input logic [3:0] i_opcode,
    input logic       i_item_push,
    input logic [3:0] i_item_err
);

  localparam logic [3:0] OPCODE_NOP = 4'd0;
  localparam logic [3:0] OPCODE_LOOP = 4'd1;
  localparam logic [3:0] OPCODE_PARAM = 4'd2;
  localparam logic [3:0] OPCODE_CONFIG = 4'd3;
  localparam logic [3:0] OPCODE_CONTRACT = 4'd4;
  localparam logic [3:0] OPCODE_DMA_LOAD = 4'd5;
  localparam logic [3:0] OPCODE_DMA_STORE = 4'd6;
  localparam logic [3:0] OPCODE_VECTOR = 4'd7;
  localparam logic [3:0] OPCODE_BARRIER = 4'd8;

  localparam logic [3:0] CODE_ILLEGAL_OPCODE = 4'd1;
  localparam logic [3:0] CODE_ILLEGAL_FORMAT = 4'd2;
  localparam logic [3:0] CODE_ILLEGAL_FIELD = 4'd3;
  localparam logic [3:0] CODE_REGION_OVERLAP = 4'd4;

  // Decoded opcodes
  cover_cmd_nop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_consume && i_opcode == OPCODE_NOP);

  cover_cmd_loop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_consume && i_opcode == OPCODE_LOOP);

  cover_cmd_param :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_consume && i_opcode == OPCODE_PARAM);

  cover_cmd_config :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_consume && i_opcode == OPCODE_CONFIG);

  cover_cmd_contract :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_consume && i_opcode == OPCODE_CONTRACT);

  cover_cmd_dma_load :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_consume && i_opcode == OPCODE_DMA_LOAD);

  cover_cmd_dma_store :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_consume && i_opcode == OPCODE_DMA_STORE);

  cover_cmd_vector :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_consume && i_opcode == OPCODE_VECTOR);

  cover_cmd_barrier :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_consume && i_opcode == OPCODE_BARRIER);

  // Illegal commands as they enter the scoreboard
  cover_illegal_code_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_item_push && i_item_err == CODE_ILLEGAL_OPCODE);

  cover_illegal_code_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_item_push && i_item_err == CODE_ILLEGAL_FORMAT);

  cover_illegal_code_3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_item_push && i_item_err == CODE_ILLEGAL_FIELD);

  cover_illegal_code_4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_item_push && i_item_err == CODE_REGION_OVERLAP);

endmodule
