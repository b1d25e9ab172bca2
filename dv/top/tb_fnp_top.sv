// Top-level testbench of Fulvetta-NPU, driven by a case folder (+case=DIR)
module tb_fnp_top;
  import fnp_pkg::*;

  parameter int unsigned NUM_ENGINES = 32;
  parameter int unsigned UMEM_BANK_WORDS = 2048;
  parameter int unsigned ACC_ROWS = 512;
  parameter int unsigned VPU_LANES = 32;

  localparam realtime CLOCK_PERIOD = 2.778ns;
  localparam int unsigned DEFAULT_LATENCY = 250;
  localparam longint unsigned DEFAULT_WATCHDOG = 2_000_000;
  localparam int unsigned MAX_REPORTED_BYTES = 20;
  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;
  localparam int unsigned BEAT_SHIFT = $clog2(BEAT_BYTES);

  logic clk = 1'b0;
  logic rst_n;

  // APB
  logic [APB_ADDR_W-1:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_DATA_W-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  // AXI
  logic [AXI_ID_W-1:0] awid;
  dram_addr_t awaddr;
  logic [AXI_LEN_W-1:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic awvalid;
  logic awready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [AXI_ID_W-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [AXI_ID_W-1:0] arid;
  dram_addr_t araddr;
  logic [AXI_LEN_W-1:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic arvalid;
  logic arready;
  logic [AXI_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;

  // Script and memory controls
  logic start = 1'b0;
  logic done;
  logic inject_valid;
  logic inject_clear;
  dram_addr_t inject_first;
  dram_addr_t inject_last;
  logic [1:0] inject_resp;
  logic inject_write;
  logic inject_hold;
  logic held;
  logic release_held;
  logic held_handshake;
  logic abort_timed;
  int abort_offset;
  logic abort_active;
  int unsigned reads_outstanding;
  int unsigned writes_outstanding;
  logic abort_armed;
  int unsigned abort_need_reads;
  int unsigned abort_need_writes;
  logic [APB_ADDR_W-1:0] abort_counter;
  logic [APB_DATA_W-1:0] abort_minimum;

  // Run settings from meta.txt
  int unsigned latency = DEFAULT_LATENCY;
  int write_latency = -1;
  int unsigned response_latency;
  int unsigned backpressure = 0;
  int unsigned ooo_mode = 0;
  int unsigned seed = 1;
  longint unsigned watchdog = DEFAULT_WATCHDOG;
  string expect_fail = "";
  int unsigned either_count = 0;

  always #(CLOCK_PERIOD / 2) clk = ~clk;

  fnp_top #(
      .NUM_ENGINES(NUM_ENGINES),
      .UMEM_BANK_WORDS(UMEM_BANK_WORDS),
      .ACC_ROWS(ACC_ROWS),
      .VPU_LANES(VPU_LANES)
  ) u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_psel(psel),
      .i_penable(penable),
      .i_pwrite(pwrite),
      .i_paddr(paddr),
      .i_pwdata(pwdata),
      .i_pstrb(pstrb),
      .i_pprot(pprot),
      .o_prdata(prdata),
      .o_pready(pready),
      .o_pslverr(pslverr),
      .o_irq(irq),
      .o_awid(awid),
      .o_awaddr(awaddr),
      .o_awlen(awlen),
      .o_awsize(awsize),
      .o_awburst(awburst),
      .o_awcache(awcache),
      .o_awprot(awprot),
      .o_awvalid(awvalid),
      .i_awready(awready),
      .o_wdata(wdata),
      .o_wstrb(wstrb),
      .o_wlast(wlast),
      .o_wvalid(wvalid),
      .i_wready(wready),
      .i_bid(bid),
      .i_bresp(bresp),
      .i_bvalid(bvalid),
      .o_bready(bready),
      .o_arid(arid),
      .o_araddr(araddr),
      .o_arlen(arlen),
      .o_arsize(arsize),
      .o_arburst(arburst),
      .o_arcache(arcache),
      .o_arprot(arprot),
      .o_arvalid(arvalid),
      .i_arready(arready),
      .i_rid(rid),
      .i_rdata(rdata),
      .i_rresp(rresp),
      .i_rlast(rlast),
      .i_rvalid(rvalid),
      .o_rready(rready)
  );

  fnp_tb_apb_driver u_apb_driver (
      .i_clk(clk),
      .i_start(start),
      .o_rst_n(rst_n),
      .o_paddr(paddr),
      .o_psel(psel),
      .o_penable(penable),
      .o_pwrite(pwrite),
      .o_pwdata(pwdata),
      .o_pstrb(pstrb),
      .o_pprot(pprot),
      .i_prdata(prdata),
      .i_pready(pready),
      .i_pslverr(pslverr),
      .i_irq(irq),
      .i_reads_outstanding(reads_outstanding),
      .i_writes_outstanding(writes_outstanding),
      .o_inject_valid(inject_valid),
      .o_inject_clear(inject_clear),
      .o_inject_first(inject_first),
      .o_inject_last(inject_last),
      .o_inject_resp(inject_resp),
      .o_inject_write(inject_write),
      .o_inject_hold(inject_hold),
      .o_abort_active(abort_active),
      .i_held(held),
      .o_release(release_held),
      .i_held_handshake(held_handshake),
      .o_abort_armed(abort_armed),
      .o_abort_reads(abort_need_reads),
      .o_abort_writes(abort_need_writes),
      .o_abort_counter(abort_counter),
      .o_abort_minimum(abort_minimum),
      .o_abort_timed(abort_timed),
      .o_abort_offset(abort_offset),
      .o_done(done)
  );

  fnp_tb_axi_mem u_axi_mem (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_latency(latency),
      .i_write_latency(response_latency),
      .i_backpressure(backpressure),
      .i_ooo_mode(ooo_mode),
      .i_seed(seed),
      .i_inject_valid(inject_valid),
      .i_inject_clear(inject_clear),
      .i_inject_first(inject_first),
      .i_inject_last(inject_last),
      .i_inject_resp(inject_resp),
      .i_inject_write(inject_write),
      .i_inject_hold(inject_hold),
      .i_abort_active(abort_active),
      .o_held(held),
      .i_release(release_held),
      .o_held_handshake(held_handshake),
      .i_awid(awid),
      .i_awaddr(awaddr),
      .i_awlen(awlen),
      .i_awsize(awsize),
      .i_awburst(awburst),
      .i_awcache(awcache),
      .i_awprot(awprot),
      .i_awvalid(awvalid),
      .o_awready(awready),
      .i_wdata(wdata),
      .i_wstrb(wstrb),
      .i_wlast(wlast),
      .i_wvalid(wvalid),
      .o_wready(wready),
      .o_bid(bid),
      .o_bresp(bresp),
      .o_bvalid(bvalid),
      .i_bready(bready),
      .i_arid(arid),
      .i_araddr(araddr),
      .i_arlen(arlen),
      .i_arsize(arsize),
      .i_arburst(arburst),
      .i_arcache(arcache),
      .i_arprot(arprot),
      .i_arvalid(arvalid),
      .o_arready(arready),
      .o_rid(rid),
      .o_rdata(rdata),
      .o_rresp(rresp),
      .o_rlast(rlast),
      .o_rvalid(rvalid),
      .i_rready(rready),
      .o_reads_outstanding(reads_outstanding),
      .o_writes_outstanding(writes_outstanding)
  );

  // Case images
  string case_dir;
  longint unsigned expect_address[$];
  logic [AXI_DATA_W-1:0] expect_data[$];
  logic [AXI_STRB_W-1:0] expect_mask[$];

  function automatic int open_image(string name);
    int file;
    file = $fopen({case_dir, "/", name}, "r");
    if (file == 0) fnp_tb_pkg::tb_error($sformatf("cannot open %s/%s", case_dir, name));
    return file;
  endfunction

  task automatic read_meta();
    int file;
    int line_number;
    string line;
    string key;
    longint unsigned value;
    file = open_image("meta.txt");
    if (file == 0) return;
    line_number = 0;
    while (fnp_tb_pkg::next_line(
        file, line_number, line
    )) begin
      void'($sscanf(line, "%s", key));

      // The reason of a known failure is free text, everything else is one number
      if (key == "expect_fail") begin
        expect_fail = (line.len() > 12) ? line.substr(12, line.len() - 1) : "unnamed";
        continue;
      end
      if ($sscanf(line, "%s %d", key, value) != 2) begin
        fnp_tb_pkg::tb_error($sformatf("meta.txt:%0d: bad line '%s'", line_number, line));
        continue;
      end
      case (key)
        "latency": latency = int'(value);
        "write_latency": write_latency = int'(value);
        "backpressure": begin
          backpressure = int'(value);
          if (value > 100)
            fnp_tb_pkg::tb_error($sformatf("meta.txt:%0d: backpressure above 100", line_number));
        end
        "ooo": ooo_mode = int'(value);
        "seed": seed = int'(value);
        "watchdog": watchdog = value;
        "either": either_count = int'(value);
        default:
        fnp_tb_pkg::tb_error($sformatf("meta.txt:%0d: unknown key '%s'", line_number, key));
      endcase
    end
    $fclose(file);
  endtask

  task automatic read_dram_init();
    int file;
    int line_number;
    string line;
    logic [63:0] address;
    logic [AXI_DATA_W-1:0] data;
    int beats;
    file = open_image("dram_init.txt");
    if (file == 0) return;
    line_number = 0;
    beats = 0;
    while (fnp_tb_pkg::next_line(
        file, line_number, line
    )) begin
      if ($sscanf(line, "%h %h", address, data) != 2 || address[BEAT_SHIFT-1:0] != '0) begin
        fnp_tb_pkg::tb_error($sformatf("dram_init.txt:%0d: bad line '%s'", line_number, line));
        continue;
      end
      u_axi_mem.load_beat(address, data);
      beats++;
    end
    $fclose(file);
    $display("Loaded %0d DRAM beats", beats);
  endtask

  task automatic read_dram_expect();
    int file;
    int line_number;
    string line;
    logic [63:0] address;
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] mask;
    file = open_image("dram_expect.txt");
    if (file == 0) return;
    line_number = 0;
    while (fnp_tb_pkg::next_line(
        file, line_number, line
    )) begin
      if ($sscanf(
              line, "%h %h %h", address, data, mask
          ) != 3 || address[BEAT_SHIFT-1:0] != '0) begin
        fnp_tb_pkg::tb_error($sformatf("dram_expect.txt:%0d: bad line '%s'", line_number, line));
        continue;
      end
      expect_address.push_back(address);
      expect_data.push_back(data);
      expect_mask.push_back(mask);
    end
    $fclose(file);
  endtask

  // Granules that a command cut short may or may not have written
  localparam int unsigned GRANULE_BYTES = 16;
  longint unsigned either_address[$];
  logic [8*GRANULE_BYTES-1:0] either_first[$];
  logic [8*GRANULE_BYTES-1:0] either_second[$];

  task automatic read_dram_either();
    int file;
    int line_number;
    string line;
    logic [63:0] address;
    logic [8*GRANULE_BYTES-1:0] first;
    logic [8*GRANULE_BYTES-1:0] second;
    if (either_count == 0) return;
    file = open_image("dram_either.txt");
    if (file == 0) return;
    line_number = 0;
    while (fnp_tb_pkg::next_line(
        file, line_number, line
    )) begin
      if ($sscanf(line, "%h %h %h", address, first, second) != 3 || address[3:0] != '0) begin
        fnp_tb_pkg::tb_error($sformatf("dram_either.txt:%0d: bad line '%s'", line_number, line));
        continue;
      end
      either_address.push_back(address);
      either_first.push_back(first);
      either_second.push_back(second);
    end
    $fclose(file);
    if (either_address.size() != either_count) begin
      fnp_tb_pkg::tb_error(
          $sformatf(
          "dram_either.txt holds %0d granules, meta.txt %0d", either_address.size(), either_count));
    end
  endtask

  function automatic int unsigned compare_either();
    int unsigned differing;
    int unsigned changed;
    logic [8*GRANULE_BYTES-1:0] seen;
    differing = 0;
    changed   = 0;
    foreach (either_address[i]) begin
      for (int b = 0; b < GRANULE_BYTES; b++) begin
        seen[8*b+:8] = u_axi_mem.peek_byte(either_address[i] + longint'(b));
      end
      if (seen !== either_first[i] && seen !== either_second[i]) begin
        if (differing < MAX_REPORTED_BYTES) begin
          $display("DRAM granule %010h: expected %032h or %032h, seen %032h", either_address[i],
                   either_first[i], either_second[i], seen);
        end
        differing++;
      end
      if (seen === either_second[i] && seen !== either_first[i]) changed++;
    end
    if (either_count != 0) begin
      $display("Compared %0d two-valued DRAM granules, %0d differ, %0d hold the second value",
               either_address.size(), differing, changed);
    end
    return differing;
  endfunction

  function automatic int unsigned compare_dram();
    int unsigned checked;
    int unsigned differing;
    logic [7:0] expected;
    logic [7:0] seen;
    checked   = 0;
    differing = 0;
    foreach (expect_address[i]) begin
      for (int b = 0; b < BEAT_BYTES; b++) begin
        if (!expect_mask[i][b]) continue;
        checked++;
        expected = expect_data[i][8*b+:8];
        seen = u_axi_mem.peek_byte(expect_address[i] + longint'(b));
        if (seen !== expected) begin
          if (differing < MAX_REPORTED_BYTES) begin
            $display("DRAM byte %010h: expected %02h, seen %02h", expect_address[i] + longint'(b),
                     expected, seen);
          end
          differing++;
        end
      end
    end
    $display("Compared %0d DRAM bytes, %0d differ", checked, differing);
    return differing;
  endfunction

  // Run
  initial begin
    longint unsigned cycles;
    int unsigned differing;
    bit watchdog_fired;
    string dump_path;

    if (!$value$plusargs("case=%s", case_dir)) begin
      fnp_tb_pkg::tb_error("no +case=DIR given");
      case_dir = ".";
    end
    $display("Case %s", case_dir);
    read_meta();
    read_dram_init();
    read_dram_expect();
    read_dram_either();
    response_latency = (write_latency < 0) ? latency : write_latency;
    if (expect_fail != "") $display("Known failure of this case: %s", expect_fail);
    $display(
        "Memory latency %0d (write responses %0d), backpressure %0d%%, reordering %0d, seed %0d, watchdog %0d",
        latency, response_latency, backpressure, ooo_mode, seed, watchdog);

    // The driver clears done at time 0, so look at it only after the first edge
    start = 1'b1;
    cycles = 0;
    watchdog_fired = 0;
    @(posedge clk);
    while (done !== 1'b1) begin
      @(posedge clk);
      cycles++;
      if (cycles > watchdog) begin
        watchdog_fired = 1;
        fnp_tb_pkg::tb_error($sformatf("watchdog fired after %0d cycles", watchdog));
        break;
      end
    end

    // Let the last assertions sample
    repeat (4) @(posedge clk);
    $display("Ran %0d cycles, %0d reads and %0d writes outstanding at the end", cycles,
             reads_outstanding, writes_outstanding);
    $display("METRIC run_cycles %0d", cycles);
    differing = compare_dram() + compare_either();

    // Final DRAM image in the dram_init format, for debugging
    if ($value$plusargs("dump=%s", dump_path)) u_axi_mem.dump(dump_path);

    if (fnp_tb_pkg::error_count == 0 && differing == 0 && !watchdog_fired) begin
      $display("TEST PASSED");
    end else begin
      $display("%0d errors, %0d differing bytes", fnp_tb_pkg::error_count, differing);
      $display("TEST FAILED");
    end
    $finish;
  end

  // Counters between two reads of the same LO register. CYCLES must have grown by
  // exactly the cycles between the two access phases and every other counter by
  // at most that many. A reset or a COUNTER_CLEAR write starts over.
  localparam logic [APB_ADDR_W-1:0] CTRL_OFFSET = 12'h008;
  localparam logic [APB_ADDR_W-1:0] COUNTER_OFFSET = 12'h080;
  localparam int unsigned COUNTER_CLEAR_BIT = 2;
  localparam int unsigned COUNTERS = 4;
  localparam string COUNTER_NAMES[COUNTERS] = '{"CYCLES", "MAC_BUSY", "CONFLICT", "DMA_STALL"};

  longint unsigned cycle_count = 0;
  logic [COUNTERS-1:0] counter_seen;
  logic [APB_DATA_W-1:0] counter_value[COUNTERS];
  longint unsigned counter_cycle[COUNTERS];
  int unsigned counter_reads_checked = 0;

  always @(posedge clk) begin
    int unsigned counter;
    logic [APB_DATA_W-1:0] grown;
    logic [APB_DATA_W-1:0] elapsed;
    cycle_count <= cycle_count + 1;
    if (!rst_n) begin
      counter_seen <= '0;
    end else if (psel && penable && pready && !pslverr) begin
      if (pwrite && paddr[APB_ADDR_W-1:2] == CTRL_OFFSET[APB_ADDR_W-1:2] &&
          pwdata[COUNTER_CLEAR_BIT]) begin
        counter_seen <= '0;
      end else if (!pwrite && paddr[APB_ADDR_W-1:5] == COUNTER_OFFSET[APB_ADDR_W-1:5] &&
                   paddr[2] == 1'b0) begin
        counter = int'(paddr[4:3]);
        if ($isunknown(prdata)) begin
          fnp_tb_pkg::tb_error($sformatf("%s_LO read holds unknown bits", COUNTER_NAMES[counter]));
        end else if (counter_seen[counter]) begin
          grown   = prdata - counter_value[counter];
          elapsed = APB_DATA_W'(cycle_count - counter_cycle[counter]);
          if (counter == 0 ? grown != elapsed : grown > elapsed) begin
            fnp_tb_pkg::tb_error(
                $sformatf("%s_LO grew by %0d in %0d cycles", COUNTER_NAMES[counter], grown, elapsed
                ));
          end
          counter_reads_checked <= counter_reads_checked + 1;
        end
        counter_seen[counter]  <= 1'b1;
        counter_value[counter] <= prdata;
        counter_cycle[counter] <= cycle_count;
      end
    end
  end

  final begin
    if (counter_reads_checked != 0) begin
      $display("Checked %0d counter reads against the cycles since the last read",
               counter_reads_checked);
    end
  end

  // AXI goes quiet within the abort bound
  localparam int unsigned ABORT_BOUND = 2000;
  int unsigned abort_cycles;
  logic abort_quiet;

  always @(posedge clk) begin
    if (!rst_n || !abort_active) begin
      abort_cycles <= 0;
      abort_quiet  <= 1'b0;
    end else if (!abort_quiet) begin
      if (abort_cycles <= ABORT_BOUND) abort_cycles <= abort_cycles + 1;
      if (reads_outstanding == 0 && writes_outstanding == 0 && !arvalid && !awvalid && !wvalid) begin
        abort_quiet <= 1'b1;
        $display("METRIC abort_axi_quiet_cycles %0d", abort_cycles);
      end
    end
  end

  a_abort_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    abort_active && !abort_quiet |-> abort_cycles != ABORT_BOUND)
  else begin
    $error("AXI still busy %0d cycles after the abort", ABORT_BOUND);
    fnp_tb_pkg::error_count++;
  end

  // An abort that the script started from an observed state (ABORTWHEN) must find
  // that state at its own write: the AXI bursts it waited for still outstanding and,
  // with a counter, growth between the last two reads, which end at most two cycles
  // before the write. A compute step counted there has not reached the accumulation
  // memory when the abort takes effect.
  localparam int unsigned CTRL_ABORT_BIT = 1;
  localparam longint unsigned WATCH_GAP = 2;

  logic [APB_DATA_W-1:0] watch_value[2];
  longint unsigned watch_cycle[2];
  int unsigned watch_reads;
  int unsigned aborts_checked = 0;
  logic abort_write;
  logic counter_grew;

  assign abort_write = psel && penable && pready && !pslverr && pwrite &&
      paddr[APB_ADDR_W-1:2] == CTRL_OFFSET[APB_ADDR_W-1:2] && pwdata[CTRL_ABORT_BIT];
  assign counter_grew = watch_reads >= 2 && cycle_count - watch_cycle[1] <= WATCH_GAP &&
      watch_cycle[1] - watch_cycle[0] <= WATCH_GAP && watch_value[1] != watch_value[0] &&
      watch_value[1] >= abort_minimum;

  always @(posedge clk) begin
    if (!rst_n || !abort_armed) begin
      watch_reads <= 0;
    end else if (psel && penable && pready && !pslverr && !pwrite && abort_counter != '0 &&
                 paddr[APB_ADDR_W-1:2] == abort_counter[APB_ADDR_W-1:2]) begin
      watch_value[0] <= watch_value[1];
      watch_value[1] <= prdata;
      watch_cycle[0] <= watch_cycle[1];
      watch_cycle[1] <= cycle_count;
      if (watch_reads < 2) watch_reads <= watch_reads + 1;
    end
    if (rst_n && abort_armed && abort_write) begin
      aborts_checked <= aborts_checked + 1;
      $display("Abort written at cycle %0d with %0d reads and %0d writes outstanding%s",
               cycle_count, reads_outstanding, writes_outstanding,
               abort_counter == '0 ? "" : $sformatf
               (", counter %03h at %0d after %0d", abort_counter, watch_value[1], watch_value[0]));
    end
  end

  a_abort_state :
  assert property (@(posedge clk) disable iff (!rst_n)
    abort_armed && abort_write |-> reads_outstanding >= abort_need_reads &&
        writes_outstanding >= abort_need_writes && (abort_counter == '0 || counter_grew))
  else begin
    $error("abort written without the state it waited for: %0d reads, %0d writes outstanding",
           reads_outstanding, writes_outstanding);
    fnp_tb_pkg::error_count++;
  end

  final begin
    if (aborts_checked != 0) begin
      $display("Checked the observed state of %0d aborts", aborts_checked);
    end
  end

  // An abort placed against a held response (ABORTAT) must meet it at the distance asked
  // for: its access phase exactly offset cycles after the handshake, or, for a negative
  // offset, at least -offset cycles before it. Checked when the command ends.
  logic abort_timed_r = 1'b0;
  logic held_seen;
  logic timed_write_seen;
  longint unsigned held_cycle;
  longint unsigned timed_write_cycle;
  int unsigned timed_aborts_checked = 0;

  always @(posedge clk) begin
    longint distance;
    longint asked;
    abort_timed_r <= abort_timed;
    if (!abort_timed) begin
      held_seen <= 1'b0;
      timed_write_seen <= 1'b0;
    end else begin
      if (held_handshake && !held_seen) begin
        held_seen  <= 1'b1;
        held_cycle <= cycle_count;
      end
      if (abort_write && !timed_write_seen) begin
        timed_write_seen  <= 1'b1;
        timed_write_cycle <= cycle_count;
      end
    end
    if (abort_timed_r && !abort_timed) begin
      distance = longint'(timed_write_cycle) - longint'(held_cycle);
      asked = longint'(abort_offset);
      if (!held_seen || !timed_write_seen) begin
        fnp_tb_pkg::tb_error($sformatf(
                             "ABORTAT %0d: %s",
                             abort_offset,
                             held_seen ? "no abort write" : "held response never accepted"
                             ));
      end else if (asked >= 0 ? distance != asked : distance > asked) begin
        fnp_tb_pkg::tb_error($sformatf(
                             "ABORTAT %0d: abort access phase %0d cycles after the held response",
                             abort_offset,
                             distance
                             ));
      end else begin
        $display("Abort written %0d cycles from the held response at cycle %0d, %0d asked",
                 distance, held_cycle, asked);
      end
      timed_aborts_checked <= timed_aborts_checked + 1;
    end
  end

  final begin
    if (timed_aborts_checked != 0) begin
      $display("Checked the distance of %0d aborts from a held response", timed_aborts_checked);
    end
  end

  // Outputs held low while reset is asserted, from its second cycle on,
  // because a synchronous reset takes effect at the first edge
  int unsigned edges = 0;
  always @(posedge clk) if (edges < 2) edges <= edges + 1;

  a_reset_quiet :
  assert property (@(posedge clk) edges == 2 && !rst_n && $past(
      !rst_n
  ) |-> !pready && !pslverr && !irq && !arvalid && !awvalid && !wvalid && !rready && !bready)
  else begin
    $error("a handshake or interrupt output is high in reset");
    fnp_tb_pkg::error_count++;
  end

endmodule
