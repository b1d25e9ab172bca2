// Write-record checker of fnp_vpu_store, bound into every instance by fnp_vpu_bind.sv
//
// Every record pushed into the store buffer must leave it exactly once at the
// head, in order, so the buffer's count is always the pushes less the takes.
// An abort empties the buffer.
module fnp_vpu_store_check
  import fnp_pkg::*;
#(
    parameter int STORE_SLOTS   = VPU_STORE_SLOTS,
    parameter int STORE_COUNT_W = $clog2(STORE_SLOTS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    input logic [STORE_COUNT_W-1:0] o_count,
    input logic                     o_push,

    input logic                            o_head_valid,
    input umem_addr_t                      o_head_addr,
    input logic       [VPU_PORT_WORDS-1:0] o_head_en,
    input logic                            i_head_take
);

  localparam int COUNT_W = STORE_COUNT_W + 1;

  typedef logic [COUNT_W-1:0] count_t;

  logic take;
  count_t records_r;
  logic held_r;
  umem_addr_t addr_held_r;
  logic [VPU_PORT_WORDS-1:0] en_held_r;

  assign take = o_head_valid && i_head_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      records_r <= '0;
      held_r <= 1'b0;
    end else begin
      records_r <= records_r + count_t'(o_push) - count_t'(take);
      held_r <= o_head_valid && !i_head_take;
    end
  end

  always_ff @(posedge i_clk) begin
    addr_held_r <= o_head_addr;
    en_held_r   <= o_head_en;
  end

  a_records_counted :
  assert property (@(posedge i_clk) !i_rst_n || i_flush ||
      (records_r == count_t'(o_count) && int'(o_count) <= STORE_SLOTS))
  else
    $error("fnp_vpu_store_check: %0d records held, %0d pushed and not taken", o_count, records_r);

  a_head_records :
  assert property (@(posedge i_clk) !i_rst_n || i_flush || !o_head_valid || (records_r != '0))
  else $error("fnp_vpu_store_check: head record with none pushed");

  a_head_held :
  assert property (@(posedge i_clk) !i_rst_n || i_flush || !held_r ||
      (o_head_valid && o_head_addr == addr_held_r && o_head_en == en_held_r))
  else $error("fnp_vpu_store_check: head record dropped or changed before it was taken");

endmodule
