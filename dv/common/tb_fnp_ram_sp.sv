// Random accesses to fnp_ram_sp against an array model
module tb_fnp_ram_sp #(
    parameter int WORDS  = 2048,
    parameter int WIDTH  = 128,
    parameter int CYCLES = 20000
);

  localparam int ADDR_WIDTH = (WORDS > 1) ? $clog2(WORDS) : 1;
  localparam int WATCHDOG_CYCLES = CYCLES + 1000;
  localparam int HOT_WORDS = 8;

  logic clk;
  logic enable;
  logic write;
  logic [ADDR_WIDTH-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  fnp_ram_sp #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk  (clk),
      .i_en   (enable),
      .i_we   (write),
      .i_addr (addr),
      .i_wdata(wdata),
      .o_rdata(rdata)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // Watchdog
  int cycle;
  initial cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "TEST FAILED: watchdog after %0d cycles", cycle);
    end
  end

  // Model and scoreboard
  logic [WIDTH-1:0] model[int];
  logic [WIDTH-1:0] expected;
  logic expected_known;
  int errors;
  int checked_reads;
  int held_checks;
  logic read_pending;

  initial begin
    expected_known = 1'b0;
    read_pending   = 1'b0;
  end

  always @(posedge clk) begin
    if (expected_known) begin
      if (rdata !== expected) begin
        $error("read data %h, expected %h", rdata, expected);
        errors++;
      end
      if (read_pending) begin
        checked_reads++;
      end else begin
        held_checks++;
      end
    end
    read_pending = 1'b0;
    if (enable && !write) begin
      expected_known = model.exists(int'(addr));
      if (expected_known) begin
        expected = model[int'(addr)];
      end
      read_pending = 1'b1;
    end
    if (enable && write) begin
      model[int'(addr)] = wdata;
    end
  end

  // Stimulus
  int enable_percent;
  int write_percent;
  logic [ADDR_WIDTH-1:0] hot[HOT_WORDS];

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int chunk = 0; chunk < WIDTH; chunk += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  initial begin
    errors = 0;
    checked_reads = 0;
    held_checks = 0;
    enable = 1'b0;
    write = 1'b0;
    addr = '0;
    wdata = '0;
    for (int slot = 0; slot < HOT_WORDS; slot++) begin
      hot[slot] = ADDR_WIDTH'($urandom_range(WORDS - 1));
    end
    repeat (3) @(negedge clk);

    for (int step = 0; step < CYCLES; step++) begin
      @(posedge clk);
      #0.5;
      if (step % 800 == 0) begin
        enable_percent = $urandom_range(20, 100);
        write_percent  = $urandom_range(10, 90);
      end
      enable = ($urandom_range(99) < enable_percent);
      write  = ($urandom_range(99) < write_percent);
      if ($urandom_range(1) == 0) begin
        addr = hot[$urandom_range(HOT_WORDS-1)];
      end else begin
        addr = ADDR_WIDTH'($urandom_range(WORDS - 1));
      end
      wdata = random_word();
    end

    @(posedge clk);
    #0.5;
    enable = 1'b0;
    @(posedge clk);
    if (checked_reads < CYCLES / 20 || held_checks < CYCLES / 20) begin
      $error("weak traffic: %0d reads checked, %0d held cycles checked", checked_reads,
             held_checks);
      errors++;
    end
    $display("fnp_ram_sp %0dx%0d: %0d reads checked, %0d held cycles checked", WORDS, WIDTH,
             checked_reads, held_checks);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
