// Synchronous FIFO with valid/ready on both sides
//
// Each entry is a register of its own, read through a mux, so the head entry
// is visible on o_data in the same cycle it becomes valid. The input side is
// ready whenever the FIFO is not full, and a push and a pop may happen in
// the same cycle at any fill level except a push when full.
module fnp_fifo #(
    parameter int DEPTH = 4,
    parameter int WIDTH = 32,
    parameter int COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Write side
    input  logic             i_valid,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,

    // Read side
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data,

    output logic [COUNT_WIDTH-1:0] o_count
);

  localparam int PTR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int READ_SLOTS = 2 ** PTR_WIDTH;
  localparam logic [PTR_WIDTH-1:0] LAST_SLOT = PTR_WIDTH'(DEPTH - 1);
  localparam logic [COUNT_WIDTH-1:0] FULL_COUNT = COUNT_WIDTH'(DEPTH);

  logic [DEPTH-1:0][WIDTH-1:0] slot_r;
  logic [READ_SLOTS-1:0][WIDTH-1:0] read_slots;
  logic [PTR_WIDTH-1:0] write_ptr_r;
  logic [PTR_WIDTH-1:0] write_ptr_nxt;
  logic [PTR_WIDTH-1:0] read_ptr_r;
  logic [PTR_WIDTH-1:0] read_ptr_nxt;
  logic [COUNT_WIDTH-1:0] count_r;
  logic [COUNT_WIDTH-1:0] count_nxt;
  logic push;
  logic pop;

  assign o_ready = (count_r != FULL_COUNT);
  assign o_valid = (count_r != '0);
  assign o_data = read_slots[read_ptr_r];
  assign o_count = count_r;

  assign push = i_valid && o_ready;
  assign pop = o_valid && i_ready;

  // Pointers and fill level
  always_comb begin
    write_ptr_nxt = write_ptr_r;
    read_ptr_nxt  = read_ptr_r;
    count_nxt     = count_r;

    if (push) begin
      write_ptr_nxt = (write_ptr_r == LAST_SLOT) ? '0 : write_ptr_r + 1'b1;
    end

    if (pop) begin
      read_ptr_nxt = (read_ptr_r == LAST_SLOT) ? '0 : read_ptr_r + 1'b1;
    end

    if (push && !pop) begin
      count_nxt = count_r + 1'b1;
    end else if (pop && !push) begin
      count_nxt = count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r <= '0;
      read_ptr_r  <= '0;
      count_r     <= '0;
    end else begin
      write_ptr_r <= write_ptr_nxt;
      read_ptr_r  <= read_ptr_nxt;
      count_r     <= count_nxt;
    end
  end

  // Pointer values past the last slot read zero, so that the read mux has a
  // power-of-two size and no index passes the end of the storage
  always_comb begin
    read_slots = '0;
    read_slots[DEPTH-1:0] = slot_r;
  end

  // Storage, not reset. The entries are one packed vector written slot by
  // slot, because synthesis takes an unpacked array for a memory and refuses
  // a wide one.
  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < DEPTH; slot++) begin
      if (push && write_ptr_r == PTR_WIDTH'(slot)) begin
        slot_r[slot] <= i_data;
      end
    end
  end

`ifndef SYNTHESIS
  // Checks
  int cycles_since_reset;

  fnp_cycles_since_reset u_since_reset (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_cycles(cycles_since_reset)
  );

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(count_r) <= DEPTH)
  else $error("fnp_fifo: count %0d above depth %0d", count_r, DEPTH);

  a_no_push_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> count_r != FULL_COUNT)
  else $error("fnp_fifo: push while full");

  a_no_pop_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> count_r != '0)
  else $error("fnp_fifo: pop while empty");

  int pointer_distance;
  always_comb begin
    pointer_distance = int'(write_ptr_r) - int'(read_ptr_r);
    if (pointer_distance < 0) begin
      pointer_distance = pointer_distance + DEPTH;
    end
  end

  a_count_tracks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_r == FULL_COUNT ? pointer_distance == 0 : int'(count_r) == pointer_distance)
  else $error("fnp_fifo: count disagrees with pointers");

  // The head may only vanish at an edge that took the reset
  a_output_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready ##1 cycles_since_reset >= 1 |-> o_valid && $stable(
      o_data
  ))
  else $error("fnp_fifo: head entry dropped or changed before it was taken");
`endif

endmodule
