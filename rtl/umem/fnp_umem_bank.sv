// One unified-memory bank with its round-robin arbiter
//
// Every requester's queue presents its head word here. The arbiter grants
// one per cycle, the winner is registered in front of the RAM, and the
// access comes back to the winner's queue two cycles after the grant, read
// data and all.
module fnp_umem_bank #(
    parameter int NUM_PORTS = 6,
    parameter int BANK_WORDS = 2048,
    parameter int ROW_W = $clog2(BANK_WORDS),
    parameter int DATA_W = 128
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic [NUM_PORTS-1:0]             i_req,
    input  logic [NUM_PORTS-1:0][ ROW_W-1:0] i_row,
    input  logic [NUM_PORTS-1:0]             i_we,
    input  logic [NUM_PORTS-1:0][DATA_W-1:0] i_wdata,
    output logic [NUM_PORTS-1:0]             o_grant,

    output logic [NUM_PORTS-1:0] o_fill,
    output logic [   DATA_W-1:0] o_rdata,

    input logic i_abort
);

  localparam int PORT_IDX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;

  logic [PORT_IDX_W-1:0] winner;
  logic winner_we;
  logic [ROW_W-1:0] winner_row;
  logic [DATA_W-1:0] winner_wdata;

  logic access_valid_r;
  logic [NUM_PORTS-1:0] access_port_r;
  logic access_we_r;
  logic [ROW_W-1:0] access_row_r;
  logic [DATA_W-1:0] access_wdata_r;
  logic [NUM_PORTS-1:0] return_port_r;
  logic ram_enable;

  fnp_rr_arb #(
      .N(NUM_PORTS)
  ) u_arb (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_req   (i_req),
      .i_accept(1'b1),
      .o_grant (o_grant),
      .o_index (winner)
  );

  // Access register in front of the RAM
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      access_valid_r <= 1'b0;
      access_port_r  <= '0;
      return_port_r  <= '0;
    end else begin
      access_valid_r <= (i_req != '0);
      access_port_r  <= o_grant;
      return_port_r  <= access_valid_r ? access_port_r : '0;
    end
  end

  // Winner's request, an AND-OR of the one-hot grant
  always_comb begin
    winner_we = 1'b0;
    winner_row = '0;
    winner_wdata = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (o_grant[port]) begin
        winner_we = winner_we | i_we[port];
        winner_row = winner_row | i_row[port];
        winner_wdata = winner_wdata | i_wdata[port];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_req != '0) begin
      access_we_r    <= winner_we;
      access_row_r   <= winner_row;
      access_wdata_r <= winner_wdata;
    end
  end

  // A write is dropped at the RAM in every cycle that abort is high. Its
  // queue entry still completes, so the requester's count stays whole.
  // Reset gates the enable too, because the access register is unknown
  // until the first reset edge.
  assign ram_enable = i_rst_n && access_valid_r && !(access_we_r && i_abort);

  fnp_ram_sp #(
      .WORDS(BANK_WORDS),
      .WIDTH(DATA_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (ram_enable),
      .i_we   (access_we_r),
      .i_addr (access_row_r),
      .i_wdata(access_wdata_r),
      .o_rdata(o_rdata)
  );

  assign o_fill = return_port_r;

`ifndef SYNTHESIS
  // Checks
  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant))
  else $error("fnp_umem_bank: more than one grant");

  a_winner_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req != '0 |-> o_grant == (NUM_PORTS)'(1) << winner)
  else $error("fnp_umem_bank: grant and winner index disagree");

  a_request_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req != '0 |-> o_grant != '0)
  else $error("fnp_umem_bank: idle while requested");

  a_return_two_after_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ##2 o_fill == $past(o_grant, 2))
  else $error("fnp_umem_bank: return does not follow its grant by two cycles");

  a_no_write_in_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_abort && access_valid_r && access_we_r |-> !ram_enable)
  else $error("fnp_umem_bank: write reaches the RAM during abort");

  // Head words wait at most NUM_PORTS - 1 cycles for their grant
  int wait_cycles[NUM_PORTS];

  always_ff @(posedge i_clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (!i_rst_n || !i_req[port] || o_grant[port]) begin
        wait_cycles[port] <= 0;
      end else begin
        wait_cycles[port] <= wait_cycles[port] + 1;
      end
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_wait
    a_head_wait_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_cycles[port] < NUM_PORTS)
    else $error("fnp_umem_bank: port %0d waited %0d cycles", port, wait_cycles[port]);
  end
`endif

endmodule
