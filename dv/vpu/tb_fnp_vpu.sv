// Runs generated VECTOR commands through fnp_vpu against a behavioral vector
// port of the unified memory and checks every written word, NaN report,
// abort and reset
module tb_fnp_vpu
  import fnp_pkg::*;
#(
    parameter int LANES = VPU_LANES_MAX
);

  localparam int MEM_WORDS = 1 << UMEM_ADDR_W;
  localparam longint QUIET_LIMIT = 2000;
  localparam longint COMMAND_LIMIT = 200000;
  // A stream that neither hands over nor reports a command for this long has hung
  localparam longint PROGRESS_LIMIT = 20000;

  logic clk;
  logic rst_n;
  logic cmd_valid;
  vpu_cmd_t cmd;
  logic cmd_ready;
  logic done;
  sb_tag_t done_tag;
  logic nan;
  sb_tag_t nan_tag;
  logic vp_valid;
  logic vp_write;
  umem_addr_t [VPU_PORT_WORDS-1:0] vp_addr;
  logic [VPU_PORT_WORDS-1:0] vp_en;
  logic [VPU_PORT_WORDS-1:0][UMEM_WORD_W-1:0] vp_wdata;
  logic vp_ready;
  logic vp_data_valid;
  logic [VPU_PORT_WORDS-1:0][UMEM_WORD_W-1:0] vp_rdata;
  logic vp_done;
  logic abort;
  logic quiet;

  fnp_vpu #(
      .LANES(LANES)
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cmd_valid    (cmd_valid),
      .i_cmd          (cmd),
      .o_cmd_ready    (cmd_ready),
      .o_done         (done),
      .o_done_tag     (done_tag),
      .o_nan          (nan),
      .o_nan_tag      (nan_tag),
      .o_vp_valid     (vp_valid),
      .o_vp_write     (vp_write),
      .o_vp_addr      (vp_addr),
      .o_vp_en        (vp_en),
      .o_vp_data      (vp_wdata),
      .i_vp_ready     (vp_ready),
      .i_vp_data_valid(vp_data_valid),
      .i_vp_data      (vp_rdata),
      .i_vp_done      (vp_done),
      .i_abort        (abort),
      .o_idle         (quiet)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  longint cycle;
  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  int errors;
  int stall_pct;
  int latency_min;
  int latency_max;
  int max_overhead;
  int max_growth;
  bit trace;
  initial trace = $test$plusargs("trace");

  // Batch bounds judged after the run, so that a missed bound is told apart
  // from a failed check
  bit batch_unjudged;
  int batches_timed = 0;
  // Name of the figures of the batch being read, batchN where the case file
  // gives none
  string batch_label;
  initial batch_unjudged = $test$plusargs("batch_unjudged");

  // Memory image and expectations
  logic [UMEM_WORD_W-1:0] mem[MEM_WORDS];
  logic [UMEM_WORD_W-1:0] init_image[int];
  logic [UMEM_WORD_W-1:0] expect_all[int];
  logic [UMEM_WORD_W-1:0] expect_now[int];
  logic [UMEM_WORD_W-1:0] batch_words[int];

  // Port model: requests complete in acceptance order after a random latency
  typedef struct {
    bit write;
    longint due;
    logic [VPU_PORT_WORDS-1:0][UMEM_WORD_W-1:0] data;
  } completion_t;

  completion_t pending[$];
  longint last_due;
  bit write_outside;
  int writes_in_abort;
  longint abort_cycle;
  int dropped_writes;

  always @(posedge clk) begin
    vp_data_valid <= 1'b0;
    vp_done <= 1'b0;
    if (!rst_n) begin
      pending.delete();
      vp_ready <= 1'b0;
      last_due = 0;
    end else begin
      if (vp_valid && vp_ready) begin
        completion_t entry;
        longint due;
        due = cycle + longint'($urandom_range(latency_max, latency_min));
        if (due <= last_due) due = last_due + 1;
        last_due = due;
        entry.write = vp_write;
        entry.due = due;
        for (int word = 0; word < VPU_PORT_WORDS; word++) begin
          entry.data[word] = {$urandom, $urandom, $urandom, $urandom};
          if (vp_en[word] && !vp_write) entry.data[word] = mem[vp_addr[word]];
        end
        if (trace) begin
          $display("%0d: %s %h en %b", cycle, vp_write ? "write" : "read", vp_addr[0], vp_en);
        end
        if (vp_write) begin
          if (abort) begin
            // The bank drops a write while abort is high
            writes_in_abort++;
            dropped_writes++;
          end else begin
            for (int word = 0; word < VPU_PORT_WORDS; word++) begin
              if (vp_en[word]) begin
                if (!expect_now.exists(
                        int'(vp_addr[word])
                    ) && !batch_words.exists(
                        int'(vp_addr[word])
                    )) begin
                  $error("write to %h outside the command's output", vp_addr[word]);
                  errors++;
                end
                mem[vp_addr[word]] = vp_wdata[word];
              end
            end
          end
        end
        pending.push_back(entry);
      end
      if (pending.size() > 0 && pending[0].due <= cycle) begin
        completion_t head;
        head = pending.pop_front();
        if (head.write) begin
          vp_done <= 1'b1;
        end else begin
          vp_data_valid <= 1'b1;
          vp_rdata <= head.data;
        end
      end
      vp_ready <= $urandom_range(99) >= stall_pct;
    end
  end

  // Done and NaN reports
  int done_count;
  int nan_count;
  sb_tag_t last_done_tag;
  sb_tag_t last_nan_tag;

  // Tags that a batch expects to see done, in order. Tags repeat every eight
  // commands, so reports are kept by their place in the batch.
  sb_tag_t batch_tags[$];
  bit batch_nan[$];
  longint batch_take_cycles[$];
  longint batch_done_cycles[$];

  always @(posedge clk) begin
    if (rst_n && done) begin
      done_count++;
      last_done_tag = done_tag;
      if (batch_tags.size() > 0) begin
        if (done_tag != batch_tags[0]) begin
          $error("done tag %0d out of order, expected %0d", done_tag, batch_tags[0]);
          errors++;
        end
        void'(batch_tags.pop_front());
        batch_done_cycles.push_back(cycle);
        batch_nan.push_back(nan);
      end
    end
    if (rst_n && nan) begin
      nan_count++;
      last_nan_tag = nan_tag;
      if (!done) begin
        $error("NaN report without the done pulse");
        errors++;
      end else if (nan_tag != done_tag) begin
        $error("NaN tag %0d beside done tag %0d", nan_tag, done_tag);
        errors++;
      end
    end
  end

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // Resets in mid-command last 1, 4 and 2 cycles in turn, the shortest being
  // legal too
  int resets;
  initial resets = 0;

  task automatic reset_dut();
    int length;
    length = (resets % 3 == 0) ? 1 : (resets % 3 == 1) ? 4 : 2;
    resets++;
    $display("reset: %0d cycles from cycle %0d", length, cycle);
    rst_n <= 1'b0;
    cmd_valid <= 1'b0;
    abort <= 1'b0;
    wait_cycles(length);
    rst_n <= 1'b1;
  endtask

  // The lanes take a beat in 32 / LANES passes, each pass the lane units'
  // own initiation interval, so a command at fewer lanes may be bound by its
  // lanes rather than by the port
  function automatic int lane_bound(input int op, input int rows, input int cols);
    int per_pass;
    case (vec_op_e'(op))
      VOP_QUANT: per_pass = 2;
      VOP_SGD:   per_pass = 3;
      VOP_ADAMW: per_pass = 7;
      default:   per_pass = 1;
    endcase
    return (LANES >= VPU_LANES_MAX) ? 0
        : rows * ((cols + 31) / 32) * (VPU_LANES_MAX / LANES) * per_pass;
  endfunction

  // With fewer lanes, a command whose operation differs from the one before
  // it may wait for that one's program to clear the lanes, the program
  // lengths of the interface specification
  function automatic int program_length(input vec_op_e op);
    int length;
    case (op)
      VOP_MIN, VOP_MAX: length = (LANES == 16) ? 5 : 7;
      VOP_SGD: length = (LANES == 16) ? 27 : 33;
      VOP_DIV, VOP_SQRT: length = (LANES == 16) ? 34 : 36;
      VOP_QUANT: length = (LANES == 16) ? 45 : 49;
      VOP_ADAMW: length = (LANES == 16) ? 113 : 127;
      default: length = (LANES == 16) ? 11 : 13;
    endcase
    return (LANES >= VPU_LANES_MAX) ? 0 : length;
  endfunction

  function automatic int bound_count(input vpu_cmd_t command, input int accesses);
    int lanes;
    lanes = lane_bound(int'(command.op), int'(command.rows), int'(command.cols));
    return (lanes > accesses) ? lanes : accesses;
  endfunction

  // Abort, wait for quiet and release. At most the one write that the port
  // held when abort rose may be taken while abort is high.
  task automatic abort_until_quiet(output longint quiet_cycles);
    abort_cycle = cycle;
    writes_in_abort = 0;
    abort <= 1'b1;
    @(posedge clk);
    while (!quiet) begin
      @(posedge clk);
      if (cycle - abort_cycle > QUIET_LIMIT) begin
        $error("not quiet %0d cycles after abort", QUIET_LIMIT);
        errors++;
        break;
      end
    end
    quiet_cycles = cycle - abort_cycle;
    if (writes_in_abort > 1) begin
      $error("%0d writes accepted during abort", writes_in_abort);
      errors++;
    end
    wait_cycles(3);
    abort <= 1'b0;
    wait_cycles(2);
  endtask

  // One command. Returns the cycles from acceptance to done.
  task automatic run_command(input vpu_cmd_t command, input int accesses, input bit expect_nan,
                             input int abort_after, input int reset_after, output longint taken);
    longint start;
    longint quiet_cycles;
    int done_before;
    int nan_before;
    bit finished;
    done_before = done_count;
    nan_before  = nan_count;
    cmd <= command;
    cmd_valid <= 1'b1;
    @(posedge clk);
    start = cycle;
    while (!cmd_ready) begin
      @(posedge clk);
      if (cycle - start > COMMAND_LIMIT) begin
        $fatal(1, "command %0d not accepted within %0d cycles", command.index, COMMAND_LIMIT);
      end
    end
    cmd_valid <= 1'b0;
    start = cycle;
    finished = 1'b0;
    taken = 0;
    while (!finished) begin
      @(posedge clk);
      if (done_count != done_before) begin
        finished = 1'b1;
        taken = cycle - start;
      end else if (abort_after != 0 && cycle - start == longint'(abort_after)) begin
        abort_until_quiet(quiet_cycles);
        $display("abort: quiet %0d cycles after the request, %0d held write dropped", quiet_cycles,
                 writes_in_abort);
        finished = 1'b1;
      end else if (reset_after != 0 && cycle - start == longint'(reset_after)) begin
        reset_dut();
        wait_cycles(2);
        finished = 1'b1;
      end else if (cycle - start > COMMAND_LIMIT) begin
        // A hung unit would hang every later command too, so stop here
        $fatal(1, "command %0d did not finish within %0d cycles", command.index, COMMAND_LIMIT);
      end
    end

    if (abort_after != 0 || reset_after != 0) begin
      // Interrupted: every output word is either old or new, and nothing was reported
      foreach (expect_now[addr]) begin
        if (mem[addr] !== expect_now[addr] && mem[addr] !== init_image[addr]) begin
          $error("word %h of the interrupted command is %h", addr, mem[addr]);
          errors++;
        end
        mem[addr] = expect_now[addr];
      end
      if (done_count != done_before) begin
        $error("interrupted command reported done");
        errors++;
      end
    end else begin
      wait_cycles(2);
      foreach (expect_now[addr]) begin
        if (mem[addr] !== expect_now[addr]) begin
          $error("command %0d op %0d word %h: %h, expected %h", command.index, command.op, addr,
                 mem[addr], expect_now[addr]);
          errors++;
        end
      end
      if (last_done_tag != command.tag) begin
        $error("done tag %0d, expected %0d", last_done_tag, command.tag);
        errors++;
      end
      if ((nan_count != nan_before) != expect_nan) begin
        $error("command %0d: NaN report %0d, expected %0d", command.index, nan_count != nan_before,
               expect_nan);
        errors++;
      end else if (expect_nan && last_nan_tag != command.tag) begin
        $error("NaN tag %0d, expected %0d", last_nan_tag, command.tag);
        errors++;
      end
      if (done_count != done_before + 1) begin
        $error("%0d done pulses for one command", done_count - done_before);
        errors++;
      end
    end
  endtask

  // A batch of independent commands, handed over as fast as the unit takes
  // them, or with spacing above 1 no sooner than spacing cycles after the one
  // before was taken. An abort or reset comes the given number of cycles after
  // the second command is taken, so that two commands are in the unit. A
  // stream is a batch of any length that is not judged against a bound and
  // prints each command's cycles from its take to its report.
  typedef struct {
    vpu_cmd_t command;
    int accesses;
    bit expect_nan;
    logic [UMEM_WORD_W-1:0] words[int];
  } member_t;

  member_t members[$];

  // Output words of a batch command that has reported done
  task automatic check_reported(input int index);
    foreach (members[index].words[addr]) begin
      if (mem[addr] !== members[index].words[addr]) begin
        $error("batch command %0d op %0d word %h: %h at its report, expected %h", index,
               members[index].command.op, addr, mem[addr], members[index].words[addr]);
        errors++;
      end
    end
  endtask

  task automatic run_batch(input bit perf, input int abort_after, input int reset_after,
                           input int spacing, input bit stream);
    longint first_taken;
    longint next_offer;
    longint finish_cycle;
    longint interrupt_cycle;
    longint quiet_cycles;
    longint last_progress;
    int sent;
    int done_before;
    int sum;
    int checked;
    int refused;
    int port_idle;
    bit interrupted;
    int finished;

    done_before = done_count;
    batch_nan.delete();
    batch_tags.delete();
    batch_take_cycles.delete();
    batch_done_cycles.delete();
    sum = 0;
    batch_words.delete();
    foreach (members[index]) begin
      batch_tags.push_back(members[index].command.tag);
      sum += bound_count(members[index].command, members[index].accesses);
      if (index > 0 && members[index].command.op != members[index-1].command.op) begin
        sum += program_length(members[index-1].command.op);
      end
      foreach (members[index].words[addr]) batch_words[addr] = members[index].words[addr];
    end
    sent = 0;
    checked = 0;
    refused = 0;
    port_idle = 0;
    first_taken = 0;
    next_offer = 0;
    interrupt_cycle = 0;
    last_progress = cycle;
    interrupted = 1'b0;
    cmd <= members[0].command;
    cmd_valid <= 1'b1;
    while (done_count - done_before < members.size() && !interrupted) begin
      @(posedge clk);
      if (cmd_valid && cmd_ready) begin
        if (sent == 0) first_taken = cycle;
        if (sent == 1 && abort_after + reset_after != 0) begin
          interrupt_cycle = cycle + longint'(abort_after) + longint'(reset_after);
        end
        batch_take_cycles.push_back(cycle);
        last_progress = cycle;
        sent++;
        if (sent < members.size() && spacing <= 1) begin
          cmd <= members[sent].command;
        end else begin
          cmd_valid <= 1'b0;
          next_offer = cycle + longint'(spacing);
        end
      end else if (!cmd_valid && !interrupted && sent > 0 && sent < members.size()
                   && cycle + 1 >= next_offer) begin
        // Raised one cycle ahead, so that the unit sees it at next_offer
        cmd <= members[sent].command;
        cmd_valid <= 1'b1;
      end else if (cmd_valid) begin
        refused++;
      end
      if (sent > 0 && !vp_valid) port_idle++;
      if (done_count - done_before > sent) begin
        $error("%0d reports for %0d commands taken", done_count - done_before, sent);
        errors++;
      end
      while (checked < done_count - done_before) begin
        check_reported(checked);
        checked++;
        last_progress = cycle;
      end
      if (interrupt_cycle != 0 && cycle == interrupt_cycle) begin
        cmd_valid <= 1'b0;
        interrupted = 1'b1;
        if (abort_after != 0) begin
          abort_until_quiet(quiet_cycles);
          $display("abort: batch quiet %0d cycles after the request, %0d of %0d commands done",
                   quiet_cycles, done_count - done_before, members.size());
        end else begin
          reset_dut();
          wait_cycles(2);
        end
      end
      if (cycle - first_taken > COMMAND_LIMIT && sent > 0) begin
        $fatal(1, "batch did not finish within %0d cycles", COMMAND_LIMIT);
      end
      if (stream && cycle - last_progress > PROGRESS_LIMIT) begin
        $fatal(1, "stream %s: %0d of %0d commands taken, %0d reported, nothing for %0d cycles",
               batch_label, sent, members.size(), done_count - done_before, PROGRESS_LIMIT);
      end
    end
    finish_cycle = cycle;
    finished = done_count - done_before;
    wait_cycles(2);

    // Commands that reported done hold their results, the others old or new words
    foreach (members[index]) begin
      bit reported;
      reported = index < finished;
      foreach (members[index].words[addr]) begin
        if (reported && mem[addr] !== members[index].words[addr]) begin
          $error("batch command %0d op %0d word %h: %h, expected %h", index,
                 members[index].command.op, addr, mem[addr], members[index].words[addr]);
          errors++;
        end else if (!reported && mem[addr] !== members[index].words[addr]
                     && mem[addr] !== init_image[addr]) begin
          $error("word %h of interrupted batch command %0d is %h", addr, index, mem[addr]);
          errors++;
        end
        mem[addr] = members[index].words[addr];
      end
      if (reported && batch_nan[index] != members[index].expect_nan) begin
        $error("batch command %0d: NaN report %0d, expected %0d", index, batch_nan[index],
               members[index].expect_nan);
        errors++;
      end
    end
    if (!interrupted && batch_tags.size() != 0) begin
      $error("%0d commands of the batch not done", batch_tags.size());
      errors++;
    end
    batch_tags.delete();
    batch_words.delete();

    if (stream) begin
      longint longest;
      int longest_index;
      longest = 0;
      longest_index = 0;
      foreach (batch_done_cycles[index]) begin
        longint latency;
        latency = batch_done_cycles[index] - batch_take_cycles[index];
        if (latency > longest) begin
          longest = latency;
          longest_index = index;
        end
        $display("stream: %s, command %0d %s %0d x %0d, taken at %0d, reported %0d cycles later",
                 batch_label, index, members[index].command.op.name(), members[index].command.rows,
                 members[index].command.cols, batch_take_cycles[index] - first_taken, latency);
      end
      $display("stream: %s, %0d commands, %0d cycles from the first take to the last report",
               batch_label, members.size(), finish_cycle - first_taken);
      // The batch rule's figure for the same count, printed for comparison only,
      // because the specification sets no figure for more than eight commands
      $display("stream: %s, bound count %0d, 1.05 times it plus 200 %0d", batch_label, sum,
               (longint'(sum) * 105) / 100 + 200);
      $display("stream: %s, longest take to report %0d cycles (command %0d)", batch_label,
               longest, longest_index);
      $display("stream: %s, %0d cycles with a command refused, %0d with no port request",
               batch_label, refused, port_idle);
    end else if (perf) begin
      longint taken;
      longint bound;
      int held_back;
      taken = finish_cycle - first_taken;
      // Whole cycles within 1.05 times the sum plus 200. A spaced batch also
      // gets the cycles by which the testbench holds back each of its later
      // commands, spacing less the one cycle of commands taken back to back.
      held_back = (spacing > 1) ? spacing - 1 : 0;
      bound = (longint'(sum) * 105) / 100 + 200
          + (longint'(members.size()) - 1) * longint'(held_back);
      batches_timed++;
      if (batch_label == "") batch_label = $sformatf("batch%0d", batches_timed);
      $display("perf: %s, %0d commands %0d cycles apart, %0d cycles, bound count %0d, bound %0d",
               batch_label, members.size(), spacing, taken, sum, bound);
      $display("METRIC %s_cycles %0d", batch_label, taken);
      $display("METRIC %s_bound %0d", batch_label, bound);
      foreach (batch_done_cycles[index]) begin
        $display("perf: %s, command %0d done after %0d cycles", batch_label, index,
                 batch_done_cycles[index] - first_taken);
      end
      if (taken > bound && !batch_unjudged) begin
        $error("%s took %0d cycles, bound %0d", batch_label, taken, bound);
        errors++;
      end
    end
  endtask

  // Case file
  initial begin
    string path;
    string word;
    int fd;
    int count;
    int command_count;
    vpu_cmd_t command;
    int op, rows, cols, tag, accesses, nan_flag, abort_after, reset_after, perf_flag;
    int stall_setting;
    int latency_setting;
    int batch_size;
    int batch_perf;
    int batch_abort;
    int batch_reset;
    int batch_spacing;
    int batch_stream;
    longint taken;
    longint first_overhead;
    int perf_index;

    errors = 0;
    done_count = 0;
    nan_count = 0;
    dropped_writes = 0;
    command_count = 0;
    perf_index = 0;
    first_overhead = 0;
    batch_size = 0;
    if (!$value$plusargs("stall=%d", stall_pct)) stall_pct = 30;
    if (!$value$plusargs("lat_min=%d", latency_min)) latency_min = 6;
    if (!$value$plusargs("lat_max=%d", latency_max)) latency_max = 14;
    if (!$value$plusargs("max_overhead=%d", max_overhead)) max_overhead = 150;
    if (!$value$plusargs("max_growth=%d", max_growth)) max_growth = 4;
    if (!$value$plusargs("cases=%s", path)) $fatal(1, "no +cases file");
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);

    for (int addr = 0; addr < MEM_WORDS; addr++) mem[addr] = '0;
    cmd = '0;
    cmd_valid = 1'b0;
    abort = 1'b0;
    rst_n = 1'b0;
    wait_cycles(4);
    rst_n <= 1'b1;
    wait_cycles(2);

    while ($fscanf(
        fd, "%s", word
    ) == 1 && word != "finish") begin
      if (word == "init") begin
        int addr;
        logic [UMEM_WORD_W-1:0] data;
        count = $fscanf(fd, "%h %h", addr, data);
        mem[addr] = data;
        init_image[addr] = data;
      end else if (word == "case") begin
        count = $fscanf(
            fd,
            "%d %d %d %d %d %d %d %d %d",
            op,
            rows,
            cols,
            tag,
            accesses,
            nan_flag,
            abort_after,
            reset_after,
            perf_flag
        );
        command = '0;
        command.op = vec_op_e'(op);
        command.rows = VEC_DIM_W'(rows);
        command.cols = VEC_DIM_W'(cols);
        command.tag = sb_tag_t'(tag);
        command.index = cmd_index_t'(command_count);
        expect_now.delete();
      end else if (word == "operand") begin
        int index, used, base, pitch, fmt;
        count = $fscanf(fd, "%d %d %h %h %d", index, used, base, pitch, fmt);
        command.operand[index].used = used[0];
        command.operand[index].base = umem_addr_t'(base);
        command.operand[index].pitch = umem_addr_t'(pitch);
        command.operand[index].fmt = prec_e'(fmt);
      end else if (word == "param") begin
        int index;
        logic [FP32_W-1:0] value;
        count = $fscanf(fd, "%d %h", index, value);
        command.param[index] = value;
      end else if (word == "expect") begin
        int addr;
        logic [UMEM_WORD_W-1:0] data;
        count = $fscanf(fd, "%h %h", addr, data);
        expect_now[addr] = data;
        expect_all[addr] = data;
      end else if (word == "batch") begin
        count = $fscanf(fd, "%d %d %d %d %d %d", batch_size, batch_perf, batch_abort, batch_reset,
                        batch_spacing, batch_stream);
        if (count != 6) $fatal(1, "batch line with %0d fields", count);
        members.delete();
        batch_label = "";
      end else if (word == "label") begin
        count = $fscanf(fd, "%s", batch_label);
      end else if (word == "end" && batch_size > 0) begin
        member_t member;
        member.command = command;
        member.accesses = accesses;
        member.expect_nan = nan_flag != 0;
        // member is static: without this its words would gather every earlier
        // command's, which a later batch may write again
        member.words.delete();
        foreach (expect_now[addr]) member.words[addr] = expect_now[addr];
        members.push_back(member);
        command_count++;
        if (members.size() == batch_size) begin
          stall_setting   = stall_pct;
          latency_setting = latency_max;
          if (batch_perf != 0) begin
            stall_pct   = 0;
            latency_max = latency_min;
            wait_cycles(2);
          end
          run_batch(batch_perf != 0, batch_abort, batch_reset, batch_spacing, batch_stream != 0);
          stall_pct   = stall_setting;
          latency_max = latency_setting;
          batch_size  = 0;
        end
      end else if (word == "end") begin
        // Measured commands see a port that is always ready, at a fixed latency
        stall_setting   = stall_pct;
        latency_setting = latency_max;
        if (perf_flag != 0) begin
          stall_pct   = 0;
          latency_max = latency_min;
          wait_cycles(2);
        end
        run_command(command, accesses, nan_flag != 0, abort_after, reset_after, taken);
        stall_pct   = stall_setting;
        latency_max = latency_setting;
        if (perf_flag != 0) begin
          longint overhead;
          int count;
          count = bound_count(command, accesses);
          overhead = taken - longint'(count);
          $display("perf: op %0d %0d x %0d, %0d cycles for a bound count of %0d, overhead %0d", op,
                   rows, cols, taken, count, overhead);
          if (overhead > longint'(max_overhead)) begin
            $error("op %0d took %0d cycles over its bound count, limit %0d", op, overhead,
                   max_overhead);
            errors++;
          end
          // Pairs of the same operation at two sizes must have the same overhead
          if (perf_index % 2 == 0) begin
            first_overhead = overhead;
          end else if (overhead - first_overhead > longint'(max_growth)) begin
            $error("op %0d overhead grew from %0d to %0d cycles with size", op, first_overhead,
                   overhead);
            errors++;
          end
          perf_index++;
        end
        command_count++;
      end else begin
        $fatal(1, "bad case file word %s", word);
      end
    end

    // Words outside every output kept their image
    foreach (init_image[addr]) begin
      if (!expect_all.exists(addr) && mem[addr] !== init_image[addr]) begin
        $error("word %h outside every output changed to %h", addr, mem[addr]);
        errors++;
      end
    end

    $display("%0d commands, %0d done pulses, %0d NaN reports, %0d writes dropped in abort",
             command_count, done_count, nan_count, dropped_writes);
    if (errors == 0 && command_count > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  // Port protocol. A reset of one cycle has ended when the properties
  // sample, so they also wait out the cycle after it.
  logic started;

  always_ff @(posedge clk) begin
    started <= rst_n;
  end

  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n || !started)
      vp_valid && !vp_ready |=> vp_valid && $stable(
      {vp_write, vp_addr, vp_en, vp_wdata}
  ))
  else $error("request changed before it was accepted");

  a_addresses_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n)
      vp_valid |-> vp_addr[1] == vp_addr[0] + umem_addr_t'(1) && vp_en[0])
  else $error("request words not consecutive from an enabled first word");

endmodule
