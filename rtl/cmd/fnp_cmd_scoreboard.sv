// Region scoreboard and issue queues
//
// Entries are allocated in program order and issue in order from the head.
// A new entry compares its regions with every live entry once, in the cycle
// after its allocation, and keeps a dependency bit for each unretired earlier
// entry it conflicts with. A retirement clears its column, so the head issues
// when its row is empty. Payloads wait in per-queue FIFOs and are released by
// issue.
module fnp_cmd_scoreboard
  import fnp_pkg::*;
  import fnp_cmd_pkg::*;
#(
    parameter int CONTRACT_DEPTH = 2,
    parameter int DMA_DEPTH = 4,
    parameter int VECTOR_DEPTH = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_clear,
    input logic i_run,

    // From decode
    input  logic      i_item_valid,
    input  sb_item_t  i_item,
    input  contract_t i_contract,
    input  dma_cmd_t  i_dma,
    input  vpu_cmd_t  i_vpu,
    output logic      o_item_ready,
    output sb_tag_t   o_alloc_tag,
    output logic      o_empty,

    // Issue queues
    output logic      o_contract_valid,
    output contract_t o_contract,
    input  logic      i_contract_ready,
    output logic      o_load_valid,
    output dma_cmd_t  o_load_cmd,
    input  logic      i_load_ready,
    output logic      o_store_valid,
    output dma_cmd_t  o_store_cmd,
    input  logic      i_store_ready,
    output logic      o_vpu_valid,
    output vpu_cmd_t  o_vpu_cmd,
    input  logic      i_vpu_ready,

    // Retirement
    input logic    i_load_done,
    input sb_tag_t i_load_done_tag,
    input logic    i_store_done,
    input sb_tag_t i_store_done_tag,
    input logic    i_landed,
    input sb_tag_t i_landed_tag,
    input logic    i_contract_done,
    input sb_tag_t i_contract_done_tag,
    input logic    i_vpu_done,
    input sb_tag_t i_vpu_done_tag,

    input  logic       i_nan,
    input  sb_tag_t    i_nan_tag,
    input  logic       i_vpu_nan,
    input  sb_tag_t    i_vpu_nan_tag,
    output logic       o_nan_event,
    output cmd_index_t o_nan_index,

    // Status
    output logic       o_head_illegal,
    output err_code_e  o_head_err,
    output cmd_index_t o_head_index,
    output logic       o_unissued,
    output logic       o_issued_busy,
    output logic       o_head_waits_dma,
    output logic       o_contract_queue_empty
);

  localparam int PTR_W = SB_TAG_W + 1;
  localparam int CONTRACT_COUNT_W = $clog2(CONTRACT_DEPTH + 1);
  localparam int QUEUE_COUNT_W = $clog2(DMA_DEPTH + 1);
  localparam int VECTOR_COUNT_W = $clog2(VECTOR_DEPTH + 1);

  logic [SB_ENTRIES-1:0] valid_r;
  logic [SB_ENTRIES-1:0] issued_r;
  logic [SB_ENTRIES-1:0] retired_r;
  sb_kind_e kind_r[SB_ENTRIES];
  err_code_e err_r[SB_ENTRIES];
  cmd_index_t index_r[SB_ENTRIES];
  range_t [READ_REGIONS-1:0] reads_r[SB_ENTRIES];
  range_t [WRITE_REGIONS-1:0] writes_r[SB_ENTRIES];
  logic [SB_ENTRIES-1:0] depends_r[SB_ENTRIES];

  logic [PTR_W-1:0] alloc_ptr_r;
  logic [PTR_W-1:0] issue_ptr_r;
  logic [PTR_W-1:0] free_ptr_r;
  sb_tag_t alloc_tag;
  sb_tag_t issue_tag;
  sb_tag_t free_tag;

  assign alloc_tag = alloc_ptr_r[SB_TAG_W-1:0];
  assign issue_tag = issue_ptr_r[SB_TAG_W-1:0];
  assign free_tag  = free_ptr_r[SB_TAG_W-1:0];

  // Retirement pulses, decoded
  logic [SB_ENTRIES-1:0] retiring;

  always_comb begin
    retiring = '0;
    if (i_load_done) begin
      retiring[i_load_done_tag] = 1'b1;
    end
    if (i_store_done) begin
      retiring[i_store_done_tag] = 1'b1;
    end
    if (i_landed) begin
      retiring[i_landed_tag] = 1'b1;
    end
    if (i_contract_done) begin
      retiring[i_contract_done_tag] = 1'b1;
    end
    if (i_vpu_done) begin
      retiring[i_vpu_done_tag] = 1'b1;
    end
  end

  // Allocation
  logic full;
  logic queue_room;
  logic allocate;
  logic contract_fifo_ready;
  logic load_fifo_ready;
  logic store_fifo_ready;
  logic vector_fifo_ready;
  logic [SB_ENTRIES-1:0] new_depends;

  assign full = (alloc_ptr_r ^ free_ptr_r) == {1'b1, SB_TAG_W'(0)};

  always_comb begin
    case (i_item.kind)
      SB_CONTRACT: queue_room = contract_fifo_ready;
      SB_LOAD:     queue_room = load_fifo_ready;
      SB_STORE:    queue_room = store_fifo_ready;
      SB_VECTOR:   queue_room = vector_fifo_ready;
      default:     queue_room = 1'b1;
    endcase
  end

  assign o_item_ready = !full && queue_room && !i_clear;
  assign allocate = i_item_valid && o_item_ready;
  assign o_alloc_tag = alloc_tag;

  // The new command depends on every live earlier entry that writes what it
  // touches or reads what it writes. We compare in the cycle after
  // allocation, from a registered copy of its regions, so that the decode
  // logic in front of the allocation and the compares do not share a cycle.
  // The entries that were live at allocation are kept as a mask, and an entry
  // does not issue before its row is written.
  logic settle_r;
  sb_tag_t settle_tag_r;
  range_t [READ_REGIONS-1:0] settle_reads_r;
  range_t [WRITE_REGIONS-1:0] settle_writes_r;
  logic [SB_ENTRIES-1:0] settle_older_r;
  logic [SB_ENTRIES-1:0] conflicts;

  always_comb begin
    for (int entry = 0; entry < SB_ENTRIES; entry++) begin
      conflicts[entry] = 1'b0;
      for (int write = 0; write < WRITE_REGIONS; write++) begin
        for (int read = 0; read < READ_REGIONS; read++) begin
          if (ranges_overlap(writes_r[entry][write], settle_reads_r[read])) begin
            conflicts[entry] = 1'b1;
          end
        end
        for (int other = 0; other < WRITE_REGIONS; other++) begin
          if (ranges_overlap(writes_r[entry][write], settle_writes_r[other])) begin
            conflicts[entry] = 1'b1;
          end
        end
      end
      for (int read = 0; read < READ_REGIONS; read++) begin
        for (int write = 0; write < WRITE_REGIONS; write++) begin
          if (ranges_overlap(reads_r[entry][read], settle_writes_r[write])) begin
            conflicts[entry] = 1'b1;
          end
        end
      end
    end
    new_depends = conflicts & settle_older_r & ~retiring;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      settle_r <= 1'b0;
    end else begin
      settle_r <= allocate;
    end
  end

  always_ff @(posedge i_clk) begin
    if (allocate) begin
      settle_tag_r <= alloc_tag;
      settle_reads_r <= i_item.reads;
      settle_writes_r <= i_item.writes;
      settle_older_r <= valid_r & ~retired_r & ~retiring;
    end
  end

  // Issue from the head
  logic head_live;
  logic head_settling;
  logic [SB_ENTRIES-1:0] head_depends;
  logic head_ready;
  logic issue;

  assign head_live = issue_ptr_r != alloc_ptr_r;
  assign head_settling = settle_r && settle_tag_r == issue_tag;
  assign head_depends = head_settling ? new_depends : depends_r[issue_tag];
  assign head_ready = head_live && !head_settling && depends_r[issue_tag] == '0;
  assign issue = head_ready && i_run && !i_clear && kind_r[issue_tag] != SB_ILLEGAL;

  assign o_head_illegal = head_live && kind_r[issue_tag] == SB_ILLEGAL;
  assign o_head_err = err_r[issue_tag];
  assign o_head_index = index_r[issue_tag];
  assign o_unissued = head_live;

  // Freeing in order behind retirement
  logic free;

  assign free = valid_r[free_tag] && retired_r[free_tag];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      valid_r <= '0;
      issued_r <= '0;
      retired_r <= '0;
      alloc_ptr_r <= '0;
      issue_ptr_r <= '0;
      free_ptr_r <= '0;
      for (int entry = 0; entry < SB_ENTRIES; entry++) begin
        depends_r[entry] <= '0;
      end
    end else begin
      for (int entry = 0; entry < SB_ENTRIES; entry++) begin
        depends_r[entry] <= depends_r[entry] & ~retiring;
      end
      retired_r <= retired_r | (retiring & valid_r);
      if (settle_r) begin
        depends_r[settle_tag_r] <= new_depends;
      end
      if (allocate) begin
        valid_r[alloc_tag] <= 1'b1;
        issued_r[alloc_tag] <= 1'b0;
        retired_r[alloc_tag] <= 1'b0;
        depends_r[alloc_tag] <= '0;
        alloc_ptr_r <= alloc_ptr_r + 1'b1;
      end
      if (issue) begin
        issued_r[issue_tag] <= 1'b1;
        issue_ptr_r <= issue_ptr_r + 1'b1;
      end
      if (free) begin
        valid_r[free_tag] <= 1'b0;
        free_ptr_r <= free_ptr_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (allocate) begin
      kind_r[alloc_tag] <= i_item.kind;
      err_r[alloc_tag] <= i_item.err;
      index_r[alloc_tag] <= i_item.index;
      reads_r[alloc_tag] <= i_item.reads;
      writes_r[alloc_tag] <= i_item.writes;
    end
  end

  assign o_empty = (valid_r & ~retired_r) == '0;
  assign o_issued_busy = (valid_r & issued_r & ~retired_r) != '0;

  // A CONTRACT at the head that waits on a DMA command
  logic [SB_ENTRIES-1:0] dma_entries;

  always_comb begin
    for (int entry = 0; entry < SB_ENTRIES; entry++) begin
      dma_entries[entry] = kind_r[entry] == SB_LOAD || kind_r[entry] == SB_STORE;
    end
  end

  assign o_head_waits_dma = head_live && kind_r[issue_tag] == SB_CONTRACT
      && (head_depends & dma_entries) != '0;

  // Payload queues, released one by one by issue
  logic queue_rst_n;
  logic contract_fifo_valid;
  logic load_fifo_valid;
  logic store_fifo_valid;
  logic vector_fifo_valid;
  logic [CONTRACT_COUNT_W-1:0] contract_count;
  logic [QUEUE_COUNT_W-1:0] load_count;
  logic [QUEUE_COUNT_W-1:0] store_count;
  logic [VECTOR_COUNT_W-1:0] vector_count;
  logic [CONTRACT_COUNT_W-1:0] contract_released_r;
  logic [QUEUE_COUNT_W-1:0] load_released_r;
  logic [QUEUE_COUNT_W-1:0] store_released_r;
  logic [VECTOR_COUNT_W-1:0] vector_released_r;
  logic contract_pop;
  logic load_pop;
  logic store_pop;
  logic vector_pop;

  assign queue_rst_n = i_rst_n && !i_clear;

  fnp_fifo #(
      .DEPTH(CONTRACT_DEPTH),
      .WIDTH($bits(contract_t))
  ) u_contract_queue (
      .i_clk  (i_clk),
      .i_rst_n(queue_rst_n),
      .i_valid(allocate && i_item.kind == SB_CONTRACT),
      .o_ready(contract_fifo_ready),
      .i_data (i_contract),
      .o_valid(contract_fifo_valid),
      .i_ready(contract_pop),
      .o_data (o_contract),
      .o_count(contract_count)
  );

  fnp_fifo #(
      .DEPTH(DMA_DEPTH),
      .WIDTH($bits(dma_cmd_t))
  ) u_load_queue (
      .i_clk  (i_clk),
      .i_rst_n(queue_rst_n),
      .i_valid(allocate && i_item.kind == SB_LOAD),
      .o_ready(load_fifo_ready),
      .i_data (i_dma),
      .o_valid(load_fifo_valid),
      .i_ready(load_pop),
      .o_data (o_load_cmd),
      .o_count(load_count)
  );

  fnp_fifo #(
      .DEPTH(DMA_DEPTH),
      .WIDTH($bits(dma_cmd_t))
  ) u_store_queue (
      .i_clk  (i_clk),
      .i_rst_n(queue_rst_n),
      .i_valid(allocate && i_item.kind == SB_STORE),
      .o_ready(store_fifo_ready),
      .i_data (i_dma),
      .o_valid(store_fifo_valid),
      .i_ready(store_pop),
      .o_data (o_store_cmd),
      .o_count(store_count)
  );

  fnp_fifo #(
      .DEPTH(VECTOR_DEPTH),
      .WIDTH($bits(vpu_cmd_t))
  ) u_vector_queue (
      .i_clk  (i_clk),
      .i_rst_n(queue_rst_n),
      .i_valid(allocate && i_item.kind == SB_VECTOR),
      .o_ready(vector_fifo_ready),
      .i_data (i_vpu),
      .o_valid(vector_fifo_valid),
      .i_ready(vector_pop),
      .o_data (o_vpu_cmd),
      .o_count(vector_count)
  );

  assign o_contract_valid = contract_released_r != '0;
  assign o_load_valid = load_released_r != '0;
  assign o_store_valid = store_released_r != '0;
  assign contract_pop = o_contract_valid && i_contract_ready;
  assign load_pop = o_load_valid && i_load_ready;
  assign store_pop = o_store_valid && i_store_ready;
  assign o_vpu_valid = vector_released_r != '0;
  assign vector_pop = o_vpu_valid && i_vpu_ready;
  assign o_contract_queue_empty = !o_contract_valid;

  logic release_contract;
  logic release_load;
  logic release_store;
  logic release_vector;

  assign release_contract = issue && kind_r[issue_tag] == SB_CONTRACT;
  assign release_load = issue && kind_r[issue_tag] == SB_LOAD;
  assign release_store = issue && kind_r[issue_tag] == SB_STORE;
  assign release_vector = issue && kind_r[issue_tag] == SB_VECTOR;

  always_ff @(posedge i_clk) begin
    if (!queue_rst_n) begin
      contract_released_r <= '0;
      load_released_r <= '0;
      store_released_r <= '0;
      vector_released_r <= '0;
    end else begin
      contract_released_r <= contract_released_r + CONTRACT_COUNT_W'(release_contract)
          - CONTRACT_COUNT_W'(contract_pop);
      load_released_r <= load_released_r + QUEUE_COUNT_W'(release_load) - QUEUE_COUNT_W'(load_pop);
      store_released_r <= store_released_r + QUEUE_COUNT_W'(release_store)
          - QUEUE_COUNT_W'(store_pop);
      vector_released_r <= vector_released_r + VECTOR_COUNT_W'(release_vector)
          - VECTOR_COUNT_W'(vector_pop);
    end
  end

  // NaN report with the index of the command. When the accumulation memory
  // and the vector unit report in one cycle, the older entry gives the index.
  sb_tag_t nan_tag;
  logic acc_nan_older;

  assign acc_nan_older = sb_tag_t'(i_nan_tag - free_tag) <= sb_tag_t'(i_vpu_nan_tag - free_tag);
  assign nan_tag = (i_nan && (!i_vpu_nan || acc_nan_older)) ? i_nan_tag : i_vpu_nan_tag;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_nan_event <= 1'b0;
    end else begin
      o_nan_event <= i_nan || i_vpu_nan;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_nan || i_vpu_nan) begin
      o_nan_index <= index_r[nan_tag];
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

  logic [PTR_W-1:0] live_count;
  logic [PTR_W-1:0] issued_count;

  assign live_count   = alloc_ptr_r - free_ptr_r;
  assign issued_count = issue_ptr_r - free_ptr_r;

  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issued_count <= live_count && live_count <= PTR_W'(SB_ENTRIES))
  else $error("fnp_cmd_scoreboard: pointers out of order");

  a_retire_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      (retiring & ~(valid_r & issued_r & ~retired_r)) == '0)
  else
    $error("fnp_cmd_scoreboard: retirement %b of an entry not issued or already retired", retiring);

  a_depends_older :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      settle_r |-> (new_depends & ~valid_r) == '0 && !new_depends[settle_tag_r])
  else $error("fnp_cmd_scoreboard: dependency on a free entry or on itself");

  a_settle_not_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) settle_r |-> !issued_r[settle_tag_r])
  else $error("fnp_cmd_scoreboard: entry issued before its dependencies were known");

  a_head_not_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_live |-> valid_r[issue_tag] && !issued_r[issue_tag])
  else $error("fnp_cmd_scoreboard: head entry already issued");

  a_released_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      contract_released_r <= contract_count && load_released_r <= load_count
      && store_released_r <= store_count && vector_released_r <= vector_count)
  else $error("fnp_cmd_scoreboard: more payloads released than queued");

  a_released_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!o_contract_valid || contract_fifo_valid) && (!o_load_valid || load_fifo_valid)
      && (!o_store_valid || store_fifo_valid) && (!o_vpu_valid || vector_fifo_valid))
  else $error("fnp_cmd_scoreboard: released payload missing");

  // A clear is a one-cycle synchronous reset of the queues, so each hold check
  // also looks at the clear in its first cycle
  a_contract_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      !i_clear && o_contract_valid && !i_contract_ready ##1 cycles_since_reset >= 1
      |-> o_contract_valid && $stable(
      o_contract
  ))
  else $error("fnp_cmd_scoreboard: contraction dropped before the loop expander took it");

  a_load_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      !i_clear && o_load_valid && !i_load_ready ##1 cycles_since_reset >= 1
      |-> o_load_valid && $stable(
      o_load_cmd
  ))
  else $error("fnp_cmd_scoreboard: load command dropped before it was taken");

  a_store_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      !i_clear && o_store_valid && !i_store_ready ##1 cycles_since_reset >= 1
      |-> o_store_valid && $stable(
      o_store_cmd
  ))
  else $error("fnp_cmd_scoreboard: store command dropped before it was taken");

  a_vector_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      !i_clear && o_vpu_valid && !i_vpu_ready ##1 cycles_since_reset >= 1
      |-> o_vpu_valid && $stable(
      o_vpu_cmd
  ))
  else $error("fnp_cmd_scoreboard: vector command dropped before the vector unit took it");

  a_vector_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      o_vpu_valid |-> valid_r[o_vpu_cmd.tag] && issued_r[o_vpu_cmd.tag]
      && kind_r[o_vpu_cmd.tag] == SB_VECTOR && index_r[o_vpu_cmd.tag] == o_vpu_cmd.index)
  else $error("fnp_cmd_scoreboard: vector command does not match its entry");

  a_vector_nan_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_vpu_nan |-> valid_r[i_vpu_nan_tag] && issued_r[i_vpu_nan_tag])
  else $error("fnp_cmd_scoreboard: vector NaN for an entry that is not live");

  a_item_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) allocate |-> !valid_r[alloc_tag])
  else $error("fnp_cmd_scoreboard: allocation over a live entry");
`endif

endmodule
