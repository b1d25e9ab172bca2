// Proof harness of fnp_vpu against a free vector queue and unified-memory port
//
// The checkers of fnp_vpu_bind.sv are bound in as in the unit tests. The
// harness drives legal commands that hold until taken, a port that returns
// read data in order and pulses done only for accesses it owes, and abort
// at any time. It adds the link through the port's request register: every
// read the load side hands over and every record taken from the store head
// goes out on the port once, in order, with its address and enables. Under a
// port that takes a request within PORT_WAIT cycles, the store head waits
// less than two request slots of PORT_WAIT + 1 cycles (behind one request and
// one read whose turn has come), and a read of the load side less than
// READ_TURN + 1 of them (behind the writes that go before it). It also
// checks the walk order: the walker starts the command that the rule picks
// from the commands waiting in that cycle, and beats enter in walk order.
module fnp_vpu_formal
  import fnp_pkg::*;
  import fnp_vpu_program_pkg::OPS;
  import fnp_vpu_program_pkg::beat_length;
  import fnp_vpu_program_pkg::build_keeps_unit_busy;
#(
    parameter int LANES = 8,
    parameter int PORT_WAIT = 2,
    parameter int WRITES_MAX = 64
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic     i_cmd_valid,
    input vpu_cmd_t i_cmd,

    input logic                                       i_vp_ready,
    input logic                                       i_vp_data_valid,
    input logic [VPU_PORT_WORDS-1:0][UMEM_WORD_W-1:0] i_vp_data,
    input logic                                       i_vp_done,

    input logic i_abort
);

  localparam int WAIT_W = 5;
  localparam int READ_TURN = 4;
  localparam int HEAD_WAIT_MAX = 2 * (PORT_WAIT + 1) - 1;
  localparam int READ_WAIT_MAX = (READ_TURN + 1) * (PORT_WAIT + 1) - 1;

  // Design under proof
  logic cmd_ready;
  logic done;
  sb_tag_t done_tag;
  logic nan;
  sb_tag_t nan_tag;
  logic vp_valid;
  logic vp_write;
  umem_addr_t [VPU_PORT_WORDS-1:0] vp_addr;
  logic [VPU_PORT_WORDS-1:0] vp_en;
  logic [VPU_PORT_WORDS-1:0][UMEM_WORD_W-1:0] vp_data;
  logic idle;

  fnp_vpu #(
      .LANES(LANES)
  ) u_vpu (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cmd_valid    (i_cmd_valid),
      .i_cmd          (i_cmd),
      .o_cmd_ready    (cmd_ready),
      .o_done         (done),
      .o_done_tag     (done_tag),
      .o_nan          (nan),
      .o_nan_tag      (nan_tag),
      .o_vp_valid     (vp_valid),
      .o_vp_write     (vp_write),
      .o_vp_addr      (vp_addr),
      .o_vp_en        (vp_en),
      .o_vp_data      (vp_data),
      .i_vp_ready     (i_vp_ready),
      .i_vp_data_valid(i_vp_data_valid),
      .i_vp_data      (i_vp_data),
      .i_vp_done      (i_vp_done),
      .i_abort        (i_abort),
      .o_idle         (idle)
  );

  // Write data is left out, so the lanes fall out of the proof
  defparam u_vpu.u_vpu_check.DATA = 1'b0;

  // Start in reset
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // Legal commands, held until taken unless an abort drops them
  logic cmd_wait_r;
  vpu_cmd_t cmd_r;

  always_ff @(posedge i_clk) begin
    cmd_wait_r <= i_rst_n && i_cmd_valid && !cmd_ready && !i_abort;
    cmd_r <= i_cmd;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end else begin
      assume (i_rst_n);
    end
    if (i_cmd_valid) begin
      assume (i_cmd.op != VOP_RSVD);
      assume (i_cmd.rows != '0 && i_cmd.cols != '0);
      for (int operand = 0; operand < VEC_OPERANDS; operand++) begin
        assume (i_cmd.operand[operand].fmt != PREC_RESERVED);
      end
    end
    if (cmd_wait_r && !i_abort) begin
      assume (i_cmd_valid && i_cmd == cmd_r);
    end
  end

  // Unified-memory port: data and done only for accesses it owes, at most
  // WRITES_MAX writes held, and every request taken within PORT_WAIT cycles
  logic [WAIT_W-1:0] port_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !vp_valid || i_vp_ready) begin
      port_wait_r <= '0;
    end else begin
      port_wait_r <= port_wait_r + 1'b1;
    end
  end

  always_comb begin
    if (i_vp_data_valid) begin
      port_data_owed : assume (u_vpu.u_vpu_check.reads_owed_r != '0);
    end
    if (i_vp_done) begin
      port_done_owed : assume (u_vpu.u_vpu_check.writes_owed_r != '0);
    end
    if (vp_valid && vp_write && int'(u_vpu.u_vpu_check.writes_owed_r) >= WRITES_MAX) begin
      port_writes_held : assume (!i_vp_ready);
    end
    if (vp_valid && int'(port_wait_r) == PORT_WAIT && int'(u_vpu.u_vpu_check.writes_owed_r) <
        WRITES_MAX) begin
      port_takes : assume (i_vp_ready);
    end
  end

  // Handovers into the request register
  logic read_take;
  logic head_take;
  logic read_accept;
  logic write_accept;
  logic new_request;

  assign read_take = u_vpu.u_load.o_read_valid && u_vpu.u_load.i_read_take;
  assign head_take = u_vpu.u_store.o_head_valid && u_vpu.u_store.i_head_take;
  assign read_accept = vp_valid && i_vp_ready && !vp_write;
  assign write_accept = vp_valid && i_vp_ready && vp_write;
  assign new_request = vp_valid && !u_vpu.u_vpu_check.held_r;

  logic [1:0] reads_handed_r;
  logic [1:0] writes_handed_r;
  umem_addr_t read_addr_r;
  logic [VPU_PORT_WORDS-1:0] read_en_r;
  umem_addr_t write_addr_r;
  logic [VPU_PORT_WORDS-1:0] write_en_r;
  logic [WAIT_W-1:0] head_wait_r;
  logic [WAIT_W-1:0] read_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reads_handed_r  <= '0;
      writes_handed_r <= '0;
    end else begin
      reads_handed_r  <= reads_handed_r + 2'(read_take) - 2'(read_accept);
      writes_handed_r <= writes_handed_r + 2'(head_take) - 2'(write_accept);
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_take) begin
      read_addr_r <= u_vpu.u_load.o_read_addr;
      read_en_r   <= u_vpu.u_load.o_read_en;
    end
    if (head_take) begin
      write_addr_r <= u_vpu.u_store.o_head_addr;
      write_en_r   <= u_vpu.u_store.o_head_en;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort || !u_vpu.u_store.o_head_valid || head_take ||
        int'(u_vpu.u_vpu_check.writes_owed_r) >= WRITES_MAX) begin
      head_wait_r <= '0;
    end else begin
      head_wait_r <= head_wait_r + 1'b1;
    end
  end

  // A read waits while it is offered and not taken. Cycles in which the port
  // holds back a write because it owes WRITES_MAX writes do not count.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort || !u_vpu.u_load.o_read_valid || read_take ||
        int'(u_vpu.u_vpu_check.writes_owed_r) >= WRITES_MAX) begin
      read_wait_r <= '0;
    end else begin
      read_wait_r <= read_wait_r + 1'b1;
    end
  end

  // Properties
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      // One port access for every handover, with its address and enables
      assert (reads_handed_r == 2'(vp_valid && !vp_write));
      assert (writes_handed_r == 2'(vp_valid && vp_write));
      if (new_request && !vp_write) begin
        assert (vp_addr[0] == read_addr_r && vp_en == read_en_r);
      end
      if (new_request && vp_write) begin
        assert (vp_addr[0] == write_addr_r && vp_en == write_en_r);
      end

      // Writes wait behind at most one read, and reads behind READ_TURN writes
      assert (int'(head_wait_r) <= HEAD_WAIT_MAX);
      assert (int'(read_wait_r) <= READ_WAIT_MAX);
    end
  end

  // Walk order. The last walked operation is followed here, and the rule
  // reads the waiting contexts and the oldest context from the unit.
  localparam int WALKS_W = 4;
  localparam int PASSES = VPU_LANES_MAX / LANES;
  localparam logic [OPS-1:0] KEEPS_UNIT_BUSY = build_keeps_unit_busy(PASSES);

  function automatic logic [OPS-1:0][7:0] program_lengths();
    logic [OPS-1:0][7:0] result;
    for (int op = 0; op < OPS; op++) begin
      result[op] = 8'(beat_length(vec_op_e'(op), PASSES));
    end
    return result;
  endfunction

  localparam logic [OPS-1:0][7:0] PROGRAM_LENGTHS = program_lengths();

  logic walk;
  vpu_context_t walk_context;
  logic walked_r;
  vec_op_e walked_op_r;
  vpu_context_t rule_pick;
  logic rule_same;
  logic finished_r;
  logic ring_ok;

  assign walk = u_vpu.load_start;
  assign walk_context = u_vpu.pick_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      walked_r <= 1'b0;
    end else if (walk) begin
      walked_r <= 1'b1;
      walked_op_r <= u_vpu.op_r[walk_context];
    end
  end

  always_ff @(posedge i_clk) begin
    finished_r <= i_rst_n && !i_abort && u_vpu.finish;
  end

  always_comb begin
    vpu_context_t entry;
    logic have_waiting;
    logic have_same;
    logic have_longer;
    vpu_context_t first_waiting;
    vpu_context_t first_same;
    have_waiting = 1'b0;
    have_same = 1'b0;
    have_longer = 1'b0;
    first_waiting = '0;
    first_same = '0;
    for (int age = 0; age < VPU_CONTEXTS; age++) begin
      entry = u_vpu.done_r + VPU_CONTEXT_W'(age);
      if (u_vpu.load_wait_r[entry] && !have_waiting) begin
        have_waiting  = 1'b1;
        first_waiting = entry;
      end
      if (u_vpu.load_wait_r[entry] && walked_r && u_vpu.op_r[entry] == walked_op_r &&
          !have_same && !have_longer) begin
        have_same  = 1'b1;
        first_same = entry;
      end
      if (u_vpu.load_wait_r[entry] && walked_r &&
          PROGRAM_LENGTHS[u_vpu.op_r[entry]] > PROGRAM_LENGTHS[walked_op_r]) begin
        have_longer = 1'b1;
      end
    end
    rule_same = have_same && KEEPS_UNIT_BUSY[walked_op_r];
    if (!rule_same) begin
      rule_pick = first_waiting;
    end else begin
      rule_pick = first_same;
    end
  end

  // Contexts from done_r to take_r are held, all eight when the ring is full
  always_comb begin
    ring_ok = 1'b1;
    for (int age = 0; age < VPU_CONTEXTS; age++) begin
      if (u_vpu.held_r[u_vpu.done_r+VPU_CONTEXT_W'(age)] !=
          (age < int'(VPU_CONTEXT_W'(u_vpu.take_r - u_vpu.done_r)) ||
           (u_vpu.take_r == u_vpu.done_r && u_vpu.held_r[u_vpu.done_r]))) begin
        ring_ok = 1'b0;
      end
    end
  end

  // Each walked context notes its place in walk order, and each entered
  // beat must belong to the next command to finish entering
  logic [WALKS_W-1:0] walks_r;
  logic [WALKS_W-1:0] entered_r;
  logic [VPU_CONTEXTS-1:0][WALKS_W-1:0] walk_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      walks_r   <= '0;
      entered_r <= '0;
    end else begin
      if (walk) begin
        walks_r <= walks_r + 1'b1;
        walk_index_r[walk_context] <= walks_r;
      end
      if (u_vpu.enter && u_vpu.enter_last) entered_r <= entered_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      // The walker starts only a waiting command, the one the rule picks
      walk_waiting : assert (!walk || u_vpu.load_wait_r[walk_context]);
      walk_rule : assert (!walk || walk_context == rule_pick);
      walk_ready : assert (!(u_vpu.load_wait_r != '0 && u_vpu.load_ready && !i_abort) || walk);

      // Walk state that makes the rule inductive
      walk_held_ring : assert (ring_ok);
      walk_only_held : assert ((u_vpu.load_wait_r & ~u_vpu.held_r) == '0);
      walk_pick_valid : assert (u_vpu.pick_valid_r == (u_vpu.load_wait_r != '0));
      walk_last_op : assert (u_vpu.last_op_r == (walked_r ? walked_op_r : VOP_COPY));
      walk_last_valid : assert (u_vpu.last_op_valid_r == walked_r);

      // Only a walked command reports. vpu_walk cuts finish free and assumes this
      // instead.
      finish_walked : assert (!u_vpu.finish ||
          (u_vpu.held_r[u_vpu.done_r] && !u_vpu.load_wait_r[u_vpu.done_r]));

      // The oldest passed over, also in the cycle after a report
      walk_oldest_passed : cover (walk && u_vpu.load_wait_r[u_vpu.done_r] &&
          walk_context != u_vpu.done_r);
      walk_oldest_passed_on_report : cover (walk && finished_r &&
          u_vpu.load_wait_r[u_vpu.done_r] && walk_context != u_vpu.done_r);

      // Beats enter in walk order, and the walk order never overflows
      assert (!u_vpu.enter || walk_index_r[u_vpu.enter_context] == entered_r);
      assert (!walk || !u_vpu.u_sched.order_valid_r[VPU_CONTEXTS-1] || u_vpu.u_sched.order_pop);
    end
  end

  logic unused_ok;
  assign unused_ok = ^{done, done_tag, nan, nan_tag, vp_addr[VPU_PORT_WORDS-1:1], vp_data, idle};

endmodule
