// Command sequencer
//
// Commands flow from the ring fetch through decode into the region
// scoreboard, which releases them in order to the DMA queues, the vector
// queue and the contraction path. There a dispatcher sends compute commands
// and preloads to two paths of their own, each a loop expander, an operand
// stage that requests the blocks the steps install, and an issue stage. A
// network serves one path at a time, so the two paths share the block
// requests, blocks and steps of each network by a plain multiplexer.
module fnp_cmd
  import fnp_pkg::*;
  import fnp_cmd_pkg::*;
#(
    parameter int NUM_ENGINES = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // Registers
    input  logic              i_enable,
    input  logic              i_abort_set,
    input  logic              i_ctrl_clear,
    input  dram_addr_t        i_ring_base,
    input  logic       [16:0] i_ring_size,
    input  cmd_index_t        i_ring_head,
    input  logic              i_tail_write,
    input  cmd_index_t        i_tail_wdata,
    output cmd_index_t        o_ring_tail,
    input  logic              i_prec_write,
    input  prec_cfg_t         i_prec_wdata,
    output prec_cfg_t         o_prec,
    output logic              o_idle,
    output logic              o_stopped,
    output logic              o_aborting,
    output logic              o_abort_done,
    output logic       [ 3:0] o_err_code,
    output cmd_index_t        o_err_index,
    output cmd_index_t        o_err_next,
    output logic              o_err_event,
    output logic              o_abort_done_event,
    output logic              o_nan_event,
    output cmd_index_t        o_nan_index,
    output logic              o_barrier_event,
    output cmd_index_t        o_barrier_index,
    output logic              o_barrier_irq,
    output logic              o_mac_busy,
    output logic              o_conflict,
    output logic              o_dma_stall,

    output logic o_abort,
    input  logic i_dma_quiet,
    input  logic i_datapath_quiet,

    // Command fetch
    output logic                        o_fetch_valid,
    output dram_addr_t                  o_fetch_addr,
    output logic       [           2:0] o_fetch_count,
    input  logic                        i_fetch_ready,
    input  logic                        i_fetch_data_valid,
    input  logic       [AXI_DATA_W-1:0] i_fetch_data,
    input  logic       [           1:0] i_fetch_data_resp,
    input  logic                        i_fetch_data_last,
    output logic                        o_fetch_data_ready,

    // DMA queues
    output logic             o_load_valid,
    output dma_cmd_t         o_load_cmd,
    input  logic             i_load_ready,
    output logic             o_store_valid,
    output dma_cmd_t         o_store_cmd,
    input  logic             i_store_ready,
    input  logic             i_load_done,
    input  sb_tag_t          i_load_done_tag,
    input  logic             i_store_done,
    input  sb_tag_t          i_store_done_tag,
    input  logic             i_dma_err,
    input  logic       [1:0] i_dma_err_resp,
    input  cmd_index_t       i_dma_err_index,

    // Vector queue
    output logic     o_vpu_valid,
    output vpu_cmd_t o_vpu_cmd,
    input  logic     i_vpu_ready,
    input  logic     i_vpu_done,
    input  sb_tag_t  i_vpu_done_tag,
    input  logic     i_vpu_nan,
    input  sb_tag_t  i_vpu_nan_tag,
    input  logic     i_vpu_idle,

    // Operand fetch
    output logic       o_fetch_a_valid,
    output fetch_req_t o_fetch_a,
    input  logic       i_fetch_a_ready,
    output logic       o_fetch_b_valid,
    output fetch_req_t o_fetch_b,
    input  logic       i_fetch_b_ready,
    input  logic       i_block_a_valid,
    input  logic       i_block_b_valid,
    input  logic       i_fetch_a_conflict,
    input  logic       i_fetch_b_conflict,
    input  logic       i_fetch_a_dma_loss,
    input  logic       i_fetch_b_dma_loss,

    // Steps
    output logic          o_step_a_valid,
    output operand_step_t o_step_a,
    output logic          o_invalidate_a,
    output logic          o_step_b_valid,
    output operand_step_t o_step_b,
    output logic          o_invalidate_b,
    output logic          o_ce_valid,
    output ce_ctl_t       o_ce_ctl,
    output logic          o_ce_load_valid,
    output ce_ctl_t       o_ce_load,

    // Accumulation memory
    input logic    i_landed,
    input sb_tag_t i_landed_tag,
    input logic    i_nan,
    input sb_tag_t i_nan_tag,
    input logic    i_wb_credit
);

  // Control
  logic run;
  logic run_fetch;
  logic clear;
  logic abort_start;
  logic busy;
  err_code_e err_code;

  // Fetch
  logic fetch_valid;
  logic cmd_valid;
  logic [CMD_W-1:0] cmd_data;
  cmd_index_t cmd_index;
  logic cmd_ready;
  logic queued_valid;
  cmd_index_t queued_index;
  logic fetch_err;
  err_code_e fetch_err_code;
  cmd_index_t fetch_err_index;
  logic fetch_busy;

  // Decode
  logic item_valid;
  sb_item_t item;
  contract_t decoded_contract;
  dma_cmd_t decoded_dma;
  vpu_cmd_t decoded_vpu;
  logic item_ready;
  sb_tag_t alloc_tag;
  logic sb_empty;
  logic decode_busy;
  logic next_valid;
  cmd_index_t next_index;

  // Scoreboard
  logic contract_valid;
  contract_t contract;
  logic contract_ready;
  logic load_valid;
  logic store_valid;
  logic load_ready;
  logic store_ready;
  logic vpu_valid;
  logic vpu_ready;
  logic head_illegal;
  err_code_e head_err;
  cmd_index_t head_index;
  logic unissued;
  logic issued_busy;
  logic head_waits_dma;
  logic contract_queue_empty;
  logic contract_done;
  sb_tag_t contract_done_tag;

  // Dispatch
  logic compute_valid;
  logic compute_ready;
  logic preload_valid;
  logic preload_ready;
  contract_t dispatched;
  ticket_t preload_finished;
  ticket_t [SLOTS-1:0] slot_finished;

  // Compute path
  umem_addr_t a_stride;
  umem_addr_t b_stride;
  logic loop_busy;
  logic loop_step_valid;
  step_t loop_step;
  logic loop_step_ready;
  logic operand_step_valid;
  step_t operand_step;
  logic operand_step_ready;
  logic fetch_a_valid;
  logic fetch_b_valid;
  fetch_req_t fetch_a;
  fetch_req_t fetch_b;
  logic a_pending;
  logic b_pending;
  logic install_a;
  logic install_b;
  logic operand_busy;
  logic step_a_valid;
  logic step_b_valid;
  operand_step_t step_a;
  operand_step_t step_b;
  logic invalidate_a;
  logic invalidate_b;
  logic compute_finish;
  mode_e compute_finish_mode;
  logic [SLOTS-1:0] compute_finish_slots;
  logic [SLOTS-1:0][READ_TIME_W-1:0] slot_read;
  logic [SLOTS-1:0] slot_read_ws;
  logic ticket_wait;
  logic mac_busy;
  logic conflict_wait;
  logic dma_wait;
  logic issue_busy;

  // Preload path
  umem_addr_t pre_a_stride;
  umem_addr_t pre_b_stride;
  logic pre_loop_busy;
  logic pre_loop_step_valid;
  step_t pre_loop_step;
  logic pre_loop_step_ready;
  logic pre_operand_step_valid;
  step_t pre_operand_step;
  logic pre_operand_step_ready;
  logic pre_fetch_a_valid;
  logic pre_fetch_b_valid;
  fetch_req_t pre_fetch_a;
  fetch_req_t pre_fetch_b;
  logic pre_a_pending;
  logic pre_b_pending;
  logic pre_install_a;
  logic pre_install_b;
  logic pre_operand_busy;
  logic pre_step_a_valid;
  logic pre_step_b_valid;
  operand_step_t pre_step;
  logic pre_invalidate;
  logic preload_finish;
  mode_e preload_finish_mode;
  logic pre_conflict_wait;
  logic pre_dma_wait;
  logic preload_busy;

  fnp_cmd_control u_control (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_enable          (i_enable),
      .i_abort_set       (i_abort_set),
      .i_ctrl_clear      (i_ctrl_clear),
      .i_fetch_err       (fetch_err),
      .i_fetch_err_code  (fetch_err_code),
      .i_fetch_err_index (fetch_err_index),
      .i_head_illegal    (head_illegal),
      .i_head_err        (head_err),
      .i_head_index      (head_index),
      .i_dma_err         (i_dma_err),
      .i_dma_err_resp    (i_dma_err_resp),
      .i_dma_err_index   (i_dma_err_index),
      .i_unissued        (unissued),
      .i_next_valid      (next_valid || queued_valid),
      .i_next_index      (next_valid ? next_index : queued_index),
      .i_ring_tail       (o_ring_tail),
      .i_issued_busy     (issued_busy),
      .i_busy            (busy),
      .i_ring_pending    (i_ring_head != o_ring_tail),
      .i_dma_quiet       (i_dma_quiet),
      .i_datapath_quiet  (i_datapath_quiet),
      .i_vpu_idle        (i_vpu_idle),
      .o_run             (run),
      .o_run_fetch       (run_fetch),
      .o_clear           (clear),
      .o_abort           (o_abort),
      .o_abort_start     (abort_start),
      .o_idle            (o_idle),
      .o_stopped         (o_stopped),
      .o_aborting        (o_aborting),
      .o_abort_done      (o_abort_done),
      .o_err_code        (err_code),
      .o_err_index       (o_err_index),
      .o_err_next        (o_err_next),
      .o_err_event       (o_err_event),
      .o_abort_done_event(o_abort_done_event)
  );

  assign o_err_code = err_code;

  fnp_cmd_fetch u_fetch (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_clear           (clear),
      .i_abort           (o_abort),
      .i_run             (run_fetch),
      .i_ring_base       (i_ring_base),
      .i_ring_size       (i_ring_size),
      .i_ring_head       (i_ring_head),
      .i_tail_write      (i_tail_write),
      .i_tail_wdata      (i_tail_wdata),
      .o_ring_tail       (o_ring_tail),
      .o_fetch_valid     (fetch_valid),
      .o_fetch_addr      (o_fetch_addr),
      .o_fetch_count     (o_fetch_count),
      .i_fetch_ready     (i_fetch_ready && !o_abort),
      .i_fetch_data_valid(i_fetch_data_valid),
      .i_fetch_data      (i_fetch_data),
      .i_fetch_data_resp (i_fetch_data_resp),
      .i_fetch_data_last (i_fetch_data_last),
      .o_fetch_data_ready(o_fetch_data_ready),
      .o_cmd_valid       (cmd_valid),
      .o_cmd_data        (cmd_data),
      .o_cmd_index       (cmd_index),
      .i_cmd_ready       (cmd_ready),
      .o_queued_valid    (queued_valid),
      .o_queued_index    (queued_index),
      .o_err             (fetch_err),
      .o_err_code        (fetch_err_code),
      .o_err_index       (fetch_err_index),
      .o_busy            (fetch_busy)
  );

  assign o_fetch_valid = fetch_valid && !o_abort;

  fnp_cmd_decode #(
      .NUM_ENGINES(NUM_ENGINES)
  ) u_decode (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (clear),
      .i_run          (run),
      .i_cmd_valid    (cmd_valid),
      .i_cmd_data     (cmd_data),
      .i_cmd_index    (cmd_index),
      .o_cmd_ready    (cmd_ready),
      .i_prec_write   (i_prec_write),
      .i_prec_wdata   (i_prec_wdata),
      .o_prec         (o_prec),
      .o_item_valid   (item_valid),
      .o_item         (item),
      .o_contract     (decoded_contract),
      .o_dma          (decoded_dma),
      .o_vpu          (decoded_vpu),
      .i_item_ready   (item_ready),
      .i_alloc_tag    (alloc_tag),
      .i_sb_empty     (sb_empty),
      .o_barrier_event(o_barrier_event),
      .o_barrier_index(o_barrier_index),
      .o_barrier_irq  (o_barrier_irq),
      .o_busy         (decode_busy),
      .o_next_valid   (next_valid),
      .o_next_index   (next_index)
  );

  fnp_cmd_scoreboard u_scoreboard (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_clear               (clear),
      .i_run                 (run),
      .i_item_valid          (item_valid),
      .i_item                (item),
      .i_contract            (decoded_contract),
      .i_dma                 (decoded_dma),
      .i_vpu                 (decoded_vpu),
      .o_item_ready          (item_ready),
      .o_alloc_tag           (alloc_tag),
      .o_empty               (sb_empty),
      .o_contract_valid      (contract_valid),
      .o_contract            (contract),
      .i_contract_ready      (contract_ready),
      .o_load_valid          (load_valid),
      .o_load_cmd            (o_load_cmd),
      .i_load_ready          (load_ready),
      .o_store_valid         (store_valid),
      .o_store_cmd           (o_store_cmd),
      .i_store_ready         (store_ready),
      .o_vpu_valid           (vpu_valid),
      .o_vpu_cmd             (o_vpu_cmd),
      .i_vpu_ready           (vpu_ready),
      .i_load_done           (i_load_done),
      .i_load_done_tag       (i_load_done_tag),
      .i_store_done          (i_store_done),
      .i_store_done_tag      (i_store_done_tag),
      .i_landed              (i_landed),
      .i_landed_tag          (i_landed_tag),
      .i_contract_done       (contract_done),
      .i_contract_done_tag   (contract_done_tag),
      .i_vpu_done            (i_vpu_done),
      .i_vpu_done_tag        (i_vpu_done_tag),
      .i_nan                 (i_nan),
      .i_nan_tag             (i_nan_tag),
      .i_vpu_nan             (i_vpu_nan),
      .i_vpu_nan_tag         (i_vpu_nan_tag),
      .o_nan_event           (o_nan_event),
      .o_nan_index           (o_nan_index),
      .o_head_illegal        (head_illegal),
      .o_head_err            (head_err),
      .o_head_index          (head_index),
      .o_unissued            (unissued),
      .o_issued_busy         (issued_busy),
      .o_head_waits_dma      (head_waits_dma),
      .o_contract_queue_empty(contract_queue_empty)
  );

  assign o_load_valid = load_valid && !o_abort;
  assign o_store_valid = store_valid && !o_abort;
  assign load_ready = i_load_ready && !o_abort;
  assign store_ready = i_store_ready && !o_abort;
  assign o_vpu_valid = vpu_valid && !o_abort;
  assign vpu_ready = i_vpu_ready && !o_abort;

  fnp_cmd_dispatch u_dispatch (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_clear               (clear),
      .i_contract_valid      (contract_valid),
      .i_contract            (contract),
      .o_contract_ready      (contract_ready),
      .o_compute_valid       (compute_valid),
      .i_compute_ready       (compute_ready),
      .o_preload_valid       (preload_valid),
      .i_preload_ready       (preload_ready),
      .o_contract            (dispatched),
      .i_compute_finish      (compute_finish),
      .i_compute_finish_mode (compute_finish_mode),
      .i_compute_finish_slots(compute_finish_slots),
      .i_preload_finish      (preload_finish),
      .i_preload_finish_mode (preload_finish_mode),
      .o_preload_finished    (preload_finished),
      .o_slot_finished       (slot_finished)
  );

  // Compute path
  fnp_cmd_loop #(
      .NUM_ENGINES(NUM_ENGINES)
  ) u_loop (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_clear         (clear),
      .i_contract_valid(compute_valid),
      .i_contract      (dispatched),
      .o_contract_ready(compute_ready),
      .o_step_valid    (loop_step_valid),
      .o_step          (loop_step),
      .o_a_stride      (a_stride),
      .o_b_stride      (b_stride),
      .i_step_ready    (loop_step_ready),
      .o_busy          (loop_busy)
  );

  fnp_cmd_operand u_operand (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (clear),
      .i_a_stride     (a_stride),
      .i_b_stride     (b_stride),
      .i_step_valid   (loop_step_valid),
      .i_step         (loop_step),
      .o_step_ready   (loop_step_ready),
      .o_step_valid   (operand_step_valid),
      .o_step         (operand_step),
      .i_step_ready   (operand_step_ready),
      .o_fetch_a_valid(fetch_a_valid),
      .o_fetch_a      (fetch_a),
      .i_fetch_a_ready(i_fetch_a_ready && !o_abort),
      .o_fetch_b_valid(fetch_b_valid),
      .o_fetch_b      (fetch_b),
      .i_fetch_b_ready(i_fetch_b_ready && !o_abort),
      .i_install_a    (install_a),
      .i_install_b    (install_b),
      .o_a_pending    (a_pending),
      .o_b_pending    (b_pending),
      .o_busy         (operand_busy)
  );

  fnp_cmd_issue u_issue (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_clear           (clear),
      .i_step_valid      (operand_step_valid),
      .i_step            (operand_step),
      .o_step_ready      (operand_step_ready),
      .i_preload_finished(preload_finished),
      .i_block_a_valid   (i_block_a_valid && !pre_a_pending),
      .i_block_b_valid   (i_block_b_valid && !pre_b_pending),
      .i_fetch_a_conflict(i_fetch_a_conflict && !pre_a_pending),
      .i_fetch_b_conflict(i_fetch_b_conflict && !pre_b_pending),
      .i_fetch_a_dma_loss(i_fetch_a_dma_loss && !pre_a_pending),
      .i_fetch_b_dma_loss(i_fetch_b_dma_loss && !pre_b_pending),
      .i_wb_credit       (i_wb_credit),
      .o_step_a_valid    (step_a_valid),
      .o_step_b_valid    (step_b_valid),
      .o_step_a          (step_a),
      .o_step_b          (step_b),
      .o_invalidate_a    (invalidate_a),
      .o_invalidate_b    (invalidate_b),
      .o_ce_valid        (o_ce_valid),
      .o_ce_ctl          (o_ce_ctl),
      .o_install_a       (install_a),
      .o_install_b       (install_b),
      .o_finish          (compute_finish),
      .o_finish_mode     (compute_finish_mode),
      .o_finish_slots    (compute_finish_slots),
      .o_slot_read       (slot_read),
      .o_slot_read_ws    (slot_read_ws),
      .o_ticket_wait     (ticket_wait),
      .o_mac_busy        (mac_busy),
      .o_conflict_wait   (conflict_wait),
      .o_dma_wait        (dma_wait),
      .o_busy            (issue_busy)
  );

  // Preload path
  fnp_cmd_loop #(
      .NUM_ENGINES(NUM_ENGINES)
  ) u_preload_loop (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_clear         (clear),
      .i_contract_valid(preload_valid),
      .i_contract      (dispatched),
      .o_contract_ready(preload_ready),
      .o_step_valid    (pre_loop_step_valid),
      .o_step          (pre_loop_step),
      .o_a_stride      (pre_a_stride),
      .o_b_stride      (pre_b_stride),
      .i_step_ready    (pre_loop_step_ready),
      .o_busy          (pre_loop_busy)
  );

  fnp_cmd_operand u_preload_operand (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (clear),
      .i_a_stride     (pre_a_stride),
      .i_b_stride     (pre_b_stride),
      .i_step_valid   (pre_loop_step_valid),
      .i_step         (pre_loop_step),
      .o_step_ready   (pre_loop_step_ready),
      .o_step_valid   (pre_operand_step_valid),
      .o_step         (pre_operand_step),
      .i_step_ready   (pre_operand_step_ready),
      .o_fetch_a_valid(pre_fetch_a_valid),
      .o_fetch_a      (pre_fetch_a),
      .i_fetch_a_ready(i_fetch_a_ready && !o_abort),
      .o_fetch_b_valid(pre_fetch_b_valid),
      .o_fetch_b      (pre_fetch_b),
      .i_fetch_b_ready(i_fetch_b_ready && !o_abort),
      .i_install_a    (pre_install_a),
      .i_install_b    (pre_install_b),
      .o_a_pending    (pre_a_pending),
      .o_b_pending    (pre_b_pending),
      .o_busy         (pre_operand_busy)
  );

  fnp_cmd_preload u_preload (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_clear            (clear),
      .i_step_valid       (pre_operand_step_valid),
      .i_step             (pre_operand_step),
      .o_step_ready       (pre_operand_step_ready),
      .i_block_a_valid    (i_block_a_valid && pre_a_pending),
      .i_block_b_valid    (i_block_b_valid && pre_b_pending),
      .i_fetch_a_conflict (i_fetch_a_conflict && pre_a_pending),
      .i_fetch_b_conflict (i_fetch_b_conflict && pre_b_pending),
      .i_fetch_a_dma_loss (i_fetch_a_dma_loss && pre_a_pending),
      .i_fetch_b_dma_loss (i_fetch_b_dma_loss && pre_b_pending),
      .i_slot_finished    (slot_finished),
      .i_slot_read        (slot_read),
      .i_slot_read_ws     (slot_read_ws),
      .o_step_a_valid     (pre_step_a_valid),
      .o_step_b_valid     (pre_step_b_valid),
      .o_step             (pre_step),
      .o_invalidate       (pre_invalidate),
      .o_ce_valid         (o_ce_load_valid),
      .o_ce_ctl           (o_ce_load),
      .o_install_a        (pre_install_a),
      .o_install_b        (pre_install_b),
      .o_finish           (preload_finish),
      .o_finish_mode      (preload_finish_mode),
      .o_contract_done    (contract_done),
      .o_contract_done_tag(contract_done_tag),
      .o_conflict_wait    (pre_conflict_wait),
      .o_dma_wait         (pre_dma_wait),
      .o_busy             (preload_busy)
  );

  // Each network serves one path at a time, so its requests and steps merge
  // by a plain multiplexer and its blocks go to the path with requests out
  assign o_fetch_a_valid = (fetch_a_valid || pre_fetch_a_valid) && !o_abort;
  assign o_fetch_a = pre_fetch_a_valid ? pre_fetch_a : fetch_a;
  assign o_fetch_b_valid = (fetch_b_valid || pre_fetch_b_valid) && !o_abort;
  assign o_fetch_b = pre_fetch_b_valid ? pre_fetch_b : fetch_b;

  assign o_step_a_valid = step_a_valid || pre_step_a_valid;
  assign o_step_a = pre_step_a_valid ? pre_step : step_a;
  assign o_step_b_valid = step_b_valid || pre_step_b_valid;
  assign o_step_b = pre_step_b_valid ? pre_step : step_b;

  // Hold entries empty at every CONTRACT start and on abort
  logic abort_invalidate_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abort_invalidate_r <= 1'b0;
    end else begin
      abort_invalidate_r <= abort_start;
    end
  end

  assign o_invalidate_a = invalidate_a || (pre_invalidate && pre_step_a_valid) || abort_invalidate_r;
  assign o_invalidate_b = invalidate_b || (pre_invalidate && pre_step_b_valid) || abort_invalidate_r;

  logic path_busy;

  assign path_busy = loop_busy || operand_busy || issue_busy || pre_loop_busy || pre_operand_busy
      || preload_busy;
  assign busy = fetch_busy || decode_busy || !sb_empty || path_busy;

  // Counter events. A preload's wait counts only while the compute port waits
  // for that preload, because beside compute steps it costs no MAC cycle.
  logic queue_stall;
  logic preload_conflict;
  logic preload_dma_stall;

  assign preload_conflict = pre_conflict_wait && ticket_wait;
  assign preload_dma_stall = pre_dma_wait && ticket_wait;

  assign queue_stall = head_waits_dma && contract_queue_empty && !loop_busy && !issue_busy
      && !pre_loop_busy && !preload_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_mac_busy  <= 1'b0;
      o_conflict  <= 1'b0;
      o_dma_stall <= 1'b0;
    end else begin
      o_mac_busy <= mac_busy;
      o_dma_stall <= queue_stall || dma_wait || preload_dma_stall;
      o_conflict  <= (conflict_wait || preload_conflict) && !queue_stall && !dma_wait
          && !preload_dma_stall;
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

  a_fetch_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || o_abort)
      o_fetch_valid && !i_fetch_ready ##1 cycles_since_reset >= 1 |-> o_fetch_valid && $stable(
      o_fetch_addr
  ))
  else $error("fnp_cmd: command fetch request dropped before it was taken");

  a_abort_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_abort |-> !o_fetch_valid && !o_load_valid && !o_store_valid && !o_vpu_valid
      && !o_fetch_a_valid && !o_fetch_b_valid)
  else $error("fnp_cmd: request raised during abort");

  a_one_path_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(fetch_a_valid && pre_fetch_a_valid) && !(step_a_valid && pre_step_a_valid)
      && !(a_pending && pre_a_pending))
  else $error("fnp_cmd: both paths on network A");

  a_one_path_b :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(fetch_b_valid && pre_fetch_b_valid) && !(step_b_valid && pre_step_b_valid)
      && !(b_pending && pre_b_pending))
  else $error("fnp_cmd: both paths on network B");

  a_abort_done_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_abort_done_event |-> o_abort_done && !o_aborting)
  else $error("fnp_cmd: abort done event without the abort done state");
`endif

endmodule
