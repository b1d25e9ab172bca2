// Proof top: one read port against banks that grant its oldest heads within
// the requester count, and the age of its oldest request
//
// The property is the port's own oldest-request bound. The other assertions
// are the invariants that make it inductive: the tag ring, the queues, the
// age registers, every word of an outstanding tag in exactly one place, the
// queues in age order, and how far each bank has got with the oldest
// request's words for the time it has been the oldest.
//
// The assertions fall into four layers: the tag ring and queue pointers, the
// places of the words and their lanes, the age order of the queues, and the
// bound with its grant counters. LAYER 0 proves them all at once. LAYER n
// proves layer n and assumes the layers below it, which their own tasks
// prove, so the fetch port closes at its full queue depth in four steps.
`define FNP_LAYER(layer, property) \
  if (LAYER == 0 || LAYER == (layer)) assert (property); \
  else if (LAYER > (layer)) assume (property)

module fnp_umem_read_formal #(
    parameter int WORDS = 2,
    parameter int TAGS = 8,
    parameter int QUEUE_DEPTH = 4,
    parameter int WAYS = 2,
    parameter int LANES = 1,
    parameter bit HAS_WRITE = 1'b0,
    parameter bit HAS_REUSE = 1'b0,
    parameter bit INPUT_SKID = 1'b0,
    parameter int LAYER = 0,
    parameter int WORD_IDX_W = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input logic                                            i_clk,
    input logic                                            i_rst_n,
    input logic                                            i_valid,
    input logic [     WORDS-1:0][fnp_pkg::UMEM_ADDR_W-1:0] i_addr,
    input logic [     WORDS-1:0]                           i_en,
    input logic                                            i_reuse,
    input logic [WORD_IDX_W-1:0]                           i_reuse_shift,
    input logic                                            i_write_accept,
    input logic [     WORDS-1:0][fnp_pkg::UMEM_ADDR_W-1:0] i_write_addr,
    input logic [     WORDS-1:0]                           i_write_bank,
    input logic [           1:0]                           i_bank_grant
);

  localparam int NUM_BANKS = 2;
  localparam int BANK_WORDS = 4;
  localparam int NUM_PORTS = 6;
  localparam int HEAD_BOUND = 6 * WORDS + 8;
  localparam int TAG_W = $clog2(TAGS);
  localparam int ROW_W = $clog2(BANK_WORDS);
  localparam int LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam int PTR_W = $clog2(QUEUE_DEPTH);
  localparam int COUNT_W = PTR_W + 1;
  localparam int AGE_W = 8;
  localparam int GRANTS_W = 5;

  typedef logic [TAG_W-1:0] tag_t;

  logic ready;
  logic write_allowed;
  logic [WORDS-1:0] write_hold;
  logic data_valid;
  logic [WORDS-1:0][fnp_pkg::UMEM_WORD_W-1:0] data;
  logic done;
  logic collision;
  logic busy;
  logic [NUM_BANKS-1:0] bank_req;
  logic [NUM_BANKS-1:0][ROW_W-1:0] bank_row;
  tag_t [NUM_BANKS-1:0] bank_age;
  logic [NUM_BANKS-1:0] bank_queued;

  fnp_umem_read_port #(
      .NUM_BANKS  (NUM_BANKS),
      .BANK_WORDS (BANK_WORDS),
      .WORDS      (WORDS),
      .TAGS       (TAGS),
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .WAYS       (WAYS),
      .LANES      (LANES),
      .HAS_WRITE  (HAS_WRITE),
      .HAS_REUSE  (HAS_REUSE),
      .INPUT_SKID (INPUT_SKID)
  ) u_port (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_valid        (i_valid),
      .o_ready        (ready),
      .i_addr         (i_addr),
      .i_en           (i_en),
      .i_reuse        (i_reuse),
      .i_reuse_shift  (i_reuse_shift),
      .o_write_allowed(write_allowed),
      .i_write_accept (i_write_accept),
      .i_write_slot   (1'b1),
      .i_write_addr   (i_write_addr),
      .i_write_bank   (i_write_bank),
      .o_write_hold   (write_hold),
      .o_data_valid   (data_valid),
      .o_data         (data),
      .o_done         (done),
      .o_collision    (collision),
      .o_busy         (busy),
      .o_bank_req     (bank_req),
      .o_bank_row     (bank_row),
      .o_bank_age     (bank_age),
      .o_bank_queued  (bank_queued),
      .i_bank_grant   (i_bank_grant),
      .i_bank_rdata   ('0)
  );

  // Reset in the first cycle
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // Banks grant only a requested head, and a head of the oldest request
  // within NUM_PORTS cycles. A vector write is taken only when allowed and
  // never beside a read, since both come from one buffer.
  logic [NUM_BANKS-1:0][2:0] bank_wait_r;

  always_ff @(posedge i_clk) begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (!i_rst_n || !bank_req[bank] || bank_age[bank] != '0 || i_bank_grant[bank]) begin
        bank_wait_r[bank] <= '0;
      end else begin
        bank_wait_r[bank] <= bank_wait_r[bank] + 1'b1;
      end
    end
  end

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    assume ((i_bank_grant & ~bank_req) == '0);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (bank_req[bank] && bank_age[bank] == '0 && int'(bank_wait_r[bank]) == NUM_PORTS - 1) begin
        assume (i_bank_grant[bank]);
      end
    end
    if (HAS_WRITE && i_write_accept) assume (write_allowed && !i_valid);
    if (!HAS_WRITE) assume (!i_write_accept);
  end

  // Tag ring and oldest request
  logic [TAG_W:0] alloc_ptr;
  logic [TAG_W:0] oldest_ptr;
  logic [TAG_W:0] outstanding;
  tag_t oldest_tag;
  logic oldest_valid;
  logic release_oldest;

  assign alloc_ptr = u_port.alloc_ptr_r;
  assign oldest_ptr = u_port.oldest_ptr_r;
  assign outstanding = alloc_ptr - oldest_ptr;
  assign oldest_tag = oldest_ptr[TAG_W-1:0];
  assign oldest_valid = u_port.oldest_valid_r;
  assign release_oldest = u_port.release_oldest;

  // Age of the oldest request, counted as the port's own check counts it,
  // and the grants of its words at each bank since it became the oldest
  logic [AGE_W-1:0] head_age_r;
  logic [NUM_BANKS-1:0][GRANTS_W-1:0] oldest_grants_r;
  logic first_dispatch_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !oldest_valid || release_oldest) begin
      head_age_r <= '0;
      oldest_grants_r <= '0;
    end else begin
      head_age_r <= head_age_r + 1'b1;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (i_bank_grant[bank] && bank_age[bank] == '0) begin
          oldest_grants_r[bank] <= oldest_grants_r[bank] + 1'b1;
        end
      end
    end
    first_dispatch_r <= i_rst_n && u_port.accept;
  end

  // Port state
  logic dispatch_valid;
  logic [WORDS-1:0] pending;
  logic [WORDS-1:0] dispatch_bank;
  tag_t dispatch_tag;
  logic [NUM_BANKS-1:0] head_valid;
  tag_t [NUM_BANKS-1:0] head_tag;
  logic [NUM_BANKS-1:0][COUNT_W-1:0] queue_free;
  logic [NUM_BANKS-1:0][COUNT_W-1:0] queue_count;
  logic [NUM_BANKS-1:0][PTR_W-1:0] read_ptr;
  logic [NUM_BANKS-1:0][QUEUE_DEPTH-1:0] entry_valid;
  tag_t [NUM_BANKS-1:0][QUEUE_DEPTH-1:0] entry_tag;
  logic [NUM_BANKS-1:0][QUEUE_DEPTH-1:0][WORD_IDX_W-1:0] entry_word;
  logic [NUM_BANKS-1:0] access_valid;
  tag_t [NUM_BANKS-1:0] access_tag;
  logic [NUM_BANKS-1:0][WORD_IDX_W-1:0] access_word;
  logic [NUM_BANKS-1:0][LANE_W-1:0] access_lane;
  logic [NUM_BANKS-1:0] return_valid;
  tag_t [NUM_BANKS-1:0] return_tag;
  logic [NUM_BANKS-1:0][WORD_IDX_W-1:0] return_word;
  logic [NUM_BANKS-1:0][LANE_W-1:0] return_lane;
  logic [TAGS-1:0][WORDS-1:0] tag_en;
  logic [TAGS-1:0][WORDS-1:0] tag_arrived;

  assign dispatch_valid = u_port.dispatch_valid_r;
  assign pending = u_port.pending_r;
  assign dispatch_tag = u_port.dispatch_tag_r;
  assign head_valid = u_port.head_valid;
  assign queue_free = u_port.queue_free;
  assign access_valid = u_port.access_valid_r;
  assign access_tag = u_port.access_tag_r;
  assign access_word = u_port.access_word_r;
  assign access_lane = u_port.access_lane_r;
  assign return_valid = u_port.return_valid_r;
  assign return_tag = u_port.return_tag_r;
  assign return_word = u_port.return_word_r;
  assign return_lane = u_port.return_lane_r;

  for (genvar word = 0; word < WORDS; word++) begin : g_dispatch_word
    assign dispatch_bank[word] = u_port.dispatch_bank_r[word][0];
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_queue_state
    assign head_tag[bank] = u_port.head[bank][WORD_IDX_W+:TAG_W];
    assign queue_count[bank] = u_port.g_queue[bank].u_queue.count;
    assign read_ptr[bank] = u_port.g_queue[bank].u_queue.read_ptr_r[PTR_W-1:0];
    for (genvar place = 0; place < QUEUE_DEPTH; place++) begin : g_place
      assign entry_valid[bank][place] = u_port.entry_valid[bank][place];
      assign entry_tag[bank][place]   = u_port.entry[bank][place][WORD_IDX_W+:TAG_W];
      assign entry_word[bank][place]  = u_port.entry[bank][place][WORD_IDX_W-1:0];
    end
  end

  for (genvar tag = 0; tag < TAGS; tag++) begin : g_tag_state
    assign tag_en[tag] = u_port.u_assembly.en_r[tag];
    assign tag_arrived[tag] = u_port.u_assembly.arrived_r[tag];
  end

  // Age of a tag, counted from the oldest tag
  function automatic tag_t age_of(input tag_t tag, input tag_t oldest);
    return tag - oldest;
  endfunction

  // Place of a queue entry, counted from the head
  function automatic logic [PTR_W-1:0] position(input int place, input logic [PTR_W-1:0] head);
    return PTR_W'(place) - head;
  endfunction

  // Every place a word can be in: the dispatch register's columns, the access
  // and return stages and the queue entries, with the tag and column held
  localparam int ACCESS_PLACE = WORDS;
  localparam int RETURN_PLACE = ACCESS_PLACE + NUM_BANKS;
  localparam int QUEUE_PLACE = RETURN_PLACE + NUM_BANKS;
  localparam int PLACES = QUEUE_PLACE + NUM_BANKS * QUEUE_DEPTH;

  logic [TAGS-1:0] tag_outstanding;
  logic [PLACES-1:0] place_valid;
  tag_t [PLACES-1:0] place_tag;
  logic [PLACES-1:0][WORD_IDX_W-1:0] place_word;

  always_comb begin
    for (int tag = 0; tag < TAGS; tag++) begin
      tag_outstanding[tag] = {1'b0, age_of(tag_t'(tag), oldest_tag)} < outstanding;
    end
    for (int word = 0; word < WORDS; word++) begin
      place_valid[word] = dispatch_valid && pending[word];
      place_tag[word]   = dispatch_tag;
      place_word[word]  = WORD_IDX_W'(word);
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      place_valid[ACCESS_PLACE+bank] = access_valid[bank];
      place_tag[ACCESS_PLACE+bank]   = access_tag[bank];
      place_word[ACCESS_PLACE+bank]  = access_word[bank];
      place_valid[RETURN_PLACE+bank] = return_valid[bank];
      place_tag[RETURN_PLACE+bank]   = return_tag[bank];
      place_word[RETURN_PLACE+bank]  = return_word[bank];
      for (int place = 0; place < QUEUE_DEPTH; place++) begin
        place_valid[QUEUE_PLACE+bank*QUEUE_DEPTH+place] = entry_valid[bank][place];
        place_tag[QUEUE_PLACE+bank*QUEUE_DEPTH+place]   = entry_tag[bank][place];
        place_word[QUEUE_PLACE+bank*QUEUE_DEPTH+place]  = entry_word[bank][place];
      end
    end
  end

  // Words of every tag held in some place
  logic [TAGS-1:0][WORDS-1:0] word_placed;

  always_comb begin
    word_placed = '0;
    for (int place = 0; place < PLACES; place++) begin
      for (int tag = 0; tag < TAGS; tag++) begin
        for (int word = 0; word < WORDS; word++) begin
          if (place_valid[place] && place_tag[place] == tag_t'(tag) &&
              int'(place_word[place]) == word) begin
            word_placed[tag][word] = 1'b1;
          end
        end
      end
    end
  end

  // Words of the oldest request still to be granted at each bank, and those
  // granted already
  logic [NUM_BANKS-1:0][4:0] oldest_left;
  logic [4:0] oldest_taken;
  logic [NUM_BANKS-1:0] oldest_access;
  logic [NUM_BANKS-1:0] oldest_return;

  always_comb begin
    oldest_taken = '0;
    for (int word = 0; word < WORDS; word++) begin
      oldest_taken = oldest_taken + 5'(tag_arrived[oldest_tag][word]);
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      oldest_access[bank] = access_valid[bank] && access_tag[bank] == oldest_tag;
      oldest_return[bank] = return_valid[bank] && return_tag[bank] == oldest_tag;
      oldest_taken = oldest_taken + 5'(oldest_access[bank]) + 5'(oldest_return[bank]);
      oldest_left[bank] = '0;
      for (int word = 0; word < WORDS; word++) begin
        oldest_left[bank] = oldest_left[bank] + 5'(dispatch_valid && pending[word] &&
            dispatch_tag == oldest_tag && int'(dispatch_bank[word]) == bank);
      end
      for (int place = 0; place < QUEUE_DEPTH; place++) begin
        oldest_left[bank] = oldest_left[bank] + 5'(entry_valid[bank][place] &&
            entry_tag[bank][place] == oldest_tag);
      end
    end
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      // The bound
      `FNP_LAYER(4, int'(head_age_r) < HEAD_BOUND);

      // Tag ring and dispatch register
      `FNP_LAYER(1, int'(outstanding) <= TAGS);
      `FNP_LAYER(1, u_port.tag_free_r == (int'(outstanding) != TAGS));
      `FNP_LAYER(1, oldest_valid == (outstanding != '0));
      if (dispatch_valid) begin
        `FNP_LAYER(2, outstanding != '0 && dispatch_tag == tag_t'(alloc_ptr - 1'b1));
      end else begin
        `FNP_LAYER(1, pending == '0);
      end
      if (HAS_WRITE && write_allowed) begin
        `FNP_LAYER(1, u_port.tag_free_r && (!dispatch_valid || u_port.dispatch_done));
      end

      // Queues, their head registers and age registers
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        `FNP_LAYER(1, int'(queue_count[bank]) <= QUEUE_DEPTH);
        `FNP_LAYER(1, int'(queue_free[bank]) == QUEUE_DEPTH - int'(queue_count[bank]));
        `FNP_LAYER(1, head_valid[bank] == (queue_count[bank] != '0));
        if (head_valid[bank]) begin
          `FNP_LAYER(1, u_port.head[bank] == u_port.entry[bank][read_ptr[bank]]);
          `FNP_LAYER(1, bank_age[bank] == age_of(head_tag[bank], oldest_tag));
        end
        for (int place = 0; place < QUEUE_DEPTH; place++) begin
          `FNP_LAYER(1, entry_valid[bank][place] == ({1'b0, position(place, read_ptr[bank]
                     )} < queue_count[bank]));
          if (entry_valid[bank][place]) begin
            `FNP_LAYER(2, tag_outstanding[entry_tag[bank][place]]);
          end
          // Neighbouring entries in age order
          if (entry_valid[bank][place] && entry_valid[bank][(place+1)%QUEUE_DEPTH] &&
              PTR_W'(place + 1) != read_ptr[bank]) begin
            `FNP_LAYER(3, age_of(entry_tag[bank][place], oldest_tag) <= age_of(
                       entry_tag[bank][(place+1)%QUEUE_DEPTH], oldest_tag));
          end
        end
      end

      // Every enabled word of an outstanding tag is arrived or in one place,
      // and a place holds only such a word
      for (int place = 0; place < PLACES; place++) begin
        if (place_valid[place]) begin
          `FNP_LAYER(2, int'(place_word[place]) < WORDS);
          `FNP_LAYER(2, tag_outstanding[place_tag[place]]);
          `FNP_LAYER(2, tag_en[place_tag[place]][place_word[place]]);
          `FNP_LAYER(2, !tag_arrived[place_tag[place]][place_word[place]]);
        end
        for (int other = place + 1; other < PLACES; other++) begin
          if (place_valid[place] && place_valid[other] && other >= ACCESS_PLACE) begin
            `FNP_LAYER(
                2, place_tag[place] != place_tag[other] || place_word[place] != place_word[other]);
          end
        end
      end
      for (int tag = 0; tag < TAGS; tag++) begin
        if (tag_outstanding[tag]) begin
          `FNP_LAYER(2, (tag_arrived[tag] & ~tag_en[tag]) == '0);
          `FNP_LAYER(2, (tag_en[tag] & ~tag_arrived[tag] & ~word_placed[tag]) == '0);
        end
      end

      // Words of one column in one stage hold distinct lanes
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (access_valid[bank]) `FNP_LAYER(2, int'(access_lane[bank]) < LANES);
        if (return_valid[bank]) `FNP_LAYER(2, int'(return_lane[bank]) < LANES);
        for (int other = bank + 1; other < NUM_BANKS; other++) begin
          if (access_valid[bank] && access_valid[other] && access_word[bank] == access_word[other]) begin
            `FNP_LAYER(2, access_lane[bank] != access_lane[other]);
          end
          if (return_valid[bank] && return_valid[other] && return_word[bank] == return_word[other]) begin
            `FNP_LAYER(2, return_lane[bank] != return_lane[other]);
          end
        end
      end

      // Progress of the oldest request at each bank
      if (oldest_valid) begin
        `FNP_LAYER(4, int'(oldest_grants_r[0]) + int'(oldest_grants_r[1]) <= int'(oldest_taken));
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          `FNP_LAYER(4, int'(bank_wait_r[bank]) < NUM_PORTS);
          `FNP_LAYER(4, oldest_grants_r[bank] <= head_age_r);
          if (oldest_left[bank] != '0 && !head_valid[bank]) begin
            `FNP_LAYER(4, first_dispatch_r && head_age_r == '0);
          end
          if (oldest_left[bank] != '0) begin
            `FNP_LAYER(
                4,
                int'(head_age_r) <= 1 + 6 * int'(oldest_grants_r[bank]) + int'(bank_wait_r[bank]));
          end
          if (oldest_access[bank]) begin
            `FNP_LAYER(4, int'(head_age_r) <= 6 * int'(oldest_grants_r[bank]) + 1);
          end
          if (oldest_return[bank]) begin
            `FNP_LAYER(4, int'(head_age_r) <= 6 * int'(oldest_grants_r[bank]) + 2);
          end
        end
      end else begin
        `FNP_LAYER(4, head_age_r == '0);
      end
    end
  end

  logic unused_ok;
  assign unused_ok = ^{ready, write_hold, data_valid, data, done, collision, busy, bank_row,
                       bank_queued};

endmodule

`undef FNP_LAYER
