// Drives generated update streams into fnp_acc and checks every writeback,
// landed report, NaN report and credit against the reference model
module tb_fnp_acc;
  import fnp_pkg::*;

  parameter int LANES = 16;
  parameter int ACC_ROWS = 32;

  localparam int WB_WORDS = LANES / 4;
  localparam int TAGS = 1 << SB_TAG_W;
  localparam int QUIET_LIMIT = 2000;
  localparam int RUN_LIMIT = 2000000;

  logic clk;
  logic rst_n;
  logic in_valid;
  logic [LANES-1:0][FP32_W-1:0] in_lanes;
  logic [LANES-1:0] in_present;
  acc_update_t in_update;
  logic wb_valid;
  umem_addr_t [WB_WORDS-1:0] wb_addr;
  logic [WB_WORDS-1:0] wb_en;
  logic [WB_WORDS-1:0][UMEM_WORD_W-1:0] wb_data;
  logic wb_ready;
  logic wb_done;
  logic landed;
  sb_tag_t landed_tag;
  logic nan;
  sb_tag_t nan_tag;
  logic wb_credit;
  logic abort;
  logic quiet;

  fnp_acc #(
      .LANES   (LANES),
      .ACC_ROWS(ACC_ROWS)
  ) u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_valid     (in_valid),
      .i_lanes     (in_lanes),
      .i_present   (in_present),
      .i_update    (in_update),
      .o_wb_valid  (wb_valid),
      .o_wb_addr   (wb_addr),
      .o_wb_en     (wb_en),
      .o_wb_data   (wb_data),
      .i_wb_ready  (wb_ready),
      .i_wb_done   (wb_done),
      .o_landed    (landed),
      .o_landed_tag(landed_tag),
      .o_nan       (nan),
      .o_nan_tag   (nan_tag),
      .o_wb_credit (wb_credit),
      .i_abort     (abort),
      .o_quiet     (quiet)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  longint edges;
  initial edges = 0;
  always @(posedge clk) edges <= edges + 1;

  typedef struct {
    bit scratch;
    int index;
    int tag;
    umem_addr_t [WB_WORDS-1:0] addr;
    logic [WB_WORDS-1:0] en;
    logic [WB_WORDS-1:0][UMEM_WORD_W-1:0] data;
  } block_t;

  block_t expected_blocks[$];
  int expected_nan_tags[$];
  longint done_times[$];
  int done_tags[$];
  int undone[TAGS];
  int landed_expected[TAGS];
  int landed_seen[TAGS];
  int credits;
  int credit_waits;
  int errors;
  int checked_blocks;
  int segmented_blocks[4];
  int same_bank_blocks;
  int scratch_blocks;
  int nan_reports;
  bit scratch_mode;
  int ready_percent;

  // Two enabled words of one writeback on one bank of the full-size memory
  function automatic bit shares_bank(input umem_addr_t [WB_WORDS-1:0] addr,
                                     input logic [WB_WORDS-1:0] en);
    for (int first = 0; first < WB_WORDS; first++) begin
      for (int second = first + 1; second < WB_WORDS; second++) begin
        if (en[first] && en[second] && fnp_umem_pkg::bank_of(
                addr[first], fnp_umem_pkg::HASH_BANK_BITS, fnp_umem_pkg::HASH_ROW_BITS
            ) == fnp_umem_pkg::bank_of(
                addr[second], fnp_umem_pkg::HASH_BANK_BITS, fnp_umem_pkg::HASH_ROW_BITS
            )) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  task automatic fail(input string message);
    errors++;
    if (errors <= 30) begin
      $error("%s", message);
    end
  endtask

  // -----------------------------------------------------------------------
  // Unified-memory side: random ready, done in order after a random delay

  always @(negedge clk) begin
    wb_ready <= ($urandom_range(99) < ready_percent);
    wb_done  <= (done_times.size() > 0 && done_times[0] <= edges);
    if (done_times.size() > 0 && done_times[0] <= edges) begin
      void'(done_times.pop_front());
      undone[done_tags.pop_front()]--;
    end
  end

  always @(posedge clk) begin
    if (rst_n && wb_valid && wb_ready) begin
      block_t block;
      longint when;
      when = edges + longint'($urandom_range(1, 12));
      if (done_times.size() > 0 && done_times[done_times.size()-1] >= when) begin
        when = done_times[done_times.size()-1] + 1;
      end
      done_times.push_back(when);
      if (expected_blocks.size() == 0) begin
        done_tags.push_back(0);
        undone[0]++;
        fail($sformatf("writeback at %h with no drain expected", wb_addr[0]));
      end else begin
        block = expected_blocks.pop_front();
        done_tags.push_back(block.tag);
        undone[block.tag]++;
        if (block.scratch) begin
          scratch_blocks++;
        end else begin
          checked_blocks++;
          if (shares_bank(wb_addr, wb_en)) begin
            same_bank_blocks++;
          end
          if (wb_en !== block.en) begin
            fail($sformatf(
                 "drain of update %0d: enables %b, expected %b", block.index, wb_en, block.en));
          end
          for (int word = 0; word < WB_WORDS; word++) begin
            if (block.en[word] && wb_addr[word] !== block.addr[word]) begin
              fail($sformatf(
                   "drain of update %0d word %0d: address %h, expected %h",
                   block.index,
                   word,
                   wb_addr[word],
                   block.addr[word]
                   ));
            end
            if (block.en[word] && wb_data[word] !== block.data[word]) begin
              fail($sformatf(
                   "drain of update %0d word %0d: %h, expected %h",
                   block.index,
                   word,
                   wb_data[word],
                   block.data[word]
                   ));
            end
          end
        end
      end
    end
  end

  // -----------------------------------------------------------------------
  // Reports to the issue stage

  always @(posedge clk) begin
    if (rst_n) begin
      if (wb_credit) begin
        credits++;
      end
      if (landed) begin
        landed_seen[landed_tag]++;
        if (landed_seen[landed_tag] > landed_expected[landed_tag]) begin
          fail($sformatf("landed report for tag %0d with no last update outstanding", landed_tag));
        end
        if (undone[landed_tag] != 0) begin
          fail($sformatf(
               "tag %0d landed with %0d of its writebacks not done", landed_tag, undone[landed_tag]
               ));
        end
      end
      if (nan && !scratch_mode) begin
        nan_reports++;
        if (expected_nan_tags.size() == 0) begin
          fail($sformatf("NaN report for tag %0d, none expected", nan_tag));
        end else if (nan_tag !== sb_tag_t'(expected_nan_tags.pop_front())) begin
          fail($sformatf("NaN report for tag %0d out of order", nan_tag));
        end
      end
      if (abort && wb_valid) begin
        fail("writeback offered during abort");
      end
      if (credits > int'(WB_ENTRIES)) begin
        fail($sformatf("%0d credits, more than %0d entries", credits, WB_ENTRIES));
      end
    end
  end

  // Request counts, as in the formal harness. A drain with no present lane
  // writes nothing, and drains dropped by an abort are left out by restarting
  // both counts after it.
  int writebacks_expected;
  int blocks_accepted;

  always @(posedge clk) begin
    if (rst_n && wb_valid && wb_ready) begin
      blocks_accepted++;
    end
  end

  a_no_extra_credit :
  assert property (@(posedge clk) disable iff (!rst_n) credits <= int'(WB_ENTRIES))
  else $error("more credits returned than drains sent");

  // The quiet flag is registered, so it does not yet count an update that
  // is at the input in its own cycle
  a_credit_at_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      quiet |-> credits + int'(in_valid && in_update.drain) == int'(WB_ENTRIES))
  else $error("quiet with %0d of %0d credits returned", credits, WB_ENTRIES);

  a_no_extra_writeback :
  assert property (@(posedge clk) disable iff (!rst_n) blocks_accepted <= writebacks_expected)
  else $error("%0d writebacks for %0d drains", blocks_accepted, writebacks_expected);

  a_writeback_at_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      quiet && !in_valid && !scratch_mode |-> blocks_accepted == writebacks_expected)
  else $error("quiet with %0d writebacks for %0d drains", blocks_accepted, writebacks_expected);

  for (genvar tag = 0; tag < TAGS; tag++) begin : g_tag
    a_no_extra_landed :
    assert property (@(posedge clk) disable iff (!rst_n) landed_seen[tag] <= landed_expected[tag])
    else $error("tag %0d landed more often than it had last updates", tag);
  end

  // -----------------------------------------------------------------------
  // Update driver

  task automatic idle();
    @(negedge clk);
    in_valid = 1'b0;
    in_lanes = ~in_lanes;
  endtask

  // Drive one update in the next cycle, waiting for a credit if it drains.
  // A last update also waits until the previous last update of its tag has
  // landed, as the issue stage reuses a tag only after its command retired.
  task automatic send(input acc_update_t update, input logic [LANES-1:0][FP32_W-1:0] lanes,
                      input logic [LANES-1:0] present);
    @(negedge clk);
    while ((update.drain && credits == 0)
           || (update.last && landed_seen[update.tag] != landed_expected[update.tag])) begin
      if (update.drain && credits == 0) credit_waits++;
      in_valid = 1'b0;
      @(negedge clk);
    end
    if (update.drain) begin
      credits--;
    end
    in_valid   = 1'b1;
    in_update  = update;
    in_lanes   = lanes;
    in_present = present;
  endtask

  task automatic wait_quiet(input string where);
    int cycles;
    cycles = 0;
    idle();
    while (!(quiet && expected_blocks.size() == 0 && done_times.size() == 0 && credits ==
             int'(WB_ENTRIES))) begin
      idle();
      cycles++;
      if (cycles > QUIET_LIMIT) begin
        fail($sformatf(
             "%s: not quiet after %0d cycles (%0d blocks expected, %0d credits)",
             where,
             QUIET_LIMIT,
             expected_blocks.size(),
             credits
             ));
        break;
      end
    end
  endtask

  // Scratch traffic on the upper rows, with an abort raised in the middle
  task automatic abort_run(input int count);
    acc_update_t update;
    logic [LANES-1:0][FP32_W-1:0] lanes;
    logic [LANES-1:0] present;
    block_t block;
    int raise_at;
    int cycles;
    wait_quiet("before abort");
    scratch_mode = 1'b1;
    raise_at = $urandom_range(1, count);
    for (int index = 0; index < count; index++) begin
      update = acc_update_t'($bits(acc_update_t)'({$urandom, $urandom}));
      update.row = acc_row_t'(ACC_ROWS / 2 + index % (ACC_ROWS / 2));
      update.lane_offset = '0;
      update.reduce_log2 = '0;
      update.segments_log2 = LOG2_FIELD_W'($urandom_range(1));
      update.out_lanes = (LANE_IDX_W + 1)'(LANES >> update.segments_log2);
      update.last = 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        lanes[lane]   = $urandom;
        present[lane] = 1'(($urandom_range(3)) != 0);
      end
      if (index == raise_at) begin
        abort = 1'b1;
      end
      send(update, lanes, present);
      if (update.drain) begin
        writebacks_expected++;
        block.scratch = 1'b1;
        block.index   = -1;
        block.tag     = int'(update.tag);
        expected_blocks.push_back(block);
      end
    end
    @(negedge clk);
    in_valid = 1'b0;
    abort = 1'b1;

    // Blocks dropped by the abort never reach the memory
    cycles = 0;
    while (!(quiet && done_times.size() == 0)) begin
      @(negedge clk);
      cycles++;
      if (cycles > QUIET_LIMIT) begin
        fail($sformatf("abort: not quiet after %0d cycles", QUIET_LIMIT));
        break;
      end
    end
    repeat (2) @(negedge clk);
    if (credits != int'(WB_ENTRIES)) begin
      fail($sformatf("abort: %0d of %0d credits returned", credits, WB_ENTRIES));
    end
    expected_blocks.delete();
    writebacks_expected = 0;
    blocks_accepted = 0;
    abort = 1'b0;
    scratch_mode = 1'b0;
    repeat (3) @(negedge clk);
  endtask

  int file;
  int fields;
  int index;
  int delay;
  int row;
  int op;
  int drain;
  int fp32;
  int lane_offset;
  int out_lanes;
  int tag;
  int last;
  int nan_flag;
  int reduce_log2;
  int segments_log2;
  int abort_count;
  int aborts;
  logic [31:0] present_word;
  logic [31:0] value_word;
  logic [15:0] addr_word;
  logic [15:0] stride_word;
  logic [63:0] en_word;
  logic [127:0] data_word;
  string kind;
  string path;
  acc_update_t update;
  logic [LANES-1:0][FP32_W-1:0] lanes;
  logic [LANES-1:0] present;
  block_t block;

  initial begin
    #(2 * RUN_LIMIT);
    $fatal(1, "TEST FAILED: time-out");
  end

  initial begin
    errors = 0;
    checked_blocks = 0;
    segmented_blocks = '{default: 0};
    same_bank_blocks = 0;
    scratch_blocks = 0;
    nan_reports = 0;
    credits = WB_ENTRIES;
    credit_waits = 0;
    scratch_mode = 1'b0;
    writebacks_expected = 0;
    blocks_accepted = 0;
    aborts = 0;
    index = 0;
    ready_percent = 70;
    for (int t = 0; t < TAGS; t++) begin
      undone[t] = 0;
      landed_expected[t] = 0;
      landed_seen[t] = 0;
    end
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_lanes = '0;
    in_present = '0;
    in_update = '0;
    abort = 1'b0;
    wb_ready = 1'b0;
    wb_done = 1'b0;

    if (!$value$plusargs("cases=%s", path)) begin
      $fatal(1, "TEST FAILED: no +cases=FILE given");
    end
    void'($value$plusargs("ready=%d", ready_percent));
    file = $fopen(path, "r");
    if (file == 0) begin
      $fatal(1, "TEST FAILED: cannot open %s", path);
    end

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    forever begin
      fields = $fscanf(file, "%s", kind);
      if (fields != 1) begin
        break;
      end
      if (kind == "A") begin
        fields = $fscanf(file, "%d", abort_count);
        abort_run(abort_count);
        aborts++;
        continue;
      end
      if (kind != "U") begin
        $fatal(1, "TEST FAILED: unexpected line kind '%s' before update %0d", kind, index);
      end
      fields = $fscanf(
          file,
          "%d %d %d %d %d %h %d %d %d %d %d %d %h",
          delay,
          row,
          op,
          drain,
          fp32,
          addr_word,
          lane_offset,
          out_lanes,
          tag,
          last,
          reduce_log2,
          segments_log2,
          stride_word
      );
      if (fields != 13) begin
        $fatal(1, "TEST FAILED: bad update line at update %0d", index);
      end
      update = '0;
      update.row = acc_row_t'(row);
      update.op = acc_op_e'(op);
      update.drain = 1'(drain);
      update.drain_fp32 = 1'(fp32);
      update.drain_addr = addr_word;
      update.lane_offset = ACC_BANK_IDX_W'(lane_offset);
      update.reduce_log2 = LOG2_FIELD_W'(reduce_log2);
      update.segments_log2 = LOG2_FIELD_W'(segments_log2);
      update.segment_stride = stride_word;
      // Fields that only the reduction network reads
      update.reduce_pos = LOG2_FIELD_W'($urandom_range(7));
      update.pair = 1'($urandom_range(1));
      update.pair_second = 1'($urandom_range(1));
      update.out_lanes = (LANE_IDX_W + 1)'(out_lanes);
      update.tag = sb_tag_t'(tag);
      update.last = 1'(last);
      for (int lane = 0; lane < LANES; lane++) begin
        fields = $fscanf(file, "%h %h", present_word, value_word);
        present[lane] = present_word[0];
        lanes[lane] = value_word;
      end
      fields = $fscanf(file, "%s", kind);
      if (kind == "D") begin
        fields = $fscanf(file, "%h %d %d", en_word, nan_flag, tag);
        block.scratch = 1'b0;
        block.index = index;
        block.tag = tag;
        block.en = en_word[WB_WORDS-1:0];
        for (int word = 0; word < WB_WORDS; word++) begin
          fields = $fscanf(file, "%h", addr_word);
          block.addr[word] = addr_word;
        end
        for (int word = 0; word < WB_WORDS; word++) begin
          fields = $fscanf(file, "%h", data_word);
          block.data[word] = data_word;
        end
        if (fields != 1) begin
          $fatal(1, "TEST FAILED: case file cut short at update %0d", index);
        end
      end else if (kind != "N") begin
        $fatal(1, "TEST FAILED: no drain line after update %0d", index);
      end

      for (int wait_cycle = 1; wait_cycle < delay; wait_cycle++) begin
        idle();
      end
      send(update, lanes, present);
      if (kind == "D" && block.en != '0) begin
        expected_blocks.push_back(block);
        writebacks_expected++;
        segmented_blocks[segments_log2>3?3 : segments_log2]++;
        if (nan_flag != 0) begin
          expected_nan_tags.push_back(tag);
        end
      end
      if (last != 0) begin
        landed_expected[tag]++;
      end
      index++;
    end

    wait_quiet("end of stream");
    repeat (4) @(negedge clk);
    $fclose(file);
    for (int t = 0; t < TAGS; t++) begin
      if (landed_seen[t] != landed_expected[t]) begin
        fail($sformatf(
             "tag %0d: %0d landed reports, expected %0d", t, landed_seen[t], landed_expected[t]));
      end
    end
    if (expected_nan_tags.size() != 0) begin
      fail($sformatf("%0d NaN reports missing", expected_nan_tags.size()));
    end
    if (ready_percent < 50 && credit_waits == 0) begin
      fail("slow memory run never ran out of credits");
    end
    if (index < 100 || checked_blocks < 20) begin
      fail($sformatf("only %0d updates and %0d writebacks checked", index, checked_blocks));
    end
    $display(
        "fnp_acc: %0d updates, %0d writebacks checked, %0d scratch, %0d NaN reports, %0d aborts",
        index, checked_blocks, scratch_blocks, nan_reports, aborts);
    $display("fnp_acc: %0d cycles waited for a writeback credit", credit_waits);
    $display(
        "fnp_acc: writebacks by segments 1, 2, 4, 8: %0d %0d %0d %0d, %0d with two words on one bank",
        segmented_blocks[0], segmented_blocks[1], segmented_blocks[2], segmented_blocks[3],
        same_bank_blocks);
    if (LANES >= 16 && (segmented_blocks[1] == 0 || same_bank_blocks == 0)) begin
      fail("no segmented writeback, or none with two words on one bank");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
