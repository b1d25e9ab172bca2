// Proof top: one write port against banks that grant a requested word
// within the requester count
module fnp_umem_write_formal #(
    parameter int WORDS = 2
) (
    input logic                                       i_clk,
    input logic                                       i_rst_n,
    input logic                                       i_valid,
    input logic [WORDS-1:0][fnp_pkg::UMEM_ADDR_W-1:0] i_addr,
    input logic [WORDS-1:0]                           i_bank,
    input logic [WORDS-1:0]                           i_en,
    input logic [WORDS-1:0]                           i_word_hold,
    input logic [      1:0]                           i_bank_grant
);

  localparam int NUM_BANKS = 2;
  localparam int NUM_PORTS = 6;
  localparam int REQUEST_BOUND = 6 * WORDS;

  logic ready;
  logic done;
  logic [NUM_BANKS-1:0] bank_req;
  logic [NUM_BANKS-1:0][1:0] bank_row;
  logic [NUM_BANKS-1:0][fnp_pkg::UMEM_WORD_W-1:0] bank_wdata;

  fnp_umem_write_port #(
      .NUM_BANKS (NUM_BANKS),
      .BANK_WORDS(4),
      .WORDS     (WORDS)
  ) u_port (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (i_valid),
      .o_ready     (ready),
      .i_addr      (i_addr),
      .i_bank      (i_bank),
      .i_en        (i_en),
      .i_data      ('0),
      .o_done      (done),
      .i_word_hold (i_word_hold),
      .o_bank_req  (bank_req),
      .o_bank_row  (bank_row),
      .o_bank_wdata(bank_wdata),
      .i_bank_grant(i_bank_grant)
  );

  // Reset in the first cycle, the request held until accepted, and banks
  // that grant only a requested word and every requested word within
  // NUM_PORTS cycles
  logic started_r = 1'b0;
  logic held_r = 1'b0;
  logic [WORDS-1:0][fnp_pkg::UMEM_ADDR_W-1:0] addr_r;
  logic [WORDS-1:0] bank_r;
  logic [WORDS-1:0] en_r;
  logic [NUM_BANKS-1:0][3:0] bank_wait_r;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    held_r <= i_rst_n && i_valid && !ready;
    addr_r <= i_addr;
    bank_r <= i_bank;
    en_r <= i_en;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (!i_rst_n || !bank_req[bank] || i_bank_grant[bank]) begin
        bank_wait_r[bank] <= '0;
      end else if (bank_wait_r[bank] != '1) begin
        bank_wait_r[bank] <= bank_wait_r[bank] + 1'b1;
      end
    end
  end

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (held_r) assume (i_valid && i_addr == addr_r && i_bank == bank_r && i_en == en_r);
    assume ((i_bank_grant & ~bank_req) == '0);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (bank_req[bank] && int'(bank_wait_r[bank]) == NUM_PORTS - 1) assume (i_bank_grant[bank]);
    end
  end

  // Cycles the presented request has waited, as the port's own check counts
  // them: a word held back by the row check restarts the count. The bound is
  // the tight one, a word in every cycle that its bank can give, which the
  // port's check relaxes by 8 cycles.
  logic [7:0] wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_valid || ready || i_word_hold != '0) begin
      wait_r <= '0;
    end else if (wait_r != '1) begin
      wait_r <= wait_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      assert (int'(wait_r) < REQUEST_BOUND);
    end
  end

  logic unused_ok;
  assign unused_ok = ^{done, bank_row, bank_wdata};

endmodule
