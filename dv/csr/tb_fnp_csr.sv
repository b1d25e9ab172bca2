// Register block testbench: every register, refusals, interrupts, atomic counter reads
module tb_fnp_csr;
  import fnp_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 20000;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;
  always #1 i_clk = !i_clk;

  logic i_psel;
  logic i_penable;
  logic i_pwrite;
  logic [11:0] i_paddr;
  logic [31:0] i_pwdata;
  logic [3:0] i_pstrb;
  logic [31:0] o_prdata;
  logic o_pready;
  logic o_pslverr;
  logic o_irq;
  logic o_enable;
  logic o_abort_set;
  logic o_ctrl_clear;
  dram_addr_t o_ring_base;
  logic [16:0] o_ring_size;
  cmd_index_t o_ring_head;
  logic o_tail_write;
  cmd_index_t o_tail_wdata;
  cmd_index_t ring_tail;
  logic o_prec_write;
  prec_cfg_t o_prec_wdata;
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

  fnp_csr dut (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_psel            (i_psel),
      .i_penable         (i_penable),
      .i_pwrite          (i_pwrite),
      .i_paddr           (i_paddr),
      .i_pwdata          (i_pwdata),
      .i_pstrb           (i_pstrb),
      .i_pprot           (3'd0),
      .o_prdata          (o_prdata),
      .o_pready          (o_pready),
      .o_pslverr         (o_pslverr),
      .o_irq             (o_irq),
      .o_enable          (o_enable),
      .o_abort_set       (o_abort_set),
      .o_ctrl_clear      (o_ctrl_clear),
      .o_ring_base       (o_ring_base),
      .o_ring_size       (o_ring_size),
      .o_ring_head       (o_ring_head),
      .o_tail_write      (o_tail_write),
      .o_tail_wdata      (o_tail_wdata),
      .i_ring_tail       (ring_tail),
      .o_prec_write      (o_prec_write),
      .o_prec_wdata      (o_prec_wdata),
      .i_prec            (prec),
      .i_idle            (idle),
      .i_stopped         (stopped),
      .i_aborting        (aborting),
      .i_abort_done      (abort_done),
      .i_err_code        (err_code),
      .i_err_index       (err_index),
      .i_err_next        (err_next),
      .i_err_event       (err_event),
      .i_abort_done_event(abort_done_event),
      .i_nan_event       (nan_event),
      .i_nan_index       (nan_index),
      .i_barrier_event   (barrier_event),
      .i_barrier_index   (barrier_index),
      .i_barrier_irq     (barrier_irq),
      .i_mac_busy        (mac_busy),
      .i_conflict        (conflict),
      .i_dma_stall       (dma_stall)
  );

  // Sequencer stand-in: tail and precision follow the block's write strobes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_tail <= '0;
      prec      <= '0;
    end else begin
      if (o_tail_write) ring_tail <= o_tail_wdata;
      if (o_prec_write) prec <= o_prec_wdata;
    end
  end

  int errors = 0;
  int cycle = 0;
  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
      $display("TEST FAILED");
      $finish;
    end
  end

  task automatic check(input string what, input logic [31:0] seen, input logic [31:0] expected);
    if (seen !== expected) begin
      errors++;
      $error("%s: expected %h, seen %h", what, expected, seen);
    end
  endtask

  // APB transfer, no wait states expected
  task automatic apb(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic slverr);
    i_psel    <= 1'b1;
    i_penable <= 1'b0;
    i_pwrite  <= write;
    i_paddr   <= addr;
    i_pwdata  <= wdata;
    i_pstrb   <= strb;
    @(posedge i_clk);
    i_penable <= 1'b1;
    @(posedge i_clk);
    #0;
    if (o_pready !== 1'b1) begin
      errors++;
      $error("PREADY low in the access phase at %h", addr);
    end
    rdata  = o_prdata;
    slverr = o_pslverr;
    i_psel    <= 1'b0;
    i_penable <= 1'b0;
  endtask

  task automatic write_ok(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    logic slverr;
    apb(1'b1, addr, data, 4'hF, rdata, slverr);
    check($sformatf("PSLVERR on write %h", addr), {31'd0, slverr}, 32'd0);
  endtask

  task automatic write_refused(input logic [11:0] addr, input logic [31:0] data,
                               input logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    logic slverr;
    apb(1'b1, addr, data, strb, rdata, slverr);
    check($sformatf("PSLVERR expected on write %h", addr), {31'd0, slverr}, 32'd1);
  endtask

  task automatic read_expect(input logic [11:0] addr, input logic [31:0] expected);
    logic [31:0] rdata;
    logic slverr;
    apb(1'b0, addr, '0, 4'h0, rdata, slverr);
    check($sformatf("PSLVERR on read %h", addr), {31'd0, slverr}, 32'd0);
    check($sformatf("read %h", addr), rdata, expected);
  endtask

  task automatic read_refused(input logic [11:0] addr);
    logic [31:0] rdata;
    logic slverr;
    apb(1'b0, addr, '0, 4'h0, rdata, slverr);
    check($sformatf("PSLVERR expected on read %h", addr), {31'd0, slverr}, 32'd1);
    check($sformatf("read data of a refused read %h", addr), rdata, 32'd0);
  endtask

  task automatic pulse(ref logic signal_ref);
    @(negedge i_clk);
    signal_ref = 1'b1;
    @(negedge i_clk);
    signal_ref = 1'b0;
  endtask

  task automatic reset_block();
    i_rst_n <= 1'b0;
    repeat (3) @(posedge i_clk);
    i_rst_n <= 1'b1;
  endtask

  // Register reset values
  task automatic check_reset_values();
    read_expect(12'h000, 32'h464E_5055);
    read_expect(12'h004, 32'h0001_0000);
    read_expect(12'h008, 32'h0);
    read_expect(12'h00C, 32'h1);
    read_expect(12'h010, 32'h0);
    read_expect(12'h014, 32'h0);
    read_expect(12'h018, 32'h0);
    read_expect(12'h020, 32'h0);
    read_expect(12'h024, 32'h0);
    read_expect(12'h028, 32'h1);
    read_expect(12'h02C, 32'h0);
    read_expect(12'h030, 32'h0);
    read_expect(12'h040, 32'h0);
    read_expect(12'h044, 32'h0);
    read_expect(12'h048, 32'h0);
    read_expect(12'h04C, 32'h0);
    read_expect(12'h050, 32'h0);
    read_expect(12'h054, 32'h0);
    read_expect(12'h088, 32'h0);
    read_expect(12'h08C, 32'h0);
    read_expect(12'h090, 32'h0);
    read_expect(12'h094, 32'h0);
    read_expect(12'h098, 32'h0);
    read_expect(12'h09C, 32'h0);
  endtask

  initial begin
    logic [31:0] rdata;
    logic [31:0] low;
    logic slverr;
    int carry_sampled;

    i_psel = 1'b0;
    i_penable = 1'b0;
    i_pwrite = 1'b0;
    i_paddr = '0;
    i_pwdata = '0;
    i_pstrb = '0;
    idle = 1'b1;
    stopped = 1'b0;
    aborting = 1'b0;
    abort_done = 1'b0;
    err_code = '0;
    err_index = '0;
    err_next = '0;
    err_event = 1'b0;
    abort_done_event = 1'b0;
    nan_event = 1'b0;
    nan_index = '0;
    barrier_event = 1'b0;
    barrier_index = '0;
    barrier_irq = 1'b0;
    mac_busy = 1'b0;
    conflict = 1'b0;
    dma_stall = 1'b0;

    // Outputs held low in reset, then an access in the first cycle after it
    repeat (3) @(posedge i_clk);
    i_psel    <= 1'b1;
    i_penable <= 1'b0;
    @(posedge i_clk);
    i_penable <= 1'b1;
    @(posedge i_clk);
    #0;
    check("PREADY in reset", {31'd0, o_pready}, 32'd0);
    check("IRQ in reset", {31'd0, o_irq}, 32'd0);
    i_psel    <= 1'b0;
    i_penable <= 1'b0;
    i_rst_n   <= 1'b1;
    read_expect(12'h000, 32'h464E_5055);
    check_reset_values();

    // Read-write registers and their fields
    write_ok(12'h014, 32'hFFFF_FFFF);
    read_expect(12'h014, 32'hF);
    write_ok(12'h014, 32'h0);
    write_ok(12'h020, 32'hDEAD_BEEF);
    read_expect(12'h020, 32'hDEAD_BEC0);
    write_ok(12'h024, 32'h0000_01A5);
    read_expect(12'h024, 32'h0000_00A5);
    check("ring base", o_ring_base[31:0], 32'hDEAD_BEC0);
    check("ring base high", {24'd0, o_ring_base[39:32]}, 32'hA5);
    write_ok(12'h028, 32'h0000_0040);
    read_expect(12'h028, 32'h40);
    write_ok(12'h028, 32'h0001_0000);
    read_expect(12'h028, 32'h0001_0000);
    write_refused(12'h028, 32'h0000_0003);
    write_refused(12'h028, 32'h0000_0000);
    write_refused(12'h028, 32'h0002_0000);
    read_expect(12'h028, 32'h0001_0000);
    write_ok(12'h02C, 32'h1234_5678);
    read_expect(12'h02C, 32'h1234_5678);
    write_ok(12'h030, 32'h0000_0042);
    read_expect(12'h030, 32'h42);

    // Read-only registers, unmapped offsets and partial strobes
    write_refused(12'h000, 32'h1);
    write_refused(12'h00C, 32'h1);
    write_refused(12'h044, 32'h1);
    write_refused(12'h080, 32'h1);
    write_refused(12'h100, 32'h1);
    write_refused(12'h02C, 32'h5, 4'h3);
    read_expect(12'h02C, 32'h1234_5678);
    read_refused(12'h01C);
    read_refused(12'h034);
    read_refused(12'h0A0);
    read_refused(12'hFFC);

    // Precision register only while idle, never with a reserved field
    write_ok(12'h018, 32'h0000_0094);
    read_expect(12'h018, 32'h94);
    write_refused(12'h018, 32'h0000_00C0);
    idle = 1'b0;
    write_refused(12'h018, 32'h0000_0001);
    read_expect(12'h018, 32'h94);
    read_expect(12'h00C, 32'h0);
    idle = 1'b1;

    // Ring registers refused while enabled
    write_ok(12'h008, 32'h1);
    @(posedge i_clk);
    check("enable", {31'd0, o_enable}, 32'd1);
    write_refused(12'h020, 32'h0);
    write_refused(12'h024, 32'h0);
    write_refused(12'h028, 32'h8);
    write_refused(12'h030, 32'h0);
    write_ok(12'h02C, 32'h0000_0050);
    read_expect(12'h030, 32'h42);

    // Abort: set only while enabled, held until done, then cleared
    fork
      begin
        write_ok(12'h008, 32'h3);
      end
      begin
        @(posedge o_abort_set);
      end
    join
    read_expect(12'h008, 32'h3);
    aborting = 1'b1;
    write_ok(12'h008, 32'h1);
    read_expect(12'h008, 32'h3);
    aborting   = 1'b0;
    abort_done = 1'b1;
    pulse(abort_done_event);
    read_expect(12'h00C, 32'h9);
    read_expect(12'h010, 32'h8);
    fork
      write_ok(12'h008, 32'h0);
      @(posedge o_ctrl_clear);
    join
    abort_done = 1'b0;
    read_expect(12'h008, 32'h0);
    write_ok(12'h008, 32'h2);
    read_expect(12'h008, 32'h0);

    // Error record shown as the sequencer holds it
    stopped   = 1'b1;
    err_code  = 4'd8;
    err_index = 32'h0000_0107;
    err_next  = 32'h0000_0109;
    pulse(err_event);
    read_expect(12'h00C, 32'h3);
    read_expect(12'h040, 32'h8);
    read_expect(12'h044, 32'h107);
    read_expect(12'h048, 32'h109);
    read_expect(12'h010, 32'hA);
    stopped = 1'b0;

    // Interrupt: enable, W1C, and an event in the clearing cycle wins
    check("irq disabled", {31'd0, o_irq}, 32'd0);
    write_ok(12'h014, 32'h2);
    repeat (2) @(posedge i_clk);
    check("irq on error", {31'd0, o_irq}, 32'd1);
    write_ok(12'h010, 32'h2);
    repeat (2) @(posedge i_clk);
    check("irq after clear", {31'd0, o_irq}, 32'd0);
    write_ok(12'h010, 32'h8);
    read_expect(12'h010, 32'h0);
    i_psel    <= 1'b1;
    i_penable <= 1'b0;
    i_pwrite  <= 1'b1;
    i_paddr   <= 12'h010;
    i_pwdata  <= 32'h2;
    i_pstrb   <= 4'hF;
    @(posedge i_clk);
    i_penable <= 1'b1;
    err_event <= 1'b1;
    @(posedge i_clk);
    err_event <= 1'b0;
    i_psel    <= 1'b0;
    i_penable <= 1'b0;
    read_expect(12'h010, 32'h2);
    write_ok(12'h010, 32'hF);

    // Barrier and NaN records
    barrier_index = 32'h0000_003F;
    barrier_irq   = 1'b1;
    pulse(barrier_event);
    barrier_index = 32'h0000_007F;
    barrier_irq   = 1'b0;
    pulse(barrier_event);
    read_expect(12'h050, 32'h7F);
    read_expect(12'h054, 32'h2);
    read_expect(12'h010, 32'h1);
    nan_index = 32'h0000_0011;
    pulse(nan_event);
    nan_index = 32'h0000_0022;
    pulse(nan_event);
    read_expect(12'h04C, 32'h11);
    read_expect(12'h00C, 32'h11);
    read_expect(12'h010, 32'h5);

    // Event counters
    write_ok(12'h008, 32'h4);
    mac_busy <= 1'b1;
    repeat (10) @(posedge i_clk);
    mac_busy <= 1'b0;
    conflict <= 1'b1;
    repeat (3) @(posedge i_clk);
    conflict  <= 1'b0;
    dma_stall <= 1'b1;
    repeat (7) @(posedge i_clk);
    dma_stall <= 1'b0;
    read_expect(12'h088, 32'd10);
    read_expect(12'h08C, 32'd0);
    read_expect(12'h090, 32'd3);
    read_expect(12'h098, 32'd7);
    apb(1'b0, 12'h080, '0, 4'h0, low, slverr);
    apb(1'b0, 12'h080, '0, 4'h0, rdata, slverr);
    if (!(rdata - low == 32'd2)) begin
      errors++;
      $error("cycle counter advanced %0d across back-to-back reads, expected 2", rdata - low);
    end

    // Atomic read across a carry into the upper half. The LO read comes one
    // cycle later each round, so one of them samples the cycle in which the
    // carry into the upper half is still pending.
    carry_sampled = 0;
    for (int start = 0; start < 4; start++) begin
      force dut.counter_low_r = {32'd0, 32'd0, 32'hFFFF_FFFE, 32'd0};
      force dut.counter_high_r = {32'd0, 32'd0, 32'h0000_0004, 32'd0};
      @(posedge i_clk);
      release dut.counter_low_r;
      release dut.counter_high_r;
      mac_busy <= 1'b1;
      repeat (start) @(posedge i_clk);
      apb(1'b0, 12'h088, '0, 4'h0, low, slverr);
      repeat (4) @(posedge i_clk);
      apb(1'b0, 12'h08C, '0, 4'h0, rdata, slverr);
      mac_busy <= 1'b0;
      if (!((low >= 32'hFFFF_FFF0 && rdata == 32'h4) || (low < 32'h10 && rdata == 32'h5))) begin
        errors++;
        $error("counter read not atomic: low %h high %h", low, rdata);
      end
      $display("atomic read round %0d: low %h high %h", start, low, rdata);
      if (low == 32'h0) begin
        carry_sampled++;
      end
    end
    if (carry_sampled == 0) begin
      errors++;
      $error("no LO read sampled the cycle of a pending carry");
    end

    // A one-cycle reset at a clock edge with the interrupt raised, which the
    // reset clears
    err_code  = '0;
    err_index = '0;
    err_next  = '0;
    write_ok(12'h014, 32'h2);
    pulse(err_event);
    repeat (2) @(posedge i_clk);
    check("irq before a one-cycle reset", {31'd0, o_irq}, 32'd1);
    i_rst_n <= 1'b0;
    @(posedge i_clk);
    i_rst_n <= 1'b1;
    @(posedge i_clk);
    #0;
    check("irq after a one-cycle reset", {31'd0, o_irq}, 32'd0);
    check_reset_values();

    // Reset in mid-traffic, then an access in the first cycle after it
    err_code  = '0;
    err_index = '0;
    err_next  = '0;
    write_ok(12'h014, 32'hF);
    i_psel    <= 1'b1;
    i_penable <= 1'b0;
    i_pwrite  <= 1'b1;
    i_paddr   <= 12'h02C;
    i_pwdata  <= 32'hFFFF;
    @(posedge i_clk);
    i_rst_n   <= 1'b0;
    i_penable <= 1'b1;
    @(posedge i_clk);
    #0;
    check("PREADY in reset mid-access", {31'd0, o_pready}, 32'd0);
    i_psel    <= 1'b0;
    i_penable <= 1'b0;
    reset_block();
    check_reset_values();
    check("irq after reset", {31'd0, o_irq}, 32'd0);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
