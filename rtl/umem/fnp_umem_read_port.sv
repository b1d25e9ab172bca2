// One reading requester of the unified memory
//
// An accepted request takes the next tag and sits in the dispatch register
// while its words move into the address queues of their banks, up to WAYS a
// cycle into one bank. Each column of the assembly has LANES lanes, and in
// every cycle the queue heads with the oldest tags hold them, so a head
// without a lane does not ask its bank. A granted word's tag, column and
// lane follow the access for two cycles to meet its read data. With
// INPUT_SKID a request that finds the dispatch register busy waits in a skid
// register, so that ready comes from a flop.
module fnp_umem_read_port #(
    parameter int NUM_BANKS = 32,
    parameter int BANK_WORDS = 2048,
    parameter int WORDS = 16,
    parameter int TAGS = 32,
    parameter int QUEUE_DEPTH = 16,
    parameter int WAYS = 4,
    parameter int LANES = 2,
    parameter bit HAS_WRITE = 1'b0,
    parameter bit HAS_REUSE = 1'b0,
    parameter bit INPUT_SKID = 1'b0,
    parameter int WRITE_SLOTS = 1,
    parameter int BANK_W = $clog2(NUM_BANKS),
    parameter int TAG_W = $clog2(TAGS),
    parameter int ROW_W = $clog2(BANK_WORDS),
    parameter int WORD_IDX_W = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Read requests
    input  logic                                            i_valid,
    output logic                                            o_ready,
    input  logic [     WORDS-1:0][fnp_pkg::UMEM_ADDR_W-1:0] i_addr,
    input  logic [     WORDS-1:0]                           i_en,
    input  logic                                            i_reuse,
    input  logic [WORD_IDX_W-1:0]                           i_reuse_shift,

    // Writes of the same port, which take a tag to keep their order. A write
    // word waits while a read of its bank row is pending or queued. The
    // write comes as every slot of its buffer and a one-hot slot select.
    output logic                                                        o_write_allowed,
    input  logic                                                        i_write_accept,
    input  logic [WRITE_SLOTS-1:0]                                      i_write_slot,
    input  logic [WRITE_SLOTS-1:0][WORDS-1:0][fnp_pkg::UMEM_ADDR_W-1:0] i_write_addr,
    input  logic [WRITE_SLOTS-1:0][WORDS-1:0][              BANK_W-1:0] i_write_bank,
    output logic [      WORDS-1:0]                                      o_write_hold,

    // Completions in acceptance order
    output logic                                       o_data_valid,
    output logic [WORDS-1:0][fnp_pkg::UMEM_WORD_W-1:0] o_data,
    output logic                                       o_done,
    output logic                                       o_collision,
    output logic                                       o_busy,

    // Bank side
    output logic [NUM_BANKS-1:0]                           o_bank_req,
    output logic [NUM_BANKS-1:0][               ROW_W-1:0] o_bank_row,
    output logic [NUM_BANKS-1:0][               TAG_W-1:0] o_bank_age,
    output logic [NUM_BANKS-1:0]                           o_bank_queued,
    input  logic [NUM_BANKS-1:0]                           i_bank_grant,
    input  logic [NUM_BANKS-1:0][fnp_pkg::UMEM_WORD_W-1:0] i_bank_rdata
);

  import fnp_pkg::*;

  localparam int LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam int ENTRY_W = ROW_W + TAG_W + WORD_IDX_W;
  localparam int COUNT_W = $clog2(QUEUE_DEPTH) + 1;

  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [WORD_IDX_W-1:0] word_idx_t;
  typedef logic [COUNT_W-1:0] count_t;

  typedef struct packed {
    row_t row;
    tag_t tag;
    word_idx_t word;
  } entry_t;

  // Tag ring
  logic [TAG_W:0] alloc_ptr_r;
  logic [TAG_W:0] oldest_ptr_r;
  logic [TAG_W:0] alloc_ptr_nxt;
  logic [TAG_W:0] oldest_ptr_nxt;
  logic [TAG_W:0] outstanding;
  logic [TAG_W:0] outstanding_nxt;
  logic tag_free_r;
  logic oldest_valid_r;
  tag_t oldest_tag;
  logic release_oldest;
  logic accept;
  logic take;
  logic source_valid;
  logic [WORDS-1:0][UMEM_ADDR_W-1:0] source_addr;
  logic [WORDS-1:0] source_en;
  logic [WORDS-1:0] shared;
  logic [WORDS-1:0] previous_en_r;
  logic previous_whole;
  logic reuse;
  logic [WORDS-1:0] reused;
  logic [WORDS-1:0] fetched;
  bank_t [WORDS-1:0] source_bank;
  logic skid_held;

  // Dispatch register
  logic dispatch_valid_r;
  logic [WORDS-1:0] pending_r;
  bank_t [WORDS-1:0] dispatch_bank_r;
  row_t [WORDS-1:0] dispatch_row_r;
  tag_t dispatch_tag_r;
  logic [WORDS-1:0][WAYS-1:0] ahead_at_least;
  logic [WORDS-1:0][WAYS-1:0] rank_is;
  logic [NUM_BANKS-1:0][WAYS-1:0] free_at_least;
  logic [WORDS-1:0] push_word;
  logic dispatch_done;

  // Queues
  logic [NUM_BANKS-1:0][WAYS-1:0] push_ways;
  entry_t [NUM_BANKS-1:0][WAYS-1:0] push_entry;
  count_t [NUM_BANKS-1:0] queue_free;
  logic [NUM_BANKS-1:0] head_valid;
  entry_t [NUM_BANKS-1:0] head;
  logic [NUM_BANKS-1:0] second_valid;
  entry_t [NUM_BANKS-1:0] second;
  logic [NUM_BANKS-1:0][QUEUE_DEPTH-1:0] entry_valid;
  entry_t [NUM_BANKS-1:0][QUEUE_DEPTH-1:0] entry;

  // Lanes
  tag_t [NUM_BANKS-1:0][1:0] granted_age;
  tag_t [NUM_BANKS-1:0][1:0] held_age;
  tag_t [NUM_BANKS-1:0][1:0] next_age;
  tag_t [NUM_BANKS-1:0] age_r;
  logic [NUM_BANKS-1:0][NUM_BANKS-1:0] older_head;
  logic [NUM_BANKS-1:0] holds_lane;
  logic [NUM_BANKS-1:0][LANE_W-1:0] head_lane;

  // Words in flight to the assembly
  logic [NUM_BANKS-1:0] access_valid_r;
  tag_t [NUM_BANKS-1:0] access_tag_r;
  word_idx_t [NUM_BANKS-1:0] access_word_r;
  logic [NUM_BANKS-1:0][LANE_W-1:0] access_lane_r;
  logic [NUM_BANKS-1:0] return_valid_r;
  tag_t [NUM_BANKS-1:0] return_tag_r;
  word_idx_t [NUM_BANKS-1:0] return_word_r;
  logic [NUM_BANKS-1:0][LANE_W-1:0] return_lane_r;

  // Tag ring. The free and busy flags are registers, because a vector write
  // asks the banks in the cycle it takes a tag.
  assign outstanding = alloc_ptr_r - oldest_ptr_r;
  assign alloc_ptr_nxt = alloc_ptr_r + (TAG_W + 1)'(accept || (HAS_WRITE && i_write_accept));
  assign oldest_ptr_nxt = oldest_ptr_r + (TAG_W + 1)'(release_oldest);
  assign outstanding_nxt = alloc_ptr_nxt - oldest_ptr_nxt;
  assign oldest_tag = oldest_ptr_r[TAG_W-1:0];

  // Words that the previous block holds are not read again. The previous
  // block only holds a word that it had enabled, so reuse needs every shared
  // word of it enabled, since a disabled word leaves zero in the output.
  always_comb begin
    for (int word = 0; word < WORDS; word++) begin
      shared[word] = word + int'(i_reuse_shift) < WORDS;
    end
  end

  assign previous_whole = ((previous_en_r >> i_reuse_shift) | ~shared) == '1;
  assign reuse = HAS_REUSE && i_reuse && previous_whole;
  assign reused = reuse ? shared : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      previous_en_r <= '0;
    end else if (accept) begin
      previous_en_r <= source_en;
    end
  end

  assign fetched = source_en & ~reused;

  // The dispatch register takes the skid register first, then the input
  assign take = tag_free_r && (!dispatch_valid_r || dispatch_done);
  assign accept = source_valid && take;

  if (INPUT_SKID) begin : g_skid
    logic skid_valid_r;
    logic [WORDS-1:0][UMEM_ADDR_W-1:0] skid_addr_r;
    logic [WORDS-1:0] skid_en_r;

    assign o_ready = !skid_valid_r;
    assign skid_held = skid_valid_r;
    assign source_valid = skid_valid_r || i_valid;
    assign source_addr = skid_valid_r ? skid_addr_r : i_addr;
    assign source_en = skid_valid_r ? skid_en_r : i_en;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        skid_valid_r <= 1'b0;
      end else if (take) begin
        skid_valid_r <= 1'b0;
      end else if (i_valid && !skid_valid_r) begin
        skid_valid_r <= 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!take && !skid_valid_r) begin
        skid_addr_r <= i_addr;
        skid_en_r   <= i_en;
      end
    end
  end else begin : g_no_skid
    assign o_ready = take;
    assign skid_held = 1'b0;
    assign source_valid = i_valid;
    assign source_addr = i_addr;
    assign source_en = i_en;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_ptr_r <= '0;
      oldest_ptr_r <= '0;
      tag_free_r <= 1'b1;
      oldest_valid_r <= 1'b0;
    end else begin
      alloc_ptr_r <= alloc_ptr_nxt;
      oldest_ptr_r <= oldest_ptr_nxt;
      tag_free_r <= outstanding_nxt != (TAG_W + 1)'(TAGS);
      oldest_valid_r <= outstanding_nxt != '0;
    end
  end

  // Set bits among the first LEAVES of a vector, as a thermometer that
  // saturates at LEVELS and is merged as a tree. Bit k-1 is set when at least
  // k of the bits are set. The place of a pending word and the lane of a
  // queue head both use it.
  localparam int COUNT_LEAVES = (WORDS > NUM_BANKS) ? WORDS : NUM_BANKS;
  localparam int COUNT_LEVELS = (WAYS + 1 > LANES) ? WAYS + 1 : LANES;

  function automatic logic [COUNT_LEVELS-1:0] count_at_least(input logic [COUNT_LEAVES-1:0] bits,
                                                             input int leaves, input int levels);
    logic [COUNT_LEAVES-1:0][COUNT_LEVELS-1:0] node;
    node = '0;
    for (int index = 0; index < leaves; index++) begin
      node[index] = COUNT_LEVELS'(bits[index]);
    end
    for (int span = 1; span < leaves; span = span * 2) begin
      for (int index = 0; index + span < leaves; index = index + 2 * span) begin
        logic [COUNT_LEVELS-1:0] merged;
        merged = '0;
        for (int level = 0; level < levels; level++) begin
          merged[level] = node[index][level] || node[index+span][level];
          for (int left = 0; left < level; left++) begin
            merged[level] = merged[level] || (node[index][left] && node[index+span][level-1-left]);
          end
        end
        node[index] = merged;
      end
    end
    return node[0];
  endfunction

  // Place of each pending word among the pending words of its bank. Only
  // places below WAYS can enter, so the count saturates at WAYS.
  always_comb begin
    for (int word = 0; word < WORDS; word++) begin
      logic [WORDS-1:0] ahead;
      logic [WAYS:0] place_at_least;
      for (int older = 0; older < WORDS; older++) begin
        ahead[older] = older < word && pending_r[older]
            && dispatch_bank_r[older] == dispatch_bank_r[word];
      end
      ahead_at_least[word] = WAYS'(count_at_least(COUNT_LEAVES'(ahead), WORDS, WAYS));
      place_at_least = {ahead_at_least[word], 1'b1};
      for (int way = 0; way < WAYS; way++) begin
        rank_is[word][way] = place_at_least[way] && !place_at_least[way+1];
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int way = 0; way < WAYS; way++) begin
        free_at_least[bank][way] = int'(queue_free[bank]) > way;
      end
    end
  end

  // A word enters when the words ahead of it in its bank enter too
  always_comb begin
    for (int word = 0; word < WORDS; word++) begin
      push_word[word] = dispatch_valid_r && pending_r[word]
          && (rank_is[word] & free_at_least[dispatch_bank_r[word]]) != '0;
    end
  end

  assign dispatch_done = dispatch_valid_r && ((pending_r & ~push_word) == '0);

  always_comb begin
    o_collision = 1'b0;
    for (int word = 0; word < WORDS; word++) begin
      if (dispatch_valid_r && pending_r[word] && ahead_at_least[word][0]) begin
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
      pending_r <= fetched;
    end else if (dispatch_done) begin
      dispatch_valid_r <= 1'b0;
      pending_r <= '0;
    end else begin
      pending_r <= pending_r & ~push_word;
    end
  end

  for (genvar word = 0; word < WORDS; word++) begin : g_source_bank
    assign source_bank[word] = bank_t'(fnp_umem_pkg::bank_of(source_addr[word], BANK_W, ROW_W));
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      dispatch_tag_r <= alloc_ptr_r[TAG_W-1:0];
      for (int word = 0; word < WORDS; word++) begin
        dispatch_bank_r[word] <= source_bank[word];
        dispatch_row_r[word]  <= row_t'(source_addr[word] >> BANK_W);
      end
    end
  end

  // Request crossbar, the word of place k into way k of its bank, which
  // takes it when the queue has room for k + 1. Every way carries the
  // dispatch tag, since a queue loads only the ways it is told to.
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int way = 0; way < WAYS; way++) begin
        logic placed;
        placed = 1'b0;
        push_entry[bank][way] = entry_t'{row: '0, tag: dispatch_tag_r, word: '0};
        for (int word = 0; word < WORDS; word++) begin
          if (dispatch_valid_r && pending_r[word] && dispatch_bank_r[word] == bank_t'(bank)
              && rank_is[word][way]) begin
            placed = 1'b1;
            push_entry[bank][way].row = push_entry[bank][way].row | dispatch_row_r[word];
            push_entry[bank][way].word = push_entry[bank][way].word | word_idx_t'(word);
          end
        end
        push_ways[bank][way] = placed && free_at_least[bank][way];
      end
    end
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_queue
    fnp_umem_queue #(
        .DEPTH  (QUEUE_DEPTH),
        .WAYS   (WAYS),
        .ENTRY_W(ENTRY_W)
    ) u_queue (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_push_ways   (push_ways[bank]),
        .i_push_entry  (push_entry[bank]),
        .o_free        (queue_free[bank]),
        .o_valid       (head_valid[bank]),
        .o_head        (head[bank]),
        .o_second_valid(second_valid[bank]),
        .o_second      (second[bank]),
        .i_pop         (i_bank_grant[bank]),
        .o_entry_valid (entry_valid[bank]),
        .o_entry       (entry[bank])
    );
  end

  // Lanes. Every tag has one word in a column, so the heads of one column
  // have distinct ages, and a head holds a lane when fewer than LANES heads
  // of its column are older. Pairs of banks are compared once.
  //
  // The bank grants close a loop through the queue heads and this lane
  // choice in every cycle. We keep each head's age (its tag less the oldest
  // tag) in a register beside the head register of its queue, so the loop
  // starts at the compares. The grant and the release both come late, so
  // the ages of the three possible next heads are formed for either value of
  // the release beforehand, and the two late signals only pick one of them.
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int released = 0; released < 2; released++) begin
        tag_t kept_age;
        tag_t second_age;
        tag_t push_age;
        kept_age = age_r[bank] - tag_t'(released);
        second_age = second[bank].tag - oldest_tag - tag_t'(released);
        push_age = dispatch_tag_r - oldest_tag - tag_t'(released);
        granted_age[bank][released] = second_valid[bank] ? second_age : push_age;
        held_age[bank][released] = head_valid[bank] ? kept_age : push_age;
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int released = 0; released < 2; released++) begin
        next_age[bank][released] = i_bank_grant[bank] ? granted_age[bank][released]
            : held_age[bank][released];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      age_r[bank] <= next_age[bank][release_oldest];
    end
  end

  always_comb begin
    older_head = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int other = bank + 1; other < NUM_BANKS; other++) begin
        logic same_column;
        same_column = head_valid[bank] && head_valid[other] && head[bank].word == head[other].word;
        older_head[bank][other] = same_column && age_r[other] < age_r[bank];
        older_head[other][bank] = same_column && age_r[bank] < age_r[other];
      end
    end
  end

  // Older heads of each column, a count that saturates at LANES
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_lane
    logic [LANES-1:0] at_least;

    assign at_least = LANES'(count_at_least(COUNT_LEAVES'(older_head[bank]), NUM_BANKS, LANES));
    assign holds_lane[bank] = !at_least[LANES-1];
    assign head_lane[bank] = LANE_W'($countones(at_least));
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank_side
    assign o_bank_req[bank] = head_valid[bank] && holds_lane[bank];
    assign o_bank_row[bank] = head[bank].row;
    assign o_bank_age[bank] = age_r[bank];
  end

  assign o_bank_queued = head_valid;

  // Write permission. A write is presented once a tag is free and no older
  // read is left in the dispatch register after that cycle. The permission
  // is a register, so the dispatch register's progress never reaches the
  // bank arbitration in the cycle it is made. A read accepted in this cycle
  // counts as finishing in the next one when each of its banks has room for
  // its words after this cycle's pushes, pops not counted, so the permission
  // can come a cycle later than the dispatch register allows, never earlier.
  if (HAS_WRITE) begin : g_write_allowed
    logic [NUM_BANKS-1:0] source_fits;
    logic dispatch_clear_nxt;
    logic write_allowed_r;

    always_comb begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        logic [WORDS-1:0] here;
        logic [COUNT_LEVELS-1:0] at_least;
        int room;
        for (int word = 0; word < WORDS; word++) begin
          here[word] = fetched[word] && source_bank[word] == bank_t'(bank);
        end
        at_least = count_at_least(COUNT_LEAVES'(here), WORDS, WAYS + 1);
        room = int'(queue_free[bank]) - $countones(push_ways[bank]);
        source_fits[bank] = 1'b1;
        for (int words = 1; words <= WAYS + 1; words++) begin
          if (at_least[words-1] && (words > WAYS || words > room)) begin
            source_fits[bank] = 1'b0;
          end
        end
      end
    end

    assign dispatch_clear_nxt = accept ? source_fits == '1 : !dispatch_valid_r || dispatch_done;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        write_allowed_r <= 1'b1;
      end else begin
        write_allowed_r <= outstanding_nxt != (TAG_W + 1)'(TAGS) && dispatch_clear_nxt;
      end
    end

    assign o_write_allowed = write_allowed_r;
  end else begin : g_no_write_allowed
    assign o_write_allowed = 1'b0;
  end

  // Row check of the writes. A write word waits for a read of the same bank
  // row that is still in the dispatch register or in a queue, so an
  // in-place update reads every word before it writes it. Words pushed in
  // this cycle are still pending here. Reads of other rows do not hold a
  // write. We check every buffer slot from its own registers and select the
  // result, so the buffer's pointer reaches only the last select, and the
  // queue of the word's bank is picked by a one-hot AND-OR.
  if (HAS_WRITE) begin : g_write_hold
    logic [WRITE_SLOTS-1:0][WORDS-1:0] slot_hold;

    for (genvar slot = 0; slot < WRITE_SLOTS; slot++) begin : g_slot
      for (genvar word = 0; word < WORDS; word++) begin : g_word
        bank_t write_bank;
        row_t write_row;
        logic [NUM_BANKS-1:0] bank_is;
        logic [NUM_BANKS-1:0] queued_hit;
        logic [WORDS-1:0] pending_hit;

        assign write_bank = i_write_bank[slot][word];
        assign write_row  = row_t'(i_write_addr[slot][word] >> BANK_W);

        always_comb begin
          for (int bank = 0; bank < NUM_BANKS; bank++) begin
            bank_is[bank] = write_bank == bank_t'(bank);
            queued_hit[bank] = 1'b0;
            for (int place = 0; place < QUEUE_DEPTH; place++) begin
              if (entry_valid[bank][place] && entry[bank][place].row == write_row) begin
                queued_hit[bank] = 1'b1;
              end
            end
          end
          for (int older = 0; older < WORDS; older++) begin
            pending_hit[older] = dispatch_valid_r && pending_r[older]
                && dispatch_bank_r[older] == write_bank && dispatch_row_r[older] == write_row;
          end
        end

        assign slot_hold[slot][word] = (queued_hit & bank_is) != '0 || pending_hit != '0;
      end
    end

    always_comb begin
      o_write_hold = '0;
      for (int slot = 0; slot < WRITE_SLOTS; slot++) begin
        if (i_write_slot[slot]) begin
          o_write_hold = o_write_hold | slot_hold[slot];
        end
      end
    end
  end else begin : g_no_write_hold
    logic unused_write_hold;
    assign unused_write_hold = ^{i_write_slot, i_write_addr, i_write_bank, entry_valid, entry};
    assign o_write_hold = '0;
  end

  // Queued and returning words all belong to outstanding tags, and the
  // assembly only emits a block in the cycle after its tag is released
  assign o_busy = skid_held || dispatch_valid_r || oldest_valid_r || o_data_valid;

  // Tag, column and lane of each granted word, on to its read data
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      access_valid_r <= '0;
      return_valid_r <= '0;
    end else begin
      access_valid_r <= i_bank_grant;
      return_valid_r <= access_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      access_tag_r[bank]  <= head[bank].tag;
      access_word_r[bank] <= head[bank].word;
      access_lane_r[bank] <= head_lane[bank];
    end
    return_tag_r  <= access_tag_r;
    return_word_r <= access_word_r;
    return_lane_r <= access_lane_r;
  end

  fnp_umem_assembly #(
      .NUM_BANKS(NUM_BANKS),
      .WORDS    (WORDS),
      .TAGS     (TAGS),
      .LANES    (LANES),
      .HAS_WRITE(HAS_WRITE),
      .HAS_REUSE(HAS_REUSE)
  ) u_assembly (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_alloc       (accept || (HAS_WRITE && i_write_accept)),
      .i_alloc_tag   (alloc_ptr_r[TAG_W-1:0]),
      .i_alloc_en    (accept ? fetched : '0),
      .i_alloc_write (!accept),
      .i_alloc_reuse (accept && reuse),
      .i_alloc_shift (i_reuse_shift),
      .i_oldest_valid(oldest_valid_r),
      .i_oldest_tag  (oldest_tag),
      .o_release     (release_oldest),
      .i_return_valid(return_valid_r),
      .i_return_tag  (return_tag_r),
      .i_return_word (return_word_r),
      .i_return_lane (return_lane_r),
      .i_bank_rdata  (i_bank_rdata),
      .o_data_valid  (o_data_valid),
      .o_data        (o_data),
      .o_done        (o_done)
  );

`ifndef SYNTHESIS
  // Checks
  int cycles_since_reset;

  fnp_cycles_since_reset u_since_reset (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_cycles(cycles_since_reset)
  );

  a_handshake_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_valid, o_ready}))
  else $error("fnp_umem_read_port: unknown handshake");

  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !o_ready ##1 cycles_since_reset >= 1 |-> i_valid && $stable(
      {i_addr, i_en}
  ))
  else $error("fnp_umem_read_port: request dropped or changed before it was accepted");

  a_one_kind_a_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(accept && i_write_accept))
  else $error("fnp_umem_read_port: read and write accepted together");

  a_write_allowed_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_write_allowed |-> tag_free_r && (!dispatch_valid_r || dispatch_done))
  else $error("fnp_umem_read_port: write allowed while the dispatch register still holds words");

  a_write_slot_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !HAS_WRITE || $onehot(i_write_slot))
  else $error("fnp_umem_read_port: write slot select is not one-hot");

  a_write_when_allowed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write_accept |-> o_write_allowed)
  else $error("fnp_umem_read_port: write accepted without a tag");

  a_grant_needs_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_bank_grant & ~o_bank_req) == '0)
  else $error("fnp_umem_read_port: grant without a request");

  a_push_is_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (push_word & ~pending_r) == '0)
  else $error("fnp_umem_read_port: word pushed twice");

  a_tag_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tag_free_r == (int'(outstanding) != TAGS) && oldest_valid_r == (outstanding != '0))
  else $error("fnp_umem_read_port: tag flags disagree with the ring pointers");

  a_outstanding_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(outstanding) <= TAGS)
  else $error("fnp_umem_read_port: %0d requests outstanding", outstanding);

  a_release_needs_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) release_oldest |-> oldest_valid_r)
  else $error("fnp_umem_read_port: release with nothing outstanding");

  // The oldest request holds lane 0 in every column it still needs
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_oldest_check
    a_age_register :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        head_valid[bank] |-> age_r[bank] == tag_t'(head[bank].tag - oldest_tag))
    else $error("fnp_umem_read_port: age register of bank %0d is stale", bank);

    a_oldest_holds_lane :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        head_valid[bank] && head[bank].tag == oldest_tag |-> holds_lane[bank]
        && head_lane[bank] == '0)
    else $error("fnp_umem_read_port: oldest word at bank %0d holds no lane", bank);
  end

  // The oldest request finishes within its bound
  localparam int HEAD_BOUND = 6 * WORDS + 8;
  int head_age;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !oldest_valid_r || release_oldest) begin
      head_age <= 0;
    end else begin
      head_age <= head_age + 1;
    end
  end

  a_head_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_age < HEAD_BOUND)
  else $error("fnp_umem_read_port: oldest request waited %0d cycles", head_age);
`endif

endmodule
