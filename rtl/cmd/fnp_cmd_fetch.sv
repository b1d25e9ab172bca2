// Ring fetch and command buffer
//
// We read up to four commands per burst and never ask for more than the
// buffer can take, so returning beats are always accepted. RING_TAIL moves
// when the second beat of a command arrives. A burst with an error response
// reports the index of its first command and stops the fetcher until clear.
// Commands still in flight at a clear or a RING_TAIL write are counted as
// stale and dropped when they arrive. Under abort the DMA still delivers the
// bursts it has issued, and we follow them only to report an error response
// taken before the abort, then forget everything once the abort ends.
module fnp_cmd_fetch
  import fnp_pkg::*;
#(
    parameter int BUFFER_DEPTH = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_clear,
    input logic i_abort,
    input logic i_run,

    // Ring registers
    input  dram_addr_t        i_ring_base,
    input  logic       [16:0] i_ring_size,
    input  cmd_index_t        i_ring_head,
    input  logic              i_tail_write,
    input  cmd_index_t        i_tail_wdata,
    output cmd_index_t        o_ring_tail,

    // Burst requests to the DMA
    output logic             o_fetch_valid,
    output dram_addr_t       o_fetch_addr,
    output logic       [2:0] o_fetch_count,
    input  logic             i_fetch_ready,

    input  logic                  i_fetch_data_valid,
    input  logic [AXI_DATA_W-1:0] i_fetch_data,
    input  logic [           1:0] i_fetch_data_resp,
    input  logic                  i_fetch_data_last,
    output logic                  o_fetch_data_ready,

    // Commands to decode
    output logic                   o_cmd_valid,
    output logic       [CMD_W-1:0] o_cmd_data,
    output cmd_index_t             o_cmd_index,
    input  logic                   i_cmd_ready,

    // Oldest command still in the buffer behind the output stage
    output logic       o_queued_valid,
    output cmd_index_t o_queued_index,

    output logic       o_err,
    output err_code_e  o_err_code,
    output cmd_index_t o_err_index,
    output logic       o_busy
);

  localparam int COUNT_W = $clog2(BUFFER_DEPTH + 1);
  localparam int BURST_MAX = 4;
  localparam int COMMANDS_PER_PAGE = 4096 / CMD_BYTES;

  cmd_index_t fetch_index_r;
  cmd_index_t tail_r;
  logic [COUNT_W-1:0] outstanding_r;
  logic req_valid_r;
  dram_addr_t req_addr_r;
  logic [2:0] req_count_r;
  logic high_half_r;
  logic [AXI_DATA_W-1:0] low_half_r;
  logic burst_start_r;
  cmd_index_t burst_first_r;
  logic failed_r;

  logic fifo_rst_n;
  logic fifo_push;
  logic fifo_ready;
  logic fifo_valid;
  logic stage_take;
  cmd_index_t fifo_index;
  logic [COUNT_W-1:0] fifo_count;
  logic [CMD_W-1:0] fifo_in;
  logic [CMD_W-1:0] fifo_out;

  // Request size
  logic [2:0] pending;
  logic [16:0] slot;
  logic [16:0] to_ring_end;
  logic [5:0] page_slot;
  logic [6:0] to_page_end;
  logic [COUNT_W:0] free_slots;
  logic [2:0] count;
  logic load_request;
  logic request_taken;

  function automatic logic [2:0] limit4(logic [31:0] value);
    return (value >= 32'(BURST_MAX)) ? 3'(BURST_MAX) : value[2:0];
  endfunction

  // The commands between the fetch index and the head are counted a cycle
  // ahead and kept only up to a burst, which takes the 32-bit difference and
  // its compare off the request path. A head seen a cycle late only delays
  // the fetch. Our own index moves would make the count stale, so the cycle
  // after each move requests nothing.
  logic [2:0] pending_r;
  logic index_moved_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
      index_moved_r <= 1'b1;
    end else begin
      pending_r <= limit4(i_ring_head - fetch_index_r);
      index_moved_r <= i_tail_write || i_clear || load_request;
    end
  end

  // The ring registers only change while the block is disabled, so a copy
  // one cycle old is always current when we fetch, and the request path
  // starts from flops
  logic [16:0] ring_size_r;
  logic [16:0] slot_mask_r;
  dram_addr_t ring_base_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_size_r <= 17'd1;
      slot_mask_r <= '0;
      ring_base_r <= '0;
    end else begin
      ring_size_r <= i_ring_size;
      slot_mask_r <= i_ring_size - 17'd1;
      ring_base_r <= i_ring_base;
    end
  end

  assign pending = pending_r;
  assign slot = 17'(fetch_index_r) & slot_mask_r;
  assign to_ring_end = ring_size_r - slot;
  assign page_slot = ring_base_r[11:6] + slot[5:0];
  assign to_page_end = 7'(COMMANDS_PER_PAGE) - {1'b0, page_slot};
  assign free_slots = (COUNT_W + 1)'(BUFFER_DEPTH) - (COUNT_W + 1)'(outstanding_r)
      - (COUNT_W + 1)'(fifo_count);

  // The room to the end of the ring and of the page follows the index in the
  // same way, a cycle late, which the cycle without a request after each
  // move covers
  logic [2:0] ring_room_r;
  logic [2:0] page_room_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_room_r <= '0;
      page_room_r <= '0;
    end else begin
      ring_room_r <= limit4(32'(to_ring_end));
      page_room_r <= limit4(32'(to_page_end));
    end
  end

  always_comb begin
    count = pending;
    if (ring_room_r < count) begin
      count = ring_room_r;
    end
    if (page_room_r < count) begin
      count = page_room_r;
    end
    if (limit4(32'(free_slots)) < count) begin
      count = limit4(32'(free_slots));
    end
  end

  // Every possible next index is formed a cycle ahead, like the pending
  // count, so the count only selects a register and no adder follows its
  // compare chain. A request always carries 1 to BURST_MAX commands, so
  // entry n holds the index n + 1 commands ahead.
  cmd_index_t next_index_r[BURST_MAX];
  cmd_index_t next_index;

  always_ff @(posedge i_clk) begin
    for (int step = 0; step < BURST_MAX; step++) begin
      next_index_r[step] <= fetch_index_r + CMD_INDEX_W'(step + 1);
    end
  end

  always_comb begin
    case (count)
      3'd1: next_index = next_index_r[0];
      3'd2: next_index = next_index_r[1];
      3'd3: next_index = next_index_r[2];
      default: next_index = next_index_r[BURST_MAX-1];
    endcase
  end

  assign request_taken = req_valid_r && i_fetch_ready;

  // A request that the DMA engine has not taken when software moves the tail
  // stays presented until it is taken, as the handshake requires, and its
  // commands arrive as stale ones
  logic request_kept;

  assign request_kept = i_tail_write && req_valid_r && !i_fetch_ready;
  assign load_request  = !req_valid_r && i_run && !failed_r && !i_clear && !index_moved_r
      && count != '0;

  // Requests
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r   <= 1'b0;
      fetch_index_r <= '0;
    end else if (i_tail_write) begin
      req_valid_r   <= request_kept;
      fetch_index_r <= i_tail_wdata;
    end else if (i_clear) begin
      req_valid_r   <= 1'b0;
      fetch_index_r <= tail_r;
    end else if (load_request) begin
      req_valid_r   <= 1'b1;
      fetch_index_r <= next_index;
    end else if (request_taken) begin
      req_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_request) begin
      req_addr_r  <= ring_base_r + AXI_ADDR_W'({slot, 6'b0});
      req_count_r <= count;
    end
  end

  assign o_fetch_valid = req_valid_r;
  assign o_fetch_addr  = req_addr_r;
  assign o_fetch_count = req_count_r;

  // Returning beats
  //
  // The abort's own clear must not mark the bursts in flight as stale, and a
  // RING_TAIL write during the abort must not renumber them, because their
  // error responses are still reported. The credit is cleared at the
  // abort's first edge, and the flop of the abort then admits the beats. The
  // first cycle after the abort starts every tracker afresh, which also
  // drops the count of a request that the DMA had taken but not yet issued
  // when the abort came.
  logic beat;
  logic beat_error;
  logic command_done;
  logic [COUNT_W-1:0] outstanding_nxt;
  logic [COUNT_W-1:0] stale_r;
  logic stale;
  logic abort_r;
  logic abort_end;
  logic renumber;

  assign o_fetch_data_ready = 1'b1;
  assign beat = i_fetch_data_valid && (outstanding_r != '0 || abort_r);
  assign stale = stale_r != '0;
  assign beat_error = beat && !failed_r && !stale && (i_fetch_data_resp == AXI_RESP_SLVERR
      || i_fetch_data_resp == AXI_RESP_DECERR);
  assign command_done = beat && high_half_r;
  assign fifo_push = command_done && !failed_r && !stale && !beat_error && !i_clear && !i_abort;
  assign outstanding_nxt = outstanding_r + (request_taken ? COUNT_W'(req_count_r) : '0)
      - (command_done ? COUNT_W'(1) : '0);
  assign fifo_in = {i_fetch_data, low_half_r};
  assign abort_end = abort_r && !i_abort;
  assign renumber = (i_tail_write || i_clear) && !i_abort;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abort_r <= 1'b0;
    end else begin
      abort_r <= i_abort;
    end
  end

  // Request credit, not needed under abort
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      outstanding_r <= '0;
    end else begin
      outstanding_r <= outstanding_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || abort_end) begin
      stale_r       <= '0;
      high_half_r   <= 1'b0;
      burst_start_r <= 1'b1;
    end else begin
      // Commands still on their way when the tail is moved or the sequencer
      // is cleared belong to the old position, and so do those of a request
      // kept over a tail move
      if (renumber) begin
        stale_r <= outstanding_nxt + (request_kept ? COUNT_W'(req_count_r) : '0);
      end else if (command_done && stale) begin
        stale_r <= stale_r - 1'b1;
      end

      if (beat) begin
        high_half_r   <= !high_half_r;
        burst_start_r <= i_fetch_data_last;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || abort_end || (i_clear && !i_abort)) begin
      failed_r <= 1'b0;
    end else if (beat_error) begin
      failed_r <= 1'b1;
    end
  end

  // Index of the next command to arrive that is not stale. It equals
  // RING_TAIL until a command is dropped for an error or an abort, and the
  // clear that follows either sets it back.
  cmd_index_t arrival_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arrival_r <= '0;
    end else if (i_tail_write && !i_abort) begin
      arrival_r <= i_tail_wdata;
    end else if ((i_clear && !i_abort) || abort_end) begin
      arrival_r <= tail_r;
    end else if (command_done && !stale) begin
      arrival_r <= arrival_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat && !high_half_r) begin
      low_half_r <= i_fetch_data;
    end
    if (beat && burst_start_r) begin
      burst_first_r <= arrival_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_r <= '0;
    end else if (i_tail_write) begin
      tail_r <= i_tail_wdata;
    end else if (fifo_push) begin
      tail_r <= tail_r + 1'b1;
    end
  end

  assign o_ring_tail = tail_r;
  assign o_err = beat_error;
  assign o_err_code = (i_fetch_data_resp == AXI_RESP_SLVERR) ? ERR_FETCH_SLVERR : ERR_FETCH_DECERR;
  assign o_err_index = burst_start_r ? arrival_r : burst_first_r;

  // Command buffer
  assign fifo_rst_n = i_rst_n && !i_clear && !i_tail_write;

  fnp_fifo #(
      .DEPTH(BUFFER_DEPTH),
      .WIDTH(CMD_W)
  ) u_buffer (
      .i_clk  (i_clk),
      .i_rst_n(fifo_rst_n),
      .i_valid(fifo_push),
      .o_ready(fifo_ready),
      .i_data (fifo_in),
      .o_valid(fifo_valid),
      .i_ready(stage_take),
      .o_data (fifo_out),
      .o_count(fifo_count)
  );

  // Commands arrive in index order, so the head is as far behind the tail as the buffer is full
  assign fifo_index = tail_r - CMD_INDEX_W'(fifo_count);

  // Output stage of two registers, so that decode starts from flops rather
  // than from the buffer's read mux. It takes from the buffer only while its
  // second entry is free, which keeps its ready a flop.
  logic out_valid_r;
  logic spare_valid_r;
  logic [CMD_W-1:0] out_data_r;
  logic [CMD_W-1:0] spare_data_r;
  cmd_index_t out_index_r;
  cmd_index_t spare_index_r;
  logic out_free;

  assign stage_take = fifo_valid && !spare_valid_r;
  assign out_free   = !out_valid_r || i_cmd_ready;

  always_ff @(posedge i_clk) begin
    if (!fifo_rst_n) begin
      out_valid_r   <= 1'b0;
      spare_valid_r <= 1'b0;
    end else if (out_free) begin
      out_valid_r   <= spare_valid_r || stage_take;
      spare_valid_r <= 1'b0;
    end else if (stage_take) begin
      spare_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_free && spare_valid_r) begin
      out_data_r  <= spare_data_r;
      out_index_r <= spare_index_r;
    end else if (out_free && stage_take) begin
      out_data_r  <= fifo_out;
      out_index_r <= fifo_index;
    end
    if (!out_free && stage_take) begin
      spare_data_r  <= fifo_out;
      spare_index_r <= fifo_index;
    end
  end

  assign o_queued_valid = fifo_valid;
  assign o_queued_index = fifo_index;
  assign o_cmd_valid = out_valid_r;
  assign o_cmd_data = out_data_r;
  assign o_cmd_index = out_index_r;
  assign o_busy = req_valid_r || outstanding_r != '0 || fifo_valid || out_valid_r;

