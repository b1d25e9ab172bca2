// Word addresses of a fetched block, one register stage
module fnp_umem_fetch_gen #(
    parameter int BLOCK_WORDS_P = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                i_valid,
    output logic                o_ready,
    input  fnp_pkg::fetch_req_t i_req,

    output logic                                               o_valid,
    input  logic                                               i_ready,
    output logic [BLOCK_WORDS_P-1:0][fnp_pkg::UMEM_ADDR_W-1:0] o_addr
);

  import fnp_pkg::*;

  localparam int WORD_IDX_W = (BLOCK_WORDS_P > 1) ? $clog2(BLOCK_WORDS_P) : 1;
  localparam int BLOCK_LOG2 = $clog2(BLOCK_WORDS_P);

  logic valid_r;
  fetch_req_t req_r;
  logic [ROWS_LOG2_W-1:0] rows_log2;
  logic [ROWS_LOG2_W-1:0] row_shift;

  assign o_ready = !valid_r || i_ready;
  assign o_valid = valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else if (o_ready) begin
      valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid && o_ready) begin
      req_r <= i_req;
    end
  end

  // A build with fewer words a block than rows requested falls back to one
  // word a row
  assign rows_log2 = (int'(req_r.rows_log2) > BLOCK_LOG2) ? ROWS_LOG2_W'(BLOCK_LOG2) : req_r.rows_log2;
  assign row_shift = ROWS_LOG2_W'(BLOCK_LOG2) - rows_log2;

  // Word w is column w mod (words a row) of row w / (words a row)
  always_comb begin
    for (int word = 0; word < BLOCK_WORDS_P; word++) begin
      logic [WORD_IDX_W-1:0] word_index;
      logic [WORD_IDX_W-1:0] row_index;
      logic [WORD_IDX_W-1:0] column;
      word_index = WORD_IDX_W'(word);
      row_index = word_index >> row_shift;
      column = word_index & ~(row_index << row_shift);
      o_addr[word] = req_r.addr + UMEM_ADDR_W'(row_index) * req_r.stride + UMEM_ADDR_W'(column);
    end
  end

`ifndef SYNTHESIS
  // Checks
  a_output_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && !i_ready |=> o_valid && $stable(
      o_addr
  ))
  else $error("fnp_umem_fetch_gen: block addresses changed before they were taken");
`endif

endmodule
