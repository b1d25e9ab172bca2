// Row queue with one writer and several readers that walk it in order
//
// Each reader has its own pointer and moves on with its i_next pulse. An
// entry is freed once every reader has moved past it.
module fnp_dma_row_queue #(
    parameter int DEPTH   = 16,
    parameter int WIDTH   = 32,
    parameter int READERS = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Write side
    input  logic             i_valid,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,

    // Read sides
    output logic [READERS-1:0]            o_valid,
    input  logic [READERS-1:0]            i_next,
    output logic [READERS-1:0][WIDTH-1:0] o_data,

    output logic o_empty
);

  localparam int INDEX_W = $clog2(DEPTH);
  localparam int PTR_W = INDEX_W + 1;

  typedef logic [PTR_W-1:0] ptr_t;

  logic [WIDTH-1:0] entry_r[DEPTH];
  ptr_t write_ptr_r;
  ptr_t [READERS-1:0] read_ptr_r;
  ptr_t [READERS-1:0] behind;
  ptr_t fill;
  logic push;

  // Fill level as seen by the slowest reader
  always_comb begin
    fill = '0;
    for (int reader = 0; reader < READERS; reader++) begin
      behind[reader] = write_ptr_r - read_ptr_r[reader];
      if (behind[reader] > fill) begin
        fill = behind[reader];
      end
    end
  end

  assign o_ready = (fill != PTR_W'(DEPTH));
  assign o_empty = (fill == '0);
  assign push = i_valid && o_ready;

  for (genvar reader = 0; reader < READERS; reader++) begin : g_reader
    assign o_valid[reader] = (read_ptr_r[reader] != write_ptr_r);
    assign o_data[reader]  = entry_r[read_ptr_r[reader][INDEX_W-1:0]];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r <= '0;
      read_ptr_r  <= '0;
    end else begin
      if (push) begin
        write_ptr_r <= write_ptr_r + 1'b1;
      end
      for (int reader = 0; reader < READERS; reader++) begin
        if (i_next[reader] && o_valid[reader]) begin
          read_ptr_r[reader] <= read_ptr_r[reader] + 1'b1;
        end
      end
    end
  end

  // Storage, not reset
  always_ff @(posedge i_clk) begin
    if (push) begin
      entry_r[write_ptr_r[INDEX_W-1:0]] <= i_data;
    end
  end

`ifndef SYNTHESIS
  // Checks. The pointers index the entries by their low bits.
  if ((DEPTH & (DEPTH - 1)) != 0) begin : g_depth_check
    $error("fnp_dma_row_queue: DEPTH %0d is not a power of two", DEPTH);
  end

  a_fill_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill <= PTR_W'(DEPTH))
  else $error("fnp_dma_row_queue: fill %0d above depth %0d", fill, DEPTH);

  a_next_when_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_next & ~o_valid) == '0)
  else $error("fnp_dma_row_queue: reader moved on from an empty queue");
`endif

endmodule
