// Step queue of the issue stage, a RAM behind a four-entry flop head
//
// The issue decision reads the head from flops, and the bulk of the queue sits
// in a 1R1W RAM, because at the depth that the fetch-ahead needs the steps
// no longer fit a flop array. A push goes straight to the head while the RAM
// is empty and no RAM read is on its way, so an empty queue shows a step one
// cycle after it arrives. Otherwise the RAM is read whenever the head has
// room for the word, one word a cycle.
module fnp_cmd_step_queue #(
    parameter int DEPTH = 32,
    parameter int WIDTH = 64,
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

  localparam int HEAD_DEPTH = 4;
  localparam int HEAD_COUNT_W = $clog2(HEAD_DEPTH + 1);
  localparam int PTR_W = $clog2(DEPTH);
  localparam logic [COUNT_WIDTH-1:0] FULL_COUNT = COUNT_WIDTH'(DEPTH);

  logic [COUNT_WIDTH-1:0] count_r;
  logic [COUNT_WIDTH-1:0] ram_count_r;
  logic [PTR_W-1:0] write_ptr_r;
  logic [PTR_W-1:0] read_ptr_r;
  logic read_pending_r;

  logic push;
  logic pop;
  logic bypass;
  logic ram_write;
  logic ram_read;
  logic [WIDTH-1:0] ram_rdata;

  logic head_push;
  logic head_ready;
  logic [WIDTH-1:0] head_wdata;
  logic [HEAD_COUNT_W-1:0] head_count;

  assign o_ready = count_r != FULL_COUNT;
  assign o_count = count_r;
  assign push = i_valid && o_ready;
  assign pop = o_valid && i_ready;

  // Route of a push, and RAM reads ahead of the head. The RAM enables are
  // also held low in reset, so that they are known from the first edge on.
  assign bypass = push && ram_count_r == '0 && !read_pending_r && head_ready;
  assign ram_write = i_rst_n && push && !bypass;
  assign ram_read = i_rst_n && ram_count_r != '0
      && 32'(head_count) + 32'(read_pending_r) < HEAD_DEPTH;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      ram_count_r <= '0;
      write_ptr_r <= '0;
      read_ptr_r <= '0;
      read_pending_r <= 1'b0;
    end else begin
      count_r <= count_r + COUNT_WIDTH'(push) - COUNT_WIDTH'(pop);
      ram_count_r <= ram_count_r + COUNT_WIDTH'(ram_write) - COUNT_WIDTH'(ram_read);
      if (ram_write) begin
        write_ptr_r <= (32'(write_ptr_r) == DEPTH - 1) ? '0 : write_ptr_r + 1'b1;
      end
      if (ram_read) begin
        read_ptr_r <= (32'(read_ptr_r) == DEPTH - 1) ? '0 : read_ptr_r + 1'b1;
      end
      read_pending_r <= ram_read;
    end
  end

  fnp_ram_1r1w #(
      .WORDS(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .i_clk  (i_clk),
      .i_ren  (ram_read),
      .i_raddr(read_ptr_r),
      .o_rdata(ram_rdata),
      .i_wen  (ram_write),
      .i_waddr(write_ptr_r),
      .i_wdata(i_data)
  );

  // Head
  assign head_push  = bypass || read_pending_r;
  assign head_wdata = read_pending_r ? ram_rdata : i_data;

  fnp_fifo #(
      .DEPTH(HEAD_DEPTH),
      .WIDTH(WIDTH)
  ) u_head (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(head_push),
      .o_ready(head_ready),
      .i_data (head_wdata),
      .o_valid(o_valid),
      .i_ready(i_ready),
      .o_data (o_data),
      .o_count(head_count)
  );

`ifndef SYNTHESIS
  // Checks
  int cycles_since_reset;

  fnp_cycles_since_reset u_since_reset (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_cycles(cycles_since_reset)
  );

  a_count_split :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(count_r) == 32'(ram_count_r) + 32'(read_pending_r) + 32'(head_count))
  else $error("fnp_cmd_step_queue: count disagrees with the RAM and the head");

  a_head_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_pending_r |-> head_ready)
  else $error("fnp_cmd_step_queue: RAM word arrived with the head full");

  a_bypass_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      bypass |-> ram_count_r == '0 && !read_pending_r)
  else $error("fnp_cmd_step_queue: push passed words still in the RAM");

  a_ram_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(ram_count_r) <= DEPTH && !(ram_write && ram_read && write_ptr_r == read_ptr_r))
  else $error("fnp_cmd_step_queue: RAM overfilled or read and written at one word");

  a_output_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready ##1 cycles_since_reset >= 1 |-> o_valid && $stable(
      o_data
  ))
  else $error("fnp_cmd_step_queue: head step dropped or changed before it was taken");
`endif

endmodule
