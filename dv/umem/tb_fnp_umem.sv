// Unified memory against a flat reference array, on every port
//
// Writers own disjoint address ranges, so the reference order is the done
// order of each writer. A read word is checked when no write to its address
// was in flight between its acceptance and its completion.
module tb_fnp_umem #(
    parameter int NUM_BANKS = 32,
    parameter int BANK_WORDS = 2048,
    parameter int RANDOM_CYCLES = 20000,
    parameter int LOAD_CYCLES = 5000
);
  import fnp_pkg::*;

  localparam int LANES = 4 * NUM_BANKS;
  localparam int BW = LANES / 8;
  localparam int WBW = LANES / 4;
  localparam int DW = DMA_PORT_WORDS;
  localparam int VW = VPU_PORT_WORDS;
  localparam int MEM_WORDS = NUM_BANKS * BANK_WORDS;
  localparam int NUM_PORTS = 6;
  localparam int BANK_LOG2 = $clog2(NUM_BANKS);
  localparam int BW_LOG2 = $clog2(BW);

  // Port indices, also the order of the tracking arrays
  localparam int P_FA = 0;
  localparam int P_FB = 1;
  localparam int P_WB = 2;
  localparam int P_DR = 3;
  localparam int P_DW = 4;
  localparam int P_VP = 5;
  localparam int MAX_WORDS = 32;

  // Bound on one request, acceptance to completion, per port: each request
  // ahead of it and its own finish within WORDS * NUM_PORTS + HEAD_SLACK
  // cycles of becoming the oldest. The tracking depths are the RTL's.
  localparam int HEAD_SLACK = 8;
  localparam int FETCH_TRACK = 32;
  localparam int NARROW_TRACK = 8;
  localparam int PIPE_CYCLES = 8;
  int bound[NUM_PORTS];

  typedef logic [UMEM_WORD_W-1:0] word_t;
  typedef logic [UMEM_ADDR_W-1:0] addr_t;

  logic clk;
  logic rst_n;

  logic dw_valid;
  addr_t [DW-1:0] dw_addr;
  logic [DW-1:0] dw_en;
  word_t [DW-1:0] dw_data;
  logic dw_ready;
  logic dw_done;
  logic dr_valid;
  addr_t [DW-1:0] dr_addr;
  logic [DW-1:0] dr_en;
  logic dr_ready;
  logic dr_data_valid;
  word_t [DW-1:0] dr_data;
  logic fa_valid;
  fetch_req_t fa_req;
  logic fa_ready;
  logic fa_block_valid;
  word_t [BW-1:0] fa_block;
  logic fa_conflict;
  logic fa_dma_loss;
  logic fb_valid;
  fetch_req_t fb_req;
  logic fb_ready;
  logic fb_block_valid;
  word_t [BW-1:0] fb_block;
  logic fb_conflict;
  logic fb_dma_loss;
  logic fetch_idle;
  logic wb_valid;
  addr_t [WBW-1:0] wb_addr;
  logic [WBW-1:0] wb_en;
  word_t [WBW-1:0] wb_data;
  logic wb_ready;
  logic wb_done;
  logic vp_valid;
  logic vp_write;
  addr_t [VW-1:0] vp_addr;
  logic [VW-1:0] vp_en;
  word_t [VW-1:0] vp_data;
  logic vp_ready;
  logic vp_data_valid;
  word_t [VW-1:0] vp_rdata;
  logic vp_done;
  logic abort;

  fnp_umem #(
      .NUM_BANKS (NUM_BANKS),
      .BANK_WORDS(BANK_WORDS)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_dw_valid      (dw_valid),
      .i_dw_addr       (dw_addr),
      .i_dw_en         (dw_en),
      .i_dw_data       (dw_data),
      .o_dw_ready      (dw_ready),
      .o_dw_done       (dw_done),
      .i_dr_valid      (dr_valid),
      .i_dr_addr       (dr_addr),
      .i_dr_en         (dr_en),
      .o_dr_ready      (dr_ready),
      .o_dr_data_valid (dr_data_valid),
      .o_dr_data       (dr_data),
      .i_fa_valid      (fa_valid),
      .i_fa_req        (fa_req),
      .o_fa_ready      (fa_ready),
      .o_fa_block_valid(fa_block_valid),
      .o_fa_block      (fa_block),
      .o_fa_conflict   (fa_conflict),
      .o_fa_dma_loss   (fa_dma_loss),
      .i_fb_valid      (fb_valid),
      .i_fb_req        (fb_req),
      .o_fb_ready      (fb_ready),
      .o_fb_block_valid(fb_block_valid),
      .o_fb_block      (fb_block),
      .o_fb_conflict   (fb_conflict),
      .o_fb_dma_loss   (fb_dma_loss),
      .o_fetch_idle    (fetch_idle),
      .i_wb_valid      (wb_valid),
      .i_wb_addr       (wb_addr),
      .i_wb_en         (wb_en),
      .i_wb_data       (wb_data),
      .o_wb_ready      (wb_ready),
      .o_wb_done       (wb_done),
      .i_vp_valid      (vp_valid),
      .i_vp_write      (vp_write),
      .i_vp_addr       (vp_addr),
      .i_vp_en         (vp_en),
      .i_vp_data       (vp_data),
      .o_vp_ready      (vp_ready),
      .o_vp_data_valid (vp_data_valid),
      .o_vp_data       (vp_rdata),
      .o_vp_done       (vp_done),
      .i_abort         (abort)
  );

  // The proof's request accounting, also checked here
  localparam int CHECK_SLACK = 10;

  fnp_umem_check #(
      .BOUND(BW * NUM_PORTS + CHECK_SLACK)
  ) u_check_fa (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_accept  (fa_valid && fa_ready),
      .i_complete(fa_block_valid)
  );

  fnp_umem_check #(
      .BOUND(BW * NUM_PORTS + CHECK_SLACK)
  ) u_check_fb (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_accept  (fb_valid && fb_ready),
      .i_complete(fb_block_valid)
  );

  fnp_umem_check #(
      .BOUND(WBW * NUM_PORTS + CHECK_SLACK)
  ) u_check_wb (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_accept  (wb_valid && wb_ready),
      .i_complete(wb_done)
  );

  fnp_umem_check #(
      .BOUND(DW * NUM_PORTS + CHECK_SLACK)
  ) u_check_dr (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_accept  (dr_valid && dr_ready),
      .i_complete(dr_data_valid)
  );

  fnp_umem_check #(
      .BOUND(DW * NUM_PORTS + CHECK_SLACK)
  ) u_check_dw (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_accept  (dw_valid && dw_ready),
      .i_complete(dw_done)
  );

  fnp_umem_check #(
      .BOUND(VW * NUM_PORTS + CHECK_SLACK)
  ) u_check_vp (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_accept  (vp_valid && vp_ready),
      .i_complete(vp_data_valid || vp_done)
  );

  // The write-port proof's bound: a writeback or DMA write request at the
  // head of its buffer is taken within six cycles a word
  int wb_port_wait;
  int dw_port_wait;

  always_ff @(posedge clk) begin
    if (!rst_n || !u_dut.wb_out_valid || u_dut.wb_buffer_ready) begin
      wb_port_wait <= 0;
    end else begin
      wb_port_wait <= wb_port_wait + 1;
    end
    if (!rst_n || !u_dut.dw_buffer_valid || u_dut.dw_buffer_ready) begin
      dw_port_wait <= 0;
    end else begin
      dw_port_wait <= dw_port_wait + 1;
    end
  end

  a_wb_port_bound :
  assert property (@(posedge clk) disable iff (!rst_n) wb_port_wait < WBW * NUM_PORTS)
  else $error("writeback request waited %0d cycles at its port", wb_port_wait);

  a_dw_port_bound :
  assert property (@(posedge clk) disable iff (!rst_n) dw_port_wait < DW * NUM_PORTS)
  else $error("DMA write request waited %0d cycles at its port", dw_port_wait);

  initial clk = 1'b0;
  always #1 clk = !clk;

  longint cycle;
  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Reference memory and write bookkeeping
  word_t ref_mem[MEM_WORDS];
  int inflight[MEM_WORDS];
  int generation[MEM_WORDS];

  function automatic int index_of(addr_t addr);
    return int'(addr) % MEM_WORDS;
  endfunction

  // One outstanding request of any port
  typedef struct {
    longint accepted;
    bit write;
    int words;
    addr_t addr[MAX_WORDS];
    bit en[MAX_WORDS];
    word_t data[MAX_WORDS];
    bit checkable[MAX_WORDS];
    int gen[MAX_WORDS];
  } request_t;

  request_t pending[NUM_PORTS][$];
  int read_latency;

  // Set while an abort test runs, so dropped writes leave the reference alone
  bit abort_seen;
  request_t directed[NUM_PORTS][$];
  int last_latency[NUM_PORTS];

  int errors;
  int checked_words;
  int min_words;
  int unchecked_words;
  int completed[NUM_PORTS];
  int max_latency[NUM_PORTS];
  bit measure_latency;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR at cycle %0d: %s", cycle, message);
    end
  endfunction

  // Acceptance: writes are marked in flight, reads note the generation
  function automatic void accept_request(int port, request_t request);
    request.accepted = cycle;
    for (int word = 0; word < request.words; word++) begin
      int index;
      index = index_of(request.addr[word]);
      if (!request.en[word]) begin
        continue;
      end
      if (request.write) begin
        inflight[index]++;
        generation[index]++;
      end else begin
        request.checkable[word] = (inflight[index] == 0);
        request.gen[word] = generation[index];
      end
    end
    pending[port].push_back(request);
  endfunction

  // Completion in acceptance order, with read data where the port has it
  function automatic void complete_request(int port, bit write, word_t data[MAX_WORDS]);
    request_t request;
    int latency;
    if (pending[port].size() == 0) begin
      fail($sformatf("port %0d completed a request that was never accepted", port));
      return;
    end
    request = pending[port].pop_front();
    completed[port]++;
    latency = int'(cycle - request.accepted);
    last_latency[port] = latency;
    if (measure_latency && latency > max_latency[port]) begin
      max_latency[port] = latency;
    end
    if (latency > bound[port]) begin
      fail($sformatf("port %0d request took %0d cycles, bound %0d", port, latency, bound[port]));
    end
    if (write != request.write) begin
      fail($sformatf(
           "port %0d completed a %s as a %s",
           port,
           request.write ? "write" : "read",
           write ? "write" : "read"
           ));
    end
    for (int word = 0; word < request.words; word++) begin
      int index;
      index = index_of(request.addr[word]);
      if (!request.en[word]) begin
        continue;
      end
      if (request.write) begin
        if (!abort_seen) begin
          ref_mem[index] = request.data[word];
        end
        inflight[index]--;
      end else if (request.checkable[word] && generation[index] == request.gen[word]) begin
        checked_words++;
        if (data[word] !== ref_mem[index]) begin
          fail($sformatf(
               "port %0d word %0d address %h read %h expected %h",
               port,
               word,
               request.addr[word],
               data[word],
               ref_mem[index]
               ));
        end
      end else begin
        unchecked_words++;
      end
    end
  endfunction


  // Completions
  always @(posedge clk) begin
    word_t data[MAX_WORDS];
    if (rst_n) begin
      if (fa_block_valid) begin
        for (int word = 0; word < BW; word++) data[word] = fa_block[word];
        complete_request(P_FA, 1'b0, data);
      end
      if (fb_block_valid) begin
        for (int word = 0; word < BW; word++) data[word] = fb_block[word];
        complete_request(P_FB, 1'b0, data);
      end
      if (dr_data_valid) begin
        for (int word = 0; word < DW; word++) data[word] = dr_data[word];
        complete_request(P_DR, 1'b0, data);
      end
      if (vp_data_valid) begin
        for (int word = 0; word < VW; word++) data[word] = vp_rdata[word];
        complete_request(P_VP, 1'b0, data);
      end
      if (vp_done) complete_request(P_VP, 1'b1, data);
      if (wb_done) complete_request(P_WB, 1'b1, data);
      if (dw_done) complete_request(P_DW, 1'b1, data);
    end
  end

  // Request builders
  function automatic request_t fetch_request(fetch_req_t req);
    request_t request;
    int rows_log2;
    int words_per_row;
    request.write = 1'b0;
    request.words = BW;
    rows_log2 = int'(req.rows_log2) > BW_LOG2 ? BW_LOG2 : int'(req.rows_log2);
    words_per_row = BW >> rows_log2;
    for (int word = 0; word < BW; word++) begin
      request.addr[word] = addr_t'(int'(req.addr) + (word / words_per_row) * int'(req.stride)
                                   + word % words_per_row);
      request.en[word] = 1'b1;
    end
    return request;
  endfunction

  function automatic word_t random_word();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  // Traffic control
  typedef enum int {
    MODE_IDLE,
    MODE_RANDOM,
    MODE_FULL
  } mode_e;

  mode_e mode[NUM_PORTS];
  int fetch_limit;
  int fetch_sent[2];
  int sweep_stride;
  int sweep_rows_log2;
  bit sweep_on;
  addr_t sweep_base[2];

  // Address ranges that each writer owns
  function automatic addr_t writer_addr(int port, int span);
    int low;
    int size;
    case (port)
      P_WB: begin
        low  = 0;
        size = MEM_WORDS / 4;
      end
      P_DW: begin
        low  = MEM_WORDS / 4;
        size = MEM_WORDS / 8;
      end
      default: begin
        low  = MEM_WORDS / 4 + MEM_WORDS / 8;
        size = MEM_WORDS / 8;
      end
    endcase
    return addr_t'(low + ($urandom() % (size - span)));
  endfunction

  // Writeback addresses as a drain gives them: 2^G segments of whole words,
  // segment s from base + s * stride. A stride that is a multiple of the
  // bank count often puts words of one request on the same bank.
  function automatic addr_t [WBW-1:0] segment_addr();
    addr_t [WBW-1:0] addr;
    int segments_log2;
    int segment_words;
    int stride;
    addr_t base;
    segments_log2 = $urandom_range(BANK_LOG2 < 3 ? BANK_LOG2 : 3);
    segment_words = WBW >> segments_log2;
    case ($urandom_range(
        2
    ))
      0: stride = segment_words;
      1: stride = NUM_BANKS * $urandom_range(1, 4);
      default: stride = segment_words + $urandom_range(3 * NUM_BANKS);
    endcase
    if (stride < segment_words) stride = segment_words;
    base = writer_addr(P_WB, ((1 << segments_log2) - 1) * stride + segment_words);
    for (int word = 0; word < WBW; word++) begin
      addr[word] = base + addr_t'((word / segment_words) * stride + word % segment_words);
    end
    return addr;
  endfunction

  // Two enabled words of one request on one bank
  function automatic bit shares_bank(request_t request);
    for (int first = 0; first < request.words; first++) begin
      for (int second = first + 1; second < request.words; second++) begin
        if (request.en[first] && request.en[second] && fnp_umem_pkg::bank_of(
                request.addr[first], BANK_LOG2, $clog2(BANK_WORDS)
            ) == fnp_umem_pkg::bank_of(
                request.addr[second], BANK_LOG2, $clog2(BANK_WORDS)
            )) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // Reads anywhere in the written half, sometimes through the aliased upper bits
  function automatic addr_t read_addr();
    addr_t addr;
    addr = addr_t'($urandom() % (MEM_WORDS / 2));
    if (MEM_WORDS < 65536 && $urandom_range(3) == 0) begin
      addr = addr + addr_t'(MEM_WORDS * $urandom_range(1, 65536 / MEM_WORDS - 1));
    end
    return addr;
  endfunction

  function automatic bit want(mode_e port_mode);
    return port_mode == MODE_FULL || (port_mode == MODE_RANDOM && $urandom_range(3) != 0);
  endfunction

  // Sweep walk: R-row blocks along a tensor with row pitch stride, columns first
  function automatic addr_t sweep_addr(int port, int block);
    int segment;
    int columns;
    segment = BW >> (sweep_rows_log2 > BW_LOG2 ? BW_LOG2 : sweep_rows_log2);
    columns = (sweep_stride + segment - 1) / segment;
    return addr_t'(int'(sweep_base[port]) + (block % columns) * segment
                   + (block / columns) * (1 << sweep_rows_log2) * sweep_stride);
  endfunction

  // Writeback requests whose last word wins a bank that a fetch head also
  // asked for, so the fetch port's loss and the buffer's pop share a cycle
  int wb_finish_over_fetch;

  always @(posedge clk) begin
    if (!rst_n) begin
      wb_finish_over_fetch = 0;
    end else if (u_dut.wb_out_valid && u_dut.wb_buffer_ready
        && (u_dut.port_grant[P_WB] & (u_dut.port_req[P_FA] | u_dut.port_req[P_FB])) != '0) begin
      wb_finish_over_fetch++;
    end
  end

  // Directed blocks of fetch A, sent ahead of any other traffic
  fetch_req_t directed_fetch[$];
  int reused_blocks;

  always @(posedge clk) begin
    if (!rst_n) begin
      reused_blocks = 0;
    end else if (u_dut.gen_valid[P_FA] && u_dut.gen_ready[P_FA] && u_dut.gen_reuse[P_FA]) begin
      reused_blocks++;
    end
  end

  // Fetch drivers
  always @(posedge clk) begin
    if (!rst_n) begin
      fa_valid <= 1'b0;
      fb_valid <= 1'b0;
      fetch_sent[0] = 0;
      fetch_sent[1] = 0;
    end else begin
      fetch_req_t next;
      if (fa_valid && fa_ready) begin
        accept_request(P_FA, fetch_request(fa_req));
        fetch_sent[0]++;
      end
      if (fb_valid && fb_ready) begin
        accept_request(P_FB, fetch_request(fb_req));
        fetch_sent[1]++;
      end
      if (!fa_valid || fa_ready) begin
        if (directed_fetch.size() != 0) begin
          next = directed_fetch.pop_front();
          fa_valid <= 1'b1;
        end else if (sweep_on) begin
          next.addr = sweep_addr(0, fetch_sent[0]);
          next.stride = addr_t'(sweep_stride);
          next.rows_log2 = ROWS_LOG2_W'(sweep_rows_log2);
          fa_valid <= fetch_sent[0] < fetch_limit;
        end else begin
          next.addr = read_addr();
          next.stride = addr_t'($urandom_range(1, 80));
          next.rows_log2 = ROWS_LOG2_W'($urandom_range(4));
          fa_valid <= want(mode[P_FA]);
        end
        fa_req <= next;
      end
      if (!fb_valid || fb_ready) begin
        if (sweep_on) begin
          next.addr = sweep_addr(1, fetch_sent[1]);
          next.stride = addr_t'(sweep_stride);
          next.rows_log2 = ROWS_LOG2_W'(sweep_rows_log2);
          fb_valid <= fetch_sent[1] < fetch_limit;
        end else begin
          next.addr = read_addr();
          next.stride = addr_t'($urandom_range(1, 80));
          next.rows_log2 = ROWS_LOG2_W'($urandom_range(4));
          fb_valid <= want(mode[P_FB]);
        end
        fb_req <= next;
      end
    end
  end

  // Writeback, DMA and vector drivers, directed requests first. Banks take
  // write data as they grant each word, before the request is accepted, so a
  // write counts as in flight from the cycle it is first presented.
  bit write_presented[NUM_PORTS];
  bit wb_preload;
  int wb_same_bank;
  int preload_next;

  always @(posedge clk) begin
    if (!rst_n) begin
      wb_valid <= 1'b0;
      dr_valid <= 1'b0;
      dw_valid <= 1'b0;
      vp_valid <= 1'b0;
      write_presented = '{default: 1'b0};
    end else begin
      request_t request;

      if (wb_valid && !write_presented[P_WB]) begin
        request.write = 1'b1;
        request.words = WBW;
        for (int word = 0; word < WBW; word++) begin
          request.addr[word] = wb_addr[word];
          request.en[word]   = wb_en[word];
          request.data[word] = wb_data[word];
        end
        accept_request(P_WB, request);
        write_presented[P_WB] = 1'b1;
        if (shares_bank(request)) wb_same_bank++;
      end
      if (wb_valid && wb_ready) begin
        write_presented[P_WB] = 1'b0;
      end
      if (!wb_valid || wb_ready) begin
        if (directed[P_WB].size() != 0) begin
          request = directed[P_WB].pop_front();
          wb_valid <= 1'b1;
          for (int word = 0; word < WBW; word++) begin
            wb_addr[word] <= request.addr[word];
            wb_en[word]   <= request.en[word];
            wb_data[word] <= request.data[word];
          end
        end else begin
          if (wb_preload) begin
            wb_valid <= preload_next < MEM_WORDS;
            for (int word = 0; word < WBW; word++) begin
              wb_addr[word] <= addr_t'(preload_next + word);
            end
            wb_en <= '1;
            preload_next = preload_next + WBW;
          end else begin
            wb_valid <= want(mode[P_WB]);
            wb_addr  <= segment_addr();
            for (int word = 0; word < WBW; word++) begin
              wb_en[word] <= $urandom_range(3) != 0;
            end
          end
          for (int word = 0; word < WBW; word++) begin
            wb_data[word] <= random_word();
          end
        end
      end

      if (dr_valid && dr_ready) begin
        request.write = 1'b0;
        request.words = DW;
        for (int word = 0; word < DW; word++) begin
          request.addr[word] = dr_addr[word];
          request.en[word]   = dr_en[word];
        end
        accept_request(P_DR, request);
      end
      if (!dr_valid || dr_ready) begin
        if (directed[P_DR].size() != 0) begin
          request = directed[P_DR].pop_front();
          dr_valid <= 1'b1;
          for (int word = 0; word < DW; word++) begin
            dr_addr[word] <= request.addr[word];
            dr_en[word]   <= request.en[word];
          end
        end else begin
          dr_valid <= want(mode[P_DR]);
          for (int word = 0; word < DW; word++) begin
            dr_addr[word] <= read_addr();
            dr_en[word]   <= $urandom_range(7) != 0;
          end
        end
      end

      if (dw_valid && !write_presented[P_DW]) begin
        request.write = 1'b1;
        request.words = DW;
        for (int word = 0; word < DW; word++) begin
          request.addr[word] = dw_addr[word];
          request.en[word]   = dw_en[word];
          request.data[word] = dw_data[word];
        end
        accept_request(P_DW, request);
        write_presented[P_DW] = 1'b1;
      end
      if (dw_valid && dw_ready) begin
        write_presented[P_DW] = 1'b0;
      end
      if (!dw_valid || dw_ready) begin
        if (directed[P_DW].size() != 0) begin
          request = directed[P_DW].pop_front();
          dw_valid <= 1'b1;
          for (int word = 0; word < DW; word++) begin
            dw_addr[word] <= request.addr[word];
            dw_en[word]   <= request.en[word];
            dw_data[word] <= request.data[word];
          end
        end else begin
          addr_t base;
          base = writer_addr(P_DW, 4);
          dw_valid   <= want(mode[P_DW]);
          dw_addr[0] <= base;
          dw_addr[1] <= ($urandom_range(1) != 0) ? base + 1 : base;
          for (int word = 0; word < DW; word++) begin
            dw_en[word]   <= $urandom_range(7) != 0;
            dw_data[word] <= random_word();
          end
        end
      end

      if (vp_valid && ((vp_write && !write_presented[P_VP]) || (!vp_write && vp_ready))) begin
        request.write = vp_write;
        request.words = VW;
        for (int word = 0; word < VW; word++) begin
          request.addr[word] = vp_addr[word];
          request.en[word]   = vp_en[word];
          request.data[word] = vp_data[word];
        end
        accept_request(P_VP, request);
        write_presented[P_VP] = vp_write;
      end
      if (vp_valid && vp_ready) begin
        write_presented[P_VP] = 1'b0;
      end
      if (!vp_valid || vp_ready) begin
        if (directed[P_VP].size() != 0) begin
          request = directed[P_VP].pop_front();
          vp_valid <= 1'b1;
          vp_write <= request.write;
          for (int word = 0; word < VW; word++) begin
            vp_addr[word] <= request.addr[word];
            vp_en[word]   <= request.en[word];
            vp_data[word] <= request.data[word];
          end
        end else begin
          logic write;
          write = 1'($urandom_range(1));
          vp_valid <= want(mode[P_VP]);
          vp_write <= write;
          for (int word = 0; word < VW; word++) begin
            vp_addr[word] <= write ? writer_addr(P_VP, 1) : read_addr();
            vp_en[word]   <= $urandom_range(7) != 0;
            vp_data[word] <= random_word();
          end
        end
      end
    end
  end

  // Idle check: nothing outstanding anywhere
  function automatic bit all_idle();
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (pending[port].size() != 0) return 1'b0;
    end
    return !(fa_valid || fb_valid || wb_valid || dr_valid || dw_valid || vp_valid);
  endfunction

  task automatic drain(int limit);
    int waited;
    waited = 0;
    while (!all_idle() && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (!all_idle()) begin
      fail("requests still outstanding after the drain limit");
    end
    repeat (4) @(posedge clk);
    if (!fetch_idle) begin
      fail("fetch ports not idle after the drain");
    end
  endtask

  task automatic set_modes(mode_e value);
    for (int port = 0; port < NUM_PORTS; port++) mode[port] = value;
  endtask

  function automatic bit directed_empty();
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (directed[port].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic run_directed(int limit);
    while (!directed_empty()) @(posedge clk);
    @(posedge clk);
    drain(limit);
  endtask

  function automatic request_t make_request(bit write, int words, addr_t base, word_t value);
    request_t request;
    request.write = write;
    request.words = words;
    for (int word = 0; word < words; word++) begin
      request.addr[word] = base + addr_t'(word);
      request.en[word]   = 1'b1;
      request.data[word] = value ^ word_t'(word);
    end
    return request;
  endfunction

  // Reads of a range through the DMA port, checked against the reference
  task automatic read_back(addr_t low, int count);
    set_modes(MODE_IDLE);
    drain(2000);
    for (int offset = 0; offset < count; offset += DW) begin
      directed[P_DR].push_back(make_request(1'b0, DW, low + addr_t'(offset), '0));
    end
    run_directed(5000);
  endtask

  // Directed: a writeback with every other enable off, then read back
  task automatic directed_enables();
    word_t old_value[WBW];
    request_t request;
    addr_t base;
    set_modes(MODE_IDLE);
    drain(2000);
    base = addr_t'(WBW * 5);
    for (int word = 0; word < WBW; word++) old_value[word] = ref_mem[index_of(base+addr_t'(word))];
    request = make_request(1'b1, WBW, base, '1);
    for (int word = 0; word < WBW; word++) request.en[word] = !word[0];
    directed[P_WB].push_back(request);
    run_directed(2000);
    for (int word = 0; word < WBW; word++) begin
      if (word[0] && ref_mem[index_of(base+addr_t'(word))] !== old_value[word]) begin
        fail($sformatf("reference changed at disabled word %0d", word));
      end
    end
    read_back(base, WBW);
  endtask

  // Directed: a writeback whose words all fall on one bank, highest word
  // first in address order, then read back
  task automatic directed_same_bank();
    request_t request;
    addr_t candidate;
    logic [fnp_umem_pkg::HASH_BANK_BITS-1:0] target;
    int found;
    set_modes(MODE_IDLE);
    drain(2000);
    candidate = addr_t'(MEM_WORDS / 8 + 3);
    target = fnp_umem_pkg::bank_of(candidate, BANK_LOG2, $clog2(BANK_WORDS));
    request = make_request(1'b1, WBW, candidate, word_t'(64'h5a5a_0000_1234_0000));
    found = 0;
    while (found < WBW) begin
      if (fnp_umem_pkg::bank_of(candidate, BANK_LOG2, $clog2(BANK_WORDS)) == target) begin
        request.addr[WBW-1-found] = candidate;
        found++;
      end
      candidate++;
    end
    directed[P_WB].push_back(request);
    run_directed(2000);
    read_back(request.addr[WBW-1], int'(request.addr[0]) - int'(request.addr[WBW-1]) + 1);
  endtask

  // Read latency of an idle memory, request to data
  task automatic measure_read_latency();
    set_modes(MODE_IDLE);
    drain(2000);
    directed[P_DR].push_back(make_request(1'b0, DW, addr_t'(3), '0));
    run_directed(100);
    read_latency = last_latency[P_DR];
    $display("read latency, request to data: %0d cycles (package UMEM_READ_LATENCY %0d)",
             read_latency, UMEM_READ_LATENCY);
    if ($test$plusargs("check_latency") && read_latency != int'(UMEM_READ_LATENCY)) begin
      fail($sformatf(
           "read latency %0d differs from UMEM_READ_LATENCY %0d", read_latency, UMEM_READ_LATENCY));
    end
  endtask

  // Abort: a write accepted in the cycle before abort rises must not land
  task automatic directed_abort();
    addr_t base;
    word_t prior[DW];
    set_modes(MODE_IDLE);
    drain(2000);
    base = addr_t'(MEM_WORDS / 4 + 64);
    for (int word = 0; word < DW; word++) prior[word] = ref_mem[index_of(base+addr_t'(word))];
    abort_seen = 1'b1;
    directed[P_DW].push_back(make_request(1'b1, DW, base, '0));
    while (!(dw_valid && dw_ready)) @(posedge clk);
    abort <= 1'b1;
    @(posedge clk);
    drain(2000);
    abort <= 1'b0;
    @(posedge clk);
    abort_seen = 1'b0;
    read_back(base, DW);
    for (int word = 0; word < DW; word++) begin
      if (ref_mem[index_of(base+addr_t'(word))] !== prior[word]) begin
        fail("reference changed by an aborted write");
      end
    end
  endtask

  // Reuse across abort: a stride-1 walk of fetch A with abort high while
  // two reusing blocks are outstanding, then a restart that would reuse the
  // last accepted block. The restart must read its words again.
  function automatic fetch_req_t walk_block(addr_t base, int step);
    fetch_req_t block;
    block.addr = base + addr_t'(step * ((BW >= 4) ? BW / 4 : 1));
    block.stride = addr_t'(1);
    block.rows_log2 = '0;
    return block;
  endfunction

  task automatic directed_reuse_abort();
    addr_t base;
    int reused_start;
    set_modes(MODE_IDLE);
    drain(2000);
    base = addr_t'(MEM_WORDS / 2 - 8);
    directed_fetch.push_back(walk_block(base, 0));
    while (directed_fetch.size() != 0) @(posedge clk);
    drain(2000);
    reused_start = reused_blocks;
    directed_fetch.push_back(walk_block(base, 1));
    directed_fetch.push_back(walk_block(base, 2));
    while (directed_fetch.size() != 0) @(posedge clk);
    @(posedge clk);
    abort <= 1'b1;
    repeat (2) @(posedge clk);
    abort <= 1'b0;
    drain(2000);
    if (reused_blocks - reused_start != 2) begin
      fail($sformatf("abort case reused %0d of 2 walk blocks", reused_blocks - reused_start));
    end
    reused_start = reused_blocks;
    directed_fetch.push_back(walk_block(base, 3));
    while (directed_fetch.size() != 0) @(posedge clk);
    drain(2000);
    if (reused_blocks != reused_start) begin
      fail("first block after abort reused a block from before the abort");
    end
  endtask

  // Vector write then read of the same words, in port order
  localparam word_t VECTOR_PATTERN = 128'hFEED_F00D_0000_0000_0000_0000_1234_5678;
  bit vector_read_back;

  task automatic directed_vector_order();
    addr_t base;
    set_modes(MODE_IDLE);
    drain(2000);
    base = addr_t'(MEM_WORDS / 4 + MEM_WORDS / 8 + 16);
    directed[P_VP].push_back(make_request(1'b1, VW, base, VECTOR_PATTERN));
    directed[P_VP].push_back(make_request(1'b0, VW, base, '0));
    vector_read_back = 1'b1;
    run_directed(2000);
    vector_read_back = 1'b0;
  endtask

  // The read behind a write of the same port must see the write
  always @(posedge clk) begin
    if (vector_read_back && vp_data_valid) begin
      for (int word = 0; word < VW; word++) begin
        if (vp_rdata[word] !== (VECTOR_PATTERN ^ word_t'(word))) begin
          fail($sformatf("vector read behind its own write saw %h", vp_rdata[word]));
        end
      end
    end
  end

  // Vector port rate: alternating 8-word reads and writes at distinct
  // addresses, one access a cycle where the banks allow it
  localparam int VECTOR_PAIRS = 256;
  localparam real VECTOR_MIN_RATE = 0.95;
  localparam real VECTOR_SMALL_RATE = 0.75;
  int vector_accepted;
  longint vector_first;
  longint vector_last;

  always @(posedge clk) begin
    if (rst_n && vp_valid && vp_ready) begin
      if (vector_accepted == 0) vector_first = cycle;
      vector_last = cycle;
      vector_accepted++;
    end
  end

  task automatic directed_vector_rate();
    addr_t read_base;
    addr_t write_base;
    real   rate;
    real   target;
    set_modes(MODE_IDLE);
    drain(2000);
    read_base  = addr_t'(MEM_WORDS / 8);
    write_base = addr_t'(MEM_WORDS / 8 + VW * VECTOR_PAIRS);
    for (int pair = 0; pair < VECTOR_PAIRS; pair++) begin
      directed[P_VP].push_back(make_request(1'b0, VW, read_base + addr_t'(VW * pair), '0));
      directed[P_VP].push_back(make_request(1'b1, VW, write_base + addr_t'(VW * pair), random_word()
                               ));
    end
    vector_accepted = 0;
    run_directed(20000);
    rate = real'(vector_accepted) / real'(vector_last - vector_first + 1);
    // A build with fewer banks than vector words is bank-bound, and there we
    // ask for three quarters of the bank rate
    if (NUM_BANKS >= VW) begin
      target = VECTOR_MIN_RATE;
    end else begin
      target = VECTOR_SMALL_RATE * real'(NUM_BANKS) / real'(VW);
    end
    $display("vector rate: %0d accesses in %0d cycles, %0.3f a cycle (at least %0.3f)",
             vector_accepted, vector_last - vector_first + 1, rate, target);
    if (vector_accepted != 2 * VECTOR_PAIRS || rate < target) begin
      fail($sformatf("vector port took %0.3f accesses a cycle", rate));
    end
  endtask

  // In place: a vector read then a write of the same words, back to back.
  // The read must return the words from before the write.
  word_t inplace_old[VW];
  bit inplace_check;
  int inplace_seen;

  always @(posedge clk) begin
    if (inplace_check && vp_data_valid) begin
      inplace_seen++;
      for (int word = 0; word < VW; word++) begin
        if (vp_rdata[word] !== inplace_old[word]) begin
          fail($sformatf(
               "in-place vector read saw %h, expected %h", vp_rdata[word], inplace_old[word]));
        end
      end
    end
  end

  task automatic directed_vector_inplace();
    addr_t base;
    set_modes(MODE_IDLE);
    drain(2000);
    base = addr_t'(MEM_WORDS / 8 + 3);
    for (int word = 0; word < VW; word++) inplace_old[word] = ref_mem[index_of(base+addr_t'(word))];
    directed[P_VP].push_back(make_request(1'b0, VW, base, '0));
    directed[P_VP].push_back(make_request(1'b1, VW, base, ~VECTOR_PATTERN));
    inplace_seen  = 0;
    inplace_check = 1'b1;
    run_directed(2000);
    inplace_check = 1'b0;
    if (inplace_seen != 1) begin
      fail($sformatf("in-place case returned %0d vector reads", inplace_seen));
    end
    read_back(base, VW);
  endtask

  // Stride sweep: both fetch ports stream one block a cycle
  int sweep_stall[64][5];
  int sweep_worst;
  int sweep_blocks;
  int sweep_first_stride;
  int sweep_last_stride;
  int sweep_b_offset;
  bit sweep_unjudged;

  // Each case is also printed as a METRIC line. With +sweep_unjudged the 3%
  // figure is left to the checker of the test, so that a missed figure and a
  // failed data check give different results.
  task automatic stride_sweep();
    int failures;
    set_modes(MODE_IDLE);
    drain(2000);
    failures = 0;
    $display("stride sweep, stall cycles for %0d blocks on each fetch port, B %0d words past a",
             sweep_blocks, sweep_b_offset);
    $display("32-word boundary, shapes R = 1 2 4 8 16");
    for (int stride = sweep_first_stride; stride <= sweep_last_stride; stride++) begin
      string line;
      line = $sformatf("stride %2d:", stride);
      for (int rows_log2 = 0; rows_log2 < 5; rows_log2++) begin
        longint start;
        int stall;
        sweep_stride = stride;
        sweep_rows_log2 = rows_log2;
        sweep_base[0] = addr_t'(0);
        sweep_base[1] = addr_t'(MEM_WORDS / 4 + sweep_b_offset);
        @(negedge clk);
        fetch_limit = sweep_blocks;
        fetch_sent[0] = 0;
        fetch_sent[1] = 0;
        sweep_on = 1'b1;
        while (!(fa_valid || fb_valid)) @(posedge clk);
        start = cycle;
        while (fetch_sent[0] < sweep_blocks || fetch_sent[1] < sweep_blocks) @(posedge clk);
        stall = int'(cycle - start) - sweep_blocks;
        sweep_stall[stride-1][rows_log2] = stall;
        if (stall > sweep_worst) sweep_worst = stall;
        if (stall * 100 > 3 * sweep_blocks) failures++;
        line = {line, $sformatf(" %4d", stall)};
        $display("METRIC sweep_s%02d_r%0d_stall %0d", stride, 1 << rows_log2, stall);
        drain(5000);
        sweep_on = 1'b0;
      end
      $display("%s", line);
    end
    $display("stride sweep: worst %0d stall cycles in %0d blocks, %0d cases above 3%%",
             sweep_worst, sweep_blocks, failures);
    $display("METRIC sweep_blocks %0d", sweep_blocks);
    $display("METRIC sweep_cases %0d", (sweep_last_stride - sweep_first_stride + 1) * 5);
    if (failures != 0 && !sweep_unjudged) begin
      fail($sformatf("%0d stride and shape cases stall more than 3%% of fetch cycles", failures));
    end
  endtask

  // Conflict outputs seen during the traffic
  int conflict_cycles[2];
  int dma_loss_cycles[2];
  always @(posedge clk) begin
    if (rst_n) begin
      conflict_cycles[0] += int'(fa_conflict);
      conflict_cycles[1] += int'(fb_conflict);
      dma_loss_cycles[0] += int'(fa_dma_loss);
      dma_loss_cycles[1] += int'(fb_dma_loss);
    end
  end

  initial begin
    int words_per_port[NUM_PORTS];
    bit run_sweep;
    words_per_port = '{BW, BW, WBW, DW, DW, VW};
    for (int port = 0; port < NUM_PORTS; port++) begin
      int track;
      track = (port == P_FA || port == P_FB) ? FETCH_TRACK : NARROW_TRACK;
      bound[port] = track * (words_per_port[port] * NUM_PORTS + HEAD_SLACK) + PIPE_CYCLES;
      max_latency[port] = 0;
      completed[port] = 0;
      mode[port] = MODE_IDLE;
    end
    run_sweep = !$test$plusargs("no_sweep");
    if (!$value$plusargs("sweep_blocks=%d", sweep_blocks)) sweep_blocks = 256;
    if (!$value$plusargs("sweep_first=%d", sweep_first_stride)) sweep_first_stride = 1;
    if (!$value$plusargs("sweep_last=%d", sweep_last_stride)) sweep_last_stride = 64;
    if (!$value$plusargs("sweep_b_offset=%d", sweep_b_offset)) sweep_b_offset = 0;
    sweep_unjudged = $test$plusargs("sweep_unjudged");
    for (int index = 0; index < MEM_WORDS; index++) begin
      inflight[index]   = 0;
      generation[index] = 0;
    end
    errors = 0;
    wb_same_bank = 0;
    abort = 1'b0;
    abort_seen = 1'b0;
    sweep_on = 1'b0;
    wb_preload = 1'b0;
    preload_next = 0;
    measure_latency = 1'b0;
    vector_read_back = 1'b0;
    inplace_check = 1'b0;
    vector_accepted = 0;
    fetch_limit = 0;
    sweep_worst = 0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Whole memory through the writeback port
    wb_preload = 1'b1;
    while (preload_next < MEM_WORDS) @(posedge clk);
    @(posedge clk);
    wb_preload = 1'b0;
    drain(5000);
    $display("preload done at cycle %0d", cycle);

    measure_read_latency();

    // Random traffic on every port
    set_modes(MODE_RANDOM);
    repeat (RANDOM_CYCLES) @(posedge clk);
    set_modes(MODE_IDLE);
    drain(5000);
    $display("random traffic: %0d words checked, %0d skipped as racing a write", checked_words,
             unchecked_words);

    // Every port at full load, measuring the wait
    measure_latency = 1'b1;
    set_modes(MODE_FULL);
    repeat (LOAD_CYCLES) @(posedge clk);
    set_modes(MODE_IDLE);
    drain(5000);
    measure_latency = 1'b0;
    $display("full load, completed requests and longest wait (cycles) against the bound:");
    for (int port = 0; port < NUM_PORTS; port++) begin
      $display("  port %0d: %0d requests, longest %0d, bound %0d", port, completed[port],
               max_latency[port], bound[port]);
    end
    $display("conflict cycles A %0d B %0d, DMA loss cycles A %0d B %0d", conflict_cycles[0],
             conflict_cycles[1], dma_loss_cycles[0], dma_loss_cycles[1]);
    if (LOAD_CYCLES >= 1000 && (dma_loss_cycles[0] == 0 || conflict_cycles[0] == 0)) begin
      fail("full load showed no fetch conflict or DMA loss");
    end

    directed_enables();
    directed_same_bank();
    directed_vector_order();
    directed_abort();
    directed_reuse_abort();
    directed_vector_rate();
    directed_vector_inplace();

    if (run_sweep) begin
      stride_sweep();
    end

    if (!$value$plusargs("min_words=%d", min_words)) begin
      min_words = 1000;
    end
    $display("%0d writeback requests with two words on one bank", wb_same_bank);
    $display("%0d writeback requests finished over a fetch head at the same bank",
             wb_finish_over_fetch);
    if (wb_finish_over_fetch == 0) begin
      fail("no writeback request finished over a fetch head");
    end
    if (wb_same_bank == 0) begin
      fail("no writeback request put two words on one bank");
    end
    $display("%0d words checked in all, %0d errors", checked_words, errors);
    if (errors == 0 && checked_words >= min_words) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

  // Watchdog
  initial begin
    #(2 * 64'd20_000_000);
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
