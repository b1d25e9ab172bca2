// Unit testbench of fnp_cmd with behavioral responders on every port
module tb_fnp_cmd;
  import fnp_pkg::*;
  import fnp_cmd_pkg::*;

  parameter int NUM_ENGINES = 32;

  localparam int LANES = 4 * NUM_ENGINES;
  localparam int RNET_LATENCY = rnet_latency(LANES);
  localparam int TIMEOUT = 400000;
  localparam logic [39:0] RING_BASE = 40'h12_3456_7000;

  logic clk;
  logic rst_n;
  int cycle;
  int errors;
  string test_name;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Register side
  logic enable;
  logic abort_set;
  logic ctrl_clear;
  logic [16:0] ring_size;
  cmd_index_t ring_head;
  logic tail_write;
  cmd_index_t tail_wdata;
  cmd_index_t ring_tail;
  logic prec_write;
  prec_cfg_t prec_wdata;
  prec_cfg_t prec;
  logic idle;
  logic stopped;
  logic aborting;
  logic abort_done;
  logic [3:0] err_code;
  cmd_index_t err_index;
  cmd_index_t err_next;
  logic err_event;
  logic abort_done_event;
  logic nan_event;
  cmd_index_t nan_index;
  logic barrier_event;
  cmd_index_t barrier_index;
  logic barrier_irq;
  logic mac_busy;
  logic conflict;
  logic dma_stall;
  logic abort;
  logic dma_quiet;
  logic datapath_quiet;

  // Command fetch
  logic fetch_valid;
  dram_addr_t fetch_addr;
  logic [2:0] fetch_count;
  logic fetch_ready;
  logic fetch_data_valid;
  logic [AXI_DATA_W-1:0] fetch_data;
  logic [1:0] fetch_data_resp;
  logic fetch_data_last;
  logic fetch_data_ready;

  // DMA
  logic load_valid;
  dma_cmd_t load_cmd;
  logic load_ready;
  logic store_valid;
  dma_cmd_t store_cmd;
  logic store_ready;
  logic load_done;
  sb_tag_t load_done_tag;
  logic store_done;
  sb_tag_t store_done_tag;
  logic dma_err;
  logic [1:0] dma_err_resp;
  cmd_index_t dma_err_index;

  // Operands and steps
  logic fetch_a_valid;
  fetch_req_t fetch_a;
  logic fetch_a_ready;
  logic fetch_b_valid;
  fetch_req_t fetch_b;
  logic fetch_b_ready;
  logic block_a_valid;
  logic block_b_valid;
  logic fetch_a_conflict;
  logic fetch_b_conflict;
  logic step_a_valid;
  logic step_b_valid;
  operand_step_t step_a;
  operand_step_t step_b;
  logic invalidate_a;
  logic invalidate_b;
  logic ce_valid;
  ce_ctl_t ce_ctl;
  logic ce_load_valid;
  ce_ctl_t ce_load;
  logic landed;
  sb_tag_t landed_tag;
  logic nan;
  sb_tag_t nan_tag;
  logic wb_credit;

  // Vector unit
  logic vpu_valid;
  vpu_cmd_t vpu_cmd;
  logic vpu_ready;
  logic vpu_done;
  sb_tag_t vpu_done_tag;
  logic vpu_nan;
  sb_tag_t vpu_nan_tag;
  logic vpu_idle;

  fnp_cmd #(
      .NUM_ENGINES(NUM_ENGINES)
  ) u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_enable          (enable),
      .i_abort_set       (abort_set),
      .i_ctrl_clear      (ctrl_clear),
      .i_ring_base       (RING_BASE),
      .i_ring_size       (ring_size),
      .i_ring_head       (ring_head),
      .i_tail_write      (tail_write),
      .i_tail_wdata      (tail_wdata),
      .o_ring_tail       (ring_tail),
      .i_prec_write      (prec_write),
      .i_prec_wdata      (prec_wdata),
      .o_prec            (prec),
      .o_idle            (idle),
      .o_stopped         (stopped),
      .o_aborting        (aborting),
      .o_abort_done      (abort_done),
      .o_err_code        (err_code),
      .o_err_index       (err_index),
      .o_err_next        (err_next),
      .o_err_event       (err_event),
      .o_abort_done_event(abort_done_event),
      .o_nan_event       (nan_event),
      .o_nan_index       (nan_index),
      .o_barrier_event   (barrier_event),
      .o_barrier_index   (barrier_index),
      .o_barrier_irq     (barrier_irq),
      .o_mac_busy        (mac_busy),
      .o_conflict        (conflict),
      .o_dma_stall       (dma_stall),
      .o_abort           (abort),
      .i_dma_quiet       (dma_quiet),
      .i_datapath_quiet  (datapath_quiet),
      .o_fetch_valid     (fetch_valid),
      .o_fetch_addr      (fetch_addr),
      .o_fetch_count     (fetch_count),
      .i_fetch_ready     (fetch_ready),
      .i_fetch_data_valid(fetch_data_valid),
      .i_fetch_data      (fetch_data),
      .i_fetch_data_resp (fetch_data_resp),
      .i_fetch_data_last (fetch_data_last),
      .o_fetch_data_ready(fetch_data_ready),
      .o_load_valid      (load_valid),
      .o_load_cmd        (load_cmd),
      .i_load_ready      (load_ready),
      .o_store_valid     (store_valid),
      .o_store_cmd       (store_cmd),
      .i_store_ready     (store_ready),
      .i_load_done       (load_done),
      .i_load_done_tag   (load_done_tag),
      .i_store_done      (store_done),
      .i_store_done_tag  (store_done_tag),
      .i_dma_err         (dma_err),
      .i_dma_err_resp    (dma_err_resp),
      .i_dma_err_index   (dma_err_index),
      .o_vpu_valid       (vpu_valid),
      .o_vpu_cmd         (vpu_cmd),
      .i_vpu_ready       (vpu_ready),
      .i_vpu_done        (vpu_done),
      .i_vpu_done_tag    (vpu_done_tag),
      .i_vpu_nan         (vpu_nan),
      .i_vpu_nan_tag     (vpu_nan_tag),
      .i_vpu_idle        (vpu_idle),
      .o_fetch_a_valid   (fetch_a_valid),
      .o_fetch_a         (fetch_a),
      .i_fetch_a_ready   (fetch_a_ready),
      .o_fetch_b_valid   (fetch_b_valid),
      .o_fetch_b         (fetch_b),
      .i_fetch_b_ready   (fetch_b_ready),
      .i_block_a_valid   (block_a_valid),
      .i_block_b_valid   (block_b_valid),
      .i_fetch_a_conflict(fetch_a_conflict),
      .i_fetch_b_conflict(fetch_b_conflict),
      .i_fetch_a_dma_loss(1'b0),
      .i_fetch_b_dma_loss(1'b0),
      .o_step_a_valid    (step_a_valid),
      .o_step_a          (step_a),
      .o_invalidate_a    (invalidate_a),
      .o_step_b_valid    (step_b_valid),
      .o_step_b          (step_b),
      .o_invalidate_b    (invalidate_b),
      .o_ce_valid        (ce_valid),
      .o_ce_ctl          (ce_ctl),
      .o_ce_load_valid   (ce_load_valid),
      .o_ce_load         (ce_load),
      .i_landed          (landed),
      .i_landed_tag      (landed_tag),
      .i_nan             (nan),
      .i_nan_tag         (nan_tag),
      .i_wb_credit       (wb_credit)
  );

  // Reported as text so that a run shows every mismatch, not only the first
  // One real engine on the control stream, so that its own checks judge the
  // issue rules and its outputs confirm the update times used below
  logic engine_valid;
  logic [PE_DIM-1:0][FP32_W-1:0] engine_sum;
  logic [PE_DIM-1:0] engine_present;
  acc_update_t engine_update;
  logic [PE_DIM-1:0][BF16_W-1:0] engine_a;
  logic [PE_DIM-1:0][BF16_W-1:0] engine_b;

  // Finite operands, since only the timing of the engine matters here
  assign engine_a = {PE_DIM{16'h3F80}};
  assign engine_b = {PE_DIM{16'h3F80}};

  fnp_ce u_engine (
      .i_clk       (clk),
      .i_rst_n     (rst_n && !abort),
      .i_a_valid   (ce_valid || ce_load_valid),
      .i_a         (engine_a),
      .i_a_present (4'hF),
      .i_b_valid   (ce_valid || ce_load_valid),
      .i_b         (engine_b),
      .i_b_present (4'hF),
      .i_ctl_valid (ce_valid),
      .i_ctl       (ce_ctl),
      .i_load_valid(ce_load_valid),
      .i_load      (ce_load),
      .o_valid     (engine_valid),
      .o_sum       (engine_sum),
      .o_present   (engine_present),
      .o_update    (engine_update)
  );

  task automatic fail(string message);
    errors++;
    $display("ERROR: cycle %0d: %s", cycle, message);
    if (errors >= 20) begin
      $display("TEST FAILED: too many errors");
      $finish;
    end
  endtask

  // Commands
  typedef logic [CMD_W-1:0] command_t;

  logic [CMD_W-1:0] ring_mem[int];
  logic [CMD_W-1:0] dram_slot[int];
  int published;
  int fetch_error_slot;

  // Software writes a command into its slot before moving the head past it
  task automatic publish(int head);
    for (int index = published; index < head; index++) begin
      dram_slot[index%int'(ring_size)] = ring_mem[index];
    end
    published = head;
    ring_head <= cmd_index_t'(head);
  endtask

  function automatic command_t make_words(logic [31:0] w[16]);
    command_t command;
    for (int word = 0; word < 16; word++) begin
      command[32*word+:32] = w[word];
    end
    return command;
  endfunction

  function automatic command_t make_simple(int opcode, logic [31:0] w0_high);
    logic [31:0] w[16];
    foreach (w[word]) w[word] = '0;
    w[0] = w0_high | 32'(opcode);
    return make_words(w);
  endfunction

  // Declared region: space, byte base, length in granules
  typedef struct {
    int space;
    logic [39:0] base;
    int length;
  } region_s;

  function automatic command_t make_dma(bit store, region_s read, region_s write);
    logic [31:0] w[16];
    foreach (w[word]) w[word] = '0;
    w[0]  = store ? 32'(OP_DMA_STORE) : 32'(OP_DMA_LOAD);
    w[1]  = 32'h1000;
    w[3]  = 32'd16;
    w[4]  = 32'h0001_0001;
    w[5]  = 32'h0000_0001;
    w[12] = read.base[31:0];
    w[13] = {2'(read.space), 22'(read.length), 8'(read.base >> 32)};
    w[14] = write.base[31:0];
    w[15] = {2'(write.space), 22'(write.length), 8'(write.base >> 32)};
    return make_words(w);
  endfunction

  // One-step contraction in WS with the given regions
  function automatic command_t make_contract(region_s read, region_s write);
    logic [31:0] w[16];
    foreach (w[word]) w[word] = '0;
    w[0]  = 32'(OP_CONTRACT) | (32'(MODE_WS) << 12) | (32'(FMT_FP32) << 25);
    w[3]  = 32'd1 << 25;
    w[6]  = 32'd1 | (32'd1 << 5) | (32'd1 << 13) | (32'd1 << 18);
    w[7]  = 32'd1;
    w[8]  = read.base[31:0];
    w[9]  = {2'(read.space), 22'(read.length), 8'(read.base >> 32)};
    w[12] = write.base[31:0];
    w[13] = {2'(write.space), 22'(write.length), 8'(write.base >> 32)};
    return make_words(w);
  endfunction

  function automatic region_s region(int space, logic [39:0] base, int length);
    region_s r;
    r.space  = space;
    r.base   = base;
    r.length = length;
    return r;
  endfunction

  // Regions as closed ranges of granules, the way the ordering check compares them
  typedef struct {
    int space;
    longint first;
    longint last;
  } span_s;

  function automatic span_s to_span(region_s r);
    span_s s;
    s.space = r.space;
    s.first = longint'(r.base[39:4]);
    s.last  = s.first + longint'(r.length) - 1;
    return s;
  endfunction

  function automatic span_s make_span(int space, int first, int last);
    span_s s;
    s.space = space;
    s.first = longint'(first);
    s.last  = longint'(last);
    return s;
  endfunction

  // Program as the ordering check sees it: 0 none, 1 load, 2 store, 3 contract, 4 vector
  int prog_kind[int];
  span_s prog_read[int][READ_REGIONS];
  span_s prog_write[int][WRITE_REGIONS];
  int program_length;

  task automatic set_regions(int index, region_s read, region_s write);
    for (int region = 0; region < READ_REGIONS; region++) prog_read[index][region].space = 0;
    for (int region = 0; region < WRITE_REGIONS; region++) prog_write[index][region].space = 0;
    prog_read[index][0]  = to_span(read);
    prog_write[index][0] = to_span(write);
  endtask

  task automatic put(command_t command);
    ring_mem[program_length]  = command;
    prog_kind[program_length] = 0;
    program_length++;
  endtask

  // The DRAM address of a DMA command is its index, so that a mislabelled command shows
  task automatic put_dma(bit store, region_s read, region_s write);
    set_regions(program_length, read, write);
    ring_mem[program_length] = make_dma(store, read, write);
    ring_mem[program_length][32+:32] = program_length;
    prog_kind[program_length] = store ? 2 : 1;
    program_length++;
  endtask

  task automatic put_contract(region_s read, region_s write);
    set_regions(program_length, read, write);
    ring_mem[program_length]  = make_contract(read, write);
    prog_kind[program_length] = 3;
    program_length++;
  endtask

  // COPY of one BF16 row from X to Z, pitch 1, other operands unused
  function automatic command_t make_vector(int op, int rows, int cols, int x_base, int z_base,
                                           int x_format, int z_format);
    logic [31:0] w[16];
    foreach (w[word]) w[word] = '0;
    w[0] = 32'(OP_VECTOR) | (32'(op) << 4);
    w[1] = 32'(rows) | (32'(cols) << 16);
    w[2] = 32'(x_base) | (32'd1 << 16);
    w[6] = 32'(z_base) | (32'd1 << 16);
    w[9] = 32'(x_format) | (32'(z_format) << 12);
    return make_words(w);
  endfunction

  task automatic put_copy(int cols, int x_base, int z_base);
    int words = (2 * cols + 15) / 16;
    ring_mem[program_length] = make_vector(int'(VOP_COPY), 1, cols, x_base, z_base, 0, 0);
    set_regions(program_length, region(0, 0, 0), region(0, 0, 0));
    prog_read[program_length][0] = make_span(2, x_base, x_base + words - 1);
    prog_write[program_length][0] = make_span(2, z_base, z_base + words - 1);
    prog_kind[program_length] = 4;
    program_length++;
  endtask

  function automatic bit spans_overlap(span_s a, span_s b);
    return a.space != 0 && a.space == b.space && a.first <= b.last && b.first <= a.last;
  endfunction

  function automatic bit overlap(region_s a, region_s b);
    return spans_overlap(to_span(a), to_span(b));
  endfunction

  function automatic bit conflicts(int earlier, int later);
    bit found = 1'b0;
    for (int write = 0; write < WRITE_REGIONS; write++) begin
      for (int read = 0; read < READ_REGIONS; read++) begin
        if (spans_overlap(
                prog_write[earlier][write], prog_read[later][read]
            ) || spans_overlap(
                prog_read[earlier][read], prog_write[later][write]
            ))
          found = 1'b1;
      end
      for (int other = 0; other < WRITE_REGIONS; other++) begin
        if (spans_overlap(prog_write[earlier][write], prog_write[later][other])) found = 1'b1;
      end
    end
    return found;
  endfunction

  // Observed issue and retirement
  int issue_time[int];
  int done_time[int];
  int issue_order[$];
  int in_flight;
  int max_in_flight;
  int conflicts_checked;

  task automatic record_issue(int index, int at);
    if (issue_time.exists(index)) begin
      fail($sformatf("command %0d issued twice", index));
    end
    issue_time[index] = at;
    issue_order.push_back(index);
    in_flight++;
    if (in_flight > max_in_flight) max_in_flight = in_flight;
    for (int earlier = 0; earlier < index; earlier++) begin
      if (prog_kind.exists(earlier) && prog_kind[earlier] != 0 && conflicts(earlier, index)) begin
        conflicts_checked++;
        if (!done_time.exists(earlier) || done_time[earlier] > at) begin
          fail($sformatf("command %0d issued before conflicting command %0d retired", index, earlier
               ));
        end
      end
    end
  endtask

  task automatic record_done(int index);
    done_time[index] = cycle;
    in_flight--;
  endtask

  // Command fetch responder
  typedef struct {
    int due;
    longint addr;
    int count;
  } fetch_request_s;

  fetch_request_s fetch_queue[$];
  int beat_number;
  int fetch_latency_max;
  longint fetch_bursts[$];
  int fetch_slow_after;
  int fetch_slow_latency;

  // Read data stops after this many beats until the count is raised
  int fetch_beat_limit;
  int fetch_beats;

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_ready <= 1'b0;
      fetch_data_valid <= 1'b0;
      fetch_queue.delete();
      beat_number = 0;
      fetch_beats = 0;
    end else begin
      if (fetch_valid && fetch_ready) begin
        fetch_request_s request;
        request.due = cycle + 4 + $urandom_range(fetch_latency_max);
        if (fetch_slow_after >= 0 && fetch_bursts.size() >= fetch_slow_after) begin
          request.due = cycle + fetch_slow_latency;
        end
        request.addr  = longint'(fetch_addr);
        request.count = int'(fetch_count);
        if (fetch_addr < RING_BASE || fetch_addr + 64 * fetch_count > RING_BASE + 64 * ring_size)
          fail($sformatf("fetch at %h outside the ring", fetch_addr));
        if ((fetch_addr & 40'hFFF) + 64 * fetch_count > 4096)
          fail($sformatf("fetch at %h crosses 4 KiB", fetch_addr));
        fetch_queue.push_back(request);
        fetch_bursts.push_back(longint'(fetch_addr));
      end
      fetch_ready <= $urandom_range(3) != 0;

      // Under abort the DMA engine discards the read data of every burst
      if (abort) begin
        fetch_data_valid <= 1'b0;
        fetch_queue.delete();
        beat_number = 0;
      end else if (fetch_data_valid && !fetch_data_ready) begin
        // hold
      end else if (fetch_beat_limit >= 0 && fetch_beats >= fetch_beat_limit) begin
        fetch_data_valid <= 1'b0;
      end else if (fetch_queue.size() != 0 && fetch_queue[0].due <= cycle && $urandom_range(
              3
          ) != 0) begin
        int slot;
        slot = int'((fetch_queue[0].addr - longint'(RING_BASE)) / 64) + beat_number / 2;
        fetch_data_valid <= 1'b1;
        fetch_data <= (beat_number % 2 == 0) ? dram_slot[slot][255:0] : dram_slot[slot][511:256];
        fetch_data_resp <= (slot == fetch_error_slot) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
        fetch_data_last <= beat_number == 2 * fetch_queue[0].count - 1;
        beat_number++;
        fetch_beats++;
        if (beat_number == 2 * fetch_queue[0].count) begin
          beat_number = 0;
          void'(fetch_queue.pop_front());
        end
      end else begin
        fetch_data_valid <= 1'b0;
      end
    end
  end

  // DMA responder
  typedef struct {
    int due;
    sb_tag_t tag;
    int index;
  } done_s;

  done_s load_pending[$];
  done_s store_pending[$];
  int dma_latency[int];
  int dma_error_index;
  int dma_latency_max;

  // The oldest pending load retires in the cycle after this index is allocated
  int retire_on_alloc;
  int retire_alloc_cycle;

  function automatic int pick_due(ref done_s pending[$]);
    for (int item = 0; item < pending.size(); item++) begin
      if (pending[item].due <= cycle) return item;
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      load_ready <= 1'b0;
      store_ready <= 1'b0;
      load_done <= 1'b0;
      store_done <= 1'b0;
      dma_err <= 1'b0;
      load_pending.delete();
      store_pending.delete();
    end else begin
      done_s item;
      int pick;
      dma_err <= 1'b0;
      if (load_valid && load_ready) begin
        item.index = int'(load_cmd.index);
        item.tag = load_cmd.tag;
        item.due = cycle + (dma_latency.exists(item.index) ? dma_latency[item.index] :
                            2 + $urandom_range(dma_latency_max));
        load_pending.push_back(item);
        record_issue(item.index, cycle);
        if (load_cmd.xfer.dram_addr != 40'(item.index)) begin
          fail($sformatf(
               "load %0d carries the command of index %0d", item.index, load_cmd.xfer.dram_addr));
        end
        if (item.index == dma_error_index) begin
          dma_err <= 1'b1;
          dma_err_resp <= AXI_RESP_SLVERR;
          dma_err_index <= load_cmd.index;
        end
      end
      if (store_valid && store_ready) begin
        item.index = int'(store_cmd.index);
        item.tag = store_cmd.tag;
        item.due = cycle + (dma_latency.exists(item.index) ? dma_latency[item.index] :
                            2 + $urandom_range(dma_latency_max));
        store_pending.push_back(item);
        record_issue(item.index, cycle);
        if (store_cmd.xfer.dram_addr != 40'(item.index)) begin
          fail($sformatf(
               "store %0d carries the command of index %0d", item.index, store_cmd.xfer.dram_addr));
        end
      end
      load_ready  <= $urandom_range(3) != 0;
      store_ready <= $urandom_range(3) != 0;

      load_done   <= 1'b0;
      pick = pick_due(load_pending);
      if (retire_on_alloc >= 0 && u_dut.u_scoreboard.allocate
          && int'(u_dut.u_scoreboard.i_item.index) == retire_on_alloc && load_pending.size() != 0)
      begin
        pick = 0;
        retire_alloc_cycle = cycle;
      end
      if (pick >= 0) begin
        load_done <= 1'b1;
        load_done_tag <= load_pending[pick].tag;
        record_done(load_pending[pick].index);
        load_pending.delete(pick);
      end
      store_done <= 1'b0;
      pick = pick_due(store_pending);
      if (pick >= 0) begin
        store_done <= 1'b1;
        store_done_tag <= store_pending[pick].tag;
        record_done(store_pending[pick].index);
        store_pending.delete(pick);
      end
    end
  end

  // Vector unit responder. It takes a command whenever it is ready, finishes
  // them in queue order, drops its work on abort and can stay busy after it.
  done_s vpu_pending[$];
  int vpu_latency[int];
  int vpu_latency_max;
  int vpu_last_due;
  int vpu_busy_until;
  bit vpu_hold;
  bit vpu_expect_all;
  vpu_cmd_t expected_vpu[int];
  sb_tag_t vpu_tag_of[int];
  int vpu_checked;
  int vpu_nan_at;
  sb_tag_t vpu_nan_tag_value;
  int vpu_after_abort;

  task automatic check_vpu(vpu_cmd_t seen);
    vpu_cmd_t want;
    int index = int'(seen.index);
    if (!expected_vpu.exists(index)) begin
      if (vpu_expect_all) fail($sformatf("vector command %0d not expected", index));
      return;
    end
    want = expected_vpu[index];
    want.tag = seen.tag;
    if (seen != want) begin
      fail($sformatf("vector command %0d: seen %h, expected %h", index, seen, want));
    end
    vpu_checked++;
  endtask

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      vpu_ready <= 1'b0;
      vpu_done  <= 1'b0;
      vpu_nan   <= 1'b0;
      vpu_pending.delete();
      vpu_last_due = 0;
      if (rst_n && vpu_valid) vpu_after_abort++;
    end else begin
      done_s item;
      if (vpu_valid && vpu_ready) begin
        item.index = int'(vpu_cmd.index);
        item.tag = vpu_cmd.tag;
        vpu_last_due = max(
          vpu_last_due + 1,
          cycle + (vpu_latency.exists(
            item.index
          ) ? vpu_latency[item.index] : 2 + $urandom_range(
              vpu_latency_max))
        );
        item.due = vpu_last_due;
        vpu_pending.push_back(item);
        vpu_tag_of[item.index] = item.tag;
        record_issue(item.index, cycle);
        check_vpu(vpu_cmd);
      end
      vpu_ready <= !vpu_hold && $urandom_range(3) != 0;
      vpu_done  <= 1'b0;
      if (vpu_pending.size() != 0 && vpu_pending[0].due <= cycle) begin
        vpu_done <= 1'b1;
        vpu_done_tag <= vpu_pending[0].tag;
        record_done(vpu_pending[0].index);
        void'(vpu_pending.pop_front());
      end
      vpu_nan <= cycle == vpu_nan_at;
      vpu_nan_tag <= vpu_nan_tag_value;
    end
    vpu_idle <= rst_n && vpu_pending.size() == 0 && cycle >= vpu_busy_until;
  end

  // Operand block responders, blocks in request order
  int block_latency_min = 3;
  int block_latency_max;
  bit conflicts_on = 1'b1;

  // Every block after the same latency, so that a step waits for a block
  // only when the loop expander has fallen behind
  bit steady_blocks;
  int a_due[$];
  int b_due[$];
  int a_last_due;
  int b_last_due;
  int expected_fa[$];
  int expected_fb[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_a_ready <= 1'b0;
      fetch_b_ready <= 1'b0;
      block_a_valid <= 1'b0;
      block_b_valid <= 1'b0;
      fetch_a_conflict <= 1'b0;
      fetch_b_conflict <= 1'b0;
      a_due.delete();
      b_due.delete();
      a_last_due = 0;
      b_last_due = 0;
    end else begin
      if (fetch_a_valid && fetch_a_ready) begin
        a_last_due =
            max(a_last_due + 1, cycle + block_latency_min + $urandom_range(block_latency_max));
        a_due.push_back(a_last_due);
        if (expected_fa.size() != 0) begin
          if (int'(fetch_a.addr) != expected_fa[0])
            fail($sformatf("A fetch %0d, expected %0d", fetch_a.addr, expected_fa[0]));
          void'(expected_fa.pop_front());
        end
      end
      if (fetch_b_valid && fetch_b_ready) begin
        b_last_due =
            max(b_last_due + 1, cycle + block_latency_min + $urandom_range(block_latency_max));
        b_due.push_back(b_last_due);
        if (expected_fb.size() != 0) begin
          if (int'(fetch_b.addr) != expected_fb[0])
            fail($sformatf("B fetch %0d, expected %0d", fetch_b.addr, expected_fb[0]));
          void'(expected_fb.pop_front());
        end
      end
      fetch_a_ready <= steady_blocks || $urandom_range(3) != 0;
      fetch_b_ready <= steady_blocks || $urandom_range(3) != 0;
      block_a_valid <= a_due.size() != 0 && a_due[0] <= cycle;
      if (a_due.size() != 0 && a_due[0] <= cycle) void'(a_due.pop_front());
      block_b_valid <= b_due.size() != 0 && b_due[0] <= cycle;
      if (b_due.size() != 0 && b_due[0] <= cycle) void'(b_due.pop_front());
      fetch_a_conflict <= conflicts_on && a_due.size() != 0 && $urandom_range(7) == 0;
      fetch_b_conflict <= conflicts_on && b_due.size() != 0 && $urandom_range(7) == 0;
    end
  end

  function automatic int max(int a, int b);
    return (a > b) ? a : b;
  endfunction

  // Engines and accumulation memory, timed from the interface rules
  int os_drain_end;
  int slot_time[SLOTS];
  int row_time[int];
  bit arrival_used[int];
  int landed_due[$];
  sb_tag_t landed_due_tag[$];
  int credit_due[$];
  int contract_order[$];
  int contracts_started;
  int running_contracts[$];
  int landing_contracts[$];
  localparam int STEP_FIELDS = 36;
  localparam int SLOT_FIELD = 10;
  localparam int KIND_FIELD = 33;
  localparam int NUMBER_FIELD = 34;
  localparam int MODE_FIELD = 35;

  int preloads_beside;
  int preloads_alone;

  // Steps on each network, until the engine control of their step arrives
  typedef struct {
    int at;
    operand_step_t step;
    bit invalidate;
  } net_record_s;

  net_record_s a_records[$];
  net_record_s b_records[$];

  // Expected steps of each issue port, and what each command has issued
  int expected_compute[$][STEP_FIELDS];
  int expected_preload[$][STEP_FIELDS];
  int steps_checked;
  int invalidates;
  bit command_preload[int];
  mode_e command_mode[int];
  logic [SLOTS-1:0] command_slots[int];
  int command_steps[int];
  int command_issued[int];
  int command_last[int];
  int slot_last[int];

  int predicted_time[$];
  int predicted_row[$];
  int acc_nan_at;
  sb_tag_t acc_nan_tag_value;
  sb_tag_t contract_tag_seen[$];

  // The first half of a pair stays in the reduction network
  task automatic arrival(int row, int at, bit held);
    predicted_time.push_back(at - RNET_LATENCY);
    predicted_row.push_back(row);
    if (held) return;
    if (arrival_used.exists(at)) fail($sformatf("two updates reach the accumulator at %0d", at));
    arrival_used[at] = 1'b1;
    if (row_time.exists(row) && at - row_time[row] < ACC_UPDATE_GAP)
      fail($sformatf("row %0d updated at %0d and %0d", row, row_time[row], at));
    row_time[row] = at;
  endtask

  // The operand that a step does not use has no network step, so its fields are not compared
  task automatic check_step(operand_step_t a, operand_step_t b, ce_ctl_t ctl, bit preload,
                            bit uses_a, bit uses_b, output int number);
    int seen[STEP_FIELDS];
    int want[STEP_FIELDS];
    number = -1;
    seen = '{
        int'(a.install),
        int'(a.entry),
        int'(a.route.offset),
        int'(a.rows_valid),
        int'(a.cols_valid),
        int'(b.install),
        int'(b.entry),
        int'(b.route.offset),
        int'(b.rows_valid),
        int'(b.cols_valid),
        int'(ctl.slot),
        int'(ctl.pe_index),
        int'(ctl.first),
        int'(ctl.last),
        int'(ctl.update.row),
        int'(ctl.update.op),
        int'(ctl.update.drain),
        int'(ctl.update.drain_addr),
        int'(ctl.update.lane_offset),
        int'(ctl.update.out_lanes),
        int'(ctl.update.last),
        int'(a.route.pattern),
        int'(a.route.group_log2),
        int'(a.route.skip_log2),
        int'(b.route.pattern),
        int'(b.route.group_log2),
        int'(b.route.skip_log2),
        int'(ctl.update.reduce_log2),
        int'(ctl.update.reduce_pos),
        int'(ctl.update.pair),
        int'(ctl.update.pair_second),
        int'(ctl.update.segments_log2),
        int'(ctl.update.segment_stride),
        int'(preload),
        -1,
        int'(ctl.mode)
    };
    if (preload ? expected_preload.size() == 0 : expected_compute.size() == 0) begin
      return;
    end
    if (preload) begin
      want = expected_preload[0];
      expected_preload.delete(0);
    end else begin
      want = expected_compute[0];
      expected_compute.delete(0);
    end
    number = want[NUMBER_FIELD];
    seen[NUMBER_FIELD] = number;
    for (int field = 0; field < 5; field++) begin
      if (!uses_a) seen[field] = want[field];
      if (!uses_b) seen[5+field] = want[5+field];
    end
    for (int field = 0; field < 3; field++) begin
      if (!uses_a) seen[21+field] = want[21+field];
      if (!uses_b) seen[24+field] = want[24+field];
    end
    if (seen != want) begin
      fail($sformatf("step %0d: seen %p, expected %p", steps_checked, seen, want));
    end
    steps_checked++;
  endtask

  // The record of a step's network part, taken when its engine control arrives
  task automatic take_record(ref net_record_s records[$], input bit uses, input string name,
                             ref operand_step_t step, ref bit invalidate);
    invalidate = 1'b0;
    if (!uses) return;
    if (records.size() == 0 || cycle - records[0].at != DNET_LATENCY) begin
      fail($sformatf(
           "engine control without a network %s step DNET_LATENCY before it (%0d)",
           name,
           (records.size() != 0) ? records[0].at : -1
           ));
      return;
    end
    step = records[0].step;
    invalidate = records[0].invalidate;
    void'(records.pop_front());
  endtask

  // Index order between the two ports. A compute command starts after the last
  // step of every earlier preload, and a preload step of slot s after the last
  // step of every earlier compute command that reads s, late enough that the
  // last read of its PEs comes no later than the write: PE line p is read 4p
  // cycles after a step of the preload's mode, and the preload's PEs up to 12
  // cycles after a step of the other mode.
  task automatic check_port_order(int number, bit preload, mode_e mode, int slot, int pe, int at);
    if (number < 0) return;
    foreach (command_steps[other]) begin
      if (preload && other < number && !command_preload[other] && command_slots[other][slot]
          && slot_last.exists(
              4 * other + slot
          ) && slot_last[4*other+slot] + ((command_mode[other] == mode) ? 4 * pe : 12) > at) begin
        fail($sformatf(
             "preload of slot %0d, PE line %0d, at %0d while command %0d still reads it (at %0d)",
             slot,
             pe,
             at,
             other,
             slot_last[4*other+slot]
             ));
      end
      if (other < number && command_preload[other] != preload
          && (preload ? command_slots[other][slot] || command_mode[other] != mode
                        : command_issued[number] == 0)
          && (command_issued[other] != command_steps[other] || command_last[other] >= at)) begin
        fail($sformatf(
             "%s step of command %0d at %0d before the last step of command %0d (%0d of %0d steps, last at %0d)",
             preload ? "preload" : "compute",
             number,
             at,
             other,
             command_issued[other],
             command_steps[other],
             command_last[other]
             ));
      end
    end
    command_issued[number]++;
    command_last[number] = at;
    if (!preload) slot_last[4*number+slot] = at;
  endtask


  // An abort drops the work of the engines and the accumulation memory, as those units do
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      landed <= 1'b0;
      wb_credit <= 1'b0;
      nan <= 1'b0;
      os_drain_end = 0;
      foreach (slot_time[slot]) slot_time[slot] = -100;
      row_time.delete();
      arrival_used.delete();
      landed_due.delete();
      landed_due_tag.delete();
      credit_due.delete();
      a_records.delete();
      b_records.delete();
      predicted_time.delete();
      predicted_row.delete();
      running_contracts.delete();
      landing_contracts.delete();
    end else begin
      if (engine_valid) begin
        if (predicted_time.size() == 0) begin
          fail("engine output with no update expected");
        end else begin
          if (predicted_time[0] != cycle || predicted_row[0] != int'(engine_update.row)) begin
            fail($sformatf(
                 "engine output row %0d at %0d, expected row %0d at %0d",
                 engine_update.row,
                 cycle,
                 predicted_row[0],
                 predicted_time[0]
                 ));
          end
          void'(predicted_time.pop_front());
          void'(predicted_row.pop_front());
        end
      end
      // A record left from an earlier cycle had no engine control
      if (a_records.size() != 0 && cycle - a_records[0].at > DNET_LATENCY) begin
        fail("network A step without engine control");
        void'(a_records.pop_front());
      end
      if (b_records.size() != 0 && cycle - b_records[0].at > DNET_LATENCY) begin
        fail("network B step without engine control");
        void'(b_records.pop_front());
      end
      if (step_a_valid) a_records.push_back('{cycle, step_a, invalidate_a});
      if (step_b_valid) b_records.push_back('{cycle, step_b, invalidate_b});
      if (invalidate_a && !step_a_valid) fail("A invalidate without an A step");
      if (invalidate_b && !step_b_valid) fail("B invalidate without a B step");
      if (ce_load_valid) begin
        automatic operand_step_t a = '0;
        automatic operand_step_t b = '0;
        automatic bit a_invalidate;
        automatic bit b_invalidate;
        automatic int number;
        if (ce_load.kind != STEP_PRELOAD || ce_load.mode == MODE_OS)
          fail("preload port with a compute or OS step");
        take_record(a_records, ce_load.mode == MODE_IS, "A", a, a_invalidate);
        take_record(b_records, ce_load.mode == MODE_WS, "B", b, b_invalidate);
        check_step(a, b, ce_load, 1'b1, ce_load.mode == MODE_IS, ce_load.mode == MODE_WS, number);
        check_port_order(number, 1'b1, ce_load.mode, int'(ce_load.slot), int'(ce_load.pe_index),
                         cycle - DNET_LATENCY);
        if (ce_valid) preloads_beside++;
        else preloads_alone++;
        if ((a_invalidate || b_invalidate) && !abort) begin
          invalidates++;
          if (contract_order.size() != 0) begin
            record_issue(contract_order[contracts_started], cycle - DNET_LATENCY);
            contracts_started++;
          end
        end
      end
      if (ce_valid) begin
        automatic operand_step_t a = '0;
        automatic operand_step_t b = '0;
        automatic bit a_invalidate;
        automatic bit b_invalidate;
        automatic int number;
        if (ce_ctl.kind != STEP_COMPUTE) fail("compute port with a preload step");
        if (ce_ctl.update.last) contract_tag_seen.push_back(ce_ctl.update.tag);
        take_record(a_records, ce_ctl.mode != MODE_IS, "A", a, a_invalidate);
        take_record(b_records, ce_ctl.mode != MODE_WS, "B", b, b_invalidate);
        check_step(a, b, ce_ctl, 1'b0, ce_ctl.mode != MODE_IS, ce_ctl.mode != MODE_WS, number);
        check_port_order(number, 1'b0, ce_ctl.mode, int'(ce_ctl.slot), 0, cycle - DNET_LATENCY);
        compute_issued(number, cycle - DNET_LATENCY);
        if ((a_invalidate || b_invalidate) && !abort) begin
          invalidates++;
          if (contract_order.size() != 0) begin
            record_issue(contract_order[contracts_started], cycle - DNET_LATENCY);
            running_contracts.push_back(contract_order[contracts_started]);
            contracts_started++;
          end
        end
        if (ce_ctl.mode == MODE_OS) begin
          if (cycle - slot_time[ce_ctl.slot] < SLOTS)
            fail($sformatf("slot %0d reused", ce_ctl.slot));
          slot_time[ce_ctl.slot] = cycle;
          if (ce_ctl.last) begin
            automatic int start = max(cycle + CE_OS_DRAIN_DELAY, os_drain_end);
            automatic bit held = ce_ctl.update.pair && !ce_ctl.update.pair_second;
            for (int row = 0; row < PE_DIM; row++) begin
              arrival(int'(ce_ctl.update.row) + row & 511, start + row + RNET_LATENCY, held);
              if (ce_ctl.update.drain && !held)
                credit_due.push_back(start + row + RNET_LATENCY + 10);
            end
            os_drain_end = start + PE_DIM;
            if (ce_ctl.update.last) begin
              landed_due.push_back(start + PE_DIM + RNET_LATENCY + 8);
              landed_due_tag.push_back(ce_ctl.update.tag);
              if (running_contracts.size() != 0) begin
                landing_contracts.push_back(running_contracts.pop_front());
              end
            end
          end
        end else begin
          automatic int at = cycle + CE_CHAIN_LATENCY + RNET_LATENCY;
          automatic bit held = ce_ctl.update.pair && !ce_ctl.update.pair_second;
          arrival(int'(ce_ctl.update.row), at, held);
          if (ce_ctl.update.drain && !held) credit_due.push_back(at + 10 + $urandom_range(20));
          if (ce_ctl.update.last) begin
            landed_due.push_back(at + 30);
            landed_due_tag.push_back(ce_ctl.update.tag);
            if (running_contracts.size() != 0) begin
              landing_contracts.push_back(running_contracts.pop_front());
            end
          end
        end
      end

      nan <= cycle == acc_nan_at;
      nan_tag <= acc_nan_tag_value;

      landed <= 1'b0;
      if (landed_due.size() != 0 && landed_due[0] <= cycle) begin
        landed <= 1'b1;
        landed_tag <= landed_due_tag[0];
        void'(landed_due.pop_front());
        void'(landed_due_tag.pop_front());
        if (landing_contracts.size() != 0) begin
          record_done(landing_contracts.pop_front());
        end
      end
      wb_credit <= 1'b0;
      credit_due.sort();
      if (credit_due.size() != 0 && credit_due[0] <= cycle) begin
        wb_credit <= 1'b1;
        void'(credit_due.pop_front());
      end
    end
  end

  // Barrier and error events
  int barrier_seen[$];
  bit barrier_irq_seen[$];
  int err_events;
  int abort_done_events;
  int nan_seen[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (barrier_event) begin
        barrier_seen.push_back(int'(barrier_index));
        barrier_irq_seen.push_back(barrier_irq);
        if (in_flight != 0) fail("barrier completed with a command in flight");
      end
      if (err_event) err_events++;
      if (nan_event) nan_seen.push_back(int'(nan_index));
      if (abort_done_event) abort_done_events++;
    end
  end

  // Scenario helpers
  task automatic start_ring(int size, int head);
    ring_size <= 17'(size);
    @(posedge clk);
    publish(head);
    @(posedge clk);
    enable <= 1'b1;
    @(posedge clk);
  endtask

  task automatic wait_idle(int limit);
    int waited = 0;
    repeat (8) @(posedge clk);
    while (!(idle && load_pending.size() == 0 && store_pending.size() == 0
             && vpu_pending.size() == 0 && landed_due.size() == 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit) fail("timed out waiting for idle");
  endtask

  // Numbers of an S line, in order
  task automatic scan_step(string line, output int values[STEP_FIELDS]);
    int  count;
    int  value;
    bit  in_number;
    byte character;
    count = 0;
    value = 0;
    in_number = 1'b0;
    foreach (values[field]) values[field] = -1;
    for (int position = 1; position <= line.len(); position++) begin
      character = (position < line.len()) ? line.getc(position) : 8'h20;
      if (character >= 8'h30 && character <= 8'h39) begin
        value = 10 * value + int'(character) - int'(8'h30);
        in_number = 1'b1;
      end else if (in_number) begin
        if (count < STEP_FIELDS) values[count] = value;
        count++;
        value = 0;
        in_number = 1'b0;
      end
    end
    if (count != STEP_FIELDS) fail($sformatf("step line with %0d fields: %s", count, line));
  endtask

  // Scenarios
  int mac_busy_cycles;
  int compute_steps;

  always @(posedge clk) begin
    if (rst_n && mac_busy) mac_busy_cycles++;
    if (rst_n && ce_valid) compute_steps++;
  end

  int first_step_cycle;
  int last_step_cycle;
  int steps_issued;
  int last_step_number;

  // Idle cycles between the last compute step of a command and the first of
  // the next, in total and one by one
  int boundary_gaps;
  int gap_seen[$];
  int gap_expected[$];

  task automatic compute_issued(int number, int at);
    if (steps_issued != 0 && number != last_step_number) begin
      boundary_gaps += at - last_step_cycle - 1;
      gap_seen.push_back(at - last_step_cycle - 1);
      if ($test$plusargs("show_gaps") && at - last_step_cycle > 1)
        $display("gap of %0d at %0d", at - last_step_cycle - 1, at);
    end
    if (steps_issued == 0) first_step_cycle = at;
    last_step_cycle  = at;
    last_step_number = number;
    steps_issued++;
  endtask

  task automatic test_steps();
    bit loaded;
    int total;
    int min_rate;
    int max_gaps;
    int max_alone;
    read_case(loaded);
    if (!loaded) return;
    total = expected_compute.size() + expected_preload.size();
    if (total == 0) fail("case file holds no steps");
    start_ring(1024, program_length);
    wait_idle(TIMEOUT);
    if (expected_compute.size() + expected_preload.size() != 0)
      fail($sformatf("%0d steps never issued", expected_compute.size() + expected_preload.size()));
    if (expected_fa.size() != 0 || expected_fb.size() != 0) fail("block fetches missing");
    if (mac_busy_cycles != compute_steps) begin
      fail($sformatf(
           "MAC_BUSY counted %0d cycles for %0d compute steps", mac_busy_cycles, compute_steps));
    end
    if (predicted_time.size() != 0)
      fail($sformatf("%0d engine outputs missing", predicted_time.size()));
    if (prec != prec_cfg_t'(8'h40)) fail($sformatf("PREC shows %h after CONFIG", prec));
    $display(
        "steps checked: %0d of %0d, %0d compute steps in %0d cycles, %0d idle between commands",
        steps_checked, total, steps_issued, last_step_cycle - first_step_cycle + 1, boundary_gaps);
    $display("preload steps: %0d beside a compute step, %0d alone", preloads_beside,
             preloads_alone);
    if (gap_expected.size() != 0) begin
      $display("idle cycles at each command boundary: %p, expected %p", gap_seen, gap_expected);
      if (gap_seen != gap_expected) fail("idle cycles between commands differ from the expected");
    end
    if ($value$plusargs("max_alone=%d", max_alone) && preloads_alone > max_alone) begin
      fail($sformatf(
           "%0d preload steps without a compute step beside them, at most %0d allowed",
           preloads_alone,
           max_alone
           ));
    end
    if ($value$plusargs("max_boundary_gaps=%d", max_gaps) && boundary_gaps > max_gaps) begin
      fail($sformatf(
           "%0d idle cycles between commands, at most %0d allowed", boundary_gaps, max_gaps));
    end
    if ($value$plusargs(
            "min_rate=%d", min_rate
        ) && steps_issued * 100 < min_rate * (last_step_cycle - first_step_cycle + 1)) begin
      fail($sformatf("issue rate below %0d%%", min_rate));
    end
  endtask

  task automatic test_order();
    region_s none = region(0, 0, 0);
    // RAW, WAR and WAW in each space, the first writer slow
    for (int space = 1; space <= 3; space++) begin
      logic [39:0] base = 40'(space) << 20;
      dma_latency[program_length] = 150;
      put_dma(0, region(1, 40'h8000, 4), region(space, base, 8));
      put_dma(1, region(space, base + 64, 2), region(1, 40'h9000, 2));
      put_dma(0, region(1, 40'hA000, 1), region(space, base + 64, 1));
      put_contract(region(space, base, 1), region(3, 40'h40000 + 40'(512 * space), 2));
    end
    put_dma(1, none, none);
    // Random regions in a small window so that conflicts are common
    for (int command = 0; command < 120; command++) begin
      int space = 1 + $urandom_range(2);
      region_s read = region(space, 40'(64 * $urandom_range(20)), 1 + int'($urandom_range(6)));
      region_s write = region(
          1 + int'($urandom_range(2)), 40'(64 * $urandom_range(20)), 1 + int'($urandom_range(6))
      );
      if (overlap(read, write)) write.space = 0;
      case ($urandom_range(
          3
      ))
        0: put_dma(1, read, write);
        1: put_contract(read, write);
        default: put_dma(0, read, write);
      endcase
    end
    for (int index = 0; index < program_length; index++) begin
      if (prog_kind[index] == 3) contract_order.push_back(index);
    end
    start_ring(256, program_length);
    wait_idle(TIMEOUT);
    if (issue_order.size() != contract_order.size() + count_dma()) begin
      fail($sformatf("%0d commands issued", issue_order.size()));
    end
    if (done_time.size() != issue_order.size()) fail("not every command retired");
  endtask

  function automatic int count_dma();
    int count = 0;
    foreach (prog_kind[index]) if (prog_kind[index] == 1 || prog_kind[index] == 2) count++;
    return count;
  endfunction

  task automatic test_full();
    for (int command = 0; command < 12; command++) begin
      dma_latency[command] = 300;
      put_dma(0, region(1, 40'h10000 + 40'(4096 * command), 4), region(2, 40'(1024 * command), 4));
    end
    start_ring(16, program_length);
    wait_idle(TIMEOUT);
    if (max_in_flight != SB_ENTRIES)
      fail($sformatf("%0d commands in flight at most", max_in_flight));
    if (issue_order.size() != 12 || done_time.size() != 12) fail("not every load ran");
  endtask

  task automatic test_wrap();
    int head = 0;
    for (int command = 0; command < 40; command++) begin
      if (command % 3 == 0)
        put_dma(0, region(1, 40'(64 * command), 1), region(2, 40'(64 * command), 1));
      else put(make_simple(int'(OP_NOP), 0));
    end
    // Slots are rewritten after the tail passes them
    ring_size <= 17'd8;
    @(posedge clk);
    enable <= 1'b1;
    while (head < 40) begin
      @(posedge clk);
      if (int'(ring_head - ring_tail) < 8 && $urandom_range(3) == 0) begin
        head = head + 1;
        publish(head);
      end
    end
    wait_idle(TIMEOUT);
    if (ring_tail != 40) fail($sformatf("tail %0d after 40 commands", ring_tail));
    for (int index = 0; index < issue_order.size(); index++) begin
      if (issue_order[index] != 3 * index) fail("loads out of order");
    end
    if (issue_order.size() != 14) fail($sformatf("%0d loads issued", issue_order.size()));
  endtask

  task automatic test_empty();
    int fetches = 0;
    // PREC is written only while idle, and the decoder shows it at once
    prec_write <= 1'b1;
    prec_wdata <= prec_cfg_t'(8'h96);
    @(posedge clk);
    prec_write <= 1'b0;
    @(posedge clk);
    if (prec != prec_cfg_t'(8'h96)) fail($sformatf("PREC shows %h after a write", prec));
    ring_size <= 17'd64;
    ring_head <= '0;
    enable <= 1'b1;
    repeat (300) begin
      @(posedge clk);
      if (fetch_valid) fetches++;
      if (!idle) fail("not idle with an empty ring");
    end
    if (fetches != 0) fail("fetch from an empty ring");
    if (ring_tail != 0) fail("tail moved on an empty ring");
  endtask

  task automatic test_illegal();
    dma_latency[0] = 200;
    put_dma(0, region(1, 40'h5000, 4), region(2, 40'h800, 4));
    put_dma(1, region(2, 40'h800, 4), region(1, 40'h6000, 4));
    put(make_simple(12, 0));
    put_dma(0, region(1, 40'h7000, 4), region(2, 40'h2000, 4));
    start_ring(16, program_length);
    repeat (600) @(posedge clk);
    if (!issue_time.exists(1) || !done_time.exists(1)) fail("dependent store did not complete");
    if (issue_time.exists(3)) fail("command after the illegal one issued");
    if (!stopped) fail("not stopped");
    if (err_code != ERR_ILLEGAL_OPCODE) fail($sformatf("ERR_CODE %0d", err_code));
    if (err_index != 2 || err_next != 2)
      fail($sformatf("ERR_INDEX %0d ERR_NEXT %0d", err_index, err_next));
    if (err_events != 1) fail($sformatf("%0d error events", err_events));
  endtask

  // Stop on an illegal command while a later burst is still on its way,
  // clear and enable again without moving the tail. The beats of that burst
  // must be dropped, and every command after the restart must carry its own
  // index.
  task automatic test_stop_clear();
    int stale_bursts;
    int tail_at_stop;
    put(make_simple(9, 0));
    for (int command = 1; command < 24; command++) begin
      put_dma(0, region(1, 40'(64 * command), 1), region(2, 40'(64 * command), 1));
    end
    fetch_slow_after   = 1;
    fetch_slow_latency = 300;
    start_ring(64, 8);
    while (!stopped && cycle < 2000) @(posedge clk);
    if (!stopped) fail("not stopped on the illegal command");
    if (err_code != ERR_ILLEGAL_OPCODE || err_index != 0)
      fail($sformatf("ERR_CODE %0d ERR_INDEX %0d", err_code, err_index));
    enable <= 1'b0;
    ctrl_clear <= 1'b1;
    @(posedge clk);
    ctrl_clear <= 1'b0;
    stale_bursts = fetch_queue.size();
    if (stale_bursts == 0) fail("no burst in flight at the clear");

    // Nothing arrives while disabled, so the tail now is where the fetch restarts
    @(posedge clk);
    tail_at_stop = int'(ring_tail);
    if (tail_at_stop < 1 || tail_at_stop > 7)
      fail($sformatf("tail %0d at the clear", tail_at_stop));
    fetch_slow_after = -1;
    publish(24);
    @(posedge clk);
    enable <= 1'b1;
    wait_idle(TIMEOUT);
    for (int index = tail_at_stop; index < 24; index++) begin
      if (!issue_time.exists(index) || !done_time.exists(index))
        fail($sformatf("load %0d after the restart did not run", index));
    end
    for (int index = 1; index < tail_at_stop; index++) begin
      if (issue_time.exists(index)) fail($sformatf("load %0d before the tail ran", index));
    end
    if (issue_order.size() != 24 - tail_at_stop)
      fail($sformatf(
           "%0d commands issued after the restart, expected %0d",
           issue_order.size(),
           24 - tail_at_stop
           ));
    if (ring_tail != 24) fail($sformatf("tail %0d at the end", ring_tail));
    if (stopped || err_code != ERR_NONE) fail("error reported after the restart");
    $display("stop_clear: tail %0d and %0d bursts in flight at the clear", tail_at_stop,
             stale_bursts);
  endtask

  // A load retires in the compare cycle of a store that reads what it writes.
  // The store must not keep a dependency on it.
  task automatic test_compare_retire();
    // The store arrives in a later burst, when the load is already pending
    dma_latency[0] = 100000;
    put_dma(0, region(1, 40'h5000, 4), region(2, 40'h800, 4));
    for (int command = 1; command < 4; command++) put(make_simple(int'(OP_NOP), 0));
    put_dma(1, region(2, 40'h800, 4), region(1, 40'h6000, 4));
    put_dma(0, region(1, 40'h7000, 4), region(2, 40'h800, 4));
    retire_on_alloc    = 4;
    fetch_slow_after   = 1;
    fetch_slow_latency = 100;
    start_ring(16, program_length);
    wait_idle(2000);
    if (retire_alloc_cycle < 0) fail("load did not retire at the store's allocation");
    if (!done_time.exists(0) || done_time[0] != retire_alloc_cycle)
      fail("load retired outside the compare cycle");
    for (int index = 4; index < 6; index++) begin
      if (!issue_time.exists(index) || !done_time.exists(index))
        fail($sformatf("command %0d did not complete", index));
    end
    if (issue_time.exists(4) && issue_time[4] <= retire_alloc_cycle)
      fail("store issued before the load retired");
  endtask

  // Abort while bursts of the ring are still on their way. The DMA engine
  // drops their beats, so after the restart every command from the tail on
  // must run exactly once and the sequencer must go idle.
  task automatic test_abort_fetch();
    int waited;
    int tail_at_abort;
    int issued_before;
    for (int command = 0; command < 12; command++) begin
      put_dma(0, region(1, 40'(64 * command), 1), region(2, 40'(64 * command), 1));
    end
    fetch_slow_after   = 1;
    fetch_slow_latency = 400;
    start_ring(64, 12);
    waited = 0;
    while (!(done_time.size() >= 4 && fetch_queue.size() != 0) && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    if (fetch_queue.size() == 0) fail("no burst in flight at the abort");
    abort_set <= 1'b1;
    @(posedge clk);
    abort_set <= 1'b0;
    waited = 0;
    while (!abort_done && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    if (!abort_done) fail("abort did not finish");
    enable <= 1'b0;
    ctrl_clear <= 1'b1;
    @(posedge clk);
    ctrl_clear <= 1'b0;
    repeat (2) @(posedge clk);
    tail_at_abort = int'(ring_tail);
    issued_before = issue_order.size();
    if (tail_at_abort < 4 || tail_at_abort >= 12)
      fail($sformatf("tail %0d after the abort", tail_at_abort));
    fetch_slow_after = -1;
    enable <= 1'b1;
    wait_idle(TIMEOUT);
    for (int index = tail_at_abort; index < 12; index++) begin
      if (!issue_time.exists(index) || !done_time.exists(index))
        fail($sformatf("load %0d after the restart did not run", index));
    end
    if (issue_order.size() - issued_before != 12 - tail_at_abort)
      fail($sformatf(
           "%0d loads after the restart, expected %0d",
           issue_order.size() - issued_before,
           12 - tail_at_abort
           ));
    if (ring_tail != 12 || stopped || err_code != ERR_NONE)
      fail($sformatf("tail %0d, ERR_CODE %0d after the restart", ring_tail, err_code));
    $display("abort_fetch: tail %0d at the abort", tail_at_abort);
  endtask

  // Clear between the two beats of the first command. Its first beat must
  // not pair with a beat of the refetched ring.
  task automatic test_clear_beat();
    int waited;
    for (int command = 0; command < 8; command++) begin
      put_dma(0, region(1, 40'(64 * command), 1), region(2, 40'(64 * command), 1));
    end
    fetch_beat_limit = 1;
    start_ring(64, 8);
    waited = 0;
    while (fetch_beats < 1 && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    repeat (4) @(posedge clk);
    if (ring_tail != 0) fail($sformatf("tail %0d after one beat", ring_tail));
    enable <= 1'b0;
    ctrl_clear <= 1'b1;
    @(posedge clk);
    ctrl_clear <= 1'b0;
    fetch_beat_limit = -1;
    while (fetch_queue.size() != 0 && waited < 4000) begin
      @(posedge clk);
      waited++;
    end
    repeat (4) @(posedge clk);
    if (issue_order.size() != 0) fail("a command issued from the cleared burst");
    enable <= 1'b1;
    wait_idle(TIMEOUT);
    for (int index = 0; index < 8; index++) begin
      if (!issue_time.exists(index) || !done_time.exists(index))
        fail($sformatf("load %0d did not run", index));
    end
    if (ring_tail != 8 || stopped || err_code != ERR_NONE)
      fail($sformatf("tail %0d, ERR_CODE %0d at the end", ring_tail, err_code));
  endtask

  task automatic test_dma_error();
    dma_latency[0]  = 100;
    dma_error_index = 0;
    put_dma(0, region(1, 40'h5000, 4), region(2, 40'h800, 4));
    put_dma(1, region(2, 40'h800, 4), region(1, 40'h6000, 4));
    put_dma(0, region(1, 40'h7000, 4), region(2, 40'h2000, 4));
    start_ring(16, program_length);
    repeat (400) @(posedge clk);
    if (!done_time.exists(0)) fail("failing load did not retire");
    if (issue_time.exists(1)) fail("store issued after the error");
    if (err_code != ERR_SLVERR || err_index != 0 || err_next != 1)
      fail($sformatf("ERR_CODE %0d ERR_INDEX %0d ERR_NEXT %0d", err_code, err_index, err_next));
    if (!stopped || err_events != 1) fail("stop not reported once");
  endtask

  task automatic test_fetch_error();
    longint burst_first;
    for (int command = 0; command < 12; command++) put(make_simple(int'(OP_NOP), 0));
    fetch_error_slot = 6;
    start_ring(16, program_length);
    repeat (400) @(posedge clk);
    burst_first = -1;
    foreach (fetch_bursts[burst]) begin
      longint first = (fetch_bursts[burst] - longint'(RING_BASE)) / 64;
      if (first <= 6) burst_first = first;
    end
    if (err_code != ERR_FETCH_SLVERR || longint'(err_index) != burst_first)
      fail($sformatf(
           "ERR_CODE %0d ERR_INDEX %0d, burst starts at %0d", err_code, err_index, burst_first));
    if (!stopped || err_events != 1) fail("stop not reported once");
  endtask

  task automatic test_barrier();
    int expected[$];
    bit expected_irq[$];
    int head = 0;
    for (int command = 0; command < 140; command++) begin
      if (command % 9 == 4) begin
        put(make_simple(int'(OP_BARRIER), 32'((command % 2) << 8)));
        expected.push_back(command);
        expected_irq.push_back(1'(command % 2));
      end else if (command % 5 == 0) begin
        put_dma(0, region(1, 40'(64 * command), 1), region(2, 40'(64 * command), 1));
      end else begin
        put(make_simple(int'(OP_NOP), 0));
      end
    end
    ring_size <= 17'd64;
    @(posedge clk);
    enable <= 1'b1;
    while (head < 140) begin
      @(posedge clk);
      if (int'(ring_head - ring_tail) < 64 - 8) begin
        head = (head + 8 > 140) ? 140 : head + 8;
        publish(head);
      end
    end
    wait_idle(TIMEOUT);
    if (barrier_seen != expected)
      fail($sformatf("barriers %p, expected %p", barrier_seen, expected));
    if (barrier_irq_seen != expected_irq) fail("barrier interrupt flags wrong");
  endtask

  task automatic test_abort();
    bit loaded;
    int waited = 0;
    int abort_at;
    read_case(loaded);
    if (!loaded) return;
    expected_compute.delete();
    expected_preload.delete();
    expected_fa.delete();
    expected_fb.delete();
    if (!$value$plusargs("abort_at=%d", abort_at)) abort_at = 300;
    start_ring(1024, program_length);
    repeat (abort_at) @(posedge clk);
    abort_set <= 1'b1;
    @(posedge clk);
    abort_set <= 1'b0;
    while (!abort_done && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    if (!abort_done) fail("abort did not finish within 2000 cycles");
    repeat (20) @(posedge clk);
    if (abort_done_events != 1) fail($sformatf("%0d abort done events", abort_done_events));
    enable <= 1'b0;
    ctrl_clear <= 1'b1;
    @(posedge clk);
    ctrl_clear <= 1'b0;
    repeat (10) @(posedge clk);
    if (!idle || abort_done || aborting || stopped) fail("not idle after clear");
    if ($test$plusargs("rerun")) abort_rerun();
  endtask

  // The same program again after the abort, from a tail moved past the cut
  // one. Every count that orders compute and preload steps must start afresh,
  // or a ticket of an aborted command would hold a step forever.
  task automatic abort_rerun();
    bit loaded;
    int base;
    base = published;
    command_steps.delete();
    command_issued.delete();
    command_last.delete();
    command_slots.delete();
    command_preload.delete();
    command_mode.delete();
    slot_last.delete();
    gap_seen.delete();
    steps_issued = 0;
    read_case(loaded);
    if (!loaded) return;
    for (int index = 0; index < program_length; index++) begin
      ring_mem[base+index] = ring_mem[index];
    end
    tail_write <= 1'b1;
    tail_wdata <= cmd_index_t'(base);
    @(posedge clk);
    tail_write <= 1'b0;
    publish(base + program_length);
    @(posedge clk);
    enable <= 1'b1;
    wait_idle(TIMEOUT);
    if (expected_compute.size() + expected_preload.size() != 0)
      fail($sformatf(
           "%0d steps never issued after the abort",
           expected_compute.size() + expected_preload.size()
           ));
    if (expected_fa.size() != 0 || expected_fb.size() != 0)
      fail("block fetches missing after the abort");
    $display("after the abort: %0d compute steps, %0d preload steps beside compute steps",
             steps_issued, preloads_beside);
  endtask

  // A CONTRACT at the head waits for a slow load, with nothing else to contract
  int dma_stall_cycles;
  int conflict_cycles;

  always @(posedge clk) begin
    if (rst_n && dma_stall) dma_stall_cycles++;
    if (rst_n && conflict) conflict_cycles++;
  end

  task automatic test_stall();
    int wait_cycles;
    dma_latency[0] = 300;
    conflicts_on   = 1'b0;
    put_dma(0, region(1, 40'h4000, 4), region(2, 40'h800, 4));
    put_contract(region(2, 40'h800, 1), region(3, 40'h0, 1));
    contract_order.push_back(1);
    start_ring(16, program_length);
    wait_idle(TIMEOUT);
    wait_cycles = issue_time[1] - issue_time[0];
    // The queue is empty from a few cycles after the load issues until the contract starts
    if (dma_stall_cycles < wait_cycles - 20 || dma_stall_cycles > wait_cycles) begin
      fail($sformatf("DMA_STALL counted %0d cycles for a wait of %0d", dma_stall_cycles, wait_cycles
           ));
    end
    if (conflict_cycles != 0) fail($sformatf("CONFLICT counted %0d cycles", conflict_cycles));
  endtask

  // First step of a command on idle engines, with its first blocks staged
  // 4, 7, 8 and 10 cycles after the request (at once, a plain block, one bank
  // loss, a transposed block at the worst bank load of 4). The floor holds
  // the first three to the same cycle, and the worst load starts 2 cycles
  // later.
  task automatic test_idle_start();
    int latency[4] = '{3, 6, 7, 9};
    int request_at;
    int start[4];
    steady_blocks = 1'b1;
    conflicts_on = 1'b0;
    block_latency_max = 0;
    ring_size <= 17'd16;
    enable <= 1'b1;
    foreach (latency[run]) begin
      block_latency_min = latency[run];
      contract_order.push_back(program_length);
      put_contract(region(2, 40'h800, 1), region(3, 40'h0, 1));
      publish(program_length);
      while (!(fetch_a_valid && fetch_a_ready)) @(posedge clk);
      request_at = cycle;
      while (!(step_a_valid || step_b_valid)) @(posedge clk);
      start[run] = cycle - request_at;
      wait_idle(TIMEOUT);
      $display("blocks staged %0d cycles after the request: first step after %0d",
               latency[run] + 1, start[run]);
    end
    if (start[0] != UMEM_READ_LATENCY + 4) begin
      fail($sformatf(
           "first step %0d cycles after the request, expected %0d", start[0], UMEM_READ_LATENCY + 4
           ));
    end
    if (start[1] != start[0] || start[2] != start[0] || start[3] != start[0] + 2) begin
      fail($sformatf(
           "first steps after %0d, %0d, %0d and %0d cycles", start[0], start[1], start[2], start[3]
           ));
    end
  endtask

  // RING_TAIL moved while bursts are still returning
  task automatic test_retail();
    int tail_at_stop;
    for (int command = 0; command < 24; command++) begin
      put_dma(0, region(1, 40'(64 * command), 1), region(2, 40'(64 * command), 1));
    end
    fetch_latency_max = 80;
    start_ring(64, 16);
    while (ring_tail < 4) @(posedge clk);
    enable <= 1'b0;
    tail_at_stop = int'(ring_tail);
    @(posedge clk);
    tail_write <= 1'b1;
    tail_wdata <= 32'd16;
    @(posedge clk);
    tail_write <= 1'b0;
    published = 16;
    publish(24);
    @(posedge clk);
    enable <= 1'b1;
    wait_idle(TIMEOUT);
    for (int index = 16; index < 24; index++) begin
      if (!issue_time.exists(index))
        fail($sformatf("load %0d after the tail write never ran", index));
    end
    foreach (issue_time[index]) begin
      if (index >= tail_at_stop + 1 && index < 16) begin
        fail($sformatf("load %0d ran although the tail had moved past it", index));
      end
    end
    if (ring_tail != 24) fail($sformatf("tail %0d at the end", ring_tail));
  endtask

  // One illegal command at a time, each followed by a clear
  task automatic test_codes();
    command_t cases[$];
    int codes[$];
    command_t base;
    command_t command;
    base = make_contract(region(2, 40'h100, 1), region(3, 40'h0, 1));

    // An all-zero VECTOR is a COPY of zero rows
    cases.push_back(make_simple(int'(OP_VECTOR), 0));
    codes.push_back(int'(ERR_ILLEGAL_FIELD));
    cases.push_back(make_vector(15, 1, 8, 'h100, 'h200, 0, 0));
    codes.push_back(int'(ERR_ILLEGAL_FIELD));
    cases.push_back(make_vector(int'(VOP_COPY), 1, 8, 'h100, 'h200, 3, 0));
    codes.push_back(int'(ERR_ILLEGAL_FORMAT));
    cases.push_back(make_vector(int'(VOP_COPY), 1, 8, 'h100, 'h100, 0, 1));
    codes.push_back(int'(ERR_REGION_OVERLAP));
    cases.push_back(make_simple(9, 0));
    codes.push_back(int'(ERR_ILLEGAL_OPCODE));
    cases.push_back(make_simple(15, 0));
    codes.push_back(int'(ERR_ILLEGAL_OPCODE));
    command = make_simple(int'(OP_CONFIG), 0);
    command[32+:8] = 8'h0C;
    cases.push_back(command);
    codes.push_back(int'(ERR_ILLEGAL_FORMAT));
    command = make_simple(int'(OP_LOOP), 0);
    cases.push_back(command);
    codes.push_back(int'(ERR_ILLEGAL_FIELD));
    command = make_simple(int'(OP_LOOP), 32'(6) << 12);
    command[32+:16] = 16'd3;
    cases.push_back(command);
    codes.push_back(int'(ERR_ILLEGAL_FIELD));
    command = base;
    command[13:12] = 2'(MODE_RSVD);
    cases.push_back(command);
    codes.push_back(int'(ERR_ILLEGAL_FIELD));
    command = base;
    command[13:12] = 2'(MODE_OS);
    command[16] = 1'b1;
    cases.push_back(command);
    codes.push_back(int'(ERR_ILLEGAL_FIELD));
    command = base;
    command[3*32+25+:3] = 3'd7;
    cases.push_back(command);
    codes.push_back(int'(ERR_ILLEGAL_FIELD));
    command = base;
    command[7*32+:8] = 8'(LANES + 1);
    cases.push_back(command);
    codes.push_back(int'(ERR_ILLEGAL_FIELD));
    command = base;
    command[21:19] = 3'(FMT_INT8);
    cases.push_back(command);
    codes.push_back(int'(ERR_ILLEGAL_FORMAT));
    command = base;
    command[27:25] = 3'(FMT_RSVD);
    cases.push_back(command);
    codes.push_back(int'(ERR_ILLEGAL_FORMAT));
    command = base;
    command[18] = 1'b1;
    command[30:28] = 3'(FMT_INT8);
    cases.push_back(command);
    codes.push_back(int'(ERR_ILLEGAL_FORMAT));
    cases.push_back(make_contract(region(2, 40'h100, 4), region(2, 40'h120, 1)));
    codes.push_back(int'(ERR_REGION_OVERLAP));
    cases.push_back(make_contract(region(2, 40'h100, 0), region(3, 40'h0, 1)));
    codes.push_back(int'(ERR_ILLEGAL_FIELD));
    command = make_dma(0, region(1, 40'h0, 1), region(2, 40'h0, 1));
    command[3*32+:20] = '0;
    cases.push_back(command);
    codes.push_back(int'(ERR_ILLEGAL_FIELD));
    command = make_dma(1, region(1, 40'h0, 1), region(2, 40'h0, 1));
    command[4*32+16+:16] = '0;
    cases.push_back(command);
    codes.push_back(int'(ERR_ILLEGAL_FIELD));
    cases.push_back(make_dma(1, region(2, 40'h40, 2), region(2, 40'h50, 2)));
    codes.push_back(int'(ERR_REGION_OVERLAP));

    ring_size <= 17'd64;
    @(posedge clk);
    foreach (cases[item]) begin
      int waited = 0;
      put(cases[item]);
      publish(program_length);
      enable <= 1'b1;
      while (!stopped && waited < 500) begin
        @(posedge clk);
        waited++;
      end
      if (err_code != 4'(codes[item]) || err_index != cmd_index_t'(item)
          || err_next != cmd_index_t'(item)) begin
        fail($sformatf(
             "case %0d: ERR_CODE %0d ERR_INDEX %0d ERR_NEXT %0d, expected code %0d",
             item,
             err_code,
             err_index,
             err_next,
             codes[item]
             ));
      end
      enable <= 1'b0;
      @(posedge clk);
      ctrl_clear <= 1'b1;
      @(posedge clk);
      ctrl_clear <= 1'b0;
      repeat (4) @(posedge clk);
      if (stopped || err_code != 0 || !idle) fail($sformatf("case %0d: clear left a stop", item));
    end
    if (err_events != cases.size()) fail($sformatf("%0d error events", err_events));
  endtask

  // Directed CONTRACTs of the field rules, each behind its own LOOP, with
  // the error code that the model gives. A legal one runs to retirement.
  typedef struct {
    int head;
    int index;
    int code;
    string name;
  } field_case_s;

  field_case_s field_cases[$];

  task automatic test_fields();
    bit loaded;
    int waited;
    read_case(loaded);
    if (!loaded) return;
    if (field_cases.size() == 0) fail("case file holds no commands");

    ring_size <= 17'd1024;
    @(posedge clk);
    foreach (field_cases[item]) begin
      publish(field_cases[item].head);
      enable <= 1'b1;
      repeat (8) @(posedge clk);
      waited = 0;
      while (!stopped && !(idle && landed_due.size() == 0) && waited < 2000) begin
        @(posedge clk);
        waited++;
      end
      if (field_cases[item].code != 0 && (!stopped || err_code != 4'(field_cases[item].code)
          || err_index != cmd_index_t'(field_cases[item].index))) begin
        fail($sformatf(
             "%s: stopped %0d, ERR_CODE %0d ERR_INDEX %0d",
             field_cases[item].name,
             stopped,
             err_code,
             err_index
             ));
      end
      if (field_cases[item].code == 0 && (stopped || err_code != 0 || !idle)) begin
        fail($sformatf(
             "%s: stopped %0d, ERR_CODE %0d, idle %0d",
             field_cases[item].name,
             stopped,
             err_code,
             idle
             ));
      end
      enable <= 1'b0;
      @(posedge clk);
      ctrl_clear <= 1'b1;
      @(posedge clk);
      ctrl_clear <= 1'b0;
      repeat (4) @(posedge clk);
    end
    $display("fields: %0d directed commands", field_cases.size());
  endtask

  // Scoreboard items as decode hands them over, checked by index against the
  // model, since commands after a stop are handed over again on the restart
  typedef struct {
    int kind;
    int err;
    span_s reads[READ_REGIONS];
    span_s writes[WRITE_REGIONS];
  } item_s;

  item_s expected_item[int];
  bit item_seen[int];
  int items_checked;

  function automatic bit span_matches(range_t seen, span_s want);
    if (int'(seen.space) != want.space) return 1'b0;
    return want.space == 0 || (longint'(seen.first) == want.first
                               && longint'(seen.last) == want.last);
  endfunction

  function automatic string range_text(range_t seen);
    return $sformatf("(%0d %0d %0d)", seen.space, seen.first, seen.last);
  endfunction

  function automatic string span_text(span_s want);
    return $sformatf("(%0d %0d %0d)", want.space, want.first, want.last);
  endfunction

  task automatic check_item(sb_item_t seen);
    item_s want;
    int index = int'(seen.index);
    if (!expected_item.exists(index)) begin
      fail($sformatf("scoreboard item %0d not expected", index));
      return;
    end
    want = expected_item[index];
    if (int'(seen.kind) != want.kind || int'(seen.err) != want.err) begin
      fail($sformatf(
           "item %0d: kind %0d code %0d, expected kind %0d code %0d",
           index,
           seen.kind,
           seen.err,
           want.kind,
           want.err
           ));
    end
    for (int region = 0; region < READ_REGIONS; region++) begin
      if (!span_matches(seen.reads[region], want.reads[region])) begin
        fail($sformatf(
             "item %0d read region %0d: %s, expected %s",
             index,
             region,
             range_text(
                 seen.reads[region]
             ),
             span_text(
                 want.reads[region]
             )
             ));
      end
    end
    for (int region = 0; region < WRITE_REGIONS; region++) begin
      if (!span_matches(seen.writes[region], want.writes[region])) begin
        fail($sformatf(
             "item %0d write region %0d: %s, expected %s",
             index,
             region,
             range_text(
                 seen.writes[region]
             ),
             span_text(
                 want.writes[region]
             )
             ));
      end
    end
    item_seen[index] = 1'b1;
    items_checked++;
  endtask

  always @(posedge clk) begin
    if (rst_n && u_dut.item_valid && u_dut.item_ready && expected_item.size() != 0) begin
      check_item(u_dut.item);
    end
  end

  // Ordering rules of a vector case: W a b, b issues after a retired; O a b,
  // b issues before a retires
  bit rule_kind  [$];
  int rule_first [$];
  int rule_second[$];

  // Case files of every scenario that takes +cases
  task automatic read_case(output bit loaded);
    string path;
    int file;
    string line;
    string kind;
    int slot;
    int index;
    int value;
    int values[STEP_FIELDS];
    int fields[21];
    int operand[28];
    logic [31:0] scalars[VEC_PARAMS];
    logic [511:0] data;
    item_s item;
    vpu_cmd_t command;
    field_case_s field_case;
    loaded = 1'b0;
    if (!$value$plusargs("cases=%s", path)) begin
      fail("no +cases file");
      return;
    end
    file = $fopen(path, "r");
    if (file == 0) begin
      fail($sformatf("cannot open case file %s", path));
      return;
    end
    while ($fgets(
        line, file
    ) != 0) begin
      void'($sscanf(line, "%s", kind));
      if (kind == "H") begin
        void'($sscanf(line, "H %d", program_length));
      end else if (kind == "C") begin
        void'($sscanf(line, "C %d %h", slot, data));
        ring_mem[slot]  = data;
        prog_kind[slot] = 0;
      end else if (kind == "S") begin
        scan_step(line, values);
        index = values[NUMBER_FIELD];
        if (!command_steps.exists(index)) begin
          command_steps[index]  = 0;
          command_issued[index] = 0;
          command_last[index]   = -1;
          command_slots[index]  = '0;
        end
        command_steps[index]++;
        command_preload[index] = values[KIND_FIELD] != 0;
        command_mode[index] = mode_e'(values[MODE_FIELD]);
        if (values[KIND_FIELD] == 0 && values[MODE_FIELD] != int'(MODE_OS)) begin
          command_slots[index][values[SLOT_FIELD]] = 1'b1;
        end
        if (values[KIND_FIELD] != 0) begin
          expected_preload.push_back(values);
        end else begin
          expected_compute.push_back(values);
        end
      end else if (kind == "G") begin
        void'($sscanf(line, "G %d", value));
        gap_expected.push_back(value);
      end else if (kind == "FA") begin
        void'($sscanf(line, "FA %d", slot));
        expected_fa.push_back(slot);
      end else if (kind == "FB") begin
        void'($sscanf(line, "FB %d", slot));
        expected_fb.push_back(slot);
      end else if (kind == "X") begin
        void'($sscanf(line, "X %d %d %d", field_case.head, field_case.index, field_case.code));
        field_case.name = line;
        field_cases.push_back(field_case);
      end else if (kind == "I") begin
        void'($sscanf(
            line,
            "I %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
            index,
            item.kind,
            item.err,
            fields[0],
            fields[1],
            fields[2],
            fields[3],
            fields[4],
            fields[5],
            fields[6],
            fields[7],
            fields[8],
            fields[9],
            fields[10],
            fields[11],
            fields[12],
            fields[13],
            fields[14],
            fields[15],
            fields[16],
            fields[17],
            fields[18],
            fields[19],
            fields[20]
        ));
        for (int region = 0; region < READ_REGIONS; region++) begin
          item.reads[region] = make_span(fields[3*region], fields[3*region+1], fields[3*region+2]);
          prog_read[index][region] = item.reads[region];
        end
        for (int region = 0; region < WRITE_REGIONS; region++) begin
          item.writes[region] =
              make_span(fields[12+3*region], fields[12+3*region+1], fields[12+3*region+2]);
          prog_write[index][region] = item.writes[region];
        end
        expected_item[index] = item;
        // Kinds of the model: 0 contract, 1 load, 2 store, 3 vector, 4 illegal
        case (item.kind)
          0: begin
            prog_kind[index] = 3;
            contract_order.push_back(index);
          end
          1: prog_kind[index] = 1;
          2: prog_kind[index] = 2;
          3: prog_kind[index] = 4;
          default: prog_kind[index] = 0;
        endcase
      end else if (kind == "V") begin
        void'($sscanf(
            line,
            "V %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %h %h %h %h %h %h %h %h",
            index,
            fields[0],
            fields[1],
            fields[2],
            operand[0],
            operand[1],
            operand[2],
            operand[3],
            operand[4],
            operand[5],
            operand[6],
            operand[7],
            operand[8],
            operand[9],
            operand[10],
            operand[11],
            operand[12],
            operand[13],
            operand[14],
            operand[15],
            operand[16],
            operand[17],
            operand[18],
            operand[19],
            operand[20],
            operand[21],
            operand[22],
            operand[23],
            operand[24],
            operand[25],
            operand[26],
            operand[27],
            scalars[0],
            scalars[1],
            scalars[2],
            scalars[3],
            scalars[4],
            scalars[5],
            scalars[6],
            scalars[7]
        ));
        command = '0;
        command.op = vec_op_e'(fields[0]);
        command.rows = VEC_DIM_W'(fields[1]);
        command.cols = VEC_DIM_W'(fields[2]);
        for (int role = 0; role < VEC_OPERANDS; role++) begin
          command.operand[role].used  = operand[4*role] != 0;
          command.operand[role].fmt   = prec_e'(operand[4*role+1]);
          command.operand[role].base  = umem_addr_t'(operand[4*role+2]);
          command.operand[role].pitch = umem_addr_t'(operand[4*role+3]);
        end
        for (int scalar = 0; scalar < VEC_PARAMS; scalar++) begin
          command.param[scalar] = scalars[scalar];
        end
        command.index = cmd_index_t'(index);
        expected_vpu[index] = command;
      end else if (kind == "L") begin
        void'($sscanf(line, "L %d %d", index, value));
        dma_latency[index] = value;
        vpu_latency[index] = value;
      end else if (kind == "W" || kind == "O") begin
        void'($sscanf(line, "%s %d %d", kind, index, value));
        rule_kind.push_back(kind == "W");
        rule_first.push_back(index);
        rule_second.push_back(value);
      end
    end
    $fclose(file);
    loaded = 1'b1;
  endtask

  // Every illegal command stops the block. The test then clears the stop and
  // moves RING_TAIL past it, as software would.
  task automatic test_vector();
    bit loaded;
    int resume = 0;
    int illegal = 0;
    int expected_next;
    read_case(loaded);
    if (!loaded) return;
    if (expected_item.size() == 0) fail("case file holds no commands");
    vpu_expect_all = 1'b1;
    start_ring(1024, program_length);
    forever begin
      int waited = 0;
      repeat (8) @(posedge clk);
      while (!stopped && !(idle && load_pending.size() == 0 && store_pending.size() == 0
                           && vpu_pending.size() == 0 && landed_due.size() == 0)
             && waited < TIMEOUT) begin
        @(posedge clk);
        waited++;
      end
      if (waited >= TIMEOUT) begin
        fail("timed out");
        break;
      end
      expected_next = -1;
      for (int index = program_length - 1; index >= resume; index--) begin
        if (expected_item.exists(index) && expected_item[index].err != 0) expected_next = index;
      end
      if (!stopped) begin
        if (expected_next >= 0) fail($sformatf("illegal command %0d did not stop", expected_next));
        break;
      end
      illegal++;
      if (int'(err_index) != expected_next || int'(err_next) != expected_next
          || expected_next < 0 || int'(err_code) != expected_item[expected_next].err) begin
        fail($sformatf(
             "stop with ERR_CODE %0d ERR_INDEX %0d ERR_NEXT %0d, expected command %0d",
             err_code,
             err_index,
             err_next,
             expected_next
             ));
        break;
      end
      resume = int'(err_index) + 1;
      enable <= 1'b0;
      @(posedge clk);
      // Fetch bursts still under way would be taken for the first commands after the clear
      while (fetch_queue.size() != 0 || fetch_data_valid) @(posedge clk);
      ctrl_clear <= 1'b1;
      @(posedge clk);
      ctrl_clear <= 1'b0;
      tail_write <= 1'b1;
      tail_wdata <= cmd_index_t'(resume);
      @(posedge clk);
      tail_write <= 1'b0;
      @(posedge clk);
      enable <= 1'b1;
    end
    foreach (expected_item[index]) begin
      if (!item_seen.exists(index))
        fail($sformatf("command %0d never reached the scoreboard", index));
    end
    if (vpu_checked != expected_vpu.size()) begin
      fail($sformatf("%0d of %0d vector commands checked", vpu_checked, expected_vpu.size()));
    end
    if (err_events != illegal)
      fail($sformatf("%0d error events for %0d stops", err_events, illegal));
    foreach (rule_kind[rule]) begin
      int first = rule_first[rule];
      int second = rule_second[rule];
      if (!issue_time.exists(second) || !done_time.exists(first)) begin
        fail($sformatf("rule %0d %0d: a command never ran", first, second));
      end else if (rule_kind[rule] && issue_time[second] <= done_time[first]) begin
        fail($sformatf(
             "command %0d issued at %0d before %0d retired at %0d",
             second,
             issue_time[second],
             first,
             done_time[first]
             ));
      end else if (!rule_kind[rule] && issue_time[second] >= done_time[first]) begin
        fail($sformatf(
             "command %0d waited until %0d for %0d, which it does not touch",
             second,
             issue_time[second],
             first
             ));
      end
    end
    $display("vector: %0d items and %0d vector commands checked, %0d stops, %0d rules",
             items_checked, vpu_checked, illegal, rule_kind.size());
  endtask

  // NaN from the accumulation memory and the vector unit, alone and in one
  // cycle. Seven loads first, so that the older command of a pair has the
  // higher tag.
  task automatic fire_nan(int acc_index, int vpu_index);
    int at = cycle + 2;
    if (acc_index >= 0) begin
      if (done_time.exists(acc_index)) fail($sformatf("CONTRACT %0d retired too early", acc_index));
      acc_nan_tag_value = contract_tag_seen[$];
      acc_nan_at = at;
    end
    if (vpu_index >= 0) begin
      if (done_time.exists(vpu_index)) fail($sformatf("VECTOR %0d retired too early", vpu_index));
      vpu_nan_tag_value = vpu_tag_of[vpu_index];
      vpu_nan_at = at;
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic test_vector_nan();
    int expected[$];
    for (int command = 0; command < 7; command++) begin
      put_dma(0, region(1, 40'h10000 + 40'(64 * command), 1), region(2, 40'(16 * command), 1));
    end
    put_contract(region(2, 40'h10000, 1), region(2, 40'h20000, 1));
    put_copy(8, 'h100, 'h200);
    put_copy(8, 'h300, 'h400);
    put_contract(region(2, 40'h11000, 1), region(2, 40'h21000, 1));
    contract_order.push_back(7);
    contract_order.push_back(10);
    vpu_latency[8] = 600;
    vpu_latency[9] = 600;
    start_ring(16, program_length);

    // CONTRACT 7 (tag 7) older than VECTOR 8 (tag 0)
    while (!(contract_tag_seen.size() == 1 && vpu_tag_of.exists(8))) @(posedge clk);
    fire_nan(7, 8);
    expected.push_back(7);

    // VECTOR 9 older than CONTRACT 10
    while (!(contract_tag_seen.size() == 2 && vpu_tag_of.exists(9))) @(posedge clk);
    fire_nan(10, 9);
    expected.push_back(9);

    // One source alone
    fire_nan(-1, 8);
    expected.push_back(8);
    wait_idle(TIMEOUT);
    if (nan_seen != expected) fail($sformatf("NaN indices %p, expected %p", nan_seen, expected));
  endtask

  // Abort with one VECTOR running and one waiting in the queue
  task automatic test_vector_abort();
    int waited = 0;
    int abort_cycle;
    put_copy(8, 'h100, 'h200);
    put_copy(8, 'h300, 'h400);
    put_dma(0, region(1, 40'h10000, 1), region(2, 40'h8000, 1));
    vpu_latency[0] = 1000;
    start_ring(16, program_length);
    while (!issue_time.exists(0)) @(posedge clk);
    vpu_hold = 1'b1;
    while (!vpu_valid) @(posedge clk);
    repeat (20) @(posedge clk);
    if (!vpu_valid) fail("second VECTOR not waiting in the queue");

    // The vector unit takes 300 cycles to stop
    abort_set <= 1'b1;
    vpu_busy_until = cycle + 300;
    abort_cycle = cycle;
    @(posedge clk);
    abort_set <= 1'b0;
    vpu_hold = 1'b0;
    while (!abort_done && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    if (!abort_done) fail("abort did not finish within 2000 cycles");
    else if (cycle < vpu_busy_until) fail("abort done while the vector unit was busy");
    if (vpu_after_abort != 0)
      fail($sformatf("vector queue valid in %0d cycles of the abort", vpu_after_abort));
    if (issue_time.exists(1)) fail("queued VECTOR issued");
    $display("abort done %0d cycles after the request", cycle - abort_cycle);

    // Idle follows the vector unit too
    enable <= 1'b0;
    ctrl_clear <= 1'b1;
    vpu_busy_until = cycle + 50;
    @(posedge clk);
    ctrl_clear <= 1'b0;
    repeat (10) @(posedge clk);
    if (idle) fail("idle while the vector unit is busy");
    repeat (60) @(posedge clk);
    if (!idle || abort_done || aborting || stopped) fail("not idle after clear");
  endtask


  initial begin
    rst_n = 1'b0;
    cycle = 0;
    errors = 0;
    enable = 1'b0;
    abort_set = 1'b0;
    ctrl_clear = 1'b0;
    ring_size = 17'd1;
    ring_head = '0;
    tail_write = 1'b0;
    tail_wdata = '0;
    prec_write = 1'b0;
    prec_wdata = '0;
    dma_quiet = 1'b1;
    datapath_quiet = 1'b1;
    fetch_error_slot = -1;
    fetch_slow_after = -1;
    fetch_slow_latency = 0;
    fetch_beat_limit = -1;
    retire_on_alloc = -1;
    retire_alloc_cycle = -1;
    dma_error_index = -1;
    published = 0;
    fetch_latency_max = 30;
    dma_latency_max = 60;
    vpu_latency_max = 60;
    vpu_busy_until = 0;
    vpu_hold = 1'b0;
    vpu_expect_all = 1'b0;
    vpu_nan_at = -1;
    vpu_after_abort = 0;
    acc_nan_at = -1;
    block_latency_max = 10;
    program_length = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "steps";
    if ($test$plusargs("late")) block_latency_max = 60;
    steady_blocks = $test$plusargs("steady");
    if (steady_blocks) block_latency_max = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    case (test_name)
      "steps":          test_steps();
      "order":          test_order();
      "full":           test_full();
      "wrap":           test_wrap();
      "empty":          test_empty();
      "illegal":        test_illegal();
      "dma_error":      test_dma_error();
      "stop_clear":     test_stop_clear();
      "fetch_error":    test_fetch_error();
      "barrier":        test_barrier();
      "abort":          test_abort();
      "codes":          test_codes();
      "fields":         test_fields();
      "compare_retire": test_compare_retire();
      "abort_fetch":    test_abort_fetch();
      "clear_beat":     test_clear_beat();
      "retail":         test_retail();
      "stall":          test_stall();
      "idle_start":     test_idle_start();
      "vector":         test_vector();
      "vector_nan":     test_vector_nan();
      "vector_abort":   test_vector_abort();
      default:          fail($sformatf("unknown test %s", test_name));
    endcase
    repeat (10) @(posedge clk);
    $display("%s: %0d commands issued, %0d retired, at most %0d in flight, %0d barriers",
             test_name, issue_order.size(), done_time.size(), max_in_flight, barrier_seen.size());
    $display("error record: code %0d index %0d next %0d, %0d conflicting pairs ordered", err_code,
             err_index, err_next, conflicts_checked);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #(10 * TIMEOUT * 2);
    $display("TEST FAILED: time-out");
    $finish;
  end

endmodule
