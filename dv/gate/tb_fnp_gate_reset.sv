// Reset from an unknown state: every control output is known from reset on
module tb_fnp_gate_reset;
  import fnp_pkg::*;

  parameter int unsigned NUM_ENGINES = 4;
  parameter int unsigned VPU_LANES = 8;
  parameter int unsigned RESET_CYCLES = 16;
  parameter int unsigned IDLE_CYCLES = 200;

  localparam realtime CLOCK_PERIOD = 2.778ns;

  // Register offsets and reset values, as the interface specification gives them
  localparam logic [APB_ADDR_W-1:0] ID_OFFSET = 12'h000;
  localparam logic [APB_ADDR_W-1:0] STATUS_OFFSET = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] IRQ_STATUS_OFFSET = 12'h010;
  localparam logic [APB_ADDR_W-1:0] UNMAPPED_OFFSET = 12'h01C;
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h464E_5055;
  localparam logic [APB_DATA_W-1:0] STATUS_IDLE = 32'h0000_0001;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [APB_ADDR_W-1:0] paddr = '0;
  logic [APB_DATA_W-1:0] pwdata = '0;
  logic [3:0] pstrb = '1;
  logic [2:0] pprot = '0;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  logic [AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [AXI_LEN_W-1:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic awvalid;
  logic awready = 1'b0;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready = 1'b0;
  logic [AXI_ID_W-1:0] bid = '0;
  logic [1:0] bresp = '0;
  logic bvalid = 1'b0;
  logic bready;
  logic [AXI_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [AXI_LEN_W-1:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic arvalid;
  logic arready = 1'b0;
  logic [AXI_ID_W-1:0] rid = '0;
  logic [AXI_DATA_W-1:0] rdata = '0;
  logic [1:0] rresp = '0;
  logic rlast = 1'b0;
  logic rvalid = 1'b0;
  logic rready;

  always #(CLOCK_PERIOD / 2) clk = ~clk;

  fnp_top #(
      .NUM_ENGINES(NUM_ENGINES),
      .VPU_LANES  (VPU_LANES)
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

  // Control outputs, in the order of the reset section
  localparam int unsigned CONTROLS = 8;
  localparam string CONTROL_NAMES[CONTROLS] = '{
      "o_pready",
      "o_pslverr",
      "o_irq",
      "o_arvalid",
      "o_awvalid",
      "o_wvalid",
      "o_rready",
      "o_bready"
  };
  logic [CONTROLS-1:0] controls;
  assign controls = {bready, rready, wvalid, awvalid, arvalid, irq, pslverr, pready};

  int unsigned error_count = 0;
  int unsigned checked_cycles = 0;
  int unsigned reset_edges = 0;
  bit released = 1'b0;

  task automatic fail(string message);
    $display("ERROR: %0t: %s", $time, message);
    error_count++;
  endtask

  // Outputs settle after each rising edge, so they are judged at the falling
  // one. In reset they must be low once the first edge has taken the
  // synchronous reset in.
  always @(negedge clk) begin
    if (!released && reset_edges >= 1) begin
      for (int index = 0; index < CONTROLS; index++) begin
        if (controls[index] !== 1'b0) begin
          fail($sformatf(
               "%s is %b after %0d edges in reset",
               CONTROL_NAMES[index],
               controls[index],
               reset_edges
               ));
        end
      end
    end
    if (released) begin
      checked_cycles++;
      for (int index = 0; index < CONTROLS; index++) begin
        if ($isunknown(controls[index])) begin
          fail($sformatf(
               "%s is unknown %0d cycles after reset", CONTROL_NAMES[index], checked_cycles));
        end
      end
    end
  end

  // APB read, with its data and error response judged in the access phase
  task automatic apb_read(input logic [APB_ADDR_W-1:0] address,
                          input logic [APB_DATA_W-1:0] expected, input logic expect_error);
    @(posedge clk);
    psel   <= 1'b1;
    paddr  <= address;
    pwrite <= 1'b0;
    @(posedge clk);
    penable <= 1'b1;
    @(negedge clk);
    if (pready !== 1'b1)
      fail($sformatf("PREADY is %b in the access phase at %03h", pready, address));
    if (pslverr !== expect_error) begin
      fail($sformatf("PSLVERR is %b at %03h, expected %b", pslverr, address, expect_error));
    end
    if (!expect_error && prdata !== expected) begin
      fail($sformatf("read %08h at %03h, expected %08h", prdata, address, expected));
    end
    @(posedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  // The macro models check their enables at every edge. At the first edge of
  // reset the registers that drive those enables are still unknown, because
  // the reset is synchronous, so their checks start from the second edge.
  initial begin
    $assertoff(0, u_dut);
    @(negedge clk);
    $asserton(0, u_dut);
  end

  initial begin
    repeat (RESET_CYCLES) begin
      @(posedge clk);
      reset_edges++;
    end
    rst_n <= 1'b1;
    released = 1'b1;

    // Idle, then the responses of the first accesses, with every AXI ready
    // high so that nothing waits on the memory side
    repeat (IDLE_CYCLES / 2) @(posedge clk);
    awready <= 1'b1;
    wready  <= 1'b1;
    arready <= 1'b1;
    apb_read(ID_OFFSET, ID_VALUE, 1'b0);
    apb_read(STATUS_OFFSET, STATUS_IDLE, 1'b0);
    apb_read(IRQ_STATUS_OFFSET, '0, 1'b0);
    apb_read(UNMAPPED_OFFSET, '0, 1'b1);
    repeat (IDLE_CYCLES / 2) @(posedge clk);

    @(negedge clk);
    $display("Reset held for %0d cycles, %0d control outputs judged in %0d cycles after it",
             RESET_CYCLES, CONTROLS, checked_cycles);
    if (error_count == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("%0d errors", error_count);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