`ifndef SYNTHESIS
  // Checks
  int cycles_since_reset;

  fnp_cycles_since_reset u_since_reset (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_cycles(cycles_since_reset)
  );

  // The command buffer and its output stage also empty on a clear or a tail write
  int cycles_since_flush;

  fnp_cycles_since_reset u_since_flush (
      .i_clk   (i_clk),
      .i_rst_n (fifo_rst_n),
      .o_cycles(cycles_since_flush)
  );

  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      o_fetch_valid && !i_fetch_ready ##1 cycles_since_reset >= 1 |-> o_fetch_valid && $stable(
      o_fetch_addr
  ) && $stable(
      o_fetch_count
  ))
  else $error("fnp_cmd_fetch: request dropped or changed before it was taken");

  a_request_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fetch_valid |-> o_fetch_count inside {[1 : BURST_MAX]})
  else $error("fnp_cmd_fetch: burst count %0d out of range", o_fetch_count);

  a_next_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_tail_write || i_clear)
      load_request ##1 cycles_since_reset >= 1 |-> fetch_index_r == $past(
      fetch_index_r
  ) + CMD_INDEX_W'($past(
      count
  )))
  else $error("fnp_cmd_fetch: fetch index moved by other than the burst count");

  a_request_in_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fetch_valid |-> 13'(o_fetch_addr[11:0]) + 13'(o_fetch_count) * 13'(CMD_BYTES) <= 13'd4096)
  else $error("fnp_cmd_fetch: burst crosses a 4 KiB boundary");

  a_buffer_never_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_push |-> fifo_ready)
  else $error("fnp_cmd_fetch: command arrived with the buffer full");

  // A request kept over a tail move counts as stale before it is taken
  logic kept_stale_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      kept_stale_r <= 1'b0;
    end else if (request_kept) begin
      kept_stale_r <= 1'b1;
    end else if (request_taken || i_clear) begin
      kept_stale_r <= 1'b0;
    end
  end

  // Under abort the credit is cleared and the stale count runs down with the
  // bursts that still arrive
  a_stale_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort || abort_r)
      (COUNT_W + 1)'(stale_r) <= (COUNT_W + 1)'(outstanding_r)
      + (kept_stale_r ? (COUNT_W + 1)'(req_count_r) : '0))
  else $error("fnp_cmd_fetch: more stale commands than commands in flight");

  a_kept_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) kept_stale_r |-> o_fetch_valid)
  else $error("fnp_cmd_fetch: a request kept over a tail move was dropped");

  a_stage_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) spare_valid_r |-> out_valid_r)
  else $error("fnp_cmd_fetch: second output entry held with the first empty");

  a_output_held :
  assert property (@(posedge i_clk) disable iff (!fifo_rst_n)
      o_cmd_valid && !i_cmd_ready ##1 cycles_since_flush >= 1 |-> o_cmd_valid && $stable(
      o_cmd_data
  ) && $stable(
      o_cmd_index
  ))
  else $error("fnp_cmd_fetch: command dropped or changed before decode took it");

  a_arrival_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_abort && !abort_r && !failed_r |-> arrival_r == tail_r)
  else $error("fnp_cmd_fetch: arrival index %0d apart from the tail %0d", arrival_r, tail_r);

  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(outstanding_r) + 32'(fifo_count) <= BUFFER_DEPTH)
  else $error("fnp_cmd_fetch: more commands requested than the buffer holds");

`endif

endmodule
