// Distribution network of one operand: staging, hold entries and routing
//
// Fetched blocks wait in the staging FIFO. A step with install set moves the
// staging head into its hold entry and routes it in the same step, any other
// step routes the entry as it stands. The vector is read in the cycle after
// the step and routed in three register stages, so lanes leave DNET_LATENCY
// cycles after the step. Abort empties the staging FIFO and the hold entries
// and drops the blocks that still arrive while it is held.
module fnp_dnet #(
    parameter int LANES = 128
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                                         i_block_valid,
    input logic [LANES/8-1:0][fnp_pkg::UMEM_WORD_W-1:0] i_block,

    input logic                   i_step_valid,
    input fnp_pkg::operand_step_t i_step,
    input logic                   i_invalidate,
    input logic                   i_abort,

    output logic                                  o_valid,
    output logic [LANES-1:0][fnp_pkg::BF16_W-1:0] o_lanes,
    output logic [LANES-1:0]                      o_present
);

  import fnp_pkg::*;

  localparam int VECTOR_W = LANES * BF16_W;
  localparam int STAGE_PTR_W = $clog2(STAGE_DEPTH);
  localparam int STAGE_COUNT_W = $clog2(STAGE_DEPTH + 1);
  localparam logic [STAGE_COUNT_W-1:0] STAGE_FULL = STAGE_COUNT_W'(STAGE_DEPTH);
  localparam int ROUTE_STAGES = 3;

  typedef logic [VECTOR_W-1:0] vector_t;

  // Staging FIFO
  logic [STAGE_PTR_W-1:0] stage_write_ptr_r;
  logic [STAGE_PTR_W-1:0] stage_read_ptr_r;
  logic [STAGE_COUNT_W-1:0] stage_count_r;
  logic stage_ready;
  logic stage_valid;
  logic stage_push;
  vector_t stage_rdata;
  logic install;

  // Hold entries
  vector_t [HOLD_ENTRIES-1:0] hold;
  logic [HOLD_ENTRIES-1:0] hold_valid_r;
  logic [HOLD_ENTRIES-1:0] hold_valid_nxt;

  // Step one cycle on, when its vector is read
  logic select_valid_r;
  logic select_install_r;
  logic [1:0] select_entry_r;
  route_t route_r;
  logic [ROWS_LOG2_W-1:0] rows_log2_r;
  logic [VALID_ROWS_W-1:0] rows_valid_r;
  logic [VALID_COLS_W-1:0] cols_valid_r;
  vector_t select;
  logic [LANES-1:0][BF16_W-1:0] select_lanes;

  assign install = i_step_valid && i_step.install;

  // The fetches that the unified memory still serves under abort land here,
  // so blocks are dropped for as long as the abort is held
  assign stage_push = i_block_valid && !i_abort;

  // Staging FIFO in a RAM. The head is read in the step's cycle and arrives
  // with the registered step, and the FIFO is never full on the cycle its
  // head is read, so a write never meets the read of its own word.
  assign stage_ready = (stage_count_r != STAGE_FULL);
  assign stage_valid = (stage_count_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_write_ptr_r <= '0;
      stage_read_ptr_r  <= '0;
      stage_count_r     <= '0;
    end else if (i_abort) begin
      stage_write_ptr_r <= '0;
      stage_read_ptr_r  <= '0;
      stage_count_r     <= '0;
    end else begin
      if (stage_push) begin
        stage_write_ptr_r <= stage_write_ptr_r + 1'b1;
      end
      if (install) begin
        stage_read_ptr_r <= stage_read_ptr_r + 1'b1;
      end
      stage_count_r <= stage_count_r + STAGE_COUNT_W'(stage_push) - STAGE_COUNT_W'(install);
    end
  end

  fnp_ram_1r1w #(
      .WORDS(STAGE_DEPTH),
      .WIDTH(VECTOR_W)
  ) u_stage (
      .i_clk  (i_clk),
      .i_ren  (install),
      .i_raddr(stage_read_ptr_r),
      .o_rdata(stage_rdata),
      .i_wen  (stage_push),
      .i_waddr(stage_write_ptr_r),
      .i_wdata(i_block)
  );

  // Invalidate empties every entry before a step of the same cycle installs
  always_comb begin
    hold_valid_nxt = i_invalidate ? '0 : hold_valid_r;
    if (install) begin
      hold_valid_nxt[i_step.entry] = 1'b1;
    end
    if (i_abort) begin
      hold_valid_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= '0;
    end else begin
      hold_valid_r <= hold_valid_nxt;
    end
  end

  // One register per entry. An install writes its entry in the cycle after
  // the step, which is also when a following step reads it, so the read sees
  // the new block from the next cycle on.
  for (genvar entry = 0; entry < HOLD_ENTRIES; entry++) begin : g_hold
    vector_t hold_r;

    always_ff @(posedge i_clk) begin
      if (select_valid_r && select_install_r && select_entry_r == 2'(entry)) begin
        hold_r <= stage_rdata;
      end
    end

    assign hold[entry] = hold_r;
  end

  // Step fields
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      select_valid_r <= 1'b0;
    end else begin
      select_valid_r <= i_step_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_step_valid) begin
      select_install_r <= i_step.install;
      select_entry_r   <= i_step.entry;
      route_r          <= i_step.route;
      rows_log2_r      <= i_step.rows_log2;
      rows_valid_r     <= i_step.rows_valid;
      cols_valid_r     <= i_step.cols_valid;
    end
  end

  assign select = select_install_r ? stage_rdata : hold[select_entry_r];
  assign select_lanes = select;

  fnp_dnet_route #(
      .LANES(LANES)
  ) u_route (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (select_valid_r),
      .i_lanes     (select_lanes),
      .i_route     (route_r),
      .i_rows_log2 (rows_log2_r),
      .i_rows_valid(rows_valid_r),
      .i_cols_valid(cols_valid_r),
      .o_valid     (o_valid),
      .o_lanes     (o_lanes),
      .o_present   (o_present)
  );

`ifndef SYNTHESIS
  // Checks
  initial begin
    if (1 + ROUTE_STAGES != DNET_LATENCY) begin
      $fatal(1, "fnp_dnet: %0d pipeline stages against DNET_LATENCY %0d", 1 + ROUTE_STAGES,
             DNET_LATENCY);
    end
  end

  int cycles_since_reset;

  fnp_cycles_since_reset u_since_reset (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_cycles(cycles_since_reset)
  );

  a_staging_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_push |-> stage_ready)
  else $error("fnp_dnet: block arrived with %0d blocks staged", stage_count_r);

  a_install_has_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) install |-> stage_valid)
  else $error("fnp_dnet: install with an empty staging FIFO");

  a_step_uses_valid_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      i_step_valid && !i_step.install |-> hold_valid_r[i_step.entry] && !i_invalidate)
  else $error("fnp_dnet: step reads empty hold entry %0d", i_step.entry);

  a_abort_empties :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_abort ##1 cycles_since_reset >= 1 |-> stage_count_r == '0 && hold_valid_r == '0)
  else $error("fnp_dnet: staging or hold entries kept through an abort");

  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cycles_since_reset >= DNET_LATENCY |-> o_valid == $past(
      i_step_valid, DNET_LATENCY
  ))
  else $error("fnp_dnet: output not DNET_LATENCY cycles after its step");

  a_step_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_step_valid, i_invalidate, i_abort}
  ))
  else $error("fnp_dnet: unknown step, invalidate or abort");
`endif

endmodule
