// One processing element of a contraction engine
//
// The PE wraps one fnp_mac with four accumulators, four stationary operands
// and four drain registers, one of each per slot. The engine picks the MAC's
// operands and addend through the mode: OS adds to the slot's accumulator,
// WS and IS take a stationary operand and the neighbour's partial sum.
module fnp_ce_pe
  import fnp_pkg::*;
#(
    parameter int SLOT_IDX_W = $clog2(SLOTS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Multiply-add issue
    input logic                   i_issue,
    input mode_e                  i_mode,
    input logic  [    BF16_W-1:0] i_a,
    input logic                   i_a_present,
    input logic  [    BF16_W-1:0] i_b,
    input logic                   i_b_present,
    input logic  [SLOT_IDX_W-1:0] i_slot,
    input logic                   i_first,
    input logic  [    FP32_W-1:0] i_chain_sum,
    input logic                   i_chain_present,

    // Preload of a stationary operand
    input logic                  i_load,
    input logic [SLOT_IDX_W-1:0] i_load_slot,
    input logic [    BF16_W-1:0] i_load_value,
    input logic                  i_load_present,

    // Result of the OS step issued MAC_LATENCY cycles ago
    input logic                  i_result_keep,
    input logic                  i_result_drain,
    input logic [SLOT_IDX_W-1:0] i_result_slot,

    // Drain read
    input logic [SLOT_IDX_W-1:0] i_drain_slot,

    output logic [FP32_W-1:0] o_sum,
    output logic              o_present,
    output logic [FP32_W-1:0] o_drain_sum,
    output logic              o_drain_present
);

  localparam int SLOT_COUNT = SLOTS;

  logic [BF16_W-1:0] stat_value_r[SLOT_COUNT];
  logic [SLOT_COUNT-1:0] stat_present_r;
  logic [FP32_W-1:0] acc_sum_r[SLOT_COUNT];
  logic [SLOT_COUNT-1:0] acc_present_r;
  logic [FP32_W-1:0] drain_sum_r[SLOT_COUNT];
  logic [SLOT_COUNT-1:0] drain_present_r;

  logic mac_valid;
  logic [FP32_W-1:0] mac_sum;
  logic mac_present;

  // Operand and addend select
  logic [BF16_W-1:0] mac_a;
  logic mac_a_present;
  logic [BF16_W-1:0] mac_b;
  logic mac_b_present;
  logic [FP32_W-1:0] mac_c;
  logic mac_c_present;
  logic acc_bypass;

  // The slot's previous result may leave the MAC in the very cycle the next
  // step of that slot issues, so it is taken from the MAC output directly.
  assign acc_bypass = i_result_keep && (i_result_slot == i_slot);

  always_comb begin
    mac_a = i_a;
    mac_a_present = i_a_present;
    mac_b = i_b;
    mac_b_present = i_b_present;
    mac_c = i_chain_sum;
    mac_c_present = i_chain_present;
    case (i_mode)
      MODE_WS: begin
        mac_b = stat_value_r[i_slot];
        mac_b_present = stat_present_r[i_slot];
      end
      MODE_IS: begin
        mac_a = stat_value_r[i_slot];
        mac_a_present = stat_present_r[i_slot];
      end
      default: begin
        mac_c = acc_bypass ? mac_sum : acc_sum_r[i_slot];
        mac_c_present = !i_first && (acc_bypass ? mac_present : acc_present_r[i_slot]);
      end
    endcase
  end

  fnp_mac u_mac (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (i_issue),
      .i_a        (mac_a),
      .i_a_present(mac_a_present),
      .i_b        (mac_b),
      .i_b_present(mac_b_present),
      .i_c        (mac_c),
      .i_c_present(mac_c_present),
      .o_valid    (mac_valid),
      .o_sum      (mac_sum),
      .o_present  (mac_present)
  );

  // Slot registers, data only
  always_ff @(posedge i_clk) begin
    if (i_load) begin
      stat_value_r[i_load_slot]   <= i_load_value;
      stat_present_r[i_load_slot] <= i_load_present;
    end
    if (i_result_keep) begin
      acc_sum_r[i_result_slot]     <= mac_sum;
      acc_present_r[i_result_slot] <= mac_present;
    end
    if (i_result_drain) begin
      drain_sum_r[i_result_slot]     <= mac_sum;
      drain_present_r[i_result_slot] <= mac_present;
    end
  end

  assign o_sum           = mac_sum;
  assign o_present       = mac_present;
  assign o_drain_sum     = drain_sum_r[i_drain_slot];
  assign o_drain_present = drain_present_r[i_drain_slot];

`ifndef SYNTHESIS
  // Checks
  a_result_from_mac :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_result_keep || i_result_drain) |-> mac_valid)
  else $error("fnp_ce_pe: result taken in a cycle without a MAC result");

  a_drain_is_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_result_drain |-> i_result_keep)
  else $error("fnp_ce_pe: drain of a result that is not an accumulator");
`endif

endmodule
