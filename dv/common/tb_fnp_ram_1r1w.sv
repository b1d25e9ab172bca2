// Random traffic on both ports of fnp_ram_1r1w against an array model
//
// Half of the reads name a word from a small hot set that the writes also
// use, so same-word read and write in one cycle happen often and must return
// the old word.
module tb_fnp_ram_1r1w #(
    parameter int WORDS  = 512,
    parameter int WIDTH  = 256,
    parameter int CYCLES = 20000
);

  localparam int ADDR_WIDTH = (WORDS > 1) ? $clog2(WORDS) : 1;
  localparam int WATCHDOG_CYCLES = CYCLES + 1000;
  localparam int HOT_WORDS = 4;

  logic clk;
  logic read_enable;
  logic [ADDR_WIDTH-1:0] read_addr;
  logic [WIDTH-1:0] rdata;
  logic write_enable;
  logic [ADDR_WIDTH-1:0] write_addr;
  logic [WIDTH-1:0] wdata;

  fnp_ram_1r1w #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk  (clk),
      .i_ren  (read_enable),
      .i_raddr(read_addr),
      .o_rdata(rdata),
      .i_wen  (write_enable),
      .i_waddr(write_addr),
      .i_wdata(wdata)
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
  int collisions;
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
      end
    end
    read_pending = 1'b0;

    // Read-old: sample the model before this cycle's write
    if (read_enable) begin
      expected_known = model.exists(int'(read_addr));
      if (expected_known) begin
        expected = model[int'(read_addr)];
        if (write_enable && write_addr == read_addr) begin
          collisions++;
        end
      end
      read_pending = 1'b1;
    end
    if (write_enable) begin
      model[int'(write_addr)] = wdata;
    end
  end

  // Stimulus
  int read_percent;
  int write_percent;
  logic [ADDR_WIDTH-1:0] hot[HOT_WORDS];

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int chunk = 0; chunk < WIDTH; chunk += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  function automatic logic [ADDR_WIDTH-1:0] random_addr();
    if ($urandom_range(1) == 0) begin
      return hot[$urandom_range(HOT_WORDS-1)];
    end
    return ADDR_WIDTH'($urandom_range(WORDS - 1));
  endfunction

  initial begin
    errors = 0;
    checked_reads = 0;
    collisions = 0;
    read_enable = 1'b0;
    read_addr = '0;
    write_enable = 1'b0;
    write_addr = '0;
    wdata = '0;
    for (int slot = 0; slot < HOT_WORDS; slot++) begin
      hot[slot] = ADDR_WIDTH'($urandom_range(WORDS - 1));
    end
    repeat (3) @(negedge clk);

    for (int step = 0; step < CYCLES; step++) begin
      @(posedge clk);
      #0.5;
      if (step % 800 == 0) begin
        read_percent  = $urandom_range(20, 100);
        write_percent = $urandom_range(20, 100);
      end
      read_enable = ($urandom_range(99) < read_percent);
      write_enable = ($urandom_range(99) < write_percent);
      read_addr = random_addr();
      write_addr = random_addr();
      wdata = random_word();
    end

    @(posedge clk);
    #0.5;
    read_enable  = 1'b0;
    write_enable = 1'b0;
    @(posedge clk);
    if (checked_reads < CYCLES / 20 || collisions < CYCLES / 200) begin
      $error("weak traffic: %0d reads checked, %0d same-word collisions", checked_reads,
             collisions);
      errors++;
    end
    $display("fnp_ram_1r1w %0dx%0d: %0d reads checked, %0d same-word collisions", WORDS, WIDTH,
             checked_reads, collisions);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
