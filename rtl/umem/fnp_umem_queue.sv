// Address queue of one read port at one bank
//
// Entries are bank rows with the tag and word index of their request, never
// data. Up to WAYS entries of one request enter in a cycle, in word order,
// and the bank takes the head when it grants the port.
module fnp_umem_queue #(
    parameter int DEPTH = 16,
    parameter int WAYS = 4,
    parameter int ENTRY_W = 20,
    parameter int COUNT_W = $clog2(DEPTH) + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Push side, the first i_push_count of the WAYS entries
    input  logic [COUNT_W-1:0]              i_push_count,
    input  logic [   WAYS-1:0][ENTRY_W-1:0] i_push_entry,
    output logic [COUNT_W-1:0]              o_free,

    // Bank side
    output logic               o_valid,
    output logic [ENTRY_W-1:0] o_head,
    input  logic               i_pop,

    // Every entry, for the row check of a writer behind the queue
    output logic [DEPTH-1:0]              o_entry_valid,
    output logic [DEPTH-1:0][ENTRY_W-1:0] o_entry
);

  localparam int PTR_W = COUNT_W - 1;
  localparam int WAY_W = (WAYS > 1) ? $clog2(WAYS) : 1;
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  logic [PTR_W:0] write_ptr_r;
  logic [PTR_W:0] read_ptr_r;
  logic [COUNT_W-1:0] count;
  logic [ENTRY_W-1:0] entry_r[DEPTH];

  assign count   = write_ptr_r - read_ptr_r;
  assign o_free  = FULL_COUNT - count;
  assign o_valid = (count != '0);
  assign o_head  = entry_r[read_ptr_r[PTR_W-1:0]];

  always_comb begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      logic [PTR_W-1:0] place;
      place = PTR_W'(entry) - read_ptr_r[PTR_W-1:0];
      o_entry_valid[entry] = COUNT_W'(place) < count;
      o_entry[entry] = entry_r[entry];
    end
  end

  // Pointers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r <= '0;
      read_ptr_r  <= '0;
    end else begin
      write_ptr_r <= write_ptr_r + i_push_count;
      if (i_pop) begin
        read_ptr_r <= read_ptr_r + 1'b1;
      end
    end
  end

  // Entries, not reset. Entry e takes way (e - write pointer) when that way
  // is pushed. The ways are rotated once by the write pointer, so that each
  // entry loads from one fixed place of the rotated ways.
  logic [WAYS-1:0][ENTRY_W-1:0] rotated;

  always_comb begin
    for (int place = 0; place < WAYS; place++) begin
      logic [WAY_W-1:0] way;
      way = (WAYS > 1) ? WAY_W'(place) - WAY_W'(write_ptr_r) : '0;
      rotated[place] = i_push_entry[way];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      logic [PTR_W-1:0] way;
      way = PTR_W'(entry) - write_ptr_r[PTR_W-1:0];
      if (int'(way) < WAYS && COUNT_W'(way) < i_push_count) begin
        entry_r[entry] <= rotated[entry%WAYS];
      end
    end
  end

`ifndef SYNTHESIS
  // Checks
  initial begin
    if ((1 << PTR_W) != DEPTH || WAYS > DEPTH) begin
      $fatal(1, "fnp_umem_queue: depth %0d is not a power of two of at least %0d", DEPTH, WAYS);
    end
    if (WAYS > 1 && (1 << WAY_W) != WAYS) begin
      $fatal(1, "fnp_umem_queue: %0d ways are not a power of two", WAYS);
    end
  end

  a_push_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_push_count <= o_free && int'(i_push_count) <= WAYS)
  else $error("fnp_umem_queue: %0d entries pushed with %0d free", i_push_count, o_free);

  a_pop_needs_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid)
  else $error("fnp_umem_queue: pop of an empty queue");

  a_count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count <= FULL_COUNT)
  else $error("fnp_umem_queue: %0d entries", count);
`endif

endmodule
