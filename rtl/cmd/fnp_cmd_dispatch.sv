// Dispatch of CONTRACT commands to the compute and the preload path
//
// Commands leave the contraction queue in index order, compute commands to
// the compute expander and preloads to the preload expander. A command waits
// here while the other path still has an earlier command on one of its
// networks, so that each network serves one path at a time and in index
// order. Commands count as finished when their last step has issued, and the
// counts per slot and of preloads become the tickets that order the two
// paths at issue.
module fnp_cmd_dispatch
  import fnp_pkg::*;
  import fnp_cmd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_clear,

    input  logic      i_contract_valid,
    input  contract_t i_contract,
    output logic      o_contract_ready,

    output logic      o_compute_valid,
    input  logic      i_compute_ready,
    output logic      o_preload_valid,
    input  logic      i_preload_ready,
    output contract_t o_contract,

    // Last steps issued on each path
    input logic              i_compute_finish,
    input mode_e             i_compute_finish_mode,
    input logic  [SLOTS-1:0] i_compute_finish_slots,
    input logic              i_preload_finish,
    input mode_e             i_preload_finish_mode,

    output ticket_t             o_preload_finished,
    output ticket_t [SLOTS-1:0] o_slot_finished
);

  localparam int PENDING_W = $clog2(SB_ENTRIES + 1);

  typedef logic [PENDING_W-1:0] pending_t;

  // Offsets from the slot base that a level reaches, k * increment for k
  // below the trip count, modulo the four slots
  function automatic logic [SLOTS-1:0] level_slots(logic [TRIP_W-1:0] last_index,
                                                   logic [SLOT_W-1:0] increment);
    logic [ SLOTS-1:0] reached;
    logic [SLOT_W-1:0] offset;
    reached = '0;
    offset  = '0;
    for (int k = 0; k < SLOTS; k++) begin
      if (TRIP_W'(k) <= last_index) begin
        reached[offset] = 1'b1;
      end
      offset = offset + increment;
    end
    return reached;
  endfunction

  // Every sum of one offset from each of two sets
  function automatic logic [SLOTS-1:0] add_sets(logic [SLOTS-1:0] left, logic [SLOTS-1:0] right);
    logic [ SLOTS-1:0] sum;
    logic [SLOT_W-1:0] index;
    sum = '0;
    for (int a = 0; a < SLOTS; a++) begin
      for (int b = 0; b < SLOTS; b++) begin
        index = SLOT_W'(a) + SLOT_W'(b);
        if (left[a] && right[b]) begin
          sum[index] = 1'b1;
        end
      end
    end
    return sum;
  endfunction

  // Head command
  logic preload;
  logic head_a;
  logic head_b;
  logic [SLOTS-1:0] offsets;
  logic [SLOTS-1:0] slots_read;

  assign preload = i_contract.setup.kind == STEP_PRELOAD;
  assign head_a  = uses_a(i_contract.setup.mode, i_contract.setup.kind);
  assign head_b  = uses_b(i_contract.setup.mode, i_contract.setup.kind);

  always_comb begin
    offsets = SLOTS'(1);
    for (int level = 0; level < LOOP_LEVELS; level++) begin
      offsets = add_sets(
        offsets,
        level_slots(
          i_contract.levels[level].last_index, i_contract.levels[level].increment.slot)
      );
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      slots_read[SLOT_W'(slot)+i_contract.base.slot] = offsets[slot];
    end
    if (preload || i_contract.setup.mode == MODE_OS) begin
      slots_read = '0;
    end
  end

  // Commands dispatched and not finished, per path and network
  pending_t compute_a_r;
  pending_t compute_b_r;
  pending_t preload_a_r;
  pending_t preload_b_r;
  ticket_t preload_sent_r;
  ticket_t preload_done_r;
  ticket_t slot_sent_r[SLOTS];
  ticket_t slot_done_r[SLOTS];

  logic clear_to_go;
  logic compute_go;
  logic preload_go;

  always_comb begin
    if (preload) begin
      clear_to_go = !(head_a && compute_a_r != '0) && !(head_b && compute_b_r != '0);
    end else begin
      clear_to_go = !(head_a && preload_a_r != '0) && !(head_b && preload_b_r != '0);
    end
  end

  assign o_compute_valid = i_contract_valid && !preload && clear_to_go && !i_clear;
  assign o_preload_valid = i_contract_valid && preload && clear_to_go && !i_clear;
  assign o_contract_ready = clear_to_go && !i_clear && (preload ? i_preload_ready : i_compute_ready);
  assign compute_go = o_compute_valid && i_compute_ready;
  assign preload_go = o_preload_valid && i_preload_ready;

  // Tickets travel with the command
  always_comb begin
    o_contract = i_contract;
    o_contract.setup.slots_read = slots_read;
    o_contract.setup.preload_ticket = preload_sent_r;
    for (int slot = 0; slot < SLOTS; slot++) begin
      o_contract.setup.slot_ticket[slot] = slot_sent_r[slot];
    end
  end

  // Counts
  logic finish_a;
  logic finish_b;
  logic preload_finish_a;
  logic preload_finish_b;

  assign finish_a = i_compute_finish && uses_a(i_compute_finish_mode, STEP_COMPUTE);
  assign finish_b = i_compute_finish && uses_b(i_compute_finish_mode, STEP_COMPUTE);
  assign preload_finish_a = i_preload_finish && uses_a(i_preload_finish_mode, STEP_PRELOAD);
  assign preload_finish_b = i_preload_finish && uses_b(i_preload_finish_mode, STEP_PRELOAD);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      compute_a_r <= '0;
      compute_b_r <= '0;
      preload_a_r <= '0;
      preload_b_r <= '0;
      preload_sent_r <= '0;
      preload_done_r <= '0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        slot_sent_r[slot] <= '0;
        slot_done_r[slot] <= '0;
      end
    end else begin
      compute_a_r <= compute_a_r + pending_t'(compute_go && head_a) - pending_t'(finish_a);
      compute_b_r <= compute_b_r + pending_t'(compute_go && head_b) - pending_t'(finish_b);
      preload_a_r <= preload_a_r + pending_t'(preload_go && head_a) - pending_t'(preload_finish_a);
      preload_b_r <= preload_b_r + pending_t'(preload_go && head_b) - pending_t'(preload_finish_b);
      preload_sent_r <= preload_sent_r + ticket_t'(preload_go);
      preload_done_r <= preload_done_r + ticket_t'(i_preload_finish);
      for (int slot = 0; slot < SLOTS; slot++) begin
        slot_sent_r[slot] <= slot_sent_r[slot] + ticket_t'(compute_go && slots_read[slot]);
        slot_done_r[slot] <= slot_done_r[slot]
            + ticket_t'(i_compute_finish && i_compute_finish_slots[slot]);
      end
    end
  end

  assign o_preload_finished = preload_done_r;
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      o_slot_finished[slot] = slot_done_r[slot];
    end
  end

`ifndef SYNTHESIS
  // Checks
  a_go_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(compute_go && preload_go))
  else $error("fnp_cmd_dispatch: one command sent to both paths");

  a_networks_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(compute_a_r != '0 && preload_a_r != '0) && !(compute_b_r != '0 && preload_b_r != '0))
  else $error("fnp_cmd_dispatch: both paths hold commands on one network");

  a_pending_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(compute_a_r) + 32'(preload_a_r) <= SB_ENTRIES
      && 32'(compute_b_r) + 32'(preload_b_r) <= SB_ENTRIES)
  else $error("fnp_cmd_dispatch: more commands pending than the scoreboard holds");

  // One implication per property, because Verilator drops disable iff on an
  // and of two implications
  a_compute_finish_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_compute_finish |-> compute_a_r != '0 || compute_b_r != '0)
  else $error("fnp_cmd_dispatch: last step of a compute command that was not dispatched");

  a_preload_finish_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_preload_finish |-> preload_a_r != '0 || preload_b_r != '0)
  else $error("fnp_cmd_dispatch: last step of a preload that was not dispatched");

  a_tickets_close :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(ticket_t'(preload_sent_r - preload_done_r)) <= SB_ENTRIES)
  else $error("fnp_cmd_dispatch: preload count out of range");
`endif

endmodule
