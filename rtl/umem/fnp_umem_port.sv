// One unified-memory requester: dispatch into per-bank queues, in-order completion
//
// An accepted request sits in the dispatch register while its words move
// into the queue of their bank, up to WAYS a cycle into one bank in word
// order. A read names each address once, and a repeated word takes the data
// of its first copy. The output stage follows the oldest request, takes each
// word from the first WAYS entries of its bank queue once the access is
// done, and finishes the request (read data or a done pulse) when every
// enabled word is in.
module fnp_umem_port #(
    parameter int NUM_BANKS = 32,
    parameter int BANK_WORDS = 2048,
    parameter int WORDS = 16,
    parameter int QUEUE_DEPTH = 4,
    parameter int WAYS = 2,
    parameter int TRACK_DEPTH = 4,
    parameter int WAIT_PORTS = 6,
    parameter bit HAS_READ = 1'b1,
    parameter bit HAS_WRITE = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Requests
    input  logic                                       i_valid,
    output logic                                       o_ready,
    input  logic                                       i_write,
    input  logic [WORDS-1:0][fnp_pkg::UMEM_ADDR_W-1:0] i_addr,
    input  logic [WORDS-1:0]                           i_en,
    input  logic [WORDS-1:0][fnp_pkg::UMEM_WORD_W-1:0] i_wdata,

    // Completions, in acceptance order
    output logic                                       o_data_valid,
    output logic [WORDS-1:0][fnp_pkg::UMEM_WORD_W-1:0] o_data,
    output logic                                       o_done,
    output logic                                       o_collision,

    // Bank side
    output logic [NUM_BANKS-1:0]                           o_bank_req,
    output logic [NUM_BANKS-1:0][  $clog2(BANK_WORDS)-1:0] o_bank_row,
    output logic [NUM_BANKS-1:0]                           o_bank_we,
    output logic [NUM_BANKS-1:0][fnp_pkg::UMEM_WORD_W-1:0] o_bank_wdata,
    input  logic [NUM_BANKS-1:0]                           i_bank_grant,
    input  logic [NUM_BANKS-1:0]                           i_bank_fill,
    input  logic [NUM_BANKS-1:0][fnp_pkg::UMEM_WORD_W-1:0] i_bank_rdata
);

  import fnp_pkg::*;

  localparam int BANK_W = $clog2(NUM_BANKS);
  localparam int ROW_W = $clog2(BANK_WORDS);
  localparam int WORD_IDX_W = (WORDS > 1) ? $clog2(WORDS) : 1;
  localparam int DESC_WORD_W = 1 + 2 * WORDS + WORDS * WORD_IDX_W;
  localparam int DESC_BANK_W = WORDS * BANK_W;
  localparam int HEAD_BOUND = WORDS * WAIT_PORTS + 8;

  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [UMEM_WORD_W-1:0] word_t;
  typedef logic [WORD_IDX_W-1:0] word_idx_t;
  typedef logic [$clog2(QUEUE_DEPTH):0] count_t;
  localparam int WAY_W = (WAYS > 1) ? $clog2(WAYS) : 1;
  localparam int RANK_W = ($clog2(WORDS) + 1 > WAY_W) ? $clog2(WORDS) + 1 : WAY_W;
  typedef logic [RANK_W-1:0] rank_t;

  // Dispatch register
  logic dispatch_valid_r;
  logic dispatch_write_r;
  logic [WORDS-1:0] pending_r;
  bank_t [WORDS-1:0] dispatch_bank_r;
  row_t [WORDS-1:0] dispatch_row_r;
  word_t [WORDS-1:0] dispatch_wdata_r;

  rank_t [WORDS-1:0] pending_rank;
  logic [WORDS-1:0] push_word;
  logic dispatch_done;
  logic accept;

  bank_t [WORDS-1:0] in_bank;
  row_t [WORDS-1:0] in_row;
  word_idx_t [WORDS-1:0] in_source;
  logic [WORDS-1:0] in_access;

  // Queues
  count_t [NUM_BANKS-1:0] queue_push_count;
  row_t [NUM_BANKS-1:0][WAYS-1:0] queue_push_row;
  word_t [NUM_BANKS-1:0][WAYS-1:0] queue_push_wdata;
  count_t [NUM_BANKS-1:0] queue_free;
  count_t [NUM_BANKS-1:0] queue_filled;
  word_t [NUM_BANKS-1:0][WAYS-1:0] queue_head_rdata;
  count_t [NUM_BANKS-1:0] queue_pop_count;

  // Descriptors and output stage
  logic desc_ready;
  logic desc_valid;
  logic desc_bank_ready;
  logic desc_bank_valid;
  logic [DESC_WORD_W-1:0] desc_word_in;
  logic [DESC_WORD_W-1:0] desc_word_out;
  logic [$clog2(TRACK_DEPTH+1)-1:0] track_count;
  logic [$clog2(TRACK_DEPTH+1)-1:0] track_bank_count;
  logic head_write;
  logic [WORDS-1:0] head_en;
  logic [WORDS-1:0] head_access;
  word_idx_t [WORDS-1:0] head_source;
  bank_t [WORDS-1:0] head_bank;
  logic [WORDS-1:0] captured_r;
  logic [WORDS-1:0] captured_nxt;
  logic [WORDS-1:0] remaining;
  rank_t [WORDS-1:0] remaining_rank;
  logic [WORDS-1:0] capture;
  logic complete;
  logic data_valid_r;
  logic done_r;

  // Bank map of the incoming words
  for (genvar word = 0; word < WORDS; word++) begin : g_map
    assign in_bank[word] = bank_t'(fnp_umem_pkg::bank_of(i_addr[word], BANK_W, ROW_W));
    assign in_row[word]  = row_t'(i_addr[word] >> BANK_W);
  end

  // First copy of each read address
  always_comb begin
    for (int word = 0; word < WORDS; word++) begin
      in_source[word] = word_idx_t'(word);
      in_access[word] = i_en[word];
      for (int older = word - 1; older >= 0; older--) begin
        if (!i_write && i_en[older] && i_addr[older] == i_addr[word]) begin
          in_source[word] = word_idx_t'(older);
          in_access[word] = 1'b0;
        end
      end
    end
  end

  // Place of each pending word among the pending words of its bank, as
  // counts of masks so that synthesis builds adder trees
  always_comb begin
    for (int word = 0; word < WORDS; word++) begin
      logic [WORDS-1:0] ahead;
      for (int older = 0; older < WORDS; older++) begin
        ahead[older] = older < word && dispatch_bank_r[older] == dispatch_bank_r[word];
      end
      pending_rank[word] = rank_t'($countones(pending_r & ahead));
    end
  end

  // A word enters when the words ahead of it in its bank enter too
  always_comb begin
    for (int word = 0; word < WORDS; word++) begin
      push_word[word] = dispatch_valid_r && pending_r[word] && int'(pending_rank[word]) < WAYS
          && int'(pending_rank[word]) < int'(queue_free[dispatch_bank_r[word]]);
    end
  end

  assign dispatch_done = dispatch_valid_r && ((pending_r & ~push_word) == '0);
  assign o_ready = (!dispatch_valid_r || dispatch_done) && desc_ready;
  assign accept = i_valid && o_ready;
  always_comb begin
    o_collision = 1'b0;
    for (int word = 0; word < WORDS; word++) begin
      if (dispatch_valid_r && pending_r[word] && pending_rank[word] != '0) begin
        o_collision = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dispatch_valid_r <= 1'b0;
      pending_r <= '0;
    end else if (accept) begin
      dispatch_valid_r <= 1'b1;
      pending_r <= in_access;
    end else if (dispatch_done) begin
      dispatch_valid_r <= 1'b0;
      pending_r <= '0;
    end else begin
      pending_r <= pending_r & ~push_word;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      dispatch_write_r <= i_write;
      dispatch_bank_r  <= in_bank;
      dispatch_row_r   <= in_row;
    end
  end

  if (HAS_WRITE) begin : g_wdata
    always_ff @(posedge i_clk) begin
      if (accept) begin
        dispatch_wdata_r <= i_wdata;
      end
    end
  end else begin : g_no_wdata
    logic unused_wdata;
    assign unused_wdata = ^i_wdata;
    assign dispatch_wdata_r = '0;
  end

  // Request crossbar, the word of rank k into way k of its bank
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      logic [WORDS-1:0] entering;
      queue_push_row[bank]   = '0;
      queue_push_wdata[bank] = '0;
      for (int word = 0; word < WORDS; word++) begin
        entering[word] = push_word[word] && dispatch_bank_r[word] == bank_t'(bank);
      end
      queue_push_count[bank] = count_t'($countones(entering));
      for (int word = 0; word < WORDS; word++) begin
        if (entering[word]) begin
          for (int way = 0; way < WAYS; way++) begin
            if (int'(pending_rank[word]) == way) begin
              queue_push_row[bank][way]   = dispatch_row_r[word];
              queue_push_wdata[bank][way] = dispatch_wdata_r[word];
            end
          end
        end
      end
    end
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_queue
    fnp_umem_queue #(
        .DEPTH    (QUEUE_DEPTH),
        .WAYS     (WAYS),
        .ROW_W    (ROW_W),
        .DATA_W   (UMEM_WORD_W),
        .HAS_READ (HAS_READ),
        .HAS_WRITE(HAS_WRITE)
    ) u_queue (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_count(queue_push_count[bank]),
        .i_push_row  (queue_push_row[bank]),
        .i_push_wdata(queue_push_wdata[bank]),
        .i_push_we   (dispatch_write_r),
        .o_free      (queue_free[bank]),
        .o_req       (o_bank_req[bank]),
        .o_req_row   (o_bank_row[bank]),
        .o_req_we    (o_bank_we[bank]),
        .o_req_wdata (o_bank_wdata[bank]),
        .i_grant     (i_bank_grant[bank]),
        .i_fill      (i_bank_fill[bank]),
        .i_fill_rdata(i_bank_rdata[bank]),
        .o_filled    (queue_filled[bank]),
        .o_head_rdata(queue_head_rdata[bank]),
        .i_pop_count (queue_pop_count[bank])
    );
  end

  // Requests in flight, oldest at the head. The banks go in a FIFO of their
  // own that moves in step, to keep each storage array under the size that
  // synthesis builds from flops.
  assign desc_word_in = {i_write, i_en, in_access, in_source};

  fnp_fifo #(
      .DEPTH(TRACK_DEPTH),
      .WIDTH(DESC_WORD_W)
  ) u_track (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(accept),
      .o_ready(desc_ready),
      .i_data (desc_word_in),
      .o_valid(desc_valid),
      .i_ready(complete),
      .o_data (desc_word_out),
      .o_count(track_count)
  );

  fnp_fifo #(
      .DEPTH(TRACK_DEPTH),
      .WIDTH(DESC_BANK_W)
  ) u_track_bank (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(accept),
      .o_ready(desc_bank_ready),
      .i_data (in_bank),
      .o_valid(desc_bank_valid),
      .i_ready(complete),
      .o_data (head_bank),
      .o_count(track_bank_count)
  );

  assign {head_write, head_en, head_access, head_source} = desc_word_out;

  // Output stage, every finished word of the oldest request each cycle
  assign remaining = desc_valid ? (head_access & ~captured_r) : '0;

  always_comb begin
    for (int word = 0; word < WORDS; word++) begin
      logic [WORDS-1:0] ahead;
      for (int older = 0; older < WORDS; older++) begin
        ahead[older] = older < word && head_bank[older] == head_bank[word];
      end
      remaining_rank[word] = rank_t'($countones(remaining & ahead));
    end
  end

  // A word leaves once it and the words ahead of it in its bank are filled
  always_comb begin
    for (int word = 0; word < WORDS; word++) begin
      capture[word] = remaining[word] && int'(remaining_rank[word]) < WAYS
          && int'(remaining_rank[word]) < int'(queue_filled[head_bank[word]]);
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      logic [WORDS-1:0] leaving;
      for (int word = 0; word < WORDS; word++) begin
        leaving[word] = capture[word] && head_bank[word] == bank_t'(bank);
      end
      queue_pop_count[bank] = count_t'($countones(leaving));
    end
  end

  assign complete = desc_valid && ((remaining & ~capture) == '0);
  assign captured_nxt = complete ? '0 : (captured_r | capture);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      captured_r   <= '0;
      data_valid_r <= 1'b0;
      done_r       <= 1'b0;
    end else begin
      captured_r   <= captured_nxt;
      data_valid_r <= complete && !head_write;
      done_r       <= complete && head_write;
    end
  end

  // Return crossbar into the output register
  if (HAS_READ) begin : g_read_data
    word_t [WORDS-1:0] data_r;

    always_ff @(posedge i_clk) begin
      for (int word = 0; word < WORDS; word++) begin
        if (capture[head_source[word]]) begin
          // A captured word's rank is below WAYS, so its low bits name the way
          data_r[word] <= queue_head_rdata[head_bank[word]][remaining_rank[head_source[word]][WAY_W-1:0]];
        end else if (desc_valid && !head_en[word]) begin
          data_r[word] <= '0;
        end
      end
    end

    assign o_data = data_r;
  end else begin : g_no_read_data
    logic unused_rdata;
    assign unused_rdata = ^queue_head_rdata;
    assign o_data = '0;
  end

  assign o_data_valid = data_valid_r;
  assign o_done = done_r;

`ifndef SYNTHESIS
  // Checks
  a_dispatch_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_valid, o_ready}))
  else $error("fnp_umem_port: unknown handshake");

  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !o_ready |=> i_valid && $stable(
      {i_write, i_addr, i_en}
  ))
  else $error("fnp_umem_port: request dropped or changed before it was accepted");

  a_write_only_when_able :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> (i_write ? HAS_WRITE : HAS_READ))
  else $error("fnp_umem_port: request kind this port does not serve");

  // The property reads a signal rather than calling a function, because a
  // function body reads the values after the clock edge and would judge the
  // next request once the head completes.
  logic [WORDS-1:0] copy_ok;

  always_comb begin
    for (int word = 0; word < WORDS; word++) begin
      copy_ok[word] = head_bank[head_source[word]] == head_bank[word]
          && head_access[head_source[word]];
    end
  end

  a_copy_shares_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      desc_valid |-> (head_en & ~head_access & ~copy_ok) == '0)
  else $error("fnp_umem_port: repeated word in another bank than its first copy");

  a_push_is_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (push_word & ~pending_r) == '0)
  else $error("fnp_umem_port: word pushed twice");

  int pop_total;
  always_comb begin
    pop_total = 0;
    for (int bank = 0; bank < NUM_BANKS; bank++) pop_total += int'(queue_pop_count[bank]);
  end

  a_pop_matches_capture :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop_total == $countones(capture))
  else $error("fnp_umem_port: captures and queue pops disagree");

  a_track_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(track_count) <= TRACK_DEPTH)
  else $error("fnp_umem_port: %0d requests tracked", track_count);

  a_track_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      track_count == track_bank_count && desc_ready == desc_bank_ready
      && desc_valid == desc_bank_valid)
  else $error("fnp_umem_port: the two tracking FIFOs disagree");

  // The oldest request finishes within its bound
  int head_age;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !desc_valid || complete) begin
      head_age <= 0;
    end else begin
      head_age <= head_age + 1;
    end
  end

  a_head_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_age < HEAD_BOUND)
  else $error("fnp_umem_port: oldest request waited %0d cycles", head_age);
`endif

endmodule
