// Two-entry buffer of a writing requester, with the request fields apart
//
// The fields that form the bank requests (banks, enables and whatever the
// row check reads) sit in two slots of their own, read through copies of the
// payload's pointer, so the select that lies on the bank requests drives
// only these fields and never the wide payload. The accept, which comes late
// from the grants, loads only the pointers and the valid flags. A head
// register for the fields started the requests at a flop, but then every
// field bit hung on the accept, and paths from the fetch ports' lane choice
// through the bank arbitration into the vector buffer missed the clock.
module fnp_umem_write_buffer #(
    parameter int HEAD_W = 8,
    parameter int PAYLOAD_W = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // Requester side
    input  logic                 i_valid,
    output logic                 o_ready,
    input  logic [   HEAD_W-1:0] i_head,
    input  logic [PAYLOAD_W-1:0] i_payload,

    // Write port side
    output logic                 o_valid,
    input  logic                 i_ready,
    output logic [   HEAD_W-1:0] o_head,
    output logic [PAYLOAD_W-1:0] o_payload,

    // Both slots of the request fields, and the head's slot as one-hot
    output logic [1:0][HEAD_W-1:0] o_slot_head,
    output logic [1:0]             o_head_slot
);

  // One copy of the read pointer for every group of head field bits, so that
  // no pointer flop drives the whole field select
  localparam int HEAD_GROUP_W = 16;
  localparam int HEAD_COPIES = (HEAD_W + HEAD_GROUP_W - 1) / HEAD_GROUP_W;

  logic head_valid_r;
  logic head_valid_nxt;
  logic second_valid_r;
  logic second_valid_nxt;
  logic [1:0][HEAD_W-1:0] head_slot_r;
  logic [1:0][PAYLOAD_W-1:0] slot_r;
  logic write_slot_r;
  logic read_slot_r;
  logic [HEAD_COPIES-1:0] head_read_slot_r;
  logic [1:0] head_onehot_r;
  logic push;
  logic pop;

  assign o_ready = !second_valid_r;
  assign o_valid = head_valid_r;

  always_comb begin
    for (int field_bit = 0; field_bit < HEAD_W; field_bit++) begin
      o_head[field_bit] = head_slot_r[head_read_slot_r[field_bit/HEAD_GROUP_W]][field_bit];
    end
  end

  assign o_payload = slot_r[read_slot_r];
  assign o_slot_head = head_slot_r;
  assign o_head_slot = head_onehot_r;

  assign push = i_valid && o_ready;
  assign pop = head_valid_r && i_ready;

  // Head and second entry
  always_comb begin
    head_valid_nxt   = head_valid_r;
    second_valid_nxt = second_valid_r;
    if (!head_valid_r || pop) begin
      head_valid_nxt   = second_valid_r || push;
      second_valid_nxt = 1'b0;
    end else if (push) begin
      second_valid_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r     <= 1'b0;
      second_valid_r   <= 1'b0;
      write_slot_r     <= 1'b0;
      read_slot_r      <= 1'b0;
      head_read_slot_r <= '0;
      head_onehot_r    <= 2'b01;
    end else begin
      head_valid_r   <= head_valid_nxt;
      second_valid_r <= second_valid_nxt;
      write_slot_r   <= write_slot_r ^ push;
      read_slot_r    <= read_slot_r ^ pop;
      head_read_slot_r <= head_read_slot_r ^ {HEAD_COPIES{pop}};
      if (pop) begin
        head_onehot_r <= {head_onehot_r[0], head_onehot_r[1]};
      end
    end
  end

  // Request fields and payload, not reset
  always_ff @(posedge i_clk) begin
    if (push) begin
      head_slot_r[write_slot_r] <= i_head;
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      slot_r[write_slot_r] <= i_payload;
    end
  end

`ifndef SYNTHESIS
  // Checks
  int cycles_since_reset;

  fnp_cycles_since_reset u_since_reset (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_cycles(cycles_since_reset)
  );

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_valid))
  else $error("fnp_umem_write_buffer: unknown input valid");

  // The vector port derives ready from the head's write flag, which is
  // unknown while the buffer is empty
  a_ready_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(i_ready))
  else $error("fnp_umem_write_buffer: unknown ready for a valid head");

  a_second_behind_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) second_valid_r |-> head_valid_r)
  else $error("fnp_umem_write_buffer: second entry without a head");

  a_pointer_copies_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_read_slot_r == {HEAD_COPIES{read_slot_r}})
  else $error("fnp_umem_write_buffer: the two read pointers disagree");

  a_onehot_pointer_agrees :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_onehot_r == 2'(1 << read_slot_r))
  else $error("fnp_umem_write_buffer: the one-hot read pointer disagrees");

  a_slots_track_entries :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (write_slot_r != read_slot_r) == (head_valid_r != second_valid_r))
  else $error("fnp_umem_write_buffer: payload slots disagree with the entries");

  // The head may only vanish at an edge that took the reset
  a_head_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready ##1 cycles_since_reset >= 1 |-> o_valid && $stable(
      {o_head, o_payload}
  ))
  else $error("fnp_umem_write_buffer: head dropped or changed before it was taken");
`endif

endmodule
