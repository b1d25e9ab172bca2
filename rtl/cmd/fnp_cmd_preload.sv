// Issue stage of the preload path
//
// Preload steps wait here in loop order, at most one issues a cycle, and each
// drives only the network of its mode (B in WS, A in IS), so a step can share
// its cycle with a compute step of the same mode on the other network. A step
// of slot s waits until every earlier compute command that reads s has issued
// its last step and until no compute step in flight reads its PEs of s later
// than the cycle of the write.
module fnp_cmd_preload
  import fnp_pkg::*;
  import fnp_cmd_pkg::*;
#(
    parameter int STEP_DEPTH = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_clear,

    input  logic  i_step_valid,
    input  step_t i_step,
    output logic  o_step_ready,

    // Blocks of the network this path holds, and their bank losses
    input logic i_block_a_valid,
    input logic i_block_b_valid,
    input logic i_fetch_a_conflict,
    input logic i_fetch_b_conflict,
    input logic i_fetch_a_dma_loss,
    input logic i_fetch_b_dma_loss,

    // Compute commands finished per slot, and cycles until each slot's last read
    input ticket_t [SLOTS-1:0]                  i_slot_finished,
    input logic    [SLOTS-1:0][READ_TIME_W-1:0] i_slot_read,
    input logic    [SLOTS-1:0]                  i_slot_read_ws,

    // Steps to the networks and engines
    output logic          o_step_a_valid,
    output logic          o_step_b_valid,
    output operand_step_t o_step,
    output logic          o_invalidate,
    output logic          o_ce_valid,
    output ce_ctl_t       o_ce_ctl,

    output logic    o_install_a,
    output logic    o_install_b,
    output logic    o_finish,
    output mode_e   o_finish_mode,
    output logic    o_contract_done,
    output sb_tag_t o_contract_done_tag,

    output logic o_conflict_wait,
    output logic o_dma_wait,
    output logic o_busy
);

  // Cycles after the issue decision, which is one cycle before o_step_*_valid
  localparam int CE_AT = 1 + DNET_LATENCY;
  localparam int DONE_AT = CE_AT + CE_CHAIN_LATENCY;
  localparam int BLOCK_COUNT_W = $clog2(STAGE_DEPTH + 1);

  // Step queue
  logic fifo_valid;
  step_t head;
  logic issue;
  logic [$clog2(STEP_DEPTH+1)-1:0] fifo_count;
  logic fifo_rst_n;

  assign fifo_rst_n = i_rst_n && !i_clear;

  fnp_fifo #(
      .DEPTH(STEP_DEPTH),
      .WIDTH($bits(step_t))
  ) u_steps (
      .i_clk  (i_clk),
      .i_rst_n(fifo_rst_n),
      .i_valid(i_step_valid),
      .o_ready(o_step_ready),
      .i_data (i_step),
      .o_valid(fifo_valid),
      .i_ready(issue),
      .o_data (head),
      .o_count(fifo_count)
  );

  // Network of the head step
  logic head_a;
  logic head_b;

  assign head_a = uses_a(head.setup.mode, STEP_PRELOAD);
  assign head_b = uses_b(head.setup.mode, STEP_PRELOAD);

  // Hazards
  logic [BLOCK_COUNT_W-1:0] a_blocks_r;
  logic [BLOCK_COUNT_W-1:0] b_blocks_r;
  logic blocks_ready;
  logic order_ready;
  logic read_done;
  logic others_ready;
  logic [READ_TIME_W-1:0] read_limit;

  assign blocks_ready = (!head.install_a || a_blocks_r != '0)
      && (!head.install_b || b_blocks_r != '0);

  // Slot order
  assign order_ready = !ticket_waits(
      head.setup.slot_ticket[head.fields.slot], i_slot_finished[head.fields.slot]
  );

  // PE line p of the slot is read p * MAC_LATENCY cycles after a compute step
  // of the same mode issues, and a write in the cycle of that read still lets
  // it see the old value. A step of the other mode reads the preload's PEs on
  // every line, up to line 3, so the preload waits for all of them.
  assign read_limit = (i_slot_read_ws[head.fields.slot] == (head.setup.mode == MODE_WS))
      ? READ_TIME_W'((PE_DIM - 1 - 32'(head.fields.pe_index)) * MAC_LATENCY) : '0;
  assign read_done = i_slot_read[head.fields.slot] <= read_limit;

  assign others_ready = fifo_valid && !i_clear && order_ready && read_done;
  assign issue = others_ready && blocks_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      a_blocks_r <= '0;
      b_blocks_r <= '0;
    end else begin
      a_blocks_r <= a_blocks_r + BLOCK_COUNT_W'(i_block_a_valid)
          - BLOCK_COUNT_W'(issue && head.install_a);
      b_blocks_r <= b_blocks_r + BLOCK_COUNT_W'(i_block_b_valid)
          - BLOCK_COUNT_W'(issue && head.install_b);
    end
  end

  // Bank losses stick until the block they delayed arrives
  logic a_conflict_seen_r;
  logic b_conflict_seen_r;
  logic a_dma_seen_r;
  logic b_dma_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      a_conflict_seen_r <= 1'b0;
      b_conflict_seen_r <= 1'b0;
      a_dma_seen_r <= 1'b0;
      b_dma_seen_r <= 1'b0;
    end else begin
      a_conflict_seen_r <= i_fetch_a_conflict || (a_conflict_seen_r && !i_block_a_valid);
      b_conflict_seen_r <= i_fetch_b_conflict || (b_conflict_seen_r && !i_block_b_valid);
      a_dma_seen_r <= i_fetch_a_dma_loss || (a_dma_seen_r && !i_block_a_valid);
      b_dma_seen_r <= i_fetch_b_dma_loss || (b_dma_seen_r && !i_block_b_valid);
    end
  end

  // Step outputs
  operand_step_t step;
  ce_ctl_t ctl;

  always_comb begin
    step = head_a ? operand_a(head) : operand_b(head);
    ctl  = engine_control(head);
  end

  logic step_a_valid_r;
  logic step_b_valid_r;
  logic invalidate_r;
  ce_ctl_t ctl_r;
  logic [DNET_LATENCY-1:0] ce_valid_r;
  ce_ctl_t ce_ctl_r[DNET_LATENCY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      step_a_valid_r <= 1'b0;
      step_b_valid_r <= 1'b0;
      invalidate_r <= 1'b0;
      ce_valid_r <= '0;
    end else begin
      step_a_valid_r <= issue && head_a;
      step_b_valid_r <= issue && head_b;
      invalidate_r <= issue && head.first;
      ce_valid_r <= {ce_valid_r[DNET_LATENCY-2:0], step_a_valid_r || step_b_valid_r};
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      o_step <= step;
      ctl_r  <= ctl;
    end
    ce_ctl_r[0] <= ctl_r;
    for (int stage = 1; stage < DNET_LATENCY; stage++) begin
      ce_ctl_r[stage] <= ce_ctl_r[stage-1];
    end
  end

  assign o_step_a_valid = step_a_valid_r;
  assign o_step_b_valid = step_b_valid_r;
  assign o_invalidate = invalidate_r;
  assign o_ce_valid = ce_valid_r[DNET_LATENCY-1];
  assign o_ce_ctl = ce_ctl_r[DNET_LATENCY-1];
  assign o_install_a = issue && head.install_a;
  assign o_install_b = issue && head.install_b;
  assign o_finish = issue && head.last;
  assign o_finish_mode = head.setup.mode;

  // A preload CONTRACT retires when its last step has left the engines
  logic [DONE_AT-1:0] done_valid_r;
  sb_tag_t done_tag_r[DONE_AT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      done_valid_r <= '0;
    end else begin
      done_valid_r <= {done_valid_r[DONE_AT-2:0], issue && head.last};
    end
  end

  always_ff @(posedge i_clk) begin
    done_tag_r[0] <= head.setup.tag;
    for (int stage = 1; stage < DONE_AT; stage++) begin
      done_tag_r[stage] <= done_tag_r[stage-1];
    end
  end

  assign o_contract_done = done_valid_r[DONE_AT-1];
  assign o_contract_done_tag = done_tag_r[DONE_AT-1];

  // Counter causes
  logic waits_on_a;
  logic waits_on_b;

  assign waits_on_a = head.install_a && a_blocks_r == '0;
  assign waits_on_b = head.install_b && b_blocks_r == '0;
  assign o_dma_wait = others_ready
      && ((waits_on_a && a_dma_seen_r) || (waits_on_b && b_dma_seen_r));
  assign o_conflict_wait = others_ready
      && ((waits_on_a && a_conflict_seen_r) || (waits_on_b && b_conflict_seen_r));
  assign o_busy = fifo_count != '0 || step_a_valid_r || step_b_valid_r || ce_valid_r != '0
      || done_valid_r != '0;

`ifndef SYNTHESIS
  // Checks
  int cycles_since_reset;

  fnp_cycles_since_reset u_since_reset (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_cycles(cycles_since_reset)
  );

  a_preload_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      fifo_valid |-> head.setup.kind == STEP_PRELOAD
      && (head.setup.mode == MODE_WS || head.setup.mode == MODE_IS))
  else $error("fnp_cmd_preload: compute or OS step on the preload path");

  a_one_network :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      fifo_valid |-> head_a != head_b)
  else $error("fnp_cmd_preload: preload step on both networks");

  a_install_own_network :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      fifo_valid |-> (head_a || !head.install_a) && (head_b || !head.install_b))
  else $error("fnp_cmd_preload: install on the network the step does not use");

  a_issue_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      issue |-> order_ready && read_done)
  else $error("fnp_cmd_preload: preload issued before the compute steps that read its slot");

  a_ce_follows_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      (o_step_a_valid || o_step_b_valid) ##DNET_LATENCY cycles_since_reset >= DNET_LATENCY
      |-> o_ce_valid)
  else $error("fnp_cmd_preload: engine control did not follow its step");

  a_block_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(a_blocks_r) <= STAGE_DEPTH && 32'(b_blocks_r) <= STAGE_DEPTH)
  else $error("fnp_cmd_preload: more blocks staged than STAGE_DEPTH");

  a_invalidate_with_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      o_invalidate |-> (o_step_a_valid || o_step_b_valid) && o_step.install)
  else $error("fnp_cmd_preload: invalidate without an installing first step");
`endif

endmodule
