// Operand fetch ahead of issue
//
// For each operand we keep the block address of the four hold entries as
// they will stand after every step already passed, in loop order. A step
// whose entry does not hold its block installs a new one, and the block is
// requested here, well ahead of issue. Requests wait for a staging credit,
// which the issue stage returns when the install step leaves. An operand
// that the step's mode and kind do not use is neither requested nor installed.
module fnp_cmd_operand
  import fnp_pkg::*;
  import fnp_cmd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic       i_clear,
    input umem_addr_t i_a_stride,
    input umem_addr_t i_b_stride,

    input  logic  i_step_valid,
    input  step_t i_step,
    output logic  o_step_ready,

    output logic  o_step_valid,
    output step_t o_step,
    input  logic  i_step_ready,

    // Block requests
    output logic       o_fetch_a_valid,
    output fetch_req_t o_fetch_a,
    input  logic       i_fetch_a_ready,
    output logic       o_fetch_b_valid,
    output fetch_req_t o_fetch_b,
    input  logic       i_fetch_b_ready,

    input logic i_install_a,
    input logic i_install_b,

    output logic o_a_pending,
    output logic o_b_pending,
    output logic o_busy
);

  localparam int CREDIT_W = $clog2(STAGE_DEPTH + 1);
  localparam int REQUEST_DEPTH = 2;

  // Hold-entry tags
  logic [HOLD_ENTRIES-1:0] a_valid_r;
  logic [HOLD_ENTRIES-1:0] b_valid_r;
  umem_addr_t a_tag_r[HOLD_ENTRIES];
  umem_addr_t b_tag_r[HOLD_ENTRIES];
  logic [CREDIT_W-1:0] a_outstanding_r;
  logic [CREDIT_W-1:0] b_outstanding_r;

  logic a_used;
  logic b_used;
  logic a_hit;
  logic b_hit;
  logic a_request_ready;
  logic b_request_ready;
  logic a_can_request;
  logic b_can_request;
  logic pass;

  // An unused operand counts as a hit, so it needs no request
  assign a_used = uses_a(i_step.setup.mode, i_step.setup.kind);
  assign b_used = uses_b(i_step.setup.mode, i_step.setup.kind);
  assign a_hit = !a_used || (!i_step.first && a_valid_r[i_step.fields.a_entry]
      && a_tag_r[i_step.fields.a_entry] == i_step.fields.a_addr);
  assign b_hit = !b_used || (!i_step.first && b_valid_r[i_step.fields.b_entry]
      && b_tag_r[i_step.fields.b_entry] == i_step.fields.b_addr);

  assign a_can_request = a_request_ready && a_outstanding_r != CREDIT_W'(STAGE_DEPTH);
  assign b_can_request = b_request_ready && b_outstanding_r != CREDIT_W'(STAGE_DEPTH);

  assign o_step_ready = i_step_ready && !i_clear && (a_hit || a_can_request)
      && (b_hit || b_can_request);
  assign pass = i_step_valid && o_step_ready;

  always_comb begin
    o_step = i_step;
    o_step.install_a = !a_hit;
    o_step.install_b = !b_hit;
  end

  assign o_step_valid = i_step_valid && !i_clear && (a_hit || a_can_request)
      && (b_hit || b_can_request);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      a_valid_r <= '0;
      b_valid_r <= '0;
    end else if (pass) begin
      if (i_step.first) begin
        a_valid_r <= '0;
        b_valid_r <= '0;
      end
      if (!a_hit) begin
        a_valid_r[i_step.fields.a_entry] <= 1'b1;
      end
      if (!b_hit) begin
        b_valid_r[i_step.fields.b_entry] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pass && !a_hit) begin
      a_tag_r[i_step.fields.a_entry] <= i_step.fields.a_addr;
    end
    if (pass && !b_hit) begin
      b_tag_r[i_step.fields.b_entry] <= i_step.fields.b_addr;
    end
  end

  // Staging credits, one per block requested and not yet installed
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      a_outstanding_r <= '0;
      b_outstanding_r <= '0;
    end else begin
      a_outstanding_r <= a_outstanding_r + CREDIT_W'(pass && !a_hit) - CREDIT_W'(i_install_a);
      b_outstanding_r <= b_outstanding_r + CREDIT_W'(pass && !b_hit) - CREDIT_W'(i_install_b);
    end
  end

  // Requests to the unified memory
  fetch_req_t a_request;
  fetch_req_t b_request;
  logic request_rst_n;
  logic [$clog2(REQUEST_DEPTH+1)-1:0] a_request_count;
  logic [$clog2(REQUEST_DEPTH+1)-1:0] b_request_count;

  assign a_request.addr = i_step.fields.a_addr;
  assign a_request.rows_log2 = i_step.setup.a_rows_log2;
  assign a_request.stride = i_a_stride;
  assign b_request.addr = i_step.fields.b_addr;
  assign b_request.rows_log2 = i_step.setup.b_rows_log2;
  assign b_request.stride = i_b_stride;
  assign request_rst_n = i_rst_n && !i_clear;

  fnp_fifo #(
      .DEPTH(REQUEST_DEPTH),
      .WIDTH($bits(fetch_req_t))
  ) u_a_requests (
      .i_clk  (i_clk),
      .i_rst_n(request_rst_n),
      .i_valid(pass && !a_hit),
      .o_ready(a_request_ready),
      .i_data (a_request),
      .o_valid(o_fetch_a_valid),
      .i_ready(i_fetch_a_ready),
      .o_data (o_fetch_a),
      .o_count(a_request_count)
  );

  fnp_fifo #(
      .DEPTH(REQUEST_DEPTH),
      .WIDTH($bits(fetch_req_t))
  ) u_b_requests (
      .i_clk  (i_clk),
      .i_rst_n(request_rst_n),
      .i_valid(pass && !b_hit),
      .o_ready(b_request_ready),
      .i_data (b_request),
      .o_valid(o_fetch_b_valid),
      .i_ready(i_fetch_b_ready),
      .o_data (o_fetch_b),
      .o_count(b_request_count)
  );

  assign o_busy = a_outstanding_r != '0 || b_outstanding_r != '0;
  assign o_a_pending = a_outstanding_r != '0;
  assign o_b_pending = b_outstanding_r != '0;

