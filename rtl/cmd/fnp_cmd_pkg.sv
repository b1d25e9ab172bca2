// Types shared by the submodules of the command sequencer
package fnp_cmd_pkg;
  import fnp_pkg::*;

  localparam int unsigned GRANULE_W = AXI_ADDR_W - 4;
  localparam int unsigned OUT_LANES_W = LANE_IDX_W + 1;
  localparam int unsigned ENTRY_W = 2;
  localparam int unsigned SLOT_W = 2;

  // Region as a closed range of granules, the end one bit wider to hold a carry
  typedef struct packed {
    space_e space;
    logic [GRANULE_W:0] last;
    logic [GRANULE_W:0] first;
  } range_t;

  typedef enum logic [1:0] {
    SB_CONTRACT = 2'd0,
    SB_LOAD     = 2'd1,
    SB_STORE    = 2'd2,
    SB_ILLEGAL  = 2'd3
  } sb_kind_e;

  // Fields that advance by a per-level increment
  typedef struct packed {
    umem_addr_t a_addr;
    umem_addr_t b_addr;
    lane_idx_t a_offset;
    lane_idx_t b_offset;
    logic [ENTRY_W-1:0] a_entry;
    logic [ENTRY_W-1:0] b_entry;
    acc_row_t row;
    logic [ACC_BANK_IDX_W-1:0] lane_offset;
    umem_addr_t drain_addr;
    logic [SLOT_W-1:0] slot;
    logic [1:0] pe_index;
  } step_sum_t;

  // Valid rows, valid columns and output lanes of a step
  typedef struct packed {
    logic [VALID_ROWS_W-1:0] a_rows;
    logic [VALID_COLS_W-1:0] a_cols;
    logic [VALID_ROWS_W-1:0] b_rows;
    logic [VALID_COLS_W-1:0] b_cols;
    logic [OUT_LANES_W-1:0]  out_lanes;
  } step_extent_t;

  typedef struct packed {
    logic [TRIP_W-1:0] last_index;
    logic pe_reduce;
    logic acc_reduce;
    step_sum_t increment;
    step_extent_t tail;
  } loop_level_t;

  // Per-command fields that travel with every step
  typedef struct packed {
    mode_e mode;
    step_kind_e kind;
    logic accumulate;
    logic drain;
    logic drain_fp32;
    logic [2:0] reduce_log2;
    logic [ROWS_LOG2_W-1:0] a_rows_log2;
    logic [ROWS_LOG2_W-1:0] b_rows_log2;
    route_t a_route;
    route_t b_route;
    umem_addr_t drain_pitch;
    sb_tag_t tag;
  } step_setup_t;

  // A decoded CONTRACT with its own copy of the loop nest
  typedef struct packed {
    step_setup_t setup;
    umem_addr_t a_stride;
    umem_addr_t b_stride;
    step_sum_t base;
    step_extent_t full;
    loop_level_t [LOOP_LEVELS-1:0] levels;
  } contract_t;

  // One step of the loop expander
  typedef struct packed {
    step_setup_t setup;
    step_sum_t fields;
    step_extent_t extent;
    logic pe_first;
    logic pe_last;
    logic acc_first;
    logic acc_last;
    logic first;
    logic last;
    logic install_a;
    logic install_b;
  } step_t;

  // Scoreboard entry as decode hands it over
  typedef struct packed {
    sb_kind_e kind;
    err_code_e err;
    cmd_index_t index;
    range_t [READ_REGIONS-1:0] reads;
    range_t [WRITE_REGIONS-1:0] writes;
  } sb_item_t;

  function automatic logic ranges_overlap(range_t a, range_t b);
    return a.space != SPACE_NONE && a.space == b.space && a.first <= b.last && b.first <= a.last;
  endfunction

endpackage
