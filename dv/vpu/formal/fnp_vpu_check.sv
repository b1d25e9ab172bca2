// Port and command checker of fnp_vpu, bound into every instance by fnp_vpu_bind.sv
//
// We count the accesses the unified memory owes from the port handshakes and
// follow the commands in the unit from their acceptance to their done pulses.
// A request holds until taken and none is new during an abort. The unit takes
// a command while it has a free context, with nothing owed when it holds
// none, and at once when it may. It reports each command once, oldest first,
// with its tag, and a command that is alone in the unit only after every
// write has landed. DATA also holds the write data of a waiting request,
// which the proof leaves out.
module fnp_vpu_check
  import fnp_pkg::*;
#(
    parameter bit DATA = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic     i_cmd_valid,
    input vpu_cmd_t i_cmd,
    input logic     o_cmd_ready,

    input logic    o_done,
    input sb_tag_t o_done_tag,
    input logic    o_nan,
    input sb_tag_t o_nan_tag,

    input logic                                             o_vp_valid,
    input logic                                             o_vp_write,
    input umem_addr_t [VPU_PORT_WORDS-1:0]                  o_vp_addr,
    input logic       [VPU_PORT_WORDS-1:0]                  o_vp_en,
    input logic       [VPU_PORT_WORDS-1:0][UMEM_WORD_W-1:0] o_vp_data,
    input logic                                             i_vp_ready,
    input logic                                             i_vp_data_valid,
    input logic                                             i_vp_done,

    input logic i_abort,
    input logic o_idle
);

  localparam int COUNT_W = 9;

  typedef logic [COUNT_W-1:0] count_t;

  logic accept;
  logic read_accept;
  logic write_accept;

  assign accept = i_cmd_valid && o_cmd_ready;
  assign read_accept = o_vp_valid && i_vp_ready && !o_vp_write;
  assign write_accept = o_vp_valid && i_vp_ready && o_vp_write;

  // Accesses owed by the unified memory
  count_t reads_owed_r;
  count_t writes_owed_r;
  logic   quiet;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reads_owed_r  <= '0;
      writes_owed_r <= '0;
    end else begin
      reads_owed_r  <= reads_owed_r + count_t'(read_accept) - count_t'(i_vp_data_valid);
      writes_owed_r <= writes_owed_r + count_t'(write_accept) - count_t'(i_vp_done);
    end
  end

  assign quiet = reads_owed_r == '0 && writes_owed_r == '0 && !o_vp_valid;

  // Waiting command and request, and the abort of the cycle before
  logic cmd_held_r;
  vpu_cmd_t cmd_r;
  logic held_r;
  logic abort_r;
  logic write_held_r;
  umem_addr_t [VPU_PORT_WORDS-1:0] addr_held_r;
  logic [VPU_PORT_WORDS-1:0] en_held_r;
  logic [VPU_PORT_WORDS-1:0][UMEM_WORD_W-1:0] data_held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_held_r <= 1'b0;
      held_r <= 1'b0;
      abort_r <= 1'b0;
    end else begin
      cmd_held_r <= i_cmd_valid && !o_cmd_ready && !i_abort;
      held_r <= o_vp_valid && !i_vp_ready;
      abort_r <= i_abort;
    end
  end

  always_ff @(posedge i_clk) begin
    cmd_r <= i_cmd;
    write_held_r <= o_vp_write;
    addr_held_r  <= o_vp_addr;
    en_held_r    <= o_vp_en;
    data_held_r  <= o_vp_data;
  end

  // Commands in the unit, from acceptance to done or abort, oldest first
  localparam int HELD_W = $clog2(VPU_CONTEXTS + 1);

  logic [HELD_W-1:0] commands_r;
  logic [HELD_W-1:0] commands_nxt;
  sb_tag_t [VPU_CONTEXTS-1:0] tag_r;
  logic running_r;
  logic full;
  logic alone;

  assign running_r = commands_r != '0;
  assign full = int'(commands_r) == VPU_CONTEXTS;
  assign alone = commands_r == HELD_W'(1);

  always_comb begin
    commands_nxt = commands_r;
    if (o_done && commands_nxt != '0) commands_nxt = commands_nxt - HELD_W'(1);
    if (accept) commands_nxt = commands_nxt + HELD_W'(1);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      commands_r <= '0;
    end else begin
      commands_r <= commands_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int index = 0; index < VPU_CONTEXTS; index++) begin
      if (accept && index == int'(commands_r) - int'(o_done)) begin
        tag_r[index] <= i_cmd.tag;
      end else if (o_done && index < VPU_CONTEXTS - 1) begin
        tag_r[index] <= tag_r[index+1];
      end
    end
  end

  // Each property is a plain clocked expression, because the proof flow
  // reads no implication or disable clause.

  // What the unified memory and the vector queue promise
  a_data_owed :
  assert property (@(posedge i_clk) !i_rst_n || !i_vp_data_valid || reads_owed_r != '0)
  else $error("fnp_vpu_check: read data with no read owed");

  a_done_owed :
  assert property (@(posedge i_clk) !i_rst_n || !i_vp_done || writes_owed_r != '0)
  else $error("fnp_vpu_check: write done with no write owed");

  a_command_held :
  assert property (@(posedge i_clk) !i_rst_n || i_abort || !cmd_held_r ||
      (i_cmd_valid && i_cmd == cmd_r))
  else $error("fnp_vpu_check: command dropped or changed before it was taken");

  // Port requests
  a_request_held :
  assert property (@(posedge i_clk) !i_rst_n || !held_r ||
      (o_vp_valid && o_vp_write == write_held_r && o_vp_addr == addr_held_r &&
       o_vp_en == en_held_r && (!DATA || o_vp_data == data_held_r)))
  else $error("fnp_vpu_check: port request dropped or changed before it was taken");

  a_no_request_after_abort :
  assert property (@(posedge i_clk) !i_rst_n || !(abort_r && !held_r) || !o_vp_valid)
  else $error("fnp_vpu_check: new port request during abort");

  a_request_of_command :
  assert property (@(posedge i_clk) !i_rst_n || !(o_vp_valid && !held_r) || running_r)
  else $error("fnp_vpu_check: port request with no command in the unit");

  a_reads_bound :
  assert property (@(posedge i_clk) !i_rst_n || int'(reads_owed_r) <= VPU_TRACK_DEPTH)
  else $error("fnp_vpu_check: %0d reads owed", reads_owed_r);

  // Command handshake and completion
  a_accept_room :
  assert property (@(posedge i_clk) !i_rst_n || !accept ||
      (!i_abort && (running_r ? (!full || o_done) : quiet)))
  else $error("fnp_vpu_check: command taken into a full unit, or into an unquiet empty one");

  a_ready_when_room :
  assert property (@(posedge i_clk) !i_rst_n || i_abort || o_cmd_ready || full ||
      (!running_r && !quiet))
  else $error("fnp_vpu_check: unit with room for a command not ready");

  a_done_once :
  assert property (@(posedge i_clk) !i_rst_n || !o_done ||
      (running_r && o_done_tag == tag_r[0] && (!alone || quiet)))
  else
    $error(
        "fnp_vpu_check: done with tag %0d out of order, or alone with accesses owed", o_done_tag
    );

  a_nan_with_done :
  assert property (@(posedge i_clk) !i_rst_n || !o_nan || (o_done && o_nan_tag == o_done_tag))
  else $error("fnp_vpu_check: NaN report apart from its done pulse");

  a_idle_quiet :
  assert property (@(posedge i_clk) !i_rst_n || !o_idle || (quiet && (!running_r || o_done)))
  else $error("fnp_vpu_check: idle with a command in the unit or accesses owed");

endmodule
