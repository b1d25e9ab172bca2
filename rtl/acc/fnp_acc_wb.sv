// Writeback buffer of the accumulation memory, credits and landed reports
//
// Drained blocks, with the address of every word, wait in a FIFO of
// WB_ENTRIES blocks for the unified memory.
// An accepted block moves to a small FIFO of tags that i_wb_done retires in
// order, and its entry and credit are free only then, so the issue stage can
// never overfill the two FIFOs together. A tag has landed once its last
// update is written and every block of the tag, counted from the write
// stage on, has retired.
module fnp_acc_wb
  import fnp_pkg::*;
#(
    parameter int WB_WORDS = WB_MAX_WORDS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Drained blocks
    input logic                                    i_push,
    input logic    [WB_WORDS-1:0][UMEM_ADDR_W-1:0] i_push_addr,
    input logic    [WB_WORDS-1:0]                  i_push_en,
    input logic    [WB_WORDS-1:0][UMEM_WORD_W-1:0] i_push_data,
    input sb_tag_t                                 i_push_tag,

    // Update at the write stage
    input logic    i_drain,
    input logic    i_last,
    input sb_tag_t i_tag,

    // Unified memory
    output logic                                 o_wb_valid,
    output logic [WB_WORDS-1:0][UMEM_ADDR_W-1:0] o_wb_addr,
    output logic [WB_WORDS-1:0]                  o_wb_en,
    output logic [WB_WORDS-1:0][UMEM_WORD_W-1:0] o_wb_data,
    input  logic                                 i_wb_ready,
    input  logic                                 i_wb_done,

    output logic    o_landed,
    output sb_tag_t o_landed_tag,
    output logic    o_wb_credit,

    input  logic i_abort,
    output logic o_empty
);

  localparam int COUNT_W = $clog2(WB_ENTRIES + 1);
  localparam int TAGS = 1 << SB_TAG_W;

  typedef struct packed {
    logic [WB_WORDS-1:0][UMEM_ADDR_W-1:0] addr;
    logic [WB_WORDS-1:0] en;
    logic [WB_WORDS-1:0][UMEM_WORD_W-1:0] data;
    sb_tag_t tag;
  } block_t;

  // -----------------------------------------------------------------------
  // Block FIFO

  // The blocks sit in a RAM that is read every cycle at the next head, so
  // the head is on the read port in the cycle it is needed. A read returns
  // the old word when the same entry is written in that cycle, so a block
  // becomes visible two cycles after its push and the visible count lags
  // the fill count by the last cycle's push.
  localparam int PTR_W = $clog2(WB_ENTRIES);
  localparam logic [PTR_W-1:0] LAST_ENTRY = PTR_W'(WB_ENTRIES - 1);

  block_t push_block;
  block_t head_block;
  logic head_valid;
  logic accept;
  logic discard;
  logic pop;
  logic [PTR_W-1:0] write_ptr_r;
  logic [PTR_W-1:0] read_ptr_r;
  logic [PTR_W-1:0] read_ptr_nxt;
  logic [COUNT_W-1:0] block_count_r;
  logic [COUNT_W-1:0] block_count_nxt;
  logic push_last_cycle_r;

  assign push_block = '{addr: i_push_addr, en: i_push_en, data: i_push_data, tag: i_push_tag};

  assign head_valid = block_count_r > COUNT_W'(push_last_cycle_r);

  // Under abort, and for a block with nothing to write, the head is dropped
  // in a cycle without a done, which keeps the credit return to one a cycle
  logic head_empty;
  logic sent_valid;

  assign head_empty = head_block.en == '0;
  assign o_wb_valid = head_valid && !head_empty && !i_abort;
  assign accept = o_wb_valid && i_wb_ready;
  assign discard = head_valid && !i_wb_done && (i_abort || head_empty);
  assign pop = accept || discard;

  always_comb begin
    read_ptr_nxt = read_ptr_r;
    if (pop) begin
      read_ptr_nxt = (read_ptr_r == LAST_ENTRY) ? '0 : read_ptr_r + 1'b1;
    end
    block_count_nxt = block_count_r + COUNT_W'(i_push) - COUNT_W'(pop);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r <= '0;
      read_ptr_r <= '0;
      block_count_r <= '0;
      push_last_cycle_r <= 1'b0;
    end else begin
      if (i_push) begin
        write_ptr_r <= (write_ptr_r == LAST_ENTRY) ? '0 : write_ptr_r + 1'b1;
      end
      read_ptr_r <= read_ptr_nxt;
      block_count_r <= block_count_nxt;
      push_last_cycle_r <= i_push;
    end
  end

  fnp_ram_1r1w #(
      .WORDS(WB_ENTRIES),
      .WIDTH($bits(block_t))
  ) u_blocks (
      .i_clk  (i_clk),
      .i_ren  (i_rst_n && (block_count_nxt != '0)),
      .i_raddr(read_ptr_nxt),
      .o_rdata(head_block),
      .i_wen  (i_push && i_rst_n),
      .i_waddr(write_ptr_r),
      .i_wdata(push_block)
  );

  assign o_wb_addr = head_block.addr;
  assign o_wb_en   = head_block.en;
  assign o_wb_data = head_block.data;

  // -----------------------------------------------------------------------
  // Blocks sent and not yet done

  sb_tag_t sent_head;
  logic sent_ready;
  logic [COUNT_W-1:0] sent_count;

  fnp_fifo #(
      .DEPTH(WB_ENTRIES),
      .WIDTH(SB_TAG_W)
  ) u_sent (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(accept),
      .o_ready(sent_ready),
      .i_data (head_block.tag),
      .o_valid(sent_valid),
      .i_ready(i_wb_done),
      .o_data (sent_head),
      .o_count(sent_count)
  );

  assign o_wb_credit = i_wb_done || discard;

  // -----------------------------------------------------------------------
  // Landed reports

  // The credits bound the blocks of one tag to WB_ENTRIES
  localparam int OUTSTANDING_W = $clog2(WB_ENTRIES + 1);

  logic retire;
  sb_tag_t retire_tag;
  logic [TAGS-1:0][OUTSTANDING_W-1:0] outstanding_r;
  logic [TAGS-1:0][OUTSTANDING_W-1:0] outstanding_nxt;
  logic [TAGS-1:0] last_written_r;
  logic [TAGS-1:0] last_written_nxt;
  logic [TAGS-1:0] landed_pending_r;
  logic [TAGS-1:0] landed_pending_nxt;
  logic [TAGS-1:0] landed_set;
  logic [TAGS-1:0] landed_clear;
  sb_tag_t landed_pick;

  assign retire = i_wb_done || discard;
  assign retire_tag = i_wb_done ? sent_head : head_block.tag;

  always_comb begin
    for (int tag = 0; tag < TAGS; tag++) begin
      logic written;
      outstanding_nxt[tag] = outstanding_r[tag]
          + OUTSTANDING_W'(i_drain && (int'(i_tag) == tag))
          - OUTSTANDING_W'(retire && (int'(retire_tag) == tag));
      written = last_written_r[tag] || (i_last && (int'(i_tag) == tag));
      landed_set[tag] = written && (outstanding_nxt[tag] == '0);
      last_written_nxt[tag] = written && !landed_set[tag] && !i_abort;
    end
  end

  always_comb begin
    landed_pick = '0;
    for (int index = TAGS - 1; index >= 0; index--) begin
      if (landed_pending_r[index]) begin
        landed_pick = SB_TAG_W'(index);
      end
    end
  end

  assign o_landed = landed_pending_r != '0;
  assign o_landed_tag = landed_pick;

  always_comb begin
    landed_clear = '0;
    if (o_landed) begin
      landed_clear[landed_pick] = 1'b1;
    end
    landed_pending_nxt = i_abort ? '0 : (landed_pending_r & ~landed_clear) | landed_set;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
      last_written_r <= '0;
      landed_pending_r <= '0;
    end else begin
      outstanding_r <= outstanding_nxt;
      last_written_r <= last_written_nxt;
      landed_pending_r <= landed_pending_nxt;
    end
  end

  assign o_empty = (block_count_r == '0) && !sent_valid && (landed_pending_r == '0);

`ifndef SYNTHESIS
  // Checks
  int cycles_since_reset;

  fnp_cycles_since_reset u_since_reset (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_cycles(cycles_since_reset)
  );

  a_push_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_push |-> int'(block_count_r) < WB_ENTRIES || pop)
  else $error("fnp_acc_wb: drained block with the buffer full, credits overrun");

  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(block_count_r) + int'(sent_count) <= WB_ENTRIES)
  else
    $error(
        "fnp_acc_wb: %0d blocks held against %0d credits", block_count_r + sent_count, WB_ENTRIES
    );

  a_pointers_track :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(block_count_r) % WB_ENTRIES
      == (int'(write_ptr_r) - int'(read_ptr_r) + WB_ENTRIES) % WB_ENTRIES)
  else $error("fnp_acc_wb: fill count disagrees with the pointers");

  a_sent_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> sent_ready)
  else $error("fnp_acc_wb: accepted block with no room to wait for its done");

  a_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wb_done |-> sent_valid)
  else $error("fnp_acc_wb: writeback done with no writeback outstanding");

  a_wb_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wb_valid && !i_wb_ready ##1 cycles_since_reset >= 1 |-> i_abort || (o_wb_valid && $stable(
      {o_wb_addr, o_wb_en, o_wb_data}
  )))
  else $error("fnp_acc_wb: writeback dropped or changed before it was accepted");

  a_wb_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_wb_valid, i_wb_ready, i_wb_done}
  ))
  else $error("fnp_acc_wb: writeback handshake unknown");

  a_wb_has_enable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wb_valid |-> o_wb_en != '0)
  else $error("fnp_acc_wb: writeback with no word enabled");

  a_outstanding_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(retire && outstanding_r[retire_tag] == '0)
      && !(i_drain && int'(outstanding_r[i_tag]) == WB_ENTRIES))
  else $error("fnp_acc_wb: block count of a tag out of range");

  a_landed_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (landed_set & landed_pending_r
      & ~landed_clear) == '0)
  else $error("fnp_acc_wb: tag landed twice before it was reported");

  a_one_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_wb_done && discard))
  else $error("fnp_acc_wb: two credits in one cycle");
`endif

endmodule
