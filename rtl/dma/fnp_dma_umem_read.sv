// Unified-memory reads for the store queue, one word pair a cycle
//
// Read data comes back with no ready, so a read goes out only when the pair
// FIFO has room for it and for every read still in flight.
module fnp_dma_umem_read
  import fnp_pkg::*;
  import fnp_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush_rst_n,
    input logic i_abort,

    // Rows of the store queue
    input  logic     i_row_valid,
    output logic     o_row_next,
    input  dma_row_t i_row,

    // Unified-memory read port
    output logic                                             o_ur_valid,
    output umem_addr_t [DMA_PORT_WORDS-1:0]                  o_ur_addr,
    output logic       [DMA_PORT_WORDS-1:0]                  o_ur_en,
    input  logic                                             i_ur_ready,
    input  logic                                             i_ur_data_valid,
    input  logic       [DMA_PORT_WORDS-1:0][UMEM_WORD_W-1:0] i_ur_data,

    // Word pairs in row order
    output logic              o_pair_valid,
    input  logic              i_pair_ready,
    output logic [PAIR_W-1:0] o_pair_data,

    output logic o_idle
);

  localparam int unsigned PAIR_DEPTH = 16;
  localparam int unsigned CREDIT_W = $clog2(PAIR_DEPTH + 1) + 1;
  localparam int unsigned HALF_PAIR_BYTES = BEAT_BYTES / 2;

  typedef logic [CREDIT_W-1:0] credit_t;
  typedef logic [BEAT_OFFSET_W-1:0] offset_t;

  logic row_active_r;
  umem_addr_t umem_r;
  row_beats_t pairs_left_r;
  offset_t tail_r;
  logic ur_valid_r;
  umem_addr_t [DMA_PORT_WORDS-1:0] ur_addr_r;
  logic [DMA_PORT_WORDS-1:0] ur_en_r;
  credit_t in_flight_r;
  logic [$clog2(PAIR_DEPTH+1)-1:0] pair_count;

  logic take_row;
  logic ur_take;
  logic credit_ok;
  logic request;
  logic last_pair;
  logic pair_push_ready;

  assign ur_take = o_ur_valid && i_ur_ready;
  assign credit_ok = credit_t'(pair_count) + in_flight_r + credit_t'(ur_valid_r) <
      credit_t'(PAIR_DEPTH);
  assign request = row_active_r && (!ur_valid_r || ur_take) && credit_ok;
  assign last_pair = (pairs_left_r == row_beats_t'(1));
  assign take_row = i_row_valid && (!row_active_r || (request && last_pair));
  assign o_row_next = take_row;

  always_ff @(posedge i_clk) begin
    if (!i_flush_rst_n) begin
      row_active_r <= 1'b0;
      ur_valid_r   <= 1'b0;
    end else begin
      if (take_row) begin
        row_active_r <= 1'b1;
      end else if (request && last_pair) begin
        row_active_r <= 1'b0;
      end

      if (request) begin
        ur_valid_r <= 1'b1;
      end else if (ur_take) begin
        ur_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_flush_rst_n) begin
      pairs_left_r <= '0;
    end else if (take_row) begin
      pairs_left_r <= row_pairs(i_row.row_bytes);
    end else if (request) begin
      pairs_left_r <= pairs_left_r - 1'b1;
    end
  end

  // Addresses, not reset
  always_ff @(posedge i_clk) begin
    if (take_row) begin
      umem_r <= i_row.umem_addr;
      tail_r <= i_row.row_bytes[BEAT_OFFSET_W-1:0];
    end else if (request) begin
      umem_r <= umem_r + umem_addr_t'(DMA_PORT_WORDS);
    end
    if (request) begin
      ur_addr_r[0] <= umem_r;
      ur_addr_r[1] <= umem_r + 1'b1;
      ur_en_r[0]   <= 1'b1;
      ur_en_r[1]   <= !(last_pair && tail_r != '0 && tail_r <= offset_t'(HALF_PAIR_BYTES));
    end
  end

  assign o_ur_valid = ur_valid_r && !i_abort;
  assign o_ur_addr = ur_addr_r;
  assign o_ur_en = ur_en_r;

  // Reads in flight survive an abort, and their data is dropped
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_flight_r <= '0;
    end else begin
      in_flight_r <= in_flight_r + credit_t'(ur_take) - credit_t'(i_ur_data_valid);
    end
  end

  fnp_fifo #(
      .DEPTH(PAIR_DEPTH),
      .WIDTH(PAIR_W)
  ) u_pair_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_flush_rst_n),
      .i_valid(i_ur_data_valid && !i_abort),
      .o_ready(pair_push_ready),
      .i_data (i_ur_data),
      .o_valid(o_pair_valid),
      .i_ready(i_pair_ready),
      .o_data (o_pair_data),
      .o_count(pair_count)
  );

  logic unused_row_fields;
  assign unused_row_fields = ^{i_row.last, i_row.joins_prev, i_row.joins_next, i_row.dram_addr};

  assign o_idle = !row_active_r && !ur_valid_r && (in_flight_r == '0) && !o_pair_valid;

`ifndef SYNTHESIS
  // Checks. The request register is cleared by the flush, so the hold check
  // excuses the edge that took a flush or a reset.
  logic flush_taken_r;

  always_ff @(posedge i_clk) begin
    flush_taken_r <= !i_flush_rst_n;
  end

  a_ur_held :
  assert property (@(posedge i_clk) disable iff (!i_flush_rst_n || i_abort)
      o_ur_valid && !i_ur_ready |=> flush_taken_r || ((o_ur_valid || i_abort) && $stable(
      {o_ur_addr, o_ur_en}
  )))
  else $error("fnp_dma_umem_read: read request dropped or changed before it was taken");

  a_data_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ur_data_valid |-> in_flight_r != '0)
  else $error("fnp_dma_umem_read: read data with no read outstanding");

  a_pair_space :
  assert property (@(posedge i_clk) disable iff (!i_flush_rst_n)
      i_ur_data_valid && !i_abort |-> pair_push_ready)
  else $error("fnp_dma_umem_read: pair FIFO full when read data arrived");

  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_flush_rst_n)
      credit_t'(pair_count) + in_flight_r + credit_t'(ur_valid_r) <= credit_t'(PAIR_DEPTH))
  else $error("fnp_dma_umem_read: more reads than pair FIFO space");
`endif

endmodule
