// Contraction engine of 4 x 4 PEs in output-, weight- or input-stationary mode
//
// In OS every PE adds its product to the accumulator of the step's slot, and
// a tile's last step hands the 16 sums to the slot's drain registers, which
// leave as four rows of four lanes while the next tile runs. In WS and IS the
// partial sum walks down a PE column (or along a row), so we delay the
// streamed operand of row (or column) i by i * MAC_LATENCY cycles to meet it.
// A history of the last compute steps gives every delayed stage its own
// control and mode, so steps of different modes may overlap as long as no PE
// takes two of them in one cycle. Preloads arrive on a port of their own and
// may share a cycle with a compute step.
module fnp_ce
  import fnp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Operand lanes from the distribution networks
    input logic                          i_a_valid,
    input logic [PE_DIM-1:0][BF16_W-1:0] i_a,
    input logic [PE_DIM-1:0]             i_a_present,
    input logic                          i_b_valid,
    input logic [PE_DIM-1:0][BF16_W-1:0] i_b,
    input logic [PE_DIM-1:0]             i_b_present,

    // Compute step control, in the cycle of its lanes
    input logic    i_ctl_valid,
    input ce_ctl_t i_ctl,

    // Preload step control, in the cycle of its lanes
    input logic    i_load_valid,
    input ce_ctl_t i_load,

    // Partial sums to the reduction network
    output logic                                 o_valid,
    output logic        [PE_DIM-1:0][FP32_W-1:0] o_sum,
    output logic        [PE_DIM-1:0]             o_present,
    output acc_update_t                          o_update
);

  localparam int SLOT_IDX_W = $clog2(SLOTS);
  localparam int ROW_IDX_W = $clog2(PE_DIM);
  localparam int HISTORY = PE_DIM * MAC_LATENCY;
  localparam int DRAIN_DEPTH = SLOTS;
  localparam int DRAIN_IDX_W = $clog2(DRAIN_DEPTH);
  localparam int DRAIN_COUNT_W = $clog2(DRAIN_DEPTH + 1);
  localparam logic [ROW_IDX_W-1:0] LAST_ROW = ROW_IDX_W'(PE_DIM - 1);

  // -----------------------------------------------------------------------
  // Step history

  // Entry k holds the step issued k + 1 cycles ago, so tap i is entry
  // i * MAC_LATENCY - 1 and tap 0 the current step. A shift line rather than
  // a ring keeps every tap a fixed wire, because a ring read through its
  // pointer was the engine's worst path into the update output.
  logic [HISTORY-1:0] history_valid_r;
  ce_ctl_t [HISTORY-1:0] history_step_r;

  logic tap_valid[PE_DIM+1];
  ce_ctl_t tap_step[PE_DIM+1];

  assign tap_valid[0] = i_ctl_valid;
  assign tap_step[0]  = i_ctl;

  for (genvar tap = 1; tap <= PE_DIM; tap++) begin : g_tap
    localparam int ENTRY = tap * MAC_LATENCY - 1;
    assign tap_valid[tap] = history_valid_r[ENTRY];
    assign tap_step[tap]  = history_step_r[ENTRY];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      history_valid_r <= '0;
    end else begin
      history_valid_r <= {history_valid_r[HISTORY-2:0], i_ctl_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    history_step_r <= {history_step_r[HISTORY-2:0], tap_step[0]};
  end

  // Stages that use each tap
  logic os_issue;
  logic ws_issue[PE_DIM];
  logic is_issue[PE_DIM];
  logic preload;
  logic result_keep;
  logic result_drain;
  logic chain_done;

  assign os_issue = i_ctl_valid && (i_ctl.mode == MODE_OS);
  assign preload  = i_load_valid;

  for (genvar line = 0; line < PE_DIM; line++) begin : g_issue
    assign ws_issue[line] = tap_valid[line] && (tap_step[line].mode == MODE_WS);
    assign is_issue[line] = tap_valid[line] && (tap_step[line].mode == MODE_IS);
  end

  assign result_keep  = tap_valid[1] && (tap_step[1].mode == MODE_OS);
  assign result_drain = result_keep && tap_step[1].last;
  assign chain_done   = tap_valid[PE_DIM] && (tap_step[PE_DIM].mode != MODE_OS);

  // Control fields that a preload does not use
  logic unused_load;
  assign unused_load = ^{i_load.first, i_load.last, i_load.drain_pitch, i_load.update};

  // -----------------------------------------------------------------------
  // Operand skew

  // WS delays A lane i, IS delays B lane i, by i * MAC_LATENCY cycles
  logic [BF16_W:0] skew_in [PE_DIM];
  logic [BF16_W:0] skew_out[PE_DIM];

  for (genvar lane = 0; lane < PE_DIM; lane++) begin : g_skew
    localparam int DEPTH = lane * MAC_LATENCY;

    assign skew_in[lane] = (i_ctl.mode == MODE_WS) ? {i_a_present[lane], i_a[lane]} :
        {i_b_present[lane], i_b[lane]};

    if (DEPTH == 0) begin : g_direct
      assign skew_out[lane] = skew_in[lane];
    end else begin : g_line
      logic [BF16_W:0] line_r[DEPTH];
      always_ff @(posedge i_clk) begin
        line_r[0] <= skew_in[lane];
        for (int stage = 1; stage < DEPTH; stage++) begin
          line_r[stage] <= line_r[stage-1];
        end
      end
      assign skew_out[lane] = line_r[DEPTH-1];
    end
  end

  // -----------------------------------------------------------------------
  // PE array

  logic [SLOT_IDX_W-1:0] drain_slot;
  logic [FP32_W-1:0] pe_sum[PE_DIM][PE_DIM];
  logic pe_present[PE_DIM][PE_DIM];
  logic [FP32_W-1:0] pe_drain_sum[PE_DIM][PE_DIM];
  logic pe_drain_present[PE_DIM][PE_DIM];

  for (genvar row = 0; row < PE_DIM; row++) begin : g_row
    for (genvar col = 0; col < PE_DIM; col++) begin : g_col
      logic issue;
      mode_e mode;
      logic [SLOT_IDX_W-1:0] slot;
      logic [BF16_W-1:0] a_value;
      logic a_present;
      logic [BF16_W-1:0] b_value;
      logic b_present;
      logic [FP32_W-1:0] chain_sum;
      logic chain_present;
      logic [FP32_W-1:0] above_sum;
      logic above_present;
      logic [FP32_W-1:0] left_sum;
      logic left_present;
      logic load;
      logic [BF16_W-1:0] load_value;
      logic load_present;

      assign issue = os_issue || ws_issue[row] || is_issue[col];

      // Partial sums from the PE above (WS) and to the left (IS)
      if (row == 0) begin : g_top
        assign above_sum = '0;
        assign above_present = 1'b0;
      end else begin : g_inner_row
        assign above_sum = pe_sum[row-1][col];
        assign above_present = pe_present[row-1][col];
      end
      if (col == 0) begin : g_left
        assign left_sum = '0;
        assign left_present = 1'b0;
      end else begin : g_inner_col
        assign left_sum = pe_sum[row][col-1];
        assign left_present = pe_present[row][col-1];
      end

      always_comb begin
        mode = MODE_OS;
        slot = i_ctl.slot;
        {a_present, a_value} = {i_a_present[row], i_a[row]};
        {b_present, b_value} = {i_b_present[col], i_b[col]};
        chain_sum = '0;
        chain_present = 1'b0;
        if (ws_issue[row]) begin
          mode = MODE_WS;
          slot = tap_step[row].slot;
          {a_present, a_value} = skew_out[row];
          chain_sum = above_sum;
          chain_present = above_present;
        end else if (is_issue[col]) begin
          mode = MODE_IS;
          slot = tap_step[col].slot;
          {b_present, b_value} = skew_out[col];
          chain_sum = left_sum;
          chain_present = left_present;
        end
      end

      // WS preloads B into PE row pe_index, IS preloads A into PE column pe_index
      always_comb begin
        load = 1'b0;
        {load_present, load_value} = {i_b_present[col], i_b[col]};
        if (preload && (i_load.mode == MODE_WS)) begin
          load = (i_load.pe_index == ROW_IDX_W'(row));
        end else if (preload && (i_load.mode == MODE_IS)) begin
          load = (i_load.pe_index == ROW_IDX_W'(col));
          {load_present, load_value} = {i_a_present[row], i_a[row]};
        end
      end

      fnp_ce_pe #(
          .SLOT_IDX_W(SLOT_IDX_W)
      ) u_pe (
          .i_clk          (i_clk),
          .i_rst_n        (i_rst_n),
          .i_issue        (issue),
          .i_mode         (mode),
          .i_a            (a_value),
          .i_a_present    (a_present),
          .i_b            (b_value),
          .i_b_present    (b_present),
          .i_slot         (slot),
          .i_first        (i_ctl.first),
          .i_chain_sum    (chain_sum),
          .i_chain_present(chain_present),
          .i_load         (load),
          .i_load_slot    (i_load.slot),
          .i_load_value   (load_value),
          .i_load_present (load_present),
          .i_result_keep  (result_keep),
          .i_result_drain (result_drain),
          .i_result_slot  (tap_step[1].slot),
          .i_drain_slot   (drain_slot),
          .o_sum          (pe_sum[row][col]),
          .o_present      (pe_present[row][col]),
          .o_drain_sum    (pe_drain_sum[row][col]),
          .o_drain_present(pe_drain_present[row][col])
      );
    end
  end

  // -----------------------------------------------------------------------
  // OS drain queue

  // Tiles leave in the order they ended, one row a cycle. When the queue is
  // empty a new tile's row 0 goes straight from the MAC outputs, which keeps
  // the drain at CE_OS_DRAIN_DELAY.
  typedef struct packed {
    umem_addr_t  drain_pitch;
    acc_update_t update;
  } drain_entry_t;

  logic [SLOT_IDX_W-1:0] queue_slot_r[DRAIN_DEPTH];
  drain_entry_t queue_step_r[DRAIN_DEPTH];
  logic [DRAIN_IDX_W-1:0] queue_head_r;
  logic [DRAIN_IDX_W-1:0] queue_tail_r;
  logic [DRAIN_COUNT_W-1:0] queue_count_r;
  logic [ROW_IDX_W-1:0] head_row_r;

  logic queue_busy;
  logic bypass;
  logic push;
  logic pop;
  logic drain_emit;
  logic [ROW_IDX_W-1:0] drain_row;
  drain_entry_t drain_step;

  assign queue_busy = (queue_count_r != '0);
  assign bypass = result_drain && !queue_busy;
  assign push = result_drain;
  assign pop = queue_busy && (head_row_r == LAST_ROW);
  assign drain_emit = queue_busy || bypass;
  assign drain_row = queue_busy ? head_row_r : '0;
  assign drain_step = queue_busy ? queue_step_r[queue_head_r] : '{
          drain_pitch: tap_step[1].drain_pitch,
          update: tap_step[1].update
      };
  assign drain_slot = queue_slot_r[queue_head_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_head_r  <= '0;
      queue_tail_r  <= '0;
      queue_count_r <= '0;
      head_row_r    <= '0;
    end else begin
      if (push) begin
        queue_tail_r <= queue_tail_r + 1'b1;
      end
      if (pop) begin
        queue_head_r <= queue_head_r + 1'b1;
      end
      queue_count_r <= queue_count_r + DRAIN_COUNT_W'(push) - DRAIN_COUNT_W'(pop);
      if (drain_emit) begin
        head_row_r <= (drain_row == LAST_ROW) ? '0 : drain_row + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      queue_slot_r[queue_tail_r] <= tap_step[1].slot;
      queue_step_r[queue_tail_r] <= '{
          drain_pitch: tap_step[1].drain_pitch,
          update: tap_step[1].update
      };
    end
  end

  // -----------------------------------------------------------------------
  // Output

  logic [PE_DIM-1:0][FP32_W-1:0] out_sum;
  logic [PE_DIM-1:0] out_present;
  acc_update_t out_update;
  umem_addr_t row_offset;

  assign row_offset = drain_step.drain_pitch * drain_row;

  always_comb begin
    out_sum = '0;
    out_present = '0;
    out_update = tap_step[PE_DIM].update;
    if (drain_emit) begin
      for (int lane = 0; lane < PE_DIM; lane++) begin
        out_sum[lane] = queue_busy ? pe_drain_sum[drain_row][lane] : pe_sum[0][lane];
        out_present[lane] = queue_busy ? pe_drain_present[drain_row][lane] : pe_present[0][lane];
      end
      out_update = drain_step.update;
      out_update.row = drain_step.update.row + acc_row_t'(drain_row);
      out_update.drain_addr = drain_step.update.drain_addr + row_offset;
      out_update.last = drain_step.update.last && (drain_row == LAST_ROW);
    end else if (tap_step[PE_DIM].mode == MODE_WS) begin
      for (int lane = 0; lane < PE_DIM; lane++) begin
        out_sum[lane] = pe_sum[PE_DIM-1][lane];
        out_present[lane] = pe_present[PE_DIM-1][lane];
      end
    end else begin
      for (int lane = 0; lane < PE_DIM; lane++) begin
        out_sum[lane] = pe_sum[lane][PE_DIM-1];
        out_present[lane] = pe_present[lane][PE_DIM-1];
      end
    end
  end

  logic out_valid_r;
  logic [PE_DIM-1:0][FP32_W-1:0] out_sum_r;
  logic [PE_DIM-1:0] out_present_r;
  acc_update_t out_update_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= drain_emit || chain_done;
    end
  end

  always_ff @(posedge i_clk) begin
    if (drain_emit || chain_done) begin
      out_sum_r     <= out_sum;
      out_present_r <= out_present;
      out_update_r  <= out_update;
    end
  end

  assign o_valid   = out_valid_r;
  assign o_sum     = out_sum_r;
  assign o_present = out_present_r;
  assign o_update  = out_update_r;

`ifndef SYNTHESIS
  // Checks
  initial begin
    if (CE_CHAIN_LATENCY != HISTORY + 1 || CE_OS_DRAIN_DELAY != MAC_LATENCY + 1) begin
      $fatal(1, "fnp_ce: latencies of the package do not match the pipeline");
    end
  end

  // Steps of the last HISTORY cycles, for the hazard checks below
  function automatic logic recent_use(input int cycles, input mode_e mode,
                                      input logic [SLOT_IDX_W-1:0] slot, input logic any_slot);
    logic found;
    found = 1'b0;
    for (int back = 1; back <= cycles && back <= HISTORY; back++) begin
      if (history_valid_r[back-1] && history_step_r[back-1].mode == mode &&
          (any_slot || history_step_r[back-1].slot == slot)) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  // Every PE takes at most one operation a cycle, whatever the modes of the
  // steps in the history
  logic pe_twice;
  always_comb begin
    pe_twice = 1'b0;
    for (int row = 0; row < PE_DIM; row++) begin
      for (int col = 0; col < PE_DIM; col++) begin
        if (32'(os_issue) + 32'(ws_issue[row]) + 32'(is_issue[col]) > 1) begin
          pe_twice = 1'b1;
        end
      end
    end
  end

  // One implication per property, because Verilator drops disable iff on an
  // and of two implications
  a_compute_a_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ctl_valid && i_ctl.mode != MODE_IS |-> i_a_valid)
  else $error("fnp_ce: compute step without A lanes");

  a_compute_b_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ctl_valid && i_ctl.mode != MODE_WS |-> i_b_valid)
  else $error("fnp_ce: compute step without B lanes");

  a_preload_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load_valid |-> (i_load.mode == MODE_WS ? i_b_valid : i_a_valid))
  else $error("fnp_ce: preload step without its lanes");

  a_known_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ctl_valid |-> i_ctl.mode != MODE_RSVD && i_ctl.kind == STEP_COMPUTE)
  else $error("fnp_ce: reserved mode or a preload on the compute port");

  a_preload_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load_valid |-> i_load.kind == STEP_PRELOAD
      && (i_load.mode == MODE_WS || i_load.mode == MODE_IS))
  else $error("fnp_ce: preload port with a compute step or an OS preload");

  a_preload_beside_own_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load_valid && i_ctl_valid |-> i_ctl.mode == i_load.mode)
  else $error("fnp_ce: preload beside a compute step of another mode");

  a_pe_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !pe_twice)
  else $error("fnp_ce: a PE took two operations in one cycle");

  // Taken through signals, because an assertion samples signals but not what
  // a function reads. A compute step in the preload's own cycle reads row (or
  // column) 0 before the write and the others after it. A step of the other
  // mode reads the preload's PEs on every line, the last one 12 cycles after
  // its issue.
  logic slot_too_close;
  logic preload_in_use;
  always_comb begin
    slot_too_close = recent_use(MAC_LATENCY - 1, MODE_OS, i_ctl.slot, 1'b0);
    preload_in_use =
        recent_use(MAC_LATENCY * int'(i_load.pe_index) - 1, i_load.mode, i_load.slot, 1'b0) ||
        recent_use(HISTORY - MAC_LATENCY - 1, (i_load.mode == MODE_WS) ? MODE_IS : MODE_WS,
                   i_load.slot, 1'b0) || (i_ctl_valid && i_ctl.mode == i_load.mode &&
                                          i_ctl.slot == i_load.slot && i_load.pe_index != '0);
  end

  a_slot_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) os_issue |-> !slot_too_close)
  else $error("fnp_ce: OS step less than MAC_LATENCY cycles after the last step of its slot");

  a_preload_after_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) preload |-> !preload_in_use)
  else $error("fnp_ce: preload overwrote a stationary operand still in use");

  logic slot_pending;
  always_comb begin
    slot_pending = 1'b0;
    for (int entry = 0; entry < DRAIN_DEPTH; entry++) begin
      if (DRAIN_COUNT_W'(entry) < queue_count_r &&
          queue_slot_r[queue_head_r+DRAIN_IDX_W'(entry)] == tap_step[1].slot &&
          !(entry == 0 && pop)) begin
        slot_pending = 1'b1;
      end
    end
  end

  a_drain_not_overwritten :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) result_drain |-> !slot_pending)
  else $error("fnp_ce: tile ended before the slot's previous tile was drained");

  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      queue_count_r <= DRAIN_COUNT_W'(DRAIN_DEPTH) && !(push && !pop && queue_count_r == DRAIN_COUNT_W'(DRAIN_DEPTH)))
  else $error("fnp_ce: drain queue overflow");

  a_one_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(drain_emit && chain_done))
  else $error("fnp_ce: OS drain and WS/IS chain result in one cycle");
`endif

endmodule
