// One unified-memory bank with its arbiter
//
// Each requester presents at most one word a cycle. The arbiter grants one of
// them round-robin, except that a fetch requester (0 or 1) whose head is
// younger than the other fetch head waits, and the winner is registered in
// front of the RAM. Read data is on o_rdata two cycles after the grant and stays
// there until the next read.
module fnp_umem_bank #(
    parameter int NUM_PORTS = 6,
    parameter int BANK_WORDS = 2048,
    parameter int ROW_W = $clog2(BANK_WORDS),
    parameter int DATA_W = 128,
    parameter int AGE_W = 5
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic [NUM_PORTS-1:0]             i_req,
    input  logic [NUM_PORTS-1:0][ ROW_W-1:0] i_row,
    input  logic [NUM_PORTS-1:0]             i_we,
    input  logic [NUM_PORTS-1:0][DATA_W-1:0] i_wdata,
    input  logic [          1:0][ AGE_W-1:0] i_fetch_age,
    output logic [NUM_PORTS-1:0]             o_grant,

    output logic [DATA_W-1:0] o_rdata,

    input logic i_abort
);

  localparam int PORT_IDX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam int FETCH_A = 0;
  localparam int FETCH_B = 1;

  logic [NUM_PORTS-1:0] contender;
  logic both_fetch;
  logic [PORT_IDX_W-1:0] winner;
  logic winner_we;
  logic [ROW_W-1:0] winner_row;
  logic [DATA_W-1:0] winner_wdata;

  logic access_valid_r;
  logic access_we_r;
  logic [ROW_W-1:0] access_row_r;
  logic [DATA_W-1:0] access_wdata_r;
  logic ram_enable;

  // Of two fetch heads the younger one waits. On a tie both contend, so the
  // oldest request of each fetch port keeps the plain round-robin bound.
  assign both_fetch = i_req[FETCH_A] && i_req[FETCH_B];

  always_comb begin
    contender = i_req;
    if (both_fetch && i_fetch_age[FETCH_A] < i_fetch_age[FETCH_B]) begin
      contender[FETCH_B] = 1'b0;
    end
    if (both_fetch && i_fetch_age[FETCH_B] < i_fetch_age[FETCH_A]) begin
      contender[FETCH_A] = 1'b0;
    end
  end

  fnp_rr_arb #(
      .N(NUM_PORTS)
  ) u_arb (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_req   (contender),
      .i_accept(1'b1),
      .o_grant (o_grant),
      .o_index (winner)
  );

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

  // Access register in front of the RAM
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      access_valid_r <= 1'b0;
    end else begin
      access_valid_r <= (i_req != '0);
    end
  end

  // The access register loads in every cycle, since the RAM enable already
  // ignores it when nothing was granted and an enable would cost a mux a bit
  always_ff @(posedge i_clk) begin
    access_we_r    <= winner_we;
    access_row_r   <= winner_row;
    access_wdata_r <= winner_wdata;
  end

  // A write is dropped at the RAM in every cycle that abort is high. Reset
  // gates the enable too, because the access register is unknown until the
  // first reset edge.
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

  // The grant is one-hot, so the index is not needed here
  logic unused_winner;
  assign unused_winner = ^winner;

`ifndef SYNTHESIS
  // Checks
  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant))
  else $error("fnp_umem_bank: more than one grant");

  a_grant_to_requester :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0)
  else $error("fnp_umem_bank: grant without a request");

  a_request_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req != '0 |-> o_grant != '0)
  else $error("fnp_umem_bank: idle while requested");

  a_older_fetch_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      both_fetch && o_grant[FETCH_B] |-> i_fetch_age[FETCH_B] <= i_fetch_age[FETCH_A])
  else $error("fnp_umem_bank: younger fetch head granted first");

  a_no_write_in_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_abort && access_valid_r && access_we_r |-> !ram_enable)
  else $error("fnp_umem_bank: write reaches the RAM during abort");

  // A contender is granted within NUM_PORTS cycles. A fetch head that the
  // age rule holds back is exempt, since the oldest-request bound of its
  // port covers it.
  int wait_cycles[NUM_PORTS];

  always_ff @(posedge i_clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (!i_rst_n || !contender[port] || o_grant[port]) begin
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