`ifndef SYNTHESIS
  // Checks
  int cycles_since_reset;

  fnp_cycles_since_reset u_since_reset (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_cycles(cycles_since_reset)
  );

  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(a_outstanding_r) <= STAGE_DEPTH && 32'(b_outstanding_r) <= STAGE_DEPTH)
  else $error("fnp_cmd_operand: more blocks requested than staging holds");

  a_requests_covered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      CREDIT_W'(a_request_count) <= a_outstanding_r
      && CREDIT_W'(b_request_count) <= b_outstanding_r)
  else $error("fnp_cmd_operand: queued request without a credit");

  // One implication per property, because Verilator drops disable iff on an
  // and of two implications
  a_install_a_has_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_install_a |-> a_outstanding_r != '0)
  else $error("fnp_cmd_operand: A install without a requested block");

  a_install_b_has_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_install_b |-> b_outstanding_r != '0)
  else $error("fnp_cmd_operand: B install without a requested block");

  a_fetch_a_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      o_fetch_a_valid && !i_fetch_a_ready ##1 cycles_since_reset >= 1
      |-> o_fetch_a_valid && $stable(
      o_fetch_a
  ))
  else $error("fnp_cmd_operand: A request dropped before it was taken");

  a_fetch_b_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      o_fetch_b_valid && !i_fetch_b_ready ##1 cycles_since_reset >= 1
      |-> o_fetch_b_valid && $stable(
      o_fetch_b
  ))
  else $error("fnp_cmd_operand: B request dropped before it was taken");
`endif

endmodule
