// Vector unit port request register and its choice between writes and reads
//
// The register takes the store head's record when there is one, so that
// written beats free the store buffer first, and the load walker's read
// otherwise. A read that has waited behind READ_TURN writes in a row goes
// next, which bounds the wait of both: a write waits behind at most one read
// and a read behind at most READ_TURN writes.
module fnp_vpu_port
  import fnp_pkg::*;
#(
    parameter int READ_TURN = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,

    // Store head record
    input  logic                                               i_head_valid,
    input  vpu_context_t                                       i_head_context,
    input  umem_addr_t                                         i_head_addr,
    input  logic         [VPU_PORT_WORDS-1:0]                  i_head_en,
    input  logic         [VPU_PORT_WORDS-1:0][UMEM_WORD_W-1:0] i_head_data,
    output logic                                               o_head_take,

    // Read of the load walker
    input  logic                            i_read_valid,
    input  umem_addr_t                      i_read_addr,
    input  logic       [VPU_PORT_WORDS-1:0] i_read_en,
    output logic                            o_read_take,

    // Request to the unified memory
    output logic                                               o_vp_valid,
    output logic                                               o_vp_write,
    output vpu_context_t                                       o_vp_context,
    output umem_addr_t   [VPU_PORT_WORDS-1:0]                  o_vp_addr,
    output logic         [VPU_PORT_WORDS-1:0]                  o_vp_en,
    output logic         [VPU_PORT_WORDS-1:0][UMEM_WORD_W-1:0] o_vp_data,
    input  logic                                               i_vp_ready
);

  localparam int TURN_W = $clog2(READ_TURN + 1);

  logic req_valid_r;
  logic req_write_r;
  vpu_context_t req_context_r;
  umem_addr_t req_addr_r;
  logic [VPU_PORT_WORDS-1:0] req_en_r;
  logic [VPU_PORT_WORDS-1:0][UMEM_WORD_W-1:0] req_data_r;
  logic req_free;
  logic [TURN_W-1:0] writes_in_row_r;
  logic read_turn;
  logic head_take;
  logic read_take;

  // Writes first, until a read has its turn
  assign req_free = !req_valid_r || i_vp_ready;
  assign read_turn = int'(writes_in_row_r) == READ_TURN;
  assign head_take = req_free && !i_abort && i_head_valid && !(read_turn && i_read_valid);
  assign read_take = req_free && !i_abort && i_read_valid && (!i_head_valid || read_turn);
  assign o_head_take = head_take;
  assign o_read_take = read_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_read_valid || read_take) begin
      writes_in_row_r <= '0;
    end else if (head_take) begin
      writes_in_row_r <= writes_in_row_r + TURN_W'(1);
    end
  end

  // Request register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
    end else if (req_free) begin
      req_valid_r <= head_take || read_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_take) begin
      req_write_r   <= 1'b1;
      req_context_r <= i_head_context;
      req_addr_r    <= i_head_addr;
      req_en_r      <= i_head_en;
      req_data_r    <= i_head_data;
    end else if (read_take) begin
      req_write_r <= 1'b0;
      req_addr_r  <= i_read_addr;
      req_en_r    <= i_read_en;
    end
  end

  assign o_vp_valid   = req_valid_r;
  assign o_vp_write   = req_write_r;
  assign o_vp_context = req_context_r;
  assign o_vp_en      = req_en_r;
  assign o_vp_data    = req_data_r;

  for (genvar word = 0; word < VPU_PORT_WORDS; word++) begin : g_addr
    assign o_vp_addr[word] = req_addr_r + umem_addr_t'(word);
  end

`ifndef SYNTHESIS
  // Checks
  //
  // A reset of one cycle has ended by the time the properties sample, so the
  // ones that span cycles also wait out the first cycle after a reset
  logic started_r;

  always_ff @(posedge i_clk) begin
    started_r <= i_rst_n;
  end

  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !started_r)
      o_vp_valid && !i_vp_ready |=> o_vp_valid && $stable(
      {o_vp_write, o_vp_addr, o_vp_en, o_vp_data}
  ))
  else $error("fnp_vpu_port: request dropped or changed before it was taken");

  a_one_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(head_take && read_take))
  else $error("fnp_vpu_port: write and read taken in one cycle");

  a_read_turn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(writes_in_row_r) <= READ_TURN)
  else $error("fnp_vpu_port: read passed over more than %0d times", READ_TURN);

  a_write_after_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !started_r)
      read_take && i_head_valid |=> !read_turn)
  else $error("fnp_vpu_port: store head passed over by two reads in a row");
`endif

endmodule
