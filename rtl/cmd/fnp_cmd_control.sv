// Error record, abort sequence and status of the command sequencer
//
// The first error in time is recorded and stops issue. ERR_NEXT is taken a
// cycle later, once issue has certainly stopped, and STOPPED rises when every
// issued command has retired. An abort holds the rest of the unit in clear
// until every unit reports quiet.
module fnp_cmd_control
  import fnp_pkg::*;
  import fnp_cmd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_enable,
    input logic i_abort_set,
    input logic i_ctrl_clear,

    // Error sources
    input logic             i_fetch_err,
    input err_code_e        i_fetch_err_code,
    input cmd_index_t       i_fetch_err_index,
    input logic             i_head_illegal,
    input err_code_e        i_head_err,
    input cmd_index_t       i_head_index,
    input logic             i_dma_err,
    input logic       [1:0] i_dma_err_resp,
    input cmd_index_t       i_dma_err_index,

    // First command that has not issued
    input logic       i_unissued,
    input logic       i_next_valid,
    input cmd_index_t i_next_index,
    input cmd_index_t i_ring_tail,

    input logic i_issued_busy,
    input logic i_busy,
    input logic i_ring_pending,
    input logic i_dma_quiet,
    input logic i_datapath_quiet,
    input logic i_vpu_idle,

    output logic o_run,
    output logic o_run_fetch,
    output logic o_clear,
    output logic o_abort,
    output logic o_abort_start,

    output logic       o_idle,
    output logic       o_stopped,
    output logic       o_aborting,
    output logic       o_abort_done,
    output err_code_e  o_err_code,
    output cmd_index_t o_err_index,
    output cmd_index_t o_err_next,
    output logic       o_err_event,
    output logic       o_abort_done_event
);

  logic aborting_r;
  logic abort_done_r;
  logic stop_r;
  logic recorded_r;
  logic next_taken_r;
  logic stopped_r;
  logic idle_r;
  err_code_e err_code_r;
  cmd_index_t err_index_r;
  cmd_index_t err_next_r;

  // Error sources, the DMA first when two meet in one cycle
  logic head_error;
  logic error;
  err_code_e code;
  cmd_index_t index;

  assign head_error = i_head_illegal && o_run;
  assign error = i_dma_err || i_fetch_err || head_error;

  always_comb begin
    if (i_dma_err) begin
      code  = (i_dma_err_resp == AXI_RESP_DECERR) ? ERR_DECERR : ERR_SLVERR;
      index = i_dma_err_index;
    end else if (i_fetch_err) begin
      code  = i_fetch_err_code;
      index = i_fetch_err_index;
    end else begin
      code  = i_head_err;
      index = i_head_index;
    end
  end

  // Abort completion
  //
  // The unit flags arrive from flops in the other units and are registered
  // again here, so the wires across the top run from flop to flop. Abort done
  // therefore follows the last unit by up to three cycles. Under abort no unit
  // takes new work, so a flag that has risen stays high, except the
  // accumulation memory's, which still takes the updates that the engines and
  // the reduction network hold. The flags are ignored until those have
  // drained. The issue stage times a step's results over 2**STEP_TIME_W (128)
  // cycles, the network adds its latency, and 8 more cover the last rows of
  // an OS drain and the two flag registers behind the last update.
  localparam int STEP_SPAN = 2 ** STEP_TIME_W;
  localparam int DRAIN_MARGIN = 8;
  localparam int DRAIN_CYCLES = STEP_SPAN + int'(rnet_latency(MAX_LANES)) + DRAIN_MARGIN;
  localparam int DRAIN_W = $clog2(DRAIN_CYCLES + 1);

  logic units_quiet_r;
  logic [DRAIN_W-1:0] drain_count_r;
  logic quiet;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      units_quiet_r <= 1'b0;
    end else begin
      units_quiet_r <= i_dma_quiet && i_datapath_quiet && i_vpu_idle;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_ctrl_clear) begin
      drain_count_r <= '0;
    end else if (o_abort_start) begin
      drain_count_r <= DRAIN_W'(DRAIN_CYCLES);
    end else if (drain_count_r != '0) begin
      drain_count_r <= drain_count_r - 1'b1;
    end
  end

  // An error recorded during the abort has set STOPPED before abort done,
  // which under the abort's clear takes two cycles
  assign quiet = units_quiet_r && (drain_count_r == '0) && !i_busy && (stopped_r || !stop_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_ctrl_clear) begin
      aborting_r <= 1'b0;
      abort_done_r <= 1'b0;
      stop_r <= 1'b0;
      recorded_r <= 1'b0;
      next_taken_r <= 1'b0;
      stopped_r <= 1'b0;
      o_err_event <= 1'b0;
      o_abort_done_event <= 1'b0;
      err_code_r <= ERR_NONE;
      err_index_r <= '0;
      err_next_r <= '0;
    end else begin
      o_err_event <= 1'b0;
      o_abort_done_event <= 1'b0;

      if (i_abort_set && !aborting_r && !abort_done_r) begin
        aborting_r <= 1'b1;
      end else if (aborting_r && quiet) begin
        aborting_r <= 1'b0;
        abort_done_r <= 1'b1;
        o_abort_done_event <= 1'b1;
      end

      if (error) begin
        stop_r <= 1'b1;
      end
      if (error && !recorded_r) begin
        recorded_r  <= 1'b1;
        err_code_r  <= code;
        err_index_r <= index;
      end

      if (stop_r && !next_taken_r) begin
        next_taken_r <= 1'b1;
        if (i_unissued) begin
          err_next_r <= i_head_index;
        end else if (i_next_valid) begin
          err_next_r <= i_next_index;
        end else begin
          err_next_r <= i_ring_tail;
        end
      end

      if (next_taken_r && !i_issued_busy && !stopped_r) begin
        stopped_r   <= 1'b1;
        o_err_event <= 1'b1;
      end
    end
  end

  assign o_run = !stop_r && !aborting_r && !abort_done_r;
  assign o_run_fetch = o_run && i_enable;
  assign o_abort = aborting_r || abort_done_r || i_abort_set;
  assign o_abort_start = i_abort_set && !aborting_r && !abort_done_r;
  assign o_clear = aborting_r || abort_done_r || i_ctrl_clear;

  // Idle when nothing is queued, running or about to be fetched
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_r <= 1'b1;
    end else begin
      idle_r <= !aborting_r && !i_busy && !i_unissued && i_vpu_idle
          && !(o_run_fetch && i_ring_pending);
    end
  end

  assign o_idle = idle_r;
  assign o_stopped = stopped_r;
  assign o_aborting = aborting_r;
  assign o_abort_done = abort_done_r;
  assign o_err_code = err_code_r;
  assign o_err_index = err_index_r;
  assign o_err_next = err_next_r;

`ifndef SYNTHESIS
  // Checks
  int cycles_since_reset;

  fnp_cycles_since_reset u_since_reset (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_cycles(cycles_since_reset)
  );

  a_abort_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(aborting_r && abort_done_r))
  else $error("fnp_cmd_control: aborting and abort done together");

  // The record may only change on a clear
  logic [CMD_INDEX_W+3:0] record;

  assign record = {err_code_r, err_index_r};

  a_record_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      recorded_r && !i_ctrl_clear ##1 cycles_since_reset >= 1 |-> recorded_r && $stable(
      record
  ))
  else $error("fnp_cmd_control: error record changed after the first error");

  a_stopped_has_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stopped_r |-> recorded_r && stop_r)
  else $error("fnp_cmd_control: stopped without an error record");

  // A unit flag seen high under abort must still be high, since abort done
  // follows it by a cycle
  a_quiet_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_ctrl_clear)
      aborting_r && units_quiet_r && drain_count_r == '0 |-> i_dma_quiet && i_datapath_quiet
      && i_vpu_idle)
  else $error("fnp_cmd_control: a unit left quiet during an abort");

  a_err_event_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_err_event ##1 cycles_since_reset >= 1 |-> !o_err_event)
  else $error("fnp_cmd_control: error event repeated");
`endif

endmodule
