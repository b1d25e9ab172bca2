// Issue stage of compute steps, the only stall point of the contraction path
//
// Steps leave the step queue in loop order, at most one a cycle. Every update
// that a step causes reaches the reduction network at a cycle we know at
// issue, so we keep the recent update rows with their times and hold a step
// whose row would come too soon after the same row. Times are kept relative
// to the current cycle and count down. Engine control follows the operand
// step by exactly DNET_LATENCY cycles, and a command's hold-entry invalidate
// goes out with its first step on the networks it uses.
module fnp_cmd_issue
  import fnp_pkg::*;
  import fnp_cmd_pkg::*;
#(
    parameter int STEP_DEPTH = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_clear,

    input  logic  i_step_valid,
    input  step_t i_step,
    output logic  o_step_ready,

    // Preloads finished, against the ticket of a command's first step
    input ticket_t i_preload_finished,

    // Blocks and bank losses from the unified memory
    input logic i_block_a_valid,
    input logic i_block_b_valid,
    input logic i_fetch_a_conflict,
    input logic i_fetch_b_conflict,
    input logic i_fetch_a_dma_loss,
    input logic i_fetch_b_dma_loss,
    input logic i_wb_credit,

    // Steps to the networks and engines
    output logic          o_step_a_valid,
    output logic          o_step_b_valid,
    output operand_step_t o_step_a,
    output operand_step_t o_step_b,
    output logic          o_invalidate_a,
    output logic          o_invalidate_b,
    output logic          o_ce_valid,
    output ce_ctl_t       o_ce_ctl,

    output logic o_install_a,
    output logic o_install_b,

    // Last step of a command, and the read times of the stationary slots
    output logic                               o_finish,
    output mode_e                              o_finish_mode,
    output logic  [SLOTS-1:0]                  o_finish_slots,
    output logic  [SLOTS-1:0][READ_TIME_W-1:0] o_slot_read,
    output logic  [SLOTS-1:0]                  o_slot_read_ws,
    output logic                               o_ticket_wait,

    output logic o_mac_busy,
    output logic o_conflict_wait,
    output logic o_dma_wait,
    output logic o_busy
);

  // Cycles after the issue decision, which is one cycle before o_step_*_valid
  localparam int CE_AT = 1 + DNET_LATENCY;
  localparam int CHAIN_OUT_AT = CE_AT + CE_CHAIN_LATENCY;
  localparam int OS_DRAIN_AT = CE_AT + CE_OS_DRAIN_DELAY;
  localparam int OS_RESULT_AT = CE_AT + MAC_LATENCY;
  localparam int LINE_SPAN = (PE_DIM - 1) * MAC_LATENCY;
  localparam int TIME_W = int'(STEP_TIME_W);
  localparam int HISTORY = ACC_UPDATE_GAP - 1;
  localparam int SLOT_WINDOW = SLOTS - 1;
  localparam int BLOCK_COUNT_W = $clog2(STAGE_DEPTH + 1);
  localparam int WB_COUNT_W = $clog2(WB_ENTRIES + 1);

  // Updates reach the memory one a cycle in issue order, so only the newest
  // HISTORY of them can come too close to a new one. An OS tile end gives
  // PE_DIM updates, and we keep the last TILE_ENTRIES of them.
  localparam int TILE_ENTRIES = (PE_DIM < HISTORY) ? PE_DIM : HISTORY;

  // Earliest issue of the first step of a command that starts on idle
  // engines, in cycles after the step enters the queue. Its block request
  // leaves a cycle later, and a plain first block would let it go at
  // UMEM_READ_LATENCY + 3, so the floor costs a plain start one cycle and a
  // transposed first block may lose one bank cycle without starting later.
  localparam int START_FLOOR = UMEM_READ_LATENCY + 4;
  localparam int START_WAIT_W = $clog2(START_FLOOR);

  typedef logic [TIME_W-1:0] time_t;

  function automatic time_t count_down(time_t value);
    return (value == '0) ? '0 : value - 1'b1;
  endfunction

  // Step queue
  logic fifo_valid;
  step_t head;
  logic issue;
  logic [$clog2(STEP_DEPTH+1)-1:0] fifo_count;
  logic fifo_rst_n;

  assign fifo_rst_n = i_rst_n && !i_clear;

  fnp_cmd_step_queue #(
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

  // Stage state
  logic [BLOCK_COUNT_W-1:0] a_blocks_r;
  logic [BLOCK_COUNT_W-1:0] b_blocks_r;
  logic [WB_COUNT_W-1:0] wb_credits_r;
  time_t engine_busy_r;
  time_t ws_busy_r;
  time_t is_busy_r;
  logic [READ_TIME_W-1:0] slot_read_r[SLOTS];
  logic [SLOTS-1:0] slot_read_ws_r;
  time_t drain_end_r;
  time_t slot_drain_end_r[SLOTS];
  logic [SLOT_WINDOW-1:0] slot_used_r;
  logic [SLOT_W-1:0] slot_seen_r[SLOT_WINDOW];
  logic [HISTORY-1:0] history_valid_r;
  acc_row_t history_row_r[HISTORY];
  time_t history_time_r[HISTORY];
  logic a_conflict_seen_r;
  logic b_conflict_seen_r;
  logic a_dma_seen_r;
  logic b_dma_seen_r;
  logic [START_WAIT_W-1:0] start_wait_r;

  // What the head step would cause
  logic os_mode;
  logic chain_update;
  logic os_update;
  logic pair_held;
  logic drains;
  logic [2:0] credits_needed;
  time_t drain_start;
  time_t update_time[PE_DIM];
  acc_row_t update_row[PE_DIM];
  logic [PE_DIM-1:0] update_valid;

  assign os_mode = head.setup.mode == MODE_OS;
  assign chain_update = !os_mode;
  assign os_update = os_mode && head.pe_last;
  assign drains = head.setup.drain && head.acc_last;

  // The first half of a pair is held in the reduction network, so only the
  // second half reaches the accumulation memory and needs a credit
  assign pair_held = head.setup.pair && !head.pair_second;
  assign drain_start = (drain_end_r > time_t'(OS_DRAIN_AT)) ? drain_end_r : time_t'(OS_DRAIN_AT);

  always_comb begin
    credits_needed = '0;
    if (pair_held) begin
      credits_needed = '0;
    end else if (drains && chain_update) begin
      credits_needed = 3'd1;
    end else if (drains && os_update) begin
      credits_needed = 3'(PE_DIM);
    end
  end

  always_comb begin
    for (int row = 0; row < PE_DIM; row++) begin
      update_valid[row] = !pair_held && (os_update || (chain_update && row == 0));
      update_row[row]   = head.fields.row + acc_row_t'(row);
      update_time[row]  = os_update ? drain_start + time_t'(row) : time_t'(CHAIN_OUT_AT);
    end
  end

  // Hazards
  logic blocks_ready;
  logic credits_ready;
  logic slot_free;
  logic row_free;
  logic engines_ready;
  logic output_free;
  logic drain_slot_free;
  logic start_free;
  logic ticket_free;
  logic order_ready;
  logic others_ready;

  assign blocks_ready = (!head.install_a || a_blocks_r != '0)
      && (!head.install_b || b_blocks_r != '0);
  assign credits_ready = WB_COUNT_W'(credits_needed) <= wb_credits_r;

  always_comb begin
    slot_free = 1'b1;
    for (int past = 0; past < SLOT_WINDOW; past++) begin
      if (os_mode && slot_used_r[past] && slot_seen_r[past] == head.fields.slot) begin
        slot_free = 1'b0;
      end
    end
  end

  always_comb begin
    row_free = 1'b1;
    for (int row = 0; row < PE_DIM; row++) begin
      for (int past = 0; past < HISTORY; past++) begin
        if (update_valid[row] && history_valid_r[past] && history_row_r[past] == update_row[row]
            && update_time[row] - history_time_r[past] < time_t'(ACC_UPDATE_GAP)) begin
          row_free = 1'b0;
        end
      end
    end
  end

  // A WS step uses PE row i, and an IS step PE column j, 4i (4j) cycles after
  // it issues, so a step of another mode waits until the last one has left
  // line 3. An OS step uses every PE only in its own cycle.
  always_comb begin
    case (head.setup.mode)
      MODE_WS: engines_ready = is_busy_r == '0;
      MODE_IS: engines_ready = ws_busy_r == '0;
      default: engines_ready = ws_busy_r == '0 && is_busy_r == '0;
    endcase
  end

  // A chain result must leave the engine after the OS drains queued there.
  // OS drains always follow earlier chain results, by the rule above.
  assign output_free = os_mode || drain_end_r <= time_t'(CHAIN_OUT_AT);

  // A command's first step follows the last step of every earlier preload
  assign ticket_free = !head.first || !ticket_waits(head.setup.preload_ticket, i_preload_finished);

  // The slot's drain registers must be read out before the tile end overwrites them
  assign drain_slot_free = !os_update
      || slot_drain_end_r[head.fields.slot] <= time_t'(OS_RESULT_AT);

  // Idle start
  logic start_idle;

  assign start_idle = fifo_count == '0 && engine_busy_r == '0;
  assign start_free = !head.first || start_wait_r == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      start_wait_r <= '0;
    end else if (i_step_valid && o_step_ready && i_step.first && start_idle) begin
      start_wait_r <= START_WAIT_W'(START_FLOOR - 1);
    end else if (start_wait_r != '0) begin
      start_wait_r <= start_wait_r - 1'b1;
    end
  end

  assign order_ready = fifo_valid && !i_clear && credits_ready && slot_free && row_free
      && engines_ready && output_free && drain_slot_free && start_free;
  assign others_ready = order_ready && ticket_free;
  assign issue = others_ready && blocks_ready;

  // State updates
  time_t busy_until;

  // Every step holds the engines for the length of the chain, which the idle
  // start and the busy flag look at
  always_comb begin
    busy_until = time_t'(CHAIN_OUT_AT);
    if (os_update && drain_start + time_t'(PE_DIM - 1) > time_t'(CHAIN_OUT_AT)) begin
      busy_until = drain_start + time_t'(PE_DIM - 1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      a_blocks_r <= '0;
      b_blocks_r <= '0;
      engine_busy_r <= '0;
      ws_busy_r <= '0;
      is_busy_r <= '0;
      drain_end_r <= '0;
      slot_used_r <= '0;
      history_valid_r <= '0;
      a_conflict_seen_r <= 1'b0;
      b_conflict_seen_r <= 1'b0;
      a_dma_seen_r <= 1'b0;
      b_dma_seen_r <= 1'b0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        slot_drain_end_r[slot] <= '0;
        slot_read_r[slot] <= '0;
      end
      slot_read_ws_r <= '0;
    end else begin
      a_blocks_r <= a_blocks_r + BLOCK_COUNT_W'(i_block_a_valid)
          - BLOCK_COUNT_W'(issue && head.install_a);
      b_blocks_r <= b_blocks_r + BLOCK_COUNT_W'(i_block_b_valid)
          - BLOCK_COUNT_W'(issue && head.install_b);

      // Bank losses stick until the block they delayed arrives
      a_conflict_seen_r <= i_fetch_a_conflict || (a_conflict_seen_r && !i_block_a_valid);
      b_conflict_seen_r <= i_fetch_b_conflict || (b_conflict_seen_r && !i_block_b_valid);
      a_dma_seen_r <= i_fetch_a_dma_loss || (a_dma_seen_r && !i_block_a_valid);
      b_dma_seen_r <= i_fetch_b_dma_loss || (b_dma_seen_r && !i_block_b_valid);

      engine_busy_r <= count_down(engine_busy_r);
      ws_busy_r <= count_down(ws_busy_r);
      is_busy_r <= count_down(is_busy_r);
      drain_end_r <= count_down(drain_end_r);
      for (int slot = 0; slot < SLOTS; slot++) begin
        slot_drain_end_r[slot] <= count_down(slot_drain_end_r[slot]);
        if (slot_read_r[slot] != '0) begin
          slot_read_r[slot] <= slot_read_r[slot] - 1'b1;
        end
      end
      for (int past = 0; past < HISTORY; past++) begin
        history_time_r[past] <= count_down(history_time_r[past]);
      end

      slot_used_r <= {slot_used_r[SLOT_WINDOW-2:0], issue && os_mode};
      slot_seen_r[0] <= head.fields.slot;
      for (int past = 1; past < SLOT_WINDOW; past++) begin
        slot_seen_r[past] <= slot_seen_r[past-1];
      end

      if (issue) begin
        if (busy_until > engine_busy_r) begin
          engine_busy_r <= busy_until - 1'b1;
        end
        if (head.setup.mode == MODE_WS) begin
          ws_busy_r <= time_t'(LINE_SPAN);
        end
        if (head.setup.mode == MODE_IS) begin
          is_busy_r <= time_t'(LINE_SPAN);
        end
        if (chain_update) begin
          slot_read_r[head.fields.slot] <= READ_TIME_W'(LINE_SPAN - 1);
          slot_read_ws_r[head.fields.slot] <= head.setup.mode == MODE_WS;
        end
        if (os_update) begin
          drain_end_r <= drain_start + time_t'(PE_DIM - 1);
          slot_drain_end_r[head.fields.slot] <= drain_start + time_t'(PE_DIM - 1);
        end
      end

      // Newest updates first, older ones shift down
      if (issue && os_update && !pair_held) begin
        for (int past = 0; past < TILE_ENTRIES; past++) begin
          history_valid_r[past] <= 1'b1;
          history_row_r[past]   <= update_row[PE_DIM-1-past];
          history_time_r[past]  <= update_time[PE_DIM-1-past] - 1'b1;
        end
        for (int past = TILE_ENTRIES; past < HISTORY; past++) begin
          history_valid_r[past] <= history_valid_r[past-TILE_ENTRIES];
          history_row_r[past]   <= history_row_r[past-TILE_ENTRIES];
          history_time_r[past]  <= count_down(history_time_r[past-TILE_ENTRIES]);
        end
      end else if (issue && chain_update && !pair_held) begin
        history_valid_r[0] <= 1'b1;
        history_row_r[0]   <= update_row[0];
        history_time_r[0]  <= update_time[0] - 1'b1;
        for (int past = 1; past < HISTORY; past++) begin
          history_valid_r[past] <= history_valid_r[past-1];
          history_row_r[past]   <= history_row_r[past-1];
          history_time_r[past]  <= count_down(history_time_r[past-1]);
        end
      end
    end
  end

  // Writeback credits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      wb_credits_r <= WB_COUNT_W'(WB_ENTRIES);
    end else begin
      wb_credits_r <= wb_credits_r + WB_COUNT_W'(i_wb_credit)
          - (issue ? WB_COUNT_W'(credits_needed) : '0);
    end
  end

  // Step outputs
  operand_step_t step_a;
  operand_step_t step_b;
  ce_ctl_t ctl;

  always_comb begin
    step_a = operand_a(head);
    step_b = operand_b(head);
    ctl = engine_control(head);
  end

  logic step_valid_r;
  logic step_a_r;
  logic step_b_r;
  logic invalidate_r;
  ce_ctl_t ctl_r;
  logic [DNET_LATENCY-1:0] ce_valid_r;
  ce_ctl_t ce_ctl_r[DNET_LATENCY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      step_valid_r <= 1'b0;
      step_a_r <= 1'b0;
      step_b_r <= 1'b0;
      invalidate_r <= 1'b0;
      ce_valid_r <= '0;
    end else begin
      step_valid_r <= issue;
      step_a_r <= issue && uses_a(head.setup.mode, STEP_COMPUTE);
      step_b_r <= issue && uses_b(head.setup.mode, STEP_COMPUTE);
      invalidate_r <= issue && head.first;
      ce_valid_r <= {ce_valid_r[DNET_LATENCY-2:0], step_valid_r};
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      o_step_a <= step_a;
      o_step_b <= step_b;
      ctl_r <= ctl;
    end
    ce_ctl_r[0] <= ctl_r;
    for (int stage = 1; stage < DNET_LATENCY; stage++) begin
      ce_ctl_r[stage] <= ce_ctl_r[stage-1];
    end
  end

  assign o_step_a_valid = step_a_r;
  assign o_step_b_valid = step_b_r;
  assign o_invalidate_a = invalidate_r && step_a_r;
  assign o_invalidate_b = invalidate_r && step_b_r;
  assign o_ce_valid = ce_valid_r[DNET_LATENCY-1];
  assign o_ce_ctl = ce_ctl_r[DNET_LATENCY-1];
  assign o_install_a = issue && head.install_a;
  assign o_install_b = issue && head.install_b;

  // Command boundaries for the dispatcher and the preload path
  always_comb begin
    o_finish = issue && head.last;
    o_finish_mode = head.setup.mode;
    o_finish_slots = head.setup.slots_read;
    for (int slot = 0; slot < SLOTS; slot++) begin
      o_slot_read[slot] = slot_read_r[slot];
    end
    o_slot_read_ws = slot_read_ws_r;
    o_ticket_wait  = order_ready && blocks_ready && !ticket_free;
  end

  // Counter causes
  logic waits_on_a;
  logic waits_on_b;

  assign waits_on_a = head.install_a && a_blocks_r == '0;
  assign waits_on_b = head.install_b && b_blocks_r == '0;
  assign o_mac_busy = issue;
  assign o_dma_wait = others_ready
      && ((waits_on_a && a_dma_seen_r) || (waits_on_b && b_dma_seen_r));
  assign o_conflict_wait = others_ready
      && ((waits_on_a && a_conflict_seen_r) || (waits_on_b && b_conflict_seen_r));
  assign o_busy = fifo_count != '0 || step_valid_r || ce_valid_r != '0 || engine_busy_r != '0;

`ifndef SYNTHESIS
  // Checks
  int cycles_since_reset;

  fnp_cycles_since_reset u_since_reset (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_cycles(cycles_since_reset)
  );

  a_ce_follows_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      step_valid_r ##DNET_LATENCY cycles_since_reset >= DNET_LATENCY |-> o_ce_valid)
  else $error("fnp_cmd_issue: engine control did not follow its step");

  a_block_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(a_blocks_r) <= STAGE_DEPTH && 32'(b_blocks_r) <= STAGE_DEPTH)
  else $error("fnp_cmd_issue: more blocks staged than STAGE_DEPTH");

  a_wb_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(wb_credits_r) <= WB_ENTRIES)
  else $error("fnp_cmd_issue: writeback credits above WB_ENTRIES");

  a_slot_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      issue && os_mode |-> slot_free)
  else $error("fnp_cmd_issue: slot %0d reused within %0d cycles", head.fields.slot, SLOTS);

  a_row_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) issue |-> row_free)
  else $error("fnp_cmd_issue: accumulation row update too close to the previous one");

  a_updates_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      issue && update_valid[0] && history_valid_r[0] |-> update_time[0] > history_time_r[0])
  else $error("fnp_cmd_issue: update scheduled before an earlier one");

  a_invalidate_with_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      invalidate_r |-> step_valid_r && (o_step_a.install || !step_a_r)
      && (o_step_b.install || !step_b_r))
  else $error("fnp_cmd_issue: invalidate without an installing first step");

  a_compute_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      fifo_valid |-> head.setup.kind == STEP_COMPUTE)
  else $error("fnp_cmd_issue: preload step on the compute path");

  a_install_own_network :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) fifo_valid |-> (uses_a(
      head.setup.mode, STEP_COMPUTE
  ) || !head.install_a) && (uses_b(
      head.setup.mode, STEP_COMPUTE
  ) || !head.install_b))
  else $error("fnp_cmd_issue: install on a network the step does not use");

  a_lines_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      issue |-> engines_ready && output_free)
  else $error("fnp_cmd_issue: step met a PE line or an engine output of another mode");

  a_first_after_preloads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      issue && head.first |-> !ticket_waits(
      head.setup.preload_ticket, i_preload_finished
  ))
  else $error("fnp_cmd_issue: first step before an earlier preload finished");

  a_idle_start_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_step_valid && o_step_ready && i_step.first && start_idle
      ##1 (cycles_since_reset >= 1) [* 1 : START_FLOOR - 1] |-> !issue)
  else $error("fnp_cmd_issue: first step on idle engines issued before START_FLOOR");

  a_pair_halves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      issue && pair_held |-> !head.last && credits_needed == '0)
  else $error("fnp_cmd_issue: first half of a pair ends a command or takes a credit");
`endif

endmodule
