// Request buffer of a unified-memory port, two entries used in turn
//
// Ready is the buffer not being full, so the requester sees a flop, and a
// request is taken every cycle while the port drains one a cycle. An entry
// loads only from the input and only while it is empty, so the late ready
// of the banks reaches the pointers and the count, never the data enables.
module fnp_umem_buffer #(
    parameter int WIDTH = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic             i_valid,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,

    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data,

    input logic i_abort
);

  localparam int ENTRIES = 2;

  logic [ENTRIES-1:0][WIDTH-1:0] entry_r;
  logic write_ptr_r;
  logic read_ptr_r;
  logic [1:0] count_r;
  logic accept;
  logic take;

  assign o_ready = count_r != 2'(ENTRIES);
  assign o_valid = count_r != '0;
  assign o_data  = entry_r[read_ptr_r];

  assign accept  = i_valid && o_ready;
  assign take    = o_valid && i_ready;

  // Pointers and count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r <= 1'b0;
      read_ptr_r  <= 1'b0;
      count_r     <= '0;
    end else begin
      if (accept) begin
        write_ptr_r <= !write_ptr_r;
      end
      if (take) begin
        read_ptr_r <= !read_ptr_r;
      end
      count_r <= count_r + 2'(accept) - 2'(take);
    end
  end

  // Entries, not reset
  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (accept && write_ptr_r == 1'(entry)) begin
        entry_r[entry] <= i_data;
      end
    end
  end

`ifndef SYNTHESIS
  // Checks. A requester may withdraw a request that was not taken while
  // abort is high.
  a_input_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !o_ready |=> i_abort || (i_valid && $stable(
      i_data
  )))
  else $error("fnp_umem_buffer: request dropped or changed before it was taken");

  a_output_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ))
  else $error("fnp_umem_buffer: buffered request changed before it was taken");

  a_count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(count_r) <= ENTRIES)
  else $error("fnp_umem_buffer: %0d entries", count_r);

  a_handshake_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_valid, o_ready}))
  else $error("fnp_umem_buffer: unknown handshake");
`endif

endmodule
