// Write requester of the unified memory, without a queue
//
// The words of the presented request go straight to the banks that the
// request brings along, the lowest-numbered word not yet granted first in
// each bank, and each bank takes the data from the request inputs in the
// cycle it grants the word.
// The request is accepted in the cycle in which its last enabled word is
// granted, and done follows two cycles later, when every word is in its RAM.
module fnp_umem_write_port #(
    parameter int NUM_BANKS = 32,
    parameter int BANK_WORDS = 2048,
    parameter int WORDS = 2,
    parameter int BANK_W = $clog2(NUM_BANKS),
    parameter int ROW_W = $clog2(BANK_WORDS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Request, held until accepted
    input  logic                                       i_valid,
    output logic                                       o_ready,
    input  logic [WORDS-1:0][fnp_pkg::UMEM_ADDR_W-1:0] i_addr,
    input  logic [WORDS-1:0][              BANK_W-1:0] i_bank,
    input  logic [WORDS-1:0]                           i_en,
    input  logic [WORDS-1:0][fnp_pkg::UMEM_WORD_W-1:0] i_data,
    output logic                                       o_done,

    // Words of the request that must wait
    input logic [WORDS-1:0] i_word_hold,

    // Bank side
    output logic [NUM_BANKS-1:0]                           o_bank_req,
    output logic [NUM_BANKS-1:0][               ROW_W-1:0] o_bank_row,
    output logic [NUM_BANKS-1:0][fnp_pkg::UMEM_WORD_W-1:0] o_bank_wdata,
    input  logic [NUM_BANKS-1:0]                           i_bank_grant
);

  import fnp_pkg::*;

  localparam int DONE_DELAY = 2;

  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [ROW_W-1:0] row_t;

  bank_t [WORDS-1:0] bank;
  row_t [WORDS-1:0] row;
  logic [WORDS-1:0] granted_r;
  logic [WORDS-1:0] open_word;
  logic [NUM_BANKS-1:0][WORDS-1:0] candidate;
  logic [WORDS-1:0] granted_now;
  logic [NUM_BANKS-1:0] left_over;
  logic accept;
  logic [DONE_DELAY-1:0] done_r;

  // Banks come with the request, computed where it entered its buffer
  for (genvar word = 0; word < WORDS; word++) begin : g_map
    assign bank[word] = i_bank[word];
    assign row[word]  = row_t'(i_addr[word] >> BANK_W);
  end

  assign open_word = i_valid ? (i_en & ~granted_r) : '0;

  // Bit w set where any bit below w is set. Written as a prefix OR of
  // log2(WORDS) steps, because synthesis built the same pick from an
  // increment as a ripple chain that dominated the accept path.
  function automatic logic [WORDS-1:0] any_below(input logic [WORDS-1:0] bits);
    logic [WORDS-1:0] result;
    result = bits << 1;
    for (int span = 1; span < WORDS; span = span * 2) begin
      result = result | (result << span);
    end
    return result;
  endfunction

  // First open word of each bank. A bank with a second open word, or whose
  // first word must wait, keeps the request from finishing in this cycle.
  // The bank request and the left-over flag are formed beside the first-word
  // pick rather than from it.
  always_comb begin
    for (int bank_index = 0; bank_index < NUM_BANKS; bank_index++) begin
      logic [WORDS-1:0] here;
      logic [WORDS-1:0] below;
      logic [WORDS-1:0] first;
      logic first_held;
      for (int word = 0; word < WORDS; word++) begin
        here[word] = open_word[word] && bank[word] == bank_t'(bank_index);
      end
      below = any_below(here);
      first = here & ~below;
      first_held = (first & i_word_hold) != '0;
      candidate[bank_index] = first & ~i_word_hold;
      left_over[bank_index] = (here & below) != '0 || first_held;
      o_bank_req[bank_index] = here != '0 && !first_held;
    end
  end

  // Row and data of each candidate, an AND-OR of the one-hot choice
  always_comb begin
    for (int bank_index = 0; bank_index < NUM_BANKS; bank_index++) begin
      o_bank_row[bank_index]   = '0;
      o_bank_wdata[bank_index] = '0;
      for (int word = 0; word < WORDS; word++) begin
        if (candidate[bank_index][word]) begin
          o_bank_row[bank_index]   = o_bank_row[bank_index] | row[word];
          o_bank_wdata[bank_index] = o_bank_wdata[bank_index] | i_data[word];
        end
      end
    end
  end

  always_comb begin
    granted_now = '0;
    for (int bank_index = 0; bank_index < NUM_BANKS; bank_index++) begin
      if (i_bank_grant[bank_index]) begin
        granted_now = granted_now | candidate[bank_index];
      end
    end
  end

  // The grants come late, so they meet only a wide AND here
  assign o_ready = i_valid && left_over == '0 && (o_bank_req & ~i_bank_grant) == '0;
  assign accept  = o_ready;

  // Words granted so far, kept while the request stays
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_valid || accept) begin
      granted_r <= '0;
    end else begin
      granted_r <= granted_r | granted_now;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= '0;
    end else begin
      done_r <= {done_r[DONE_DELAY-2:0], accept};
    end
  end

  assign o_done = done_r[DONE_DELAY-1];

`ifndef SYNTHESIS
  // Checks
  int cycles_since_reset;

  fnp_cycles_since_reset u_since_reset (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_cycles(cycles_since_reset)
  );

  a_handshake_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_valid, o_ready}))
  else $error("fnp_umem_write_port: unknown handshake");

  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !o_ready && (granted_now | granted_r) != '0 ##1 cycles_since_reset >= 1
      |-> !i_valid || $stable(
      {i_addr, i_en, i_data}
  ))
  else $error("fnp_umem_write_port: request changed after some of its words were granted");

  for (genvar word = 0; word < WORDS; word++) begin : g_bank_check
    a_bank_of_address :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_valid && i_en[word] |-> i_bank[word] == bank_t'(fnp_umem_pkg::bank_of(
        i_addr[word], BANK_W, ROW_W
    )))
    else
      $error("fnp_umem_write_port: word %0d carries bank %0d for its address", word, i_bank[word]);
  end

  a_grant_needs_candidate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_bank_grant & ~o_bank_req) == '0)
  else $error("fnp_umem_write_port: grant without a word");

  a_ready_is_all_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ready == (i_valid && (open_word & ~granted_now) == '0))
  else $error("fnp_umem_write_port: ready disagrees with the granted words");

  a_granted_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (granted_now & granted_r) == '0)
  else $error("fnp_umem_write_port: word granted twice");

  // The presented request is accepted within its bound
  localparam int REQUEST_BOUND = 6 * WORDS + 8;
  int wait_cycles;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_valid || accept || i_word_hold != '0) begin
      wait_cycles <= 0;
    end else begin
      wait_cycles <= wait_cycles + 1;
    end
  end

  a_request_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_cycles < REQUEST_BOUND)
  else $error("fnp_umem_write_port: request waited %0d cycles", wait_cycles);
`endif

endmodule
