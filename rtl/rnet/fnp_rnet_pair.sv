// Pair stage of the reduction network, FADD_LATENCY cycles deep
//
// The first half of a PAIR (pair set, pair_second clear) is held here and
// gives no result. The second half is added to the held lanes and goes on
// with its own descriptor. Any other update passes through the adders with
// the held operand absent, so it keeps its bits and its timing. A pair
// reduces at least two lanes into one, so only the low half of the lanes is
// held and has adders.
module fnp_rnet_pair
  import fnp_pkg::*;
#(
    parameter int LANES = 128
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,

    input logic                                i_valid,
    input logic        [LANES-1:0][FP32_W-1:0] i_lanes,
    input logic        [LANES-1:0]             i_present,
    input acc_update_t                         i_update,

    output logic                                o_valid,
    output logic        [LANES-1:0][FP32_W-1:0] o_lanes,
    output logic        [LANES-1:0]             o_present,
    output acc_update_t                         o_update
);

  localparam int HELD_LANES = LANES / 2;

  logic first_half;
  logic second_half;
  logic pass_valid;

  assign first_half  = i_valid && i_update.pair && !i_update.pair_second;
  assign second_half = i_valid && i_update.pair && i_update.pair_second;
  assign pass_valid  = i_valid && !first_half;

  // Held first half. Abort drops it, so a second half that follows an abort
  // passes alone.
  logic held_valid_r;
  logic held_valid_nxt;
  logic [HELD_LANES-1:0][FP32_W-1:0] held_lanes_r;
  logic [HELD_LANES-1:0] held_present_r;

  always_comb begin
    held_valid_nxt = held_valid_r;
    if (first_half) begin
      held_valid_nxt = 1'b1;
    end else if (second_half) begin
      held_valid_nxt = 1'b0;
    end
    if (i_abort) begin
      held_valid_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_valid_r <= 1'b0;
    end else begin
      held_valid_r <= held_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (first_half) begin
      held_lanes_r   <= i_lanes[HELD_LANES-1:0];
      held_present_r <= i_present[HELD_LANES-1:0];
    end
  end

  // The second half plus the held lanes, or the lane alone. The held lanes
  // take the b side although they are the earlier operand, which keeps a
  // multiplexer and its wide select off the adder inputs. A rounded add is
  // commutative, canonical NaN included, so the sum is the same.
  for (genvar lane = 0; lane < HELD_LANES; lane++) begin : g_adder
    logic adder_valid;

    fnp_fp32_add u_add (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_valid    (pass_valid),
        .i_a        (i_lanes[lane]),
        .i_a_present(i_present[lane]),
        .i_b        (held_lanes_r[lane]),
        .i_b_present(held_present_r[lane] && held_valid_r && second_half),
        .o_valid    (adder_valid),
        .o_sum      (o_lanes[lane]),
        .o_present  (o_present[lane])
    );

`ifndef SYNTHESIS
    a_adder_in_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) adder_valid == o_valid)
    else $error("fnp_rnet_pair: adder %0d out of step with the sideband", lane);
`endif
  end

  // Upper lanes and the sideband through registers
  fnp_rnet_delay #(
      .LANES(LANES - HELD_LANES)
  ) u_delay (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (pass_valid),
      .i_lanes  (i_lanes[LANES-1:HELD_LANES]),
      .i_present(i_present[LANES-1:HELD_LANES]),
      .i_update (i_update),
      .o_valid  (o_valid),
      .o_lanes  (o_lanes[LANES-1:HELD_LANES]),
      .o_present(o_present[LANES-1:HELD_LANES]),
      .o_update (o_update)
  );

`ifndef SYNTHESIS
  // Checks
  localparam int KEY_W = $bits(acc_row_t) + ACC_BANK_IDX_W + $bits(sb_tag_t) + 2 * LOG2_FIELD_W;

  logic [KEY_W-1:0] pair_key;
  logic [KEY_W-1:0] held_key_r;

  assign pair_key = {
    i_update.row, i_update.lane_offset, i_update.tag, i_update.reduce_log2, i_update.reduce_pos
  };

  always_ff @(posedge i_clk) begin
    if (first_half) begin
      held_key_r <= pair_key;
    end
  end

  a_pair_reduces :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_update.pair |-> i_update.reduce_log2 != '0)
  else $error("fnp_rnet_pair: PAIR with a reduction of one lane");

  a_first_not_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) first_half |-> !held_valid_r)
  else $error("fnp_rnet_pair: first half of a pair while another is held");

  a_halves_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      second_half && held_valid_r |-> pair_key == held_key_r)
  else $error("fnp_rnet_pair: the halves of a pair differ in row, lanes or command");
`endif

endmodule
