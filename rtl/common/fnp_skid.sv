// Two-entry skid buffer that registers both the payload and the ready path
//
// The output register feeds o_data directly, and a second entry catches the
// one transfer that can arrive in the cycle after the downstream side stops,
// because o_ready is taken from a flop and lags by a cycle.
module fnp_skid #(
    parameter int WIDTH = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // Upstream
    input  logic             i_valid,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,

    // Downstream
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data
);

  logic out_valid_r;
  logic out_valid_nxt;
  logic [WIDTH-1:0] out_data_r;
  logic [WIDTH-1:0] out_data_nxt;
  logic skid_valid_r;
  logic skid_valid_nxt;
  logic [WIDTH-1:0] skid_data_r;
  logic [WIDTH-1:0] skid_data_nxt;
  logic accept;
  logic out_free;

  assign o_ready  = !skid_valid_r;
  assign o_valid  = out_valid_r;
  assign o_data   = out_data_r;

  assign accept   = i_valid && o_ready;
  assign out_free = !out_valid_r || i_ready;

  always_comb begin
    out_valid_nxt  = out_valid_r;
    out_data_nxt   = out_data_r;
    skid_valid_nxt = skid_valid_r;
    skid_data_nxt  = skid_data_r;

    if (out_free) begin
      // Drain the skid entry first to keep order
      if (skid_valid_r) begin
        out_valid_nxt  = 1'b1;
        out_data_nxt   = skid_data_r;
        skid_valid_nxt = 1'b0;
      end else begin
        out_valid_nxt = accept;
        if (accept) begin
          out_data_nxt = i_data;
        end
      end
    end else if (accept) begin
      skid_valid_nxt = 1'b1;
      skid_data_nxt  = i_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r  <= 1'b0;
      skid_valid_r <= 1'b0;
    end else begin
      out_valid_r  <= out_valid_nxt;
      skid_valid_r <= skid_valid_nxt;
    end
  end

  // Payload, not reset
  always_ff @(posedge i_clk) begin
    out_data_r  <= out_data_nxt;
    skid_data_r <= skid_data_nxt;
  end

`ifndef SYNTHESIS
  // Checks
  int cycles_since_reset;

  fnp_cycles_since_reset u_since_reset (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_cycles(cycles_since_reset)
  );

  a_input_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !o_ready ##1 cycles_since_reset >= 1 |-> i_valid && $stable(
      i_data
  ))
  else $error("fnp_skid: upstream dropped or changed a pending transfer");

  a_output_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready ##1 cycles_since_reset >= 1 |-> o_valid && $stable(
      o_data
  ))
  else $error("fnp_skid: output dropped or changed before it was taken");

  a_skid_implies_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_valid_r |-> out_valid_r)
  else $error("fnp_skid: skid entry occupied with the output register empty");
`endif

endmodule
