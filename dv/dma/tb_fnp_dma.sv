// Unit testbench of fnp_dma against behavioral AXI and unified memories
//
// The case folder holds the command list and the memory images written by
// the reference generator. Phases run one after the other. Inside a phase
// the load, store and fetch streams run at the same time, and a phase marked
// X is cut short by an abort or a reset, as +mode= selects. With
// +mode=abort_error the abort is timed against the phase's one error response.
module tb_fnp_dma;

  import fnp_pkg::*;

  localparam longint WATCHDOG_CYCLES = 2_000_000;
  localparam longint QUIET_LIMIT = 2000;
  localparam longint FIRST_AR_LIMIT = 3;
  localparam int TAGS = 1 << SB_TAG_W;

  logic clk;
  logic rst_n;
  longint cycle;

  // DUT ports
  logic [3:0] awid;
  dram_addr_t awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic awvalid;
  logic awready;
  logic [255:0] wdata;
  logic [31:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [3:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [3:0] arid;
  dram_addr_t araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic arvalid;
  logic arready;
  logic [3:0] rid;
  logic [255:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;

  logic fetch_valid;
  dram_addr_t fetch_addr;
  logic [2:0] fetch_count;
  logic fetch_ready;
  logic fetch_data_valid;
  logic [255:0] fetch_data;
  logic [1:0] fetch_data_resp;
  logic fetch_data_last;
  logic fetch_data_ready;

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
  logic err;
  logic [1:0] err_resp;
  cmd_index_t err_index;

  logic uw_valid;
  logic [1:0][UMEM_ADDR_W-1:0] uw_addr;
  logic [1:0] uw_en;
  logic [1:0][UMEM_WORD_W-1:0] uw_data;
  logic uw_ready;
  logic uw_done;
  logic ur_valid;
  logic [1:0][UMEM_ADDR_W-1:0] ur_addr;
  logic [1:0] ur_en;
  logic ur_ready;
  logic ur_data_valid;
  logic [1:0][UMEM_WORD_W-1:0] ur_data;

  logic abort;
  logic quiet;

  // Test controls
  int stall_percent;
  bit interleave;
  bit beat_resp;
  int umem_stall_percent;
  int fetch_stall_percent;
  int hold_every;
  int hold_cycles;
  logic [39:0] slverr_low;
  logic [39:0] slverr_high;
  logic [39:0] decerr_low;
  logic [39:0] decerr_high;
  bit hold_errors;
  bit errors_held;
  int reads_outstanding;
  int writes_outstanding;
  int memory_errors;
  int umem_errors;

  fnp_dma u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .o_awid            (awid),
      .o_awaddr          (awaddr),
      .o_awlen           (awlen),
      .o_awsize          (awsize),
      .o_awburst         (awburst),
      .o_awcache         (awcache),
      .o_awprot          (awprot),
      .o_awvalid         (awvalid),
      .i_awready         (awready),
      .o_wdata           (wdata),
      .o_wstrb           (wstrb),
      .o_wlast           (wlast),
      .o_wvalid          (wvalid),
      .i_wready          (wready),
      .i_bid             (bid),
      .i_bresp           (bresp),
      .i_bvalid          (bvalid),
      .o_bready          (bready),
      .o_arid            (arid),
      .o_araddr          (araddr),
      .o_arlen           (arlen),
      .o_arsize          (arsize),
      .o_arburst         (arburst),
      .o_arcache         (arcache),
      .o_arprot          (arprot),
      .o_arvalid         (arvalid),
      .i_arready         (arready),
      .i_rid             (rid),
      .i_rdata           (rdata),
      .i_rresp           (rresp),
      .i_rlast           (rlast),
      .i_rvalid          (rvalid),
      .o_rready          (rready),
      .i_fetch_valid     (fetch_valid),
      .i_fetch_addr      (fetch_addr),
      .i_fetch_count     (fetch_count),
      .o_fetch_ready     (fetch_ready),
      .o_fetch_data_valid(fetch_data_valid),
      .o_fetch_data      (fetch_data),
      .o_fetch_data_resp (fetch_data_resp),
      .o_fetch_data_last (fetch_data_last),
      .i_fetch_data_ready(fetch_data_ready),
      .i_load_valid      (load_valid),
      .i_load_cmd        (load_cmd),
      .o_load_ready      (load_ready),
      .i_store_valid     (store_valid),
      .i_store_cmd       (store_cmd),
      .o_store_ready     (store_ready),
      .o_load_done       (load_done),
      .o_load_done_tag   (load_done_tag),
      .o_store_done      (store_done),
      .o_store_done_tag  (store_done_tag),
      .o_err             (err),
      .o_err_resp        (err_resp),
      .o_err_index       (err_index),
      .o_uw_valid        (uw_valid),
      .o_uw_addr         (uw_addr),
      .o_uw_en           (uw_en),
      .o_uw_data         (uw_data),
      .i_uw_ready        (uw_ready),
      .i_uw_done         (uw_done),
      .o_ur_valid        (ur_valid),
      .o_ur_addr         (ur_addr),
      .o_ur_en           (ur_en),
      .i_ur_ready        (ur_ready),
      .i_ur_data_valid   (ur_data_valid),
      .i_ur_data         (ur_data),
      .i_abort           (abort),
      .o_quiet           (quiet)
  );

  tb_dma_axi_mem u_mem (
      .clk               (clk),
      .rst_n             (rst_n),
      .awid              (awid),
      .awaddr            (awaddr),
      .awlen             (awlen),
      .awsize            (awsize),
      .awburst           (awburst),
      .awcache           (awcache),
      .awprot            (awprot),
      .awvalid           (awvalid),
      .awready           (awready),
      .wdata             (wdata),
      .wstrb             (wstrb),
      .wlast             (wlast),
      .wvalid            (wvalid),
      .wready            (wready),
      .bid               (bid),
      .bresp             (bresp),
      .bvalid            (bvalid),
      .bready            (bready),
      .arid              (arid),
      .araddr            (araddr),
      .arlen             (arlen),
      .arsize            (arsize),
      .arburst           (arburst),
      .arcache           (arcache),
      .arprot            (arprot),
      .arvalid           (arvalid),
      .arready           (arready),
      .rid               (rid),
      .rdata             (rdata),
      .rresp             (rresp),
      .rlast             (rlast),
      .rvalid            (rvalid),
      .rready            (rready),
      .stall_percent     (stall_percent),
      .interleave        (interleave),
      .beat_resp         (beat_resp),
      .hold_every        (hold_every),
      .hold_cycles       (hold_cycles),
      .slverr_low        (slverr_low),
      .slverr_high       (slverr_high),
      .decerr_low        (decerr_low),
      .decerr_high       (decerr_high),
      .hold_errors       (hold_errors),
      .errors_held       (errors_held),
      .reads_outstanding (reads_outstanding),
      .writes_outstanding(writes_outstanding),
      .errors            (memory_errors)
  );

  tb_dma_umem u_umem (
      .clk          (clk),
      .rst_n        (rst_n),
      .abort        (abort),
      .uw_valid     (uw_valid),
      .uw_addr      (uw_addr),
      .uw_en        (uw_en),
      .uw_data      (uw_data),
      .uw_ready     (uw_ready),
      .uw_done      (uw_done),
      .ur_valid     (ur_valid),
      .ur_addr      (ur_addr),
      .ur_en        (ur_en),
      .ur_ready     (ur_ready),
      .ur_data_valid(ur_data_valid),
      .ur_data      (ur_data),
      .stall_percent(umem_stall_percent),
      .errors       (umem_errors)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // Command list
  typedef struct {
    byte        kind;
    int         phase;
    dma_cmd_t   cmd;
    dram_addr_t fetch_addr;
    int         fetch_count;
    longint     bytes;
  } item_t;

  typedef struct {
    sb_tag_t tag;
    cmd_index_t index;
  } flight_t;

  typedef struct {
    dram_addr_t addr;
    int count;
  } fetch_t;

  item_t items[$];
  bit phase_interrupted[$];
  bit phase_measured[int];
  string trigger_channel[int];
  int trigger_delay[int];
  int phases;
  string cases;
  string mode;
  int failures;

  task automatic fail(string message);
    failures++;
    $display("ERROR: %s", message);
  endtask

  task automatic read_commands(string path);
    int fd;
    string line;
    string kind;
    item_t item;
    logic [39:0] window[4];
    logic [31:0] index;
    logic [39:0] dram;
    logic [15:0] umem;
    int row_bytes;
    int counts[3];
    logic [15:0] umem_strides[3];
    logic [31:0] dram_strides[3];
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "TEST FAILED: cannot open %s", path);
    end
    phases = 0;
    while ($fgets(
        line, fd
    ) != 0) begin
      if ($sscanf(line, "%s", kind) != 1) begin
        continue;
      end
      item = '{
          kind: kind[0],
          phase: phases,
          cmd: '0,
          fetch_addr: '0,
          fetch_count: 0,
          bytes: 0
      };
      case (kind)
        "E": begin
          if ($sscanf(
                  line, "%s %h %h %h %h", kind, window[0], window[1], window[2], window[3]
              ) != 5) begin
            $fatal(1, "TEST FAILED: unparsed line %s", line);
          end
          slverr_low  = window[0];
          slverr_high = window[1];
          decerr_low  = window[2];
          decerr_high = window[3];
        end
        "L", "S": begin
          if ($sscanf(
                  line,
                  "%s %h %h %h %d %d %d %d %h %h %h %h %h %h",
                  kind,
                  index,
                  dram,
                  umem,
                  row_bytes,
                  counts[0],
                  counts[1],
                  counts[2],
                  umem_strides[0],
                  umem_strides[1],
                  umem_strides[2],
                  dram_strides[0],
                  dram_strides[1],
                  dram_strides[2]
              ) != 14) begin
            $fatal(1, "TEST FAILED: unparsed line %s", line);
          end
          item.cmd.index = index;
          item.cmd.xfer.dram_addr = dram;
          item.cmd.xfer.umem_addr = umem;
          item.cmd.xfer.row_bytes = DMA_ROW_BYTES_W'(row_bytes);
          for (int dim = 0; dim < 3; dim++) begin
            item.cmd.xfer.count[dim] = DMA_COUNT_W'(counts[dim]);
            item.cmd.xfer.umem_stride[dim] = umem_strides[dim];
            item.cmd.xfer.dram_stride[dim] = dram_strides[dim];
          end
          item.bytes = longint'(row_bytes) * counts[0] * counts[1] * counts[2];
          items.push_back(item);
        end
        "F": begin
          if ($sscanf(line, "%s %h %d", kind, item.fetch_addr, item.fetch_count) != 3) begin
            $fatal(1, "TEST FAILED: unparsed line %s", line);
          end
          items.push_back(item);
        end
        "M": phase_measured[phases] = 1'b1;
        "T": begin
          string channel;
          int delay;
          if ($sscanf(
                  line, "%s %s %d", kind, channel, delay
              ) != 3 || !(channel inside {"R", "B"})) begin
            $fatal(1, "TEST FAILED: unparsed line %s", line);
          end
          trigger_channel[phases] = channel;
          trigger_delay[phases]   = delay;
        end
        "P", "X": begin
          phase_interrupted.push_back(kind == "X");
          phases++;
        end
        default: $fatal(1, "TEST FAILED: unparsed line %s", line);
      endcase
    end
    $fclose(fd);
  endtask

  // Tags and commands in flight
  bit tag_busy[TAGS];
  flight_t loads_in_flight[$];
  flight_t stores_in_flight[$];
  fetch_t fetches_expected[$];
  int fetch_beat;
  bit stop_issue;
  longint phase_first_load;
  longint phase_last_load;
  longint phase_first_store;
  longint phase_last_store;
  int loads_done;
  int stores_done;
  int errors_seen[$];
  cmd_index_t error_index_seen[$];
  int fetch_errors_seen[$];
  dram_addr_t fetch_error_addr_seen[$];
  logic [1:0] fetch_first_resp;

  task automatic take_tag(output sb_tag_t tag);
    forever begin
      for (int t = 0; t < TAGS; t++) begin
        if (!tag_busy[t]) begin
          tag_busy[t] = 1'b1;
          tag = sb_tag_t'(t);
          return;
        end
      end
      @(negedge clk);
    end
  endtask

  task automatic drive_loads(int phase);
    foreach (items[i]) begin
      if (items[i].phase == phase && items[i].kind == "L" && !stop_issue) begin
        sb_tag_t  tag;
        dma_cmd_t cmd;
        take_tag(tag);
        cmd = items[i].cmd;
        cmd.tag = tag;
        @(negedge clk);
        load_cmd   = cmd;
        load_valid = 1'b1;
        while (!load_ready && !stop_issue) begin
          @(negedge clk);
        end
        if (!stop_issue) begin
          loads_in_flight.push_back('{tag: tag, index: cmd.index});
          if (phase_first_load < 0) begin
            phase_first_load = cycle;
          end
        end
        @(negedge clk);
        load_valid = 1'b0;
      end
    end
  endtask

  task automatic drive_stores(int phase);
    foreach (items[i]) begin
      if (items[i].phase == phase && items[i].kind == "S" && !stop_issue) begin
        sb_tag_t  tag;
        dma_cmd_t cmd;
        take_tag(tag);
        cmd = items[i].cmd;
        cmd.tag = tag;
        @(negedge clk);
        store_cmd   = cmd;
        store_valid = 1'b1;
        while (!store_ready && !stop_issue) begin
          @(negedge clk);
        end
        if (!stop_issue) begin
          stores_in_flight.push_back('{tag: tag, index: cmd.index});
          if (phase_first_store < 0) begin
            phase_first_store = cycle;
          end
        end
        @(negedge clk);
        store_valid = 1'b0;
      end
    end
  endtask

  task automatic drive_fetches(int phase);
    foreach (items[i]) begin
      if (items[i].phase == phase && items[i].kind == "F" && !stop_issue) begin
        repeat ($urandom_range(40)) @(negedge clk);
        @(negedge clk);
        fetch_addr  = items[i].fetch_addr;
        fetch_count = 3'(items[i].fetch_count);
        fetch_valid = 1'b1;
        while (!fetch_ready && !stop_issue) begin
          @(negedge clk);
        end
        if (!stop_issue) begin
          fetches_expected.push_back('{addr: items[i].fetch_addr, count: items[i].fetch_count});
        end
        @(negedge clk);
        fetch_valid = 1'b0;
      end
    end
  endtask

  task automatic wait_idle();
    while (loads_in_flight.size() != 0 || stores_in_flight.size() != 0 ||
           fetches_expected.size() != 0) begin
      @(negedge clk);
    end
  endtask

  task automatic forget_in_flight();
    loads_in_flight.delete();
    stores_in_flight.delete();
    fetches_expected.delete();
    fetch_beat = 0;
    fetch_first_resp = 2'b00;
    for (int t = 0; t < TAGS; t++) begin
      tag_busy[t] = 1'b0;
    end
  endtask

  // Completion, error and fetch monitors
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "TEST FAILED: watchdog after %0d cycles", cycle);
    end
    fetch_data_ready <= int'($urandom_range(99)) >= fetch_stall_percent;

    if (rst_n) begin
      if (load_done) begin
        if (loads_in_flight.size() == 0) begin
          fail($sformatf("load done with tag %0d and no load in flight", load_done_tag));
        end else begin
          flight_t head;
          head = loads_in_flight.pop_front();
          if (head.tag != load_done_tag) begin
            fail($sformatf("load done tag %0d, expected %0d", load_done_tag, head.tag));
          end
          tag_busy[head.tag] = 1'b0;
          phase_last_load = cycle;
          loads_done++;
        end
      end
      if (store_done) begin
        if (stores_in_flight.size() == 0) begin
          fail($sformatf("store done with tag %0d and no store in flight", store_done_tag));
        end else begin
          flight_t head;
          head = stores_in_flight.pop_front();
          if (head.tag != store_done_tag) begin
            fail($sformatf("store done tag %0d, expected %0d", store_done_tag, head.tag));
          end
          tag_busy[head.tag] = 1'b0;
          phase_last_store   = cycle;
          stores_done++;
        end
      end
      if (err) begin
        errors_seen.push_back(int'(err_resp));
        error_index_seen.push_back(err_index);
      end
      if (fetch_data_valid && fetch_data_ready) begin
        if (fetches_expected.size() == 0) begin
          fail("fetch data with no fetch outstanding");
        end else begin
          fetch_t head;
          logic [255:0] expected;
          logic [1:0] expected_resp;
          head = fetches_expected[0];
          expected_resp = u_mem.window_resp(head.addr, 64 * head.count);
          for (int b = 0; b < 32; b++) begin
            expected[8*b+:8] = u_mem.read_byte(head.addr + 40'(32 * fetch_beat + b));
          end
          if (expected_resp != 2'b00) begin
            expected = fetch_data;
          end
          // Read responses given beat by beat, and those taken after an
          // abort, leave the beats before the error as they are. The first
          // error of each burst is checked at the end.
          if (beat_resp || mode == "abort_error") begin
            expected_resp = fetch_data_resp;
          end
          if (fetch_first_resp == 2'b00) begin
            fetch_first_resp = fetch_data_resp;
          end
          if (fetch_data !== expected || fetch_data_resp != expected_resp ||
              fetch_data_last != (fetch_beat == 2 * head.count - 1)) begin
            fail($sformatf(
                 "fetch %h beat %0d: data %h resp %0d last %0d, expected %h resp %0d",
                 head.addr,
                 fetch_beat,
                 fetch_data,
                 fetch_data_resp,
                 fetch_data_last,
                 expected,
                 expected_resp
                 ));
          end
          if (fetch_beat == 2 * head.count - 1) begin
            if (fetch_first_resp != 2'b00) begin
              fetch_errors_seen.push_back(int'(fetch_first_resp));
              fetch_error_addr_seen.push_back(head.addr);
            end
            void'(fetches_expected.pop_front());
            fetch_beat = 0;
            fetch_first_resp = 2'b00;
          end else begin
            fetch_beat++;
          end
        end
      end
    end
  end

  // Bus checks around abort and reset. A beat or address that became
  // visible after the DUT saw abort must carry no strobes or not exist.
  logic ar_seen_r;
  logic aw_seen_r;
  logic w_seen_r;
  logic abort_seen_r;
  int   strobes_after_abort;
  int   addresses_after_abort;
  int   blank_beats_after_abort;

  always @(posedge clk) begin
    if (!rst_n) begin
      if (arvalid || awvalid || wvalid || rready || bready) begin
        fail("valid or ready high during reset");
      end
      ar_seen_r <= 1'b0;
      aw_seen_r <= 1'b0;
      w_seen_r <= 1'b0;
      abort_seen_r <= 1'b0;
    end else begin
      abort_seen_r <= abort;
      if (abort_seen_r) begin
        if (arvalid && !ar_seen_r) begin
          addresses_after_abort++;
          fail($sformatf("new AR at %h during abort", araddr));
        end
        if (awvalid && !aw_seen_r) begin
          addresses_after_abort++;
          fail($sformatf("new AW at %h during abort", awaddr));
        end
        if (wvalid && wready && wstrb == '0) begin
          blank_beats_after_abort++;
        end
        if (wvalid && !w_seen_r && wstrb != '0) begin
          strobes_after_abort++;
          fail($sformatf("W beat with strobes %h presented during abort", wstrb));
        end
      end
      ar_seen_r <= arvalid && !arready;
      aw_seen_r <= awvalid && !awready;
      w_seen_r  <= wvalid && !wready;
    end
  end

  // Burst shapes and write strobes against the generator's list, with
  // +check_bursts, for cases without command fetches
  typedef struct {
    dram_addr_t addr;
    int beats;
  } burst_t;

  bit check_bursts;
  burst_t ar_expected[$];
  burst_t aw_expected[$];
  logic [31:0] strobes_expected[$];
  int burst_mismatches;
  int bursts_checked;

  task automatic read_bursts(string path);
    int fd;
    string line;
    string kind;
    burst_t burst;
    logic [31:0] strobes;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "TEST FAILED: cannot open %s", path);
    end
    while ($fgets(
        line, fd
    ) != 0) begin
      if ($sscanf(line, "%s", kind) != 1) begin
        continue;
      end
      case (kind)
        "A", "W": begin
          if ($sscanf(line, "%s %h %d", kind, burst.addr, burst.beats) != 3) begin
            $fatal(1, "TEST FAILED: unparsed line %s", line);
          end
          if (kind == "A") ar_expected.push_back(burst);
          else aw_expected.push_back(burst);
        end
        "S": begin
          if ($sscanf(line, "%s %h", kind, strobes) != 2) begin
            $fatal(1, "TEST FAILED: unparsed line %s", line);
          end
          strobes_expected.push_back(strobes);
        end
        default: $fatal(1, "TEST FAILED: unparsed line %s", line);
      endcase
    end
    $fclose(fd);
  endtask

  task automatic burst_mismatch(string message);
    if (burst_mismatches < 10) begin
      fail(message);
    end
    burst_mismatches++;
  endtask

  // One address phase against the head of its queue
  task automatic check_burst(input string channel, ref burst_t expected[$], input dram_addr_t addr,
                             input logic [AXI_LEN_W-1:0] len);
    burst_t head;
    bursts_checked++;
    if (expected.size() == 0) begin
      burst_mismatch($sformatf("%s at %h len %0d, none expected", channel, addr, len));
    end else begin
      head = expected.pop_front();
      if (addr != head.addr || int'(len) + 1 != head.beats) begin
        burst_mismatch($sformatf(
                       "%s at %h of %0d beats, expected %h of %0d",
                       channel,
                       addr,
                       int'(len) + 1,
                       head.addr,
                       head.beats
                       ));
      end
    end
  endtask

  always @(posedge clk) begin
    if (check_bursts && rst_n) begin
      if (arvalid && arready) check_burst("AR", ar_expected, araddr, arlen);
      if (awvalid && awready) check_burst("AW", aw_expected, awaddr, awlen);
      if (wvalid && wready) begin
        if (strobes_expected.size() == 0) begin
          burst_mismatch($sformatf("W beat with strobes %h, none expected", wstrb));
        end else begin
          logic [31:0] head;
          head = strobes_expected.pop_front();
          if (wstrb != head) begin
            burst_mismatch($sformatf("W strobes %h, expected %h", wstrb, head));
          end
        end
      end
    end
  end

  task automatic check_bursts_done();
    if (ar_expected.size() != 0 || aw_expected.size() != 0 || strobes_expected.size() != 0) begin
      fail($sformatf(
           "%0d read bursts, %0d write bursts and %0d write beats expected but never seen",
           ar_expected.size(),
           aw_expected.size(),
           strobes_expected.size()
           ));
    end
    if (burst_mismatches != 0) begin
      fail($sformatf("%0d bursts or beats differ from the expected list", burst_mismatches));
    end
    $display("Bursts checked: %0d", bursts_checked);
  endtask

  // Peak landing-buffer use, to show that the held-back test filled it
  int slots_peak;
  int slots_required;

  always @(posedge clk) begin
    if (rst_n && int'(u_dut.u_read.slots_used_r) > slots_peak) begin
      slots_peak <= int'(u_dut.u_read.slots_used_r);
    end
  end

  // Bus log with +trace
  bit trace;

  always @(posedge clk) begin
    if (trace && rst_n) begin
      if (arvalid && arready) begin
        $display("%0d AR id %0d addr %h len %0d", cycle, arid, araddr, arlen);
      end
      if (rvalid && rready) begin
        $display("%0d R id %0d resp %0d last %0d", cycle, rid, rresp, rlast);
      end
      if (awvalid && awready) begin
        $display("%0d AW addr %h len %0d", cycle, awaddr, awlen);
      end
      if (wvalid && wready) begin
        $display("%0d W strb %h last %0d", cycle, wstrb, wlast);
      end
      if (bvalid && bready) begin
        $display("%0d B resp %0d", cycle, bresp);
      end
      if (load_valid && load_ready) begin
        $display("%0d load %h accepted", cycle, load_cmd.index);
      end
      if (store_valid && store_ready) begin
        $display("%0d store %h accepted", cycle, store_cmd.index);
      end
      if (load_done || store_done) begin
        $display("%0d done load %0d tag %0d store %0d tag %0d", cycle, load_done, load_done_tag,
                 store_done, store_done_tag);
      end
    end
  end

  // Abort and reset under load
  int   interrupt_after;
  int   reset_cycles;
  logic w_mid_burst_r;

  always @(posedge clk) begin
    if (!rst_n) begin
      w_mid_burst_r <= 1'b0;
    end else if (wvalid && wready) begin
      w_mid_burst_r <= !wlast;
    end
  end

  // After an abort: quiet within the limit, no transaction left, and no error
  // report or fetch beat once quiet, since the sequencer may end the abort then
  task automatic settle_abort();
    longint start;
    int reports;
    int fetch_reports;
    start = cycle;
    @(negedge clk);
    while (!quiet && cycle - start <= QUIET_LIMIT) begin
      @(negedge clk);
    end
    if (!quiet) begin
      fail($sformatf("not quiet %0d cycles after abort", QUIET_LIMIT));
    end else begin
      $display("ABORT quiet after %0d cycles, %0d write beats sent without strobes", cycle - start,
               blank_beats_after_abort);
    end
    reports = errors_seen.size();
    fetch_reports = fetch_errors_seen.size();
    repeat (20) @(negedge clk);
    if (!quiet || reads_outstanding != 0 || writes_outstanding != 0) begin
      fail("quiet with AXI transactions outstanding");
    end
    if (errors_seen.size() != reports || fetch_errors_seen.size() != fetch_reports) begin
      fail("error reported after the engine was quiet");
    end
    abort = 1'b0;
    forget_in_flight();
    @(negedge clk);
  endtask

  // Abort timed against the phase's error response: raised in the cycle in
  // which the response is taken or delay cycles later, or, for a negative
  // delay, with the response held back until -delay cycles after the abort.
  // The handshake is seen at the negative edge before the edge that takes it.
  task automatic abort_on_error(int phase);
    longint start;
    int delay;
    bit on_write;
    bit taken;
    if (!trigger_delay.exists(phase)) begin
      $fatal(1, "TEST FAILED: phase %0d has no trigger line", phase);
    end
    delay = trigger_delay[phase];
    on_write = trigger_channel[phase] == "B";
    start = cycle;
    taken = 1'b0;
    if (delay < 0) begin
      hold_errors = 1'b1;
    end
    while (!taken && cycle - start <= 20000) begin
      if (delay < 0) begin
        taken = errors_held;
      end else if (on_write) begin
        taken = bvalid && bready && bresp[1];
      end else begin
        taken = rvalid && rready && rresp[1];
      end
      if (!taken) begin
        @(negedge clk);
      end
    end
    if (!taken) begin
      fail("the error response of the phase never came");
    end
    repeat (delay > 0 ? delay : 0) @(negedge clk);
    abort = 1'b1;
    stop_issue = 1'b1;
    $display("abort at cycle %0d, %0d cycles after the %s error response", cycle, delay,
             trigger_channel[phase]);
    if (delay < 0) begin
      repeat (-delay - 1) @(negedge clk);
      hold_errors = 1'b0;
    end
    settle_abort();
  endtask

  task automatic interrupt(int phase);
    longint start;
    repeat (interrupt_after) @(negedge clk);
    start = cycle;
    if (mode == "abort") begin
      while (!(reads_outstanding == AXI_MAX_READS && writes_outstanding == AXI_MAX_WRITES)) begin
        @(negedge clk);
        if (cycle - start > 20000) begin
          fail("16 reads and 8 writes were never outstanding together");
          break;
        end
      end
      $display("abort with %0d reads and %0d writes outstanding at cycle %0d", reads_outstanding,
               writes_outstanding, cycle);
      @(negedge clk);
      abort = 1'b1;
      stop_issue = 1'b1;
      settle_abort();
    end else if (mode == "abort_error") begin
      abort_on_error(phase);
    end else begin
      while (!(reads_outstanding >= AXI_MAX_READS / 2 && writes_outstanding >= AXI_MAX_WRITES / 2
               && w_mid_burst_r)) begin
        @(negedge clk);
        if (cycle - start > 20000) begin
          fail("reset load never built up");
          break;
        end
      end
      $display("reset with %0d reads and %0d writes outstanding, inside a write burst: %0d",
               reads_outstanding, writes_outstanding, w_mid_burst_r);
      stop_issue = 1'b1;
      @(negedge clk);
      rst_n = 1'b0;
      repeat (reset_cycles) @(negedge clk);
      forget_in_flight();
      first_fetch_after_reset(phase + 1);
    end
    stop_issue = 1'b0;
  endtask

  // A fetch offered in the first cycle out of reset must go out at once
  task automatic first_fetch_after_reset(int phase);
    dram_addr_t addr;
    longint released;
    addr = '0;
    foreach (items[i]) begin
      if (items[i].phase == phase && items[i].kind == "L") begin
        addr = {items[i].cmd.xfer.dram_addr[39:6], 6'b0};
        break;
      end
    end
    rst_n = 1'b1;
    fetch_addr = addr;
    fetch_count = 3'd1;
    fetch_valid = 1'b1;
    released = cycle;
    #0.1;
    if (!fetch_ready) begin
      fail("fetch refused in the first cycle out of reset");
    end
    fetches_expected.push_back('{addr: addr, count: 1});
    @(negedge clk);
    fetch_valid = 1'b0;
    while (!arvalid && cycle - released < FIRST_AR_LIMIT) begin
      @(negedge clk);
    end
    if (!arvalid || araddr != addr) begin
      fail($sformatf("no AR within %0d cycles of reset release", FIRST_AR_LIMIT));
    end else begin
      $display("RESET first AR %0d cycles after the fetch was offered", cycle - released);
    end
  endtask

  // Final comparison against the reference images
  task automatic check_images();
    int fd;
    int count;
    int mismatches;
    logic [39:0] addr;
    logic [255:0] data;
    logic [15:0] word_addr;
    logic [127:0] word;
    mismatches = 0;
    fd = $fopen({cases, "/dram_expect.txt"}, "r");
    if (fd == 0) begin
      $fatal(1, "TEST FAILED: cannot open the expected DRAM image");
    end
    while ($fscanf(
        fd, "%h %d %h", addr, count, data
    ) == 3) begin
      for (int b = 0; b < count; b++) begin
        if (u_mem.read_byte(addr + 40'(b)) !== data[8*b+:8]) begin
          if (mismatches < 10) begin
            fail($sformatf(
                 "DRAM byte %h is %h, expected %h",
                 addr + 40'(b),
                 u_mem.read_byte(
                     addr + 40'(b)
                 ),
                 data[8*b+:8]
                 ));
          end
          mismatches++;
        end
      end
    end
    $fclose(fd);
    fd = $fopen({cases, "/umem_expect.txt"}, "r");
    if (fd == 0) begin
      $fatal(1, "TEST FAILED: cannot open the expected umem image");
    end
    while ($fscanf(
        fd, "%h %h", word_addr, word
    ) == 2) begin
      if (u_umem.words[word_addr] !== word) begin
        if (mismatches < 20) begin
          fail($sformatf("umem word %h is %h, expected %h", word_addr, u_umem.words[word_addr], word
               ));
        end
        mismatches++;
      end
    end
    $fclose(fd);
    if (mismatches != 0) begin
      fail($sformatf("%0d bytes or words differ from the reference", mismatches));
    end
  endtask

  task automatic check_errors();
    int fd;
    logic [31:0] index;
    int resp;
    int expected;
    expected = 0;
    fd = $fopen({cases, "/errors.txt"}, "r");
    if (fd == 0) begin
      $fatal(1, "TEST FAILED: cannot open the expected error list");
    end
    while ($fscanf(
        fd, "%h %d", index, resp
    ) == 2) begin
      int found;
      found = -1;
      expected++;
      foreach (error_index_seen[i]) begin
        if (error_index_seen[i] == index && found < 0) begin
          found = i;
        end
      end
      if (found < 0) begin
        fail($sformatf("no error reported for command %h", index));
      end else begin
        if (errors_seen[found] != resp) begin
          fail($sformatf(
               "command %h reported response %0d, expected %0d", index, errors_seen[found], resp));
        end
        errors_seen.delete(found);
        error_index_seen.delete(found);
      end
    end
    $fclose(fd);
    foreach (error_index_seen[i]) begin
      fail($sformatf("unexpected error %0d for command %h", errors_seen[i], error_index_seen[i]));
    end
    $display("Error reports: %0d expected, %0d unmatched", expected, error_index_seen.size());
  endtask

  // First error response delivered in each fetch burst
  task automatic check_fetch_errors();
    int fd;
    logic [39:0] addr;
    int resp;
    int expected;
    expected = 0;
    fd = $fopen({cases, "/fetch_errors.txt"}, "r");
    if (fd == 0) begin
      $fatal(1, "TEST FAILED: cannot open the expected fetch error list");
    end
    while ($fscanf(
        fd, "%h %d", addr, resp
    ) == 2) begin
      int found;
      found = -1;
      expected++;
      foreach (fetch_error_addr_seen[i]) begin
        if (fetch_error_addr_seen[i] == addr && fetch_errors_seen[i] == resp && found < 0) begin
          found = i;
        end
      end
      if (found < 0) begin
        fail($sformatf("no response %0d delivered for the fetch at %h", resp, addr));
      end else begin
        fetch_errors_seen.delete(found);
        fetch_error_addr_seen.delete(found);
      end
    end
    $fclose(fd);
    foreach (fetch_error_addr_seen[i]) begin
      fail($sformatf(
           "unexpected response %0d delivered for the fetch at %h",
           fetch_errors_seen[i],
           fetch_error_addr_seen[i]
           ));
    end
    $display("Fetch error responses: %0d expected, %0d unmatched", expected,
             fetch_error_addr_seen.size());
  endtask

  int min_load_centi;
  int min_store_centi;

  initial begin
    failures = 0;
    cycle = 0;
    rst_n = 1'b0;
    abort = 1'b0;
    load_valid = 1'b0;
    store_valid = 1'b0;
    fetch_valid = 1'b0;
    load_cmd = '0;
    store_cmd = '0;
    fetch_addr = '0;
    fetch_count = '0;
    fetch_data_ready = 1'b0;
    stop_issue = 1'b0;
    fetch_beat = 0;
    loads_done = 0;
    stores_done = 0;
    strobes_after_abort = 0;
    blank_beats_after_abort = 0;
    addresses_after_abort = 0;
    slverr_low = '0;
    slverr_high = '0;
    decerr_low = '0;
    decerr_high = '0;
    hold_errors = 1'b0;
    fetch_first_resp = 2'b00;
    trace = $test$plusargs("trace");
    interleave = $test$plusargs("interleave");
    beat_resp = $test$plusargs("beat_resp");
    check_bursts = $test$plusargs("check_bursts");
    burst_mismatches = 0;
    bursts_checked = 0;
    if (!$value$plusargs("cases=%s", cases)) begin
      $fatal(1, "TEST FAILED: +cases= not given");
    end
    if (!$value$plusargs("mode=%s", mode)) mode = "normal";
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = 20;
    if (!$value$plusargs("umem_stall=%d", umem_stall_percent)) umem_stall_percent = 20;
    if (!$value$plusargs("fetch_stall=%d", fetch_stall_percent)) fetch_stall_percent = 20;
    if (!$value$plusargs("hold_every=%d", hold_every)) hold_every = 0;
    if (!$value$plusargs("hold_cycles=%d", hold_cycles)) hold_cycles = 0;
    if (!$value$plusargs("interrupt_after=%d", interrupt_after)) interrupt_after = 0;
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 5;
    if (!$value$plusargs("slots_required=%d", slots_required)) slots_required = 0;
    slots_peak = 0;
    if (!$value$plusargs("min_load_bw=%d", min_load_centi)) min_load_centi = 0;
    if (!$value$plusargs("min_store_bw=%d", min_store_centi)) min_store_centi = 0;

    read_commands({cases, "/cmds.txt"});
    if (check_bursts) begin
      read_bursts({cases, "/bursts.txt"});
    end
    u_mem.load_image({cases, "/dram_init.txt"});
    u_umem.load_image({cases, "/umem_init.hex"});
    $display("%0d commands in %0d phases, mode %s", items.size(), phases, mode);

    repeat (10) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    for (int phase = 0; phase < phases; phase++) begin
      longint load_bytes;
      longint store_bytes;
      phase_first_load = -1;
      phase_first_store = -1;
      load_bytes = 0;
      store_bytes = 0;
      foreach (items[i]) begin
        if (items[i].phase == phase) begin
          if (items[i].kind == "L") load_bytes += items[i].bytes;
          if (items[i].kind == "S") store_bytes += items[i].bytes;
        end
      end
      fork
        drive_loads(phase);
        drive_stores(phase);
        drive_fetches(phase);
        if (phase_interrupted[phase]) interrupt(phase);
      join
      wait_idle();
      if (!phase_interrupted[phase] && phase_first_load >= 0 && phase_first_store >= 0) begin
        int load_centi;
        int store_centi;
        bit measured;
        load_centi  = int'(100 * load_bytes / (phase_last_load - phase_first_load + 1));
        store_centi = int'(100 * store_bytes / (phase_last_store - phase_first_store + 1));
        $display(
            "BANDWIDTH phase %0d load %0d B in %0d cycles = %0d.%02d B/cycle, store %0d B in %0d cycles = %0d.%02d B/cycle",
            phase, load_bytes, phase_last_load - phase_first_load + 1, load_centi / 100,
            load_centi % 100, store_bytes, phase_last_store - phase_first_store + 1,
            store_centi / 100, store_centi % 100);
        measured = (phase == 0) || phase_measured.exists(phase);
        if (measured && (load_centi < min_load_centi || store_centi < min_store_centi)) begin
          fail($sformatf(
               "bandwidth below %0d and %0d hundredths of a byte a cycle",
               min_load_centi,
               min_store_centi
               ));
        end
      end
    end

    repeat (100) @(negedge clk);
    if (!quiet) begin
      fail("not quiet at the end");
    end
    check_images();
    check_errors();
    check_fetch_errors();
    if (check_bursts) begin
      check_bursts_done();
    end
    $display("Landing slots in use at most %0d", slots_peak);
    if (slots_peak < slots_required) begin
      fail($sformatf("landing buffer never reached %0d slots", slots_required));
    end
    failures += memory_errors + umem_errors;
    $display("%0d loads and %0d stores done, %0d failures", loads_done, stores_done, failures);
    if (failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
