// Word addresses of a fetched block, one register stage
//
// Ready comes from a flop: a request that arrives while the stage is held
// waits in a skid register, so the requester never sees the port's dispatch.
// A block of consecutive words that starts less than a block after the
// previous block of the same port reuses the words they share, which the
// port then takes from its previous block instead of the banks. Any write
// granted since the last block that read every word turns reuse off until
// the next such block, and so do reset and abort.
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
    output logic [BLOCK_WORDS_P-1:0][fnp_pkg::UMEM_ADDR_W-1:0] o_addr,

    // Words shared with the previous block, shifted by o_reuse_shift
    output logic                                                       o_reuse,
    output logic [(BLOCK_WORDS_P > 1 ? $clog2(BLOCK_WORDS_P) : 1)-1:0] o_reuse_shift,
    input  logic                                                       i_write_grant,

    input logic i_abort
);

  import fnp_pkg::*;

  localparam int WORD_IDX_W = (BLOCK_WORDS_P > 1) ? $clog2(BLOCK_WORDS_P) : 1;
  localparam int BLOCK_LOG2 = $clog2(BLOCK_WORDS_P);

  logic valid_r;
  fetch_req_t req_r;
  logic skid_valid_r;
  fetch_req_t skid_req_r;
  logic accept;
  logic stage_free;
  logic [ROWS_LOG2_W-1:0] rows_log2;
  logic [ROWS_LOG2_W-1:0] row_shift;
  logic contiguous;
  logic prev_valid_r;
  logic prev_contiguous_r;
  umem_addr_t prev_addr_r;
  logic near;
  logic write_seen_r;
  logic take;

  assign o_ready = !skid_valid_r;
  assign o_valid = valid_r;
  assign accept = i_valid && o_ready;
  assign stage_free = !valid_r || i_ready;

  // Stage and skid register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      skid_valid_r <= 1'b0;
    end else if (stage_free) begin
      valid_r <= skid_valid_r || accept;
      skid_valid_r <= 1'b0;
    end else if (accept) begin
      skid_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_free && skid_valid_r) begin
      req_r <= skid_req_r;
    end else if (stage_free && accept) begin
      req_r <= i_req;
    end
    if (!stage_free && accept) begin
      skid_req_r <= i_req;
    end
  end

  // A build with fewer words a block than rows requested falls back to one
  // word a row
  function automatic logic [ROWS_LOG2_W-1:0] shift_of(input logic [ROWS_LOG2_W-1:0] rows);
    logic [ROWS_LOG2_W-1:0] clamped;
    clamped = (int'(rows) > BLOCK_LOG2) ? ROWS_LOG2_W'(BLOCK_LOG2) : rows;
    return ROWS_LOG2_W'(BLOCK_LOG2) - clamped;
  endfunction

  assign rows_log2 = (int'(req_r.rows_log2) > BLOCK_LOG2) ? ROWS_LOG2_W'(BLOCK_LOG2) : req_r.rows_log2;
  assign row_shift = shift_of(req_r.rows_log2);

  // Row shift of the stage, one-hot, one copy a word. The shift is decoded
  // as the request enters the stage, so each word's address adder starts
  // from flops of its own instead of a row-count decode that fans out to
  // every word.
  logic [BLOCK_WORDS_P-1:0][BLOCK_LOG2:0] word_shift_r;
  logic [ROWS_LOG2_W-1:0] next_shift;

  assign next_shift = shift_of(skid_valid_r ? skid_req_r.rows_log2 : i_req.rows_log2);

  always_ff @(posedge i_clk) begin
    if (stage_free && (skid_valid_r || accept)) begin
      for (int copy = 0; copy < BLOCK_WORDS_P; copy++) begin
        for (int shift = 0; shift <= BLOCK_LOG2; shift++) begin
          word_shift_r[copy][shift] <= int'(next_shift) == shift;
        end
      end
    end
  end

  // Word w is column w mod (words a row) of row w / (words a row)
  always_comb begin
    for (int word = 0; word < BLOCK_WORDS_P; word++) begin
      logic [WORD_IDX_W-1:0] word_index;
      logic [WORD_IDX_W-1:0] row_index;
      logic [WORD_IDX_W-1:0] column;
      umem_addr_t [WORD_IDX_W+1:0] terms;
      word_index = WORD_IDX_W'(word);
      row_index = '0;
      column = '0;
      for (int shift = 0; shift <= BLOCK_LOG2; shift++) begin
        if (word_shift_r[word][shift]) begin
          row_index = row_index | (word_index >> shift);
          column = column | (word_index & WORD_IDX_W'((1 << shift) - 1));
        end
      end
      terms[0] = req_r.addr;
      terms[1] = UMEM_ADDR_W'(column);
      for (int bit_index = 0; bit_index < WORD_IDX_W; bit_index++) begin
        terms[2+bit_index] = row_index[bit_index] ? req_r.stride << bit_index : '0;
      end
      o_addr[word] = sum_of_terms(terms);
    end
  end

  // Each address is the sum of the base, the column and one shifted stride
  // for each set bit of the row index. We reduce these terms with 3:2
  // compressors and add the last two with the prefix adder, because
  // synthesis built the plain sum as a ripple chain.
  localparam int TERMS = WORD_IDX_W + 2;
  localparam int TERM_SLOTS = 3 * TERMS - 4;

  function automatic umem_addr_t sum_of_terms(input umem_addr_t [TERMS-1:0] terms);
    umem_addr_t [TERM_SLOTS-1:0] slot;
    slot = '0;
    for (int term = 0; term < TERMS; term++) begin
      slot[term] = terms[term];
    end
    // Each step takes the three oldest terms and appends their sum and carry
    for (int step = 0; step < TERMS - 2; step++) begin
      umem_addr_t first;
      umem_addr_t second;
      umem_addr_t third;
      first = slot[3*step];
      second = slot[3*step+1];
      third = slot[3*step+2];
      slot[TERMS+2*step] = first ^ second ^ third;
      slot[TERMS+2*step+1] = ((first & second) | (first & third) | (second & third)) << 1;
    end
    return umem_addr_t'(prefix_add(prefix_t'(slot[TERM_SLOTS-2]), prefix_t'(slot[TERM_SLOTS-1])));
  endfunction

  // Reuse of the previous block
  assign contiguous = rows_log2 == '0 || req_r.stride == (UMEM_ADDR_W'(1) << row_shift);
  assign take = o_valid && i_ready;

  // Distance from the previous block. We subtract only the low bits and
  // compare the high bits with the previous block's, or with that plus one
  // when the low bits borrow, because the full subtraction was built as a
  // ripple chain that lay on the port's accept.
  if (BLOCK_LOG2 > 0) begin : g_distance
    localparam int HIGH_W = UMEM_ADDR_W - BLOCK_LOG2;

    logic [BLOCK_LOG2:0] low_distance;
    logic [HIGH_W-1:0] prev_high_next_r;
    logic high_same;

    assign low_distance = {1'b0, req_r.addr[BLOCK_LOG2-1:0]} - {1'b0, prev_addr_r[BLOCK_LOG2-1:0]};
    assign high_same = low_distance[BLOCK_LOG2]
        ? req_r.addr[UMEM_ADDR_W-1:BLOCK_LOG2] == prev_high_next_r
        : req_r.addr[UMEM_ADDR_W-1:BLOCK_LOG2] == prev_addr_r[UMEM_ADDR_W-1:BLOCK_LOG2];
    assign near = high_same && low_distance[BLOCK_LOG2-1:0] != '0
        && int'(low_distance[BLOCK_LOG2-1:0]) < BLOCK_WORDS_P;
    assign o_reuse_shift = WORD_IDX_W'(low_distance[BLOCK_LOG2-1:0]);

    always_ff @(posedge i_clk) begin
      if (take) begin
        prev_high_next_r <= req_r.addr[UMEM_ADDR_W-1:BLOCK_LOG2] + 1'b1;
      end
    end
  end else begin : g_no_distance
    assign near = 1'b0;
    assign o_reuse_shift = '0;
  end

  assign o_reuse = prev_valid_r && prev_contiguous_r && contiguous && near && !write_seen_r
      && !i_write_grant && !i_abort;

  // A block taken during abort still reads every word, but the chain starts
  // again after abort so that no block reuses one the requester has dropped
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      prev_valid_r <= 1'b0;
      write_seen_r <= 1'b0;
    end else if (take) begin
      prev_valid_r <= 1'b1;
      write_seen_r <= i_write_grant;
    end else begin
      write_seen_r <= write_seen_r || i_write_grant;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      prev_addr_r <= req_r.addr;
      prev_contiguous_r <= contiguous;
    end
  end

`ifndef SYNTHESIS
  // Checks
  int cycles_since_reset;

  fnp_cycles_since_reset u_since_reset (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_cycles(cycles_since_reset)
  );

  a_input_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !o_ready ##1 cycles_since_reset >= 1 |-> i_valid && $stable(
      i_req
  ))
  else $error("fnp_umem_fetch_gen: request dropped or changed before it was accepted");

  a_output_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready ##1 cycles_since_reset >= 1 |-> o_valid && $stable(
      o_addr
  ))
  else $error("fnp_umem_fetch_gen: block addresses changed before they were taken");

  a_word_shift :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> word_shift_r[0] == (BLOCK_LOG2 + 1)'(1 << row_shift))
  else $error("fnp_umem_fetch_gen: decoded row shift differs from the request");

  a_no_reuse_in_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_abort || (cycles_since_reset >= 1 && $past(
      i_abort
  )) |-> !o_reuse)
  else $error("fnp_umem_fetch_gen: block reuses across an abort");
`endif

endmodule
