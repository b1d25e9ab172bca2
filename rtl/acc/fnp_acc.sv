// Accumulation memory: read-modify-write of one row a cycle, then drain
//
// An update is registered on entry, because its row read fans out to the
// macros of every bank. It then reads its row from every bank, registers the
// old row a cycle later, and the cycle after that the old row meets the new
// lanes, moved up by the lane offset, in a row of FP32 adders. Overwrite and
// drain-only use the same adders, with the surviving value as the only
// present operand, which an add returns bit for bit. The new row is written
// FADD_LATENCY cycles later and forwarded to later updates of the row until
// the write lands, so updates of one row need only ACC_UPDATE_GAP cycles
// between them. A draining update passes the new row through fnp_acc_drain
// to the writeback buffer. The lanes an update keeps, those below its output
// lanes in each drain segment, are masked as the update is registered.
module fnp_acc
  import fnp_pkg::*;
#(
    parameter int LANES = MAX_LANES,
    parameter int ACC_ROWS = 512,
    parameter int WB_WORDS = LANES / 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Reduced partial sums from the reduction network
    input logic                                i_valid,
    input logic        [LANES-1:0][FP32_W-1:0] i_lanes,
    input logic        [LANES-1:0]             i_present,
    input acc_update_t                         i_update,

    // Writeback to the unified memory
    output logic                                 o_wb_valid,
    output logic [WB_WORDS-1:0][UMEM_ADDR_W-1:0] o_wb_addr,
    output logic [WB_WORDS-1:0]                  o_wb_en,
    output logic [WB_WORDS-1:0][UMEM_WORD_W-1:0] o_wb_data,
    input  logic                                 i_wb_ready,
    input  logic                                 i_wb_done,

    // Completion to the issue stage
    output logic    o_landed,
    output sb_tag_t o_landed_tag,
    output logic    o_nan,
    output sb_tag_t o_nan_tag,
    output logic    o_wb_credit,

    input  logic i_abort,
    output logic o_quiet
);

  localparam int BANKS = LANES / ACC_LANES_PER_BANK;
  localparam int BANK_W = ACC_LANES_PER_BANK * FP32_W;
  localparam int LANE_LOG2 = $clog2(LANES);
  localparam int ROW_ADDR_W = $clog2(ACC_ROWS);
  localparam int SIDEBAND_DEPTH = FADD_LATENCY + 1;

  typedef logic [ROW_ADDR_W-1:0] row_addr_t;

  function automatic logic writes_row(input acc_op_e op);
    return (op == ACC_OVERWRITE) || (op == ACC_ACCUMULATE);
  endfunction

  // Reduced lanes that an update keeps: lane x of each segment of
  // LANES >> (g + G) lanes, for x below the output lanes
  function automatic logic [LANES-1:0] segment_keep(input logic [LOG2_FIELD_W-1:0] reduce_log2,
                                                    input logic [LOG2_FIELD_W-1:0] segments_log2,
                                                    input logic [LANE_IDX_W:0] out_lanes);
    int width_log2;
    int vector_log2;
    width_log2  = LANE_LOG2 - int'(reduce_log2) - int'(segments_log2);
    vector_log2 = LANE_LOG2 - int'(reduce_log2);
    if (width_log2 < 0) width_log2 = 0;
    if (vector_log2 < 0) vector_log2 = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      segment_keep[lane] = ((lane & ((1 << width_log2) - 1)) < int'(out_lanes))
          && ((lane >> vector_log2) == 0);
    end
  endfunction

  // -----------------------------------------------------------------------
  // Input register

  // The row read below drives the enables and addresses of every macro of
  // every bank, which leaves no time for logic in front of it. It starts
  // from registers instead, one cycle after the update arrives.
  logic in_valid_r;
  logic [LANES-1:0][FP32_W-1:0] in_lanes_r;
  logic [LANES-1:0] in_present_r;
  acc_update_t in_update_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= i_valid;
    end
  end

  // The macros' read enable has a flop of its own, which no other logic
  // loads. It has no reset, because reset gates the enable below, and a
  // spurious read only refreshes data that nothing takes.
  logic read_enable_r;

  always_ff @(posedge i_clk) begin
    read_enable_r <= i_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      in_lanes_r <= i_lanes;
      in_present_r <= i_present & segment_keep(
          i_update.reduce_log2, i_update.segments_log2, i_update.out_lanes
      );
      in_update_r <= i_update;
    end
  end

  // -----------------------------------------------------------------------
  // Lane offset, output-lane range, row read

  logic [LANES-1:0][FP32_W-1:0] placed;
  logic [LANES-1:0] placed_present;
  logic [BANKS-1:0] bank_touched;
  logic [LANES-1:0] drain_present;
  row_addr_t in_row;

  assign in_row = in_update_r.row[ROW_ADDR_W-1:0];

  // Reduced lane x lands on row lane 8 * lane_offset + x. Lanes past the
  // row are dropped.
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int lane = 0; lane < ACC_LANES_PER_BANK; lane++) begin
        placed[bank*ACC_LANES_PER_BANK+lane] = '0;
        placed_present[bank*ACC_LANES_PER_BANK+lane] = 1'b0;
      end
      for (int offset = 0; offset <= bank; offset++) begin
        if (int'(in_update_r.lane_offset) == offset) begin
          for (int lane = 0; lane < ACC_LANES_PER_BANK; lane++) begin
            placed[bank*ACC_LANES_PER_BANK+lane] = in_lanes_r[(bank-offset)*ACC_LANES_PER_BANK+lane];
            placed_present[bank*ACC_LANES_PER_BANK+lane] =
                in_present_r[(bank-offset)*ACC_LANES_PER_BANK+lane] && writes_row(in_update_r.op);
          end
        end
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      bank_touched[bank] = |placed_present[bank*ACC_LANES_PER_BANK+:ACC_LANES_PER_BANK];
    end
  end

  // A drain writes the lanes that are present in the update that triggers it
  assign drain_present = in_present_r;

  logic s1_valid_r;
  acc_update_t s1_update_r;
  logic [LANES-1:0][FP32_W-1:0] s1_new_r;
  logic [LANES-1:0] s1_new_present_r;
  logic [BANKS-1:0] s1_bank_write_r;
  logic [LANES-1:0] s1_drain_present_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= in_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_valid_r) begin
      s1_update_r <= in_update_r;
      s1_new_r <= placed;
      s1_new_present_r <= placed_present;
      s1_bank_write_r <= bank_touched;
      s1_drain_present_r <= drain_present;
    end
  end

  // -----------------------------------------------------------------------
  // Banks

  logic [BANKS-1:0][BANK_W-1:0] bank_rdata;
  logic bank_ren;
  logic [BANKS-1:0] bank_wen;
  row_addr_t write_row;
  logic [LANES-1:0][FP32_W-1:0] result;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    fnp_ram_1r1w #(
        .WORDS(ACC_ROWS),
        .WIDTH(BANK_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_ren  (bank_ren),
        .i_raddr(in_row),
        .o_rdata(bank_rdata[bank]),
        .i_wen  (bank_wen[bank]),
        .i_waddr(write_row),
        .i_wdata(result[bank*ACC_LANES_PER_BANK+:ACC_LANES_PER_BANK])
    );
  end

  // -----------------------------------------------------------------------
  // Update sideband beside the old-row register and the adders

  logic s4_valid;
  // The operation, reduction position and pair flags are spent before the
  // write stage
  /* verilator lint_off UNUSEDSIGNAL */
  acc_update_t s4_update;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BANKS-1:0] s4_bank_write;
  logic [SIDEBAND_DEPTH-1:0] side_valid_r;
  acc_update_t side_update_r[SIDEBAND_DEPTH];
  logic [BANKS-1:0] side_bank_write_r[SIDEBAND_DEPTH];
  logic [LANES-1:0] side_drain_present_r[SIDEBAND_DEPTH];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      side_valid_r <= '0;
    end else begin
      side_valid_r <= {side_valid_r[SIDEBAND_DEPTH-2:0], s1_valid_r};
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      side_update_r[0] <= s1_update_r;
      side_bank_write_r[0] <= s1_bank_write_r;
      side_drain_present_r[0] <= s1_drain_present_r;
    end
    for (int depth = 1; depth < SIDEBAND_DEPTH; depth++) begin
      if (side_valid_r[depth-1]) begin
        side_update_r[depth] <= side_update_r[depth-1];
        side_bank_write_r[depth] <= side_bank_write_r[depth-1];
        side_drain_present_r[depth] <= side_drain_present_r[depth-1];
      end
    end
  end

  assign s4_valid = side_valid_r[SIDEBAND_DEPTH-1];
  assign s4_update = side_update_r[SIDEBAND_DEPTH-1];
  assign s4_bank_write = side_bank_write_r[SIDEBAND_DEPTH-1];

  // -----------------------------------------------------------------------
  // Old row: RAM, or a write that has not landed yet

  logic s4_writes;
  logic [LANES-1:0][FP32_W-1:0] last_write_data_r;
  row_addr_t s1_row;
  logic [LANES-1:0][FP32_W-1:0] old_row_nxt;
  logic [LANES-1:0][FP32_W-1:0] old_row_r;
  logic [LANES-1:0][FP32_W-1:0] old_row;

  // The RAM read of cycle t sees writes up to cycle t - 1. An update takes
  // the row written in its s1 cycle, or in the cycle before, into the old
  // row register, and the row written in its s2 cycle straight into the
  // adders. Every match is found a cycle early from registered rows, which
  // keeps the row compares off the 4,096-bit selects.
  logic near_writes;
  logic forward_mid_r;
  logic forward_last_r;
  logic forward_now_r;

  assign s1_row = s1_update_r.row[ROW_ADDR_W-1:0];
  assign s4_writes = s4_valid && (s4_bank_write != '0) && !i_abort;
  assign near_writes = side_valid_r[SIDEBAND_DEPTH-2] && (side_bank_write_r[SIDEBAND_DEPTH-2] != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      forward_mid_r  <= 1'b0;
      forward_last_r <= 1'b0;
      forward_now_r  <= 1'b0;
    end else begin
      forward_mid_r <= in_valid_r && near_writes
          && (side_update_r[SIDEBAND_DEPTH-2].row[ROW_ADDR_W-1:0] == in_row);
      forward_last_r <= in_valid_r && s4_writes && (write_row == in_row);
      forward_now_r <= s1_valid_r && near_writes
          && (side_update_r[SIDEBAND_DEPTH-2].row[ROW_ADDR_W-1:0] == s1_row);
    end
  end

  // A write that an abort blocks is still forwarded. The abort holds until
  // the pipeline is empty, so the value never reaches memory, and leaving
  // the abort input out of the selects keeps it off their fan-out.
  always_comb begin
    if (forward_mid_r) begin
      old_row_nxt = result;
    end else if (forward_last_r) begin
      old_row_nxt = last_write_data_r;
    end else begin
      old_row_nxt = bank_rdata;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      old_row_r <= old_row_nxt;
    end
  end

  assign old_row = forward_now_r ? result : old_row_r;

  always_ff @(posedge i_clk) begin
    if (s4_writes) begin
      last_write_data_r <= result;
    end
  end

  // -----------------------------------------------------------------------
  // New lanes, a stage behind the read

  logic s2_valid_r;
  logic [LANES-1:0][FP32_W-1:0] s2_new_r;
  logic [LANES-1:0] s2_new_present_r;
  logic s2_overwrite_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_new_r <= s1_new_r;
      s2_new_present_r <= s1_new_present_r;
      s2_overwrite_r <= s1_update_r.op == ACC_OVERWRITE;
    end
  end

  // -----------------------------------------------------------------------
  // Adders

  logic [LANES-1:0] adder_valid;
  logic [LANES-1:0] result_present;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    fnp_fp32_add u_add (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_valid    (s2_valid_r),
        .i_a        (old_row[lane]),
        .i_a_present(!(s2_overwrite_r && s2_new_present_r[lane])),
        .i_b        (s2_new_r[lane]),
        .i_b_present(s2_new_present_r[lane]),
        .o_valid    (adder_valid[lane]),
        .o_sum      (result[lane]),
        .o_present  (result_present[lane])
    );
  end


  // -----------------------------------------------------------------------
  // Write, landed, drain hand-off

  logic last_written;
  logic drain_valid;

  assign write_row = s4_update.row[ROW_ADDR_W-1:0];
  // Enables are held low in reset, before the valid flops are cleared
  assign bank_ren = read_enable_r && i_rst_n;
  assign bank_wen = (s4_writes && i_rst_n) ? s4_bank_write : '0;
  assign last_written = s4_valid && s4_update.last && !i_abort;
  assign drain_valid = s4_valid && s4_update.drain;

  logic drain_push;
  sb_tag_t drain_push_tag;
  logic [WB_WORDS-1:0][UMEM_ADDR_W-1:0] drain_push_addr;
  logic [WB_WORDS-1:0] drain_push_en;
  logic [WB_WORDS-1:0][UMEM_WORD_W-1:0] drain_push_data;
  logic drain_busy;

  fnp_acc_drain #(
      .LANES   (LANES),
      .WB_WORDS(WB_WORDS)
  ) u_drain (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_valid         (drain_valid),
      .i_row           (result),
      .i_present       (side_drain_present_r[SIDEBAND_DEPTH-1]),
      .i_lane_offset   (s4_update.lane_offset),
      .i_fp32          (s4_update.drain_fp32),
      .i_addr          (s4_update.drain_addr),
      .i_reduce_log2   (s4_update.reduce_log2),
      .i_segments_log2 (s4_update.segments_log2),
      .i_segment_stride(s4_update.segment_stride),
      .i_tag           (s4_update.tag),
      .i_abort         (i_abort),
      .o_valid         (drain_push),
      .o_addr          (drain_push_addr),
      .o_en            (drain_push_en),
      .o_data          (drain_push_data),
      .o_tag           (drain_push_tag),
      .o_nan           (o_nan),
      .o_nan_tag       (o_nan_tag),
      .o_busy          (drain_busy)
  );

  logic wb_empty;

  fnp_acc_wb #(
      .WB_WORDS(WB_WORDS)
  ) u_wb (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (drain_push),
      .i_push_addr (drain_push_addr),
      .i_push_en   (drain_push_en),
      .i_push_data (drain_push_data),
      .i_push_tag  (drain_push_tag),
      .i_drain     (drain_valid),
      .i_last      (last_written),
      .i_tag       (s4_update.tag),
      .o_wb_valid  (o_wb_valid),
      .o_wb_addr   (o_wb_addr),
      .o_wb_en     (o_wb_en),
      .o_wb_data   (o_wb_data),
      .i_wb_ready  (i_wb_ready),
      .i_wb_done   (i_wb_done),
      .o_landed    (o_landed),
      .o_landed_tag(o_landed_tag),
      .o_wb_credit (o_wb_credit),
      .i_abort     (i_abort),
      .o_empty     (wb_empty)
  );

  // Quiet flag
  //
  // The flag crosses the top to the sequencer, so it leaves from a flop and
  // rises a cycle after the unit has emptied. An update taken in the cycle
  // the flag is high is not seen by it. The sequencer looks at the flag under
  // abort only after the engines and the reduction network have drained, when
  // no update can arrive any more.
  logic quiet_now;
  logic quiet_r;

  assign quiet_now = !i_valid && !in_valid_r && !s1_valid_r && (side_valid_r == '0) && !drain_busy
      && wb_empty;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quiet_r <= 1'b1;
    end else begin
      quiet_r <= quiet_now;
    end
  end

  assign o_quiet = quiet_r;

`ifndef SYNTHESIS
  // Checks
  localparam int GAP_HISTORY = (ACC_UPDATE_GAP > 1) ? ACC_UPDATE_GAP - 1 : 1;

  // Rows of the updates of the last ACC_UPDATE_GAP - 1 cycles
  logic [GAP_HISTORY-1:0] recent_valid_r;
  row_addr_t recent_row_r[GAP_HISTORY];
  logic row_too_soon;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      recent_valid_r <= '0;
    end else begin
      recent_valid_r <= GAP_HISTORY'({recent_valid_r, in_valid_r});
    end
    recent_row_r[0] <= in_row;
    for (int depth = 1; depth < GAP_HISTORY; depth++) begin
      recent_row_r[depth] <= recent_row_r[depth-1];
    end
  end

  always_comb begin
    row_too_soon = 1'b0;
    for (int depth = 0; depth < GAP_HISTORY; depth++) begin
      if (ACC_UPDATE_GAP > 1 && recent_valid_r[depth] && recent_row_r[depth] == in_row) begin
        row_too_soon = 1'b1;
      end
    end
  end

  a_row_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_valid_r |-> !row_too_soon)
  else $error("fnp_acc: row %0d updated again within ACC_UPDATE_GAP cycles", in_row);

  a_adders_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) adder_valid == {LANES{s4_valid}})
  else $error("fnp_acc: adder results out of step with the update sideband");

  a_result_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s4_valid |-> &result_present)
  else $error("fnp_acc: an element of the new row is absent");

  a_one_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_valid_r |-> !(forward_mid_r
      && forward_last_r))
  else $error("fnp_acc: two unlanded writes of row %0d", s1_row);

  a_adders_after_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_valid_r == side_valid_r[0])
  else $error("fnp_acc: adder input out of step with the update sideband");

  // Last lane written: 8 * lane_offset + (2^G - 1) * W + out_lanes - 1
  function automatic int last_lane(
      input logic [ACC_BANK_IDX_W-1:0] lane_offset, input logic [LOG2_FIELD_W-1:0] reduce_log2,
      input logic [LOG2_FIELD_W-1:0] segments_log2, input logic [LANE_IDX_W:0] out_lanes);
    int width_log2;
    width_log2 = LANE_LOG2 - int'(reduce_log2) - int'(segments_log2);
    return int'(lane_offset) * ACC_LANES_PER_BANK + ((1 << int'(segments_log2)) - 1) * (1 << width_log2)
        + int'(out_lanes) - 1;
  endfunction

  a_segments_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && (writes_row(
      i_update.op
  ) || i_update.drain) |-> int'(i_update.reduce_log2) + int'(i_update.segments_log2) <= LANE_LOG2)
  else
    $error(
        "fnp_acc: %0d segments of a %0d-lane reduction",
        1 << i_update.segments_log2,
        1 << i_update.reduce_log2
    );

  int in_last_lane;

  assign in_last_lane = last_lane(
      i_update.lane_offset, i_update.reduce_log2, i_update.segments_log2, i_update.out_lanes
  );

  a_lanes_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && (writes_row(
      i_update.op
  ) || i_update.drain) && int'(i_update.reduce_log2) + int'(i_update.segments_log2) <=
      LANE_LOG2 |-> in_last_lane < LANES)
  else
    $error(
        "fnp_acc: lane offset %0d, %0d segments and %0d output lanes run past the row",
        i_update.lane_offset,
        1 << i_update.segments_log2,
        i_update.out_lanes
    );

  a_row_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> int'(i_update.row) < ACC_ROWS)
  else $error("fnp_acc: row %0d past %0d rows", i_update.row, ACC_ROWS);

  a_no_write_in_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_abort |-> bank_wen == '0 && !o_wb_valid)
  else $error("fnp_acc: memory write during abort");

  // Only an update arriving in this cycle can be missed by the flag
  a_quiet_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_quiet |-> quiet_now || i_valid)
  else $error("fnp_acc: quiet flag high with an update, a drain or a writeback held");

  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_valid, i_abort}))
  else $error("fnp_acc: i_valid or i_abort unknown");
`endif

endmodule
