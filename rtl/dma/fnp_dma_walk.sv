// Four-dimensional row walker of one DMA queue
//
// We take one command at a time and hand out its rows in order, one a
// cycle, with the DRAM and unified-memory start of each. Every address is
// kept as a running sum per dimension, so a row costs one add per address
// and never a multiply. Each row also says whether the next row starts at
// the byte after its end, which lets the bursts run on across rows.
module fnp_dma_walk
  import fnp_pkg::*;
  import fnp_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Command in
    input  logic      i_cmd_valid,
    output logic      o_cmd_ready,
    input  dma_xfer_t i_cmd,

    // Rows out
    output logic     o_row_valid,
    input  logic     i_row_ready,
    output dma_row_t o_row,

    output logic o_idle
);

  localparam int unsigned DIMS = DMA_DIMS - 1;

  typedef logic [DMA_COUNT_W-1:0] count_t;

  logic active_r;
  logic active_nxt;
  logic [DMA_ROW_BYTES_W-1:0] row_bytes_r;
  count_t [DIMS-1:0] last_index_r;
  count_t [DIMS-1:0] index_r;
  count_t [DIMS-1:0] index_nxt;
  dram_addr_t [DIMS-1:0] dram_stride_r;
  umem_addr_t [DIMS-1:0] umem_stride_r;

  // Start of the current row and of the current runs of dimensions 2 and 3
  dram_addr_t [DIMS-1:0] dram_start_r;
  dram_addr_t [DIMS-1:0] dram_start_nxt;
  umem_addr_t [DIMS-1:0] umem_start_r;
  umem_addr_t [DIMS-1:0] umem_start_nxt;

  dram_addr_t [DIMS-1:0] dram_step;
  logic [DIMS-1:0] at_last;
  logic take_cmd;
  logic advance;
  logic joins_prev_r;
  dram_addr_t row_end;
  dram_addr_t next_start;
  logic joins_next;

  assign o_cmd_ready = !active_r;
  assign take_cmd = i_cmd_valid && o_cmd_ready;
  assign advance = o_row_valid && i_row_ready;

  for (genvar dim = 0; dim < DIMS; dim++) begin : g_last
    assign at_last[dim] = (index_r[dim] == last_index_r[dim]);
  end

  for (genvar dim = 0; dim < DIMS; dim++) begin : g_step
    assign dram_step[dim] = address_add(dram_start_r[dim], dram_stride_r[dim]);
  end

  // Contiguity with the next row
  assign row_end = address_add(dram_start_r[0], AXI_ADDR_W'(row_bytes_r));

  always_comb begin
    next_start = dram_step[2];
    if (!at_last[0]) begin
      next_start = dram_step[0];
    end else if (!at_last[1]) begin
      next_start = dram_step[1];
    end
  end

  assign joins_next = !(&at_last) && (next_start == row_end);

  assign o_row_valid = active_r;
  assign o_row.last = &at_last;
  assign o_row.joins_prev = joins_prev_r;
  assign o_row.joins_next = joins_next;
  assign o_row.row_bytes = row_bytes_r;
  assign o_row.umem_addr = umem_start_r[0];
  assign o_row.dram_addr = dram_start_r[0];
  assign o_idle = !active_r;

  // Next row
  always_comb begin
    active_nxt = active_r;
    index_nxt = index_r;
    dram_start_nxt = dram_start_r;
    umem_start_nxt = umem_start_r;

    if (take_cmd) begin
      active_nxt = 1'b1;
      index_nxt  = '0;
      for (int dim = 0; dim < DIMS; dim++) begin
        dram_start_nxt[dim] = i_cmd.dram_addr;
        umem_start_nxt[dim] = i_cmd.umem_addr;
      end
    end else if (advance) begin
      if (!at_last[0]) begin
        index_nxt[0] = index_r[0] + 1'b1;
        dram_start_nxt[0] = dram_step[0];
        umem_start_nxt[0] = umem_start_r[0] + umem_stride_r[0];
      end else if (!at_last[1]) begin
        index_nxt[0] = '0;
        index_nxt[1] = index_r[1] + 1'b1;
        dram_start_nxt[0] = dram_step[1];
        dram_start_nxt[1] = dram_step[1];
        umem_start_nxt[0] = umem_start_r[1] + umem_stride_r[1];
        umem_start_nxt[1] = umem_start_r[1] + umem_stride_r[1];
      end else if (!at_last[2]) begin
        index_nxt = '0;
        index_nxt[2] = index_r[2] + 1'b1;
        for (int dim = 0; dim < DIMS; dim++) begin
          dram_start_nxt[dim] = dram_step[2];
          umem_start_nxt[dim] = umem_start_r[2] + umem_stride_r[2];
        end
      end else begin
        active_nxt = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      index_r <= '0;
      joins_prev_r <= 1'b0;
    end else begin
      active_r <= active_nxt;
      index_r  <= index_nxt;
      if (take_cmd) begin
        joins_prev_r <= 1'b0;
      end else if (advance) begin
        joins_prev_r <= joins_next;
      end
    end
  end

  // Command fields and addresses, loaded with the command
  always_ff @(posedge i_clk) begin
    dram_start_r <= dram_start_nxt;
    umem_start_r <= umem_start_nxt;
    if (take_cmd) begin
      row_bytes_r <= i_cmd.row_bytes;
      for (int dim = 0; dim < DIMS; dim++) begin
        last_index_r[dim]  <= i_cmd.count[dim] - 1'b1;
        dram_stride_r[dim] <= AXI_ADDR_W'(i_cmd.dram_stride[dim]);
        umem_stride_r[dim] <= i_cmd.umem_stride[dim];
      end
    end
  end

`ifndef SYNTHESIS
  // Checks
  a_cmd_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_cmd |-> i_cmd.row_bytes != '0 && i_cmd.count[0] != '0 && i_cmd.count[1] != '0 &&
      i_cmd.count[2] != '0)
  else $error("fnp_dma_walk: command with a zero row length or count");

  a_last_joins_none :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_row_valid && o_row.last |-> !joins_next)
  else $error("fnp_dma_walk: last row of a command joined to the next");

  // Edge that took a reset, which the hold check excuses
  logic reset_taken_r;

  always_ff @(posedge i_clk) begin
    reset_taken_r <= !i_rst_n;
  end

  a_row_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_row_valid && !i_row_ready |=> reset_taken_r || (o_row_valid && $stable(
      o_row
  )))
  else $error("fnp_dma_walk: row dropped or changed before it was taken");
`endif

endmodule
