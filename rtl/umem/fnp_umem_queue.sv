// Address queue of one read port at one bank
//
// Entries are bank rows with the tag and word index of their request, never
// data. Up to WAYS entries of one request enter in a cycle, in word order,
// and the bank takes the head when it grants the port. The head is also kept
// in its own register, so the bank request starts from a flop, and the entry
// behind it is shown for the requester's own next-state logic.
module fnp_umem_queue #(
    parameter int DEPTH = 16,
    parameter int WAYS = 4,
    parameter int ENTRY_W = 20,
    parameter int COUNT_W = $clog2(DEPTH) + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Push side. The pushed ways are a thermometer, way 0 first.
    input  logic [   WAYS-1:0]              i_push_ways,
    input  logic [   WAYS-1:0][ENTRY_W-1:0] i_push_entry,
    output logic [COUNT_W-1:0]              o_free,

    // Bank side
    output logic               o_valid,
    output logic [ENTRY_W-1:0] o_head,
    output logic               o_second_valid,
    output logic [ENTRY_W-1:0] o_second,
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
  logic [COUNT_W-1:0] push_count;
  logic [COUNT_W-1:0] count_nxt;
  logic [COUNT_W-1:0] free_r;
  logic valid_r;
  logic [ENTRY_W-1:0] entry_r[DEPTH];
  logic [ENTRY_W-1:0] head_r;
  logic [ENTRY_W-1:0] head_nxt;
  logic [ENTRY_W-1:0] second;
  logic [ENTRY_W-1:0] kept_head;
  logic [ENTRY_W-1:0] popped_head;

  // Free space and head valid are kept in registers beside the pointers, so
  // that neither the dispatch nor the lane choice starts with a subtraction
  assign count = write_ptr_r - read_ptr_r;
  assign push_count = COUNT_W'($countones(i_push_ways));
  assign count_nxt = count + push_count - COUNT_W'(i_pop);
  assign o_free = free_r;
  assign o_valid = valid_r;
  assign o_head = head_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r  <= FULL_COUNT;
      valid_r <= 1'b0;
    end else begin
      free_r  <= FULL_COUNT - count_nxt;
      valid_r <= count_nxt != '0;
    end
  end

  // Head register. The pop arrives late in the cycle, so the next head is
  // formed for both of its values and the pop only picks one of them.
  assign second = entry_r[PTR_W'(read_ptr_r[PTR_W-1:0]+1'b1)];
  assign kept_head = (count != '0) ? head_r : i_push_entry[0];
  assign popped_head = (count > COUNT_W'(1)) ? second : i_push_entry[0];
  assign head_nxt = i_pop ? popped_head : kept_head;

  assign o_second_valid = count > COUNT_W'(1);
  assign o_second = second;

  always_ff @(posedge i_clk) begin
    head_r <= head_nxt;
  end

  // Valid bit of every entry, set by its push and cleared by its pop
  logic [DEPTH-1:0] entry_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_valid_r <= '0;
    end else begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        logic [PTR_W-1:0] way;
        way = PTR_W'(entry) - write_ptr_r[PTR_W-1:0];
        if (int'(way) < WAYS && i_push_ways[WAY_W'(way)]) begin
          entry_valid_r[entry] <= 1'b1;
        end else if (i_pop && PTR_W'(entry) == read_ptr_r[PTR_W-1:0]) begin
          entry_valid_r[entry] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      o_entry_valid[entry] = entry_valid_r[entry];
      o_entry[entry] = entry_r[entry];
    end
  end

  // Pointers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r <= '0;
      read_ptr_r  <= '0;
    end else begin
      write_ptr_r <= write_ptr_r + push_count;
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
      if (int'(way) < WAYS && i_push_ways[WAY_W'(way)]) begin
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_count <= o_free)
  else $error("fnp_umem_queue: %0d entries pushed with %0d free", push_count, o_free);

  a_push_ways_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_push_ways & (i_push_ways + 1'b1)) == '0)
  else $error("fnp_umem_queue: pushed ways %b are not a thermometer", i_push_ways);

  a_pop_needs_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid)
  else $error("fnp_umem_queue: pop of an empty queue");

  a_count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count <= FULL_COUNT)
  else $error("fnp_umem_queue: %0d entries", count);

  a_free_register :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      free_r == FULL_COUNT - count && valid_r == (count != '0))
  else $error("fnp_umem_queue: free or valid register differs from the pointers");

  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry_check
    logic [PTR_W-1:0] place;

    assign place = PTR_W'(entry) - read_ptr_r[PTR_W-1:0];

    a_entry_valid_register :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        entry_valid_r[entry] == (COUNT_W'(place) < count))
    else $error("fnp_umem_queue: valid bit of entry %0d differs from the pointers", entry);
  end

  a_head_register :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> head_r == entry_r[read_ptr_r[PTR_W-1:0]])
  else $error("fnp_umem_queue: head register differs from the head entry");
`endif

endmodule
