// Word queue of one requester at one bank
//
// Entries move through three pointers in order: issue (granted by the bank),
// fill (access done, read data stored) and read (taken by the port's output
// stage). A write entry keeps its data until it is granted, a read entry
// receives its data at fill, so one data array serves both. Up to WAYS words
// of one request can enter, and up to WAYS finished words can leave, in one
// cycle.
module fnp_umem_queue #(
    parameter int DEPTH = 4,
    parameter int WAYS = 2,
    parameter int ROW_W = 11,
    parameter int DATA_W = 128,
    parameter bit HAS_READ = 1'b1,
    parameter bit HAS_WRITE = 1'b1,
    parameter int COUNT_W = $clog2(DEPTH) + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Dispatch side, the first i_push_count of the WAYS words
    input  logic [COUNT_W-1:0]             i_push_count,
    input  logic [   WAYS-1:0][ ROW_W-1:0] i_push_row,
    input  logic [   WAYS-1:0][DATA_W-1:0] i_push_wdata,
    input  logic                           i_push_we,
    output logic [COUNT_W-1:0]             o_free,

    // Bank side
    output logic              o_req,
    output logic [ ROW_W-1:0] o_req_row,
    output logic              o_req_we,
    output logic [DATA_W-1:0] o_req_wdata,
    input  logic              i_grant,
    input  logic              i_fill,
    input  logic [DATA_W-1:0] i_fill_rdata,

    // Output side, the first i_pop_count of the WAYS oldest entries
    output logic [COUNT_W-1:0]             o_filled,
    output logic [   WAYS-1:0][DATA_W-1:0] o_head_rdata,
    input  logic [COUNT_W-1:0]             i_pop_count
);

  localparam int PTR_W = COUNT_W - 1;
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  logic [PTR_W:0] write_ptr_r;
  logic [PTR_W:0] issue_ptr_r;
  logic [PTR_W:0] fill_ptr_r;
  logic [PTR_W:0] read_ptr_r;
  logic [COUNT_W-1:0] count;

  logic [ROW_W-1:0] row_r[DEPTH];
  logic [DEPTH-1:0] we_r;
  logic [DATA_W-1:0] data_r[DEPTH];

  logic [PTR_W-1:0] issue_index;
  logic [PTR_W-1:0] fill_index;

  assign issue_index = issue_ptr_r[PTR_W-1:0];
  assign fill_index = fill_ptr_r[PTR_W-1:0];

  assign count = write_ptr_r - read_ptr_r;
  assign o_free = FULL_COUNT - count;

  assign o_req = (issue_ptr_r != write_ptr_r);
  assign o_req_row = row_r[issue_index];
  assign o_req_we = we_r[issue_index];
  assign o_req_wdata = HAS_WRITE ? data_r[issue_index] : '0;

  assign o_filled = fill_ptr_r - read_ptr_r;

  for (genvar way = 0; way < WAYS; way++) begin : g_head
    logic [PTR_W-1:0] index;
    assign index = read_ptr_r[PTR_W-1:0] + PTR_W'(way);
    assign o_head_rdata[way] = HAS_READ ? data_r[index] : '0;
  end

  // Pointers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r <= '0;
      issue_ptr_r <= '0;
      fill_ptr_r  <= '0;
      read_ptr_r  <= '0;
    end else begin
      write_ptr_r <= write_ptr_r + i_push_count;
      read_ptr_r  <= read_ptr_r + i_pop_count;
      if (i_grant) begin
        issue_ptr_r <= issue_ptr_r + 1'b1;
      end
      if (i_fill) begin
        fill_ptr_r <= fill_ptr_r + 1'b1;
      end
    end
  end

  // Entry storage, not reset
  always_ff @(posedge i_clk) begin
    for (int way = 0; way < WAYS; way++) begin
      if (COUNT_W'(way) < i_push_count) begin
        row_r[write_ptr_r[PTR_W-1:0]+PTR_W'(way)] <= i_push_row[way];
        we_r[write_ptr_r[PTR_W-1:0]+PTR_W'(way)]  <= i_push_we;
      end
    end
  end

  // Write data at push, read data at fill. A fill never lands on a write
  // entry, and a push never lands on an entry that is still unread.
  always_ff @(posedge i_clk) begin
    for (int way = 0; way < WAYS; way++) begin
      if (HAS_WRITE && COUNT_W'(way) < i_push_count && i_push_we) begin
        data_r[write_ptr_r[PTR_W-1:0]+PTR_W'(way)] <= i_push_wdata[way];
      end
    end
    if (HAS_READ && i_fill && !we_r[fill_index]) begin
      data_r[fill_index] <= i_fill_rdata;
    end
  end

`ifndef SYNTHESIS
  // Checks
  logic [PTR_W:0] issued_count;
  assign issued_count = issue_ptr_r - fill_ptr_r;

  a_no_push_past_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_push_count <= o_free && int'(i_push_count) <= WAYS)
  else $error("fnp_umem_queue: %0d words pushed with %0d free", i_push_count, o_free);

  a_grant_needs_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant |-> o_req)
  else $error("fnp_umem_queue: grant without a request");

  a_fill_needs_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fill |-> issued_count != '0)
  else $error("fnp_umem_queue: fill with no access in flight");

  a_pop_needs_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pop_count <= o_filled && int'(i_pop_count) <= WAYS)
  else $error("fnp_umem_queue: %0d pops with %0d entries filled", i_pop_count, o_filled);

  a_pointer_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count <= FULL_COUNT && o_filled <= count && issued_count <= count)
  else $error("fnp_umem_queue: pointers out of order");

  a_write_port_stores_no_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_push_count != '0 |-> (HAS_WRITE || !i_push_we))
  else $error("fnp_umem_queue: write pushed into a read-only queue");

  a_read_port_has_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_push_count != '0 |-> (HAS_READ || i_push_we))
  else $error("fnp_umem_queue: read pushed into a write-only queue");
`endif

endmodule
