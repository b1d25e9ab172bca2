// Shared types, command fields and named widths of Fulvetta-NPU
package fnp_pkg;

  // Sizes of the full build; lane and bank counts of other builds follow from NUM_ENGINES
  localparam int unsigned MAX_ENGINES = 32;
  localparam int unsigned MAX_LANES = 4 * MAX_ENGINES;
  localparam int unsigned LANE_IDX_W = 7;
  localparam int unsigned PE_DIM = 4;
  localparam int unsigned SLOTS = 4;
  localparam int unsigned HOLD_ENTRIES = 4;

  // Numbers
  localparam int unsigned BF16_W = 16;
  localparam int unsigned FP32_W = 32;
  localparam logic [FP32_W-1:0] FP32_CANONICAL_NAN = 32'h7FC0_0000;
  localparam logic [BF16_W-1:0] BF16_CANONICAL_NAN = 16'h7FC0;

  // Unified memory
  localparam int unsigned UMEM_WORD_W = 128;
  localparam int unsigned UMEM_ADDR_W = 16;
  localparam int unsigned UMEM_BF16_PER_WORD = UMEM_WORD_W / BF16_W;
  localparam int unsigned BLOCK_WORDS = 16;
  localparam int unsigned WB_MAX_WORDS = 32;
  localparam int unsigned DMA_PORT_WORDS = 2;
  localparam int unsigned STAGE_DEPTH = 32;
  localparam int unsigned WB_ENTRIES = 64;
  localparam int unsigned VPU_PORT_WORDS = 8;

  // Accumulation memory
  localparam int unsigned ACC_LANES_PER_BANK = 8;
  localparam int unsigned ACC_ROW_W = 9;
  localparam int unsigned ACC_BANK_IDX_W = 4;

  // Fixed latencies that the issue stage plans with
  localparam int unsigned MAC_LATENCY = 4;
  localparam int unsigned FADD_LATENCY = 3;
  localparam int unsigned DNET_LATENCY = 4;
  localparam int unsigned CE_CHAIN_LATENCY = PE_DIM * MAC_LATENCY + 1;
  localparam int unsigned CE_OS_DRAIN_DELAY = MAC_LATENCY + 1;
  localparam int unsigned ACC_UPDATE_GAP = FADD_LATENCY;
  localparam int unsigned UMEM_READ_LATENCY = 6;

  // Reduction network latency for a lane count, one transpose register and FADD_LATENCY per stage
  function automatic int unsigned rnet_latency(int unsigned lanes);
    return 1 + ($clog2(lanes) + 1) * FADD_LATENCY;
  endfunction

  // Parallel-prefix adder
  //
  // Synthesis sized its own adders to a layout estimate that counts wide
  // fan-outs as buffered, and built others as ripple chains, so the carries
  // are written out as a Kogge-Stone network. A narrower add passes
  // zero-extended operands and keeps its own low bits, which are exactly the
  // network of its width, and the rest is removed as constant.
  localparam int unsigned PREFIX_W = 64;

  typedef logic [PREFIX_W-1:0] prefix_t;

  // Bit i holds the group generate or propagate of bits [i:0]
  typedef struct packed {
    prefix_t group_generate;
    prefix_t group_propagate;
  } prefix_groups_t;

  function automatic prefix_groups_t prefix_carries(input prefix_t augend, input prefix_t addend);
    prefix_groups_t groups;
    groups.group_generate  = augend & addend;
    groups.group_propagate = augend ^ addend;
    for (int level = 0; (1 << level) < PREFIX_W; level++) begin
      for (int bit_index = PREFIX_W - 1; bit_index >= (1 << level); bit_index--) begin
        groups.group_generate[bit_index] = groups.group_generate[bit_index]
            | (groups.group_propagate[bit_index] & groups.group_generate[bit_index-(1<<level)]);
        groups.group_propagate[bit_index] = groups.group_propagate[bit_index]
            & groups.group_propagate[bit_index-(1<<level)];
      end
    end
    return groups;
  endfunction

  // Sum with a carry-in of 0, modulo 2^PREFIX_W, which needs no group propagate
  function automatic prefix_t prefix_add(input prefix_t augend, input prefix_t addend);
    /* verilator lint_off UNUSEDSIGNAL */
    prefix_groups_t groups;
    /* verilator lint_on UNUSEDSIGNAL */
    groups = prefix_carries(augend, addend);
    return augend ^ addend ^ (groups.group_generate << 1);
  endfunction

  // Compound adder, the sum with a carry-in of 0 and of 1 from one network.
  // The carry-in of 1 reaches bit i when bits [i-1:0] generate or propagate.
  typedef struct packed {
    prefix_t plain;
    prefix_t plus_one;
  } prefix_sums_t;

  function automatic prefix_sums_t prefix_compound_add(input prefix_t augend,
                                                       input prefix_t addend);
    /* verilator lint_off UNUSEDSIGNAL */
    prefix_groups_t groups;
    /* verilator lint_on UNUSEDSIGNAL */
    prefix_t half_sum;
    prefix_sums_t sums;
    groups = prefix_carries(augend, addend);
    half_sum = augend ^ addend;
    sums.plain = half_sum ^ {groups.group_generate[PREFIX_W-2:0], 1'b0};
    sums.plus_one = half_sum ^ {
      groups.group_generate[PREFIX_W-2:0] | groups.group_propagate[PREFIX_W-2:0], 1'b1
    };
    return sums;
  endfunction

  // AXI and APB
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_MAX_READS = 16;
  localparam int unsigned AXI_MAX_WRITES = 8;
  localparam int unsigned AXI_READ_BURST_MAX = 16;
  localparam int unsigned AXI_WRITE_BURST_MAX = 32;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  typedef enum logic [1:0] {
    AXI_RESP_OKAY   = 2'b00,
    AXI_RESP_EXOKAY = 2'b01,
    AXI_RESP_SLVERR = 2'b10,
    AXI_RESP_DECERR = 2'b11
  } axi_resp_e;

  // Commands
  localparam int unsigned CMD_BYTES = 64;
  localparam int unsigned CMD_W = 8 * CMD_BYTES;
  localparam int unsigned CMD_WORDS = CMD_W / 32;
  localparam int unsigned CMD_INDEX_W = 32;
  localparam int unsigned SB_ENTRIES = 8;
  localparam int unsigned SB_TAG_W = 3;
  localparam int unsigned LOOP_LEVELS = 6;
  localparam int unsigned TRIP_W = 16;

  typedef logic [CMD_INDEX_W-1:0] cmd_index_t;
  typedef logic [SB_TAG_W-1:0] sb_tag_t;
  typedef logic [UMEM_ADDR_W-1:0] umem_addr_t;
  typedef logic [AXI_ADDR_W-1:0] dram_addr_t;
  typedef logic [ACC_ROW_W-1:0] acc_row_t;
  typedef logic [LANE_IDX_W-1:0] lane_idx_t;

  typedef enum logic [3:0] {
    OP_NOP       = 4'd0,
    OP_LOOP      = 4'd1,
    OP_PARAM     = 4'd2,
    OP_CONFIG    = 4'd3,
    OP_CONTRACT  = 4'd4,
    OP_DMA_LOAD  = 4'd5,
    OP_DMA_STORE = 4'd6,
    OP_VECTOR    = 4'd7,
    OP_BARRIER   = 4'd8
  } opcode_e;

  // Formats and precision classes
  typedef enum logic [1:0] {
    PREC_BF16 = 2'b00,
    PREC_FP32 = 2'b01,
    PREC_INT8 = 2'b10,
    PREC_RESERVED = 2'b11
  } prec_e;

  typedef enum logic [2:0] {
    FMT_BF16  = 3'd0,
    FMT_FP32  = 3'd1,
    FMT_INT8  = 3'd2,
    FMT_RSVD  = 3'd3,
    FMT_ACT   = 3'd4,
    FMT_WGT   = 3'd5,
    FMT_GRAD  = 3'd6,
    FMT_ACCUM = 3'd7
  } fmt_e;

  typedef struct packed {
    prec_e accum;
    prec_e grad;
    prec_e wgt;
    prec_e act;
  } prec_cfg_t;

  // Region declarations
  typedef enum logic [1:0] {
    SPACE_NONE = 2'd0,
    SPACE_DRAM = 2'd1,
    SPACE_UMEM = 2'd2,
    SPACE_ACC  = 2'd3
  } space_e;

  localparam int unsigned REGION_LEN_W = 22;

  typedef struct packed {
    space_e space;
    logic [REGION_LEN_W-1:0] length;
    dram_addr_t base;
  } region_t;

  localparam int unsigned READ_REGIONS = 4;
  localparam int unsigned WRITE_REGIONS = 3;

  // Dataflow and routing
  typedef enum logic [1:0] {
    MODE_OS   = 2'd0,
    MODE_WS   = 2'd1,
    MODE_IS   = 2'd2,
    MODE_RSVD = 2'd3
  } mode_e;

  // Codes 6 and 7 are illegal in a command
  typedef enum logic [2:0] {
    ROUTE_IDENTITY  = 3'd0,
    ROUTE_BROADCAST = 3'd1,
    ROUTE_ROW_MCAST = 3'd2,
    ROUTE_COL_MCAST = 3'd3,
    ROUTE_BAND      = 3'd4,
    ROUTE_GRID      = 3'd5
  } pattern_e;

  localparam int unsigned LOG2_FIELD_W = 3;

  typedef struct packed {
    logic [LOG2_FIELD_W-1:0] transpose_log2;
    pattern_e pattern;
    logic [LOG2_FIELD_W-1:0] group_log2;
    logic [LOG2_FIELD_W-1:0] skip_log2;
    lane_idx_t offset;
  } route_t;

  localparam int unsigned ROWS_LOG2_W = 3;
  localparam int unsigned VALID_ROWS_W = 5;
  localparam int unsigned VALID_COLS_W = 8;

  typedef struct packed {
    umem_addr_t addr;
    logic [ROWS_LOG2_W-1:0] rows_log2;
    umem_addr_t stride;
  } fetch_req_t;

  // Operand part of an issued step, one per distribution network
  typedef struct packed {
    logic install;
    logic [1:0] entry;
    route_t route;
    logic [ROWS_LOG2_W-1:0] rows_log2;
    logic [VALID_ROWS_W-1:0] rows_valid;
    logic [VALID_COLS_W-1:0] cols_valid;
  } operand_step_t;

  typedef enum logic [1:0] {
    ACC_OVERWRITE  = 2'd0,
    ACC_ACCUMULATE = 2'd1,
    ACC_DRAIN_ONLY = 2'd2,
    ACC_NONE       = 2'd3
  } acc_op_e;

  // Accumulation-memory update descriptor, carried as sideband beside the
  // partial sums. A reduction sums 2^reduce_log2 lanes whose index bits are
  // [reduce_pos, reduce_pos + reduce_log2) of the lane index. A drained row
  // is 2^segments_log2 segments, segment s written from
  // drain_addr + s * segment_stride.
  typedef struct packed {
    acc_row_t row;
    acc_op_e op;
    logic drain;
    logic drain_fp32;
    umem_addr_t drain_addr;
    logic [ACC_BANK_IDX_W-1:0] lane_offset;
    logic [LOG2_FIELD_W-1:0] reduce_log2;
    logic [LOG2_FIELD_W-1:0] reduce_pos;
    logic pair;
    logic pair_second;
    logic [LOG2_FIELD_W-1:0] segments_log2;
    umem_addr_t segment_stride;
    logic [LANE_IDX_W:0] out_lanes;
    sb_tag_t tag;
    logic last;
  } acc_update_t;

  typedef enum logic {
    STEP_COMPUTE = 1'b0,
    STEP_PRELOAD = 1'b1
  } step_kind_e;

  // Engine control of an issued step, DNET_LATENCY cycles after the operand part
  typedef struct packed {
    mode_e mode;
    step_kind_e kind;
    logic [1:0] slot;
    logic [1:0] pe_index;
    logic first;
    logic last;
    umem_addr_t drain_pitch;
    acc_update_t update;
  } ce_ctl_t;

  // Vector unit
  localparam int unsigned VPU_LANES_MAX = 32;
  localparam int unsigned VEC_DIM_W = 16;
  localparam int unsigned VEC_OPERANDS = 7;
  localparam int unsigned VEC_INPUTS = 4;
  localparam int unsigned VEC_PARAMS = 8;
  localparam int unsigned PARAM_WORDS = 15;
  localparam int unsigned VEC_GROUP = 32;
  localparam int unsigned VPU_FMA_LATENCY = 5;
  localparam int unsigned VPU_DIVSQRT_LATENCY = 28;

  typedef enum logic [3:0] {
    VOP_COPY    = 4'd0,
    VOP_ADD     = 4'd1,
    VOP_SUB     = 4'd2,
    VOP_MUL     = 4'd3,
    VOP_FMA     = 4'd4,
    VOP_MIN     = 4'd5,
    VOP_MAX     = 4'd6,
    VOP_SCALE   = 4'd7,
    VOP_AXPY    = 4'd8,
    VOP_DIV     = 4'd9,
    VOP_SQRT    = 4'd10,
    VOP_QUANT   = 4'd11,
    VOP_DEQUANT = 4'd12,
    VOP_SGD     = 4'd13,
    VOP_ADAMW   = 4'd14,
    VOP_RSVD    = 4'd15
  } vec_op_e;

  // Operand roles, in command order: inputs X, Y, U, V, then outputs Z, Z2, Z3
  localparam int unsigned VOPND_X = 0;
  localparam int unsigned VOPND_Y = 1;
  localparam int unsigned VOPND_U = 2;
  localparam int unsigned VOPND_V = 3;
  localparam int unsigned VOPND_Z = 4;
  localparam int unsigned VOPND_Z2 = 5;
  localparam int unsigned VOPND_Z3 = 6;

  typedef struct packed {
    logic used;
    prec_e fmt;
    umem_addr_t base;
    umem_addr_t pitch;
  } vec_operand_t;

  // A decoded VECTOR, with its formats resolved and its scalars copied
  typedef struct packed {
    vec_op_e op;
    logic [VEC_DIM_W-1:0] rows;
    logic [VEC_DIM_W-1:0] cols;
    vec_operand_t [VEC_OPERANDS-1:0] operand;
    logic [VEC_PARAMS-1:0][FP32_W-1:0] param;
    sb_tag_t tag;
    cmd_index_t index;
  } vpu_cmd_t;

  // Vector unit buffers and schedule
  localparam int unsigned VPU_SLOTS = 32;
  localparam int unsigned VPU_STORE_SLOTS = 64;
  localparam int unsigned VPU_TRACK_DEPTH = 16;
  localparam int unsigned VPU_HOLDS = 9;
  localparam int unsigned VPU_ACTIONS = 12;
  localparam int unsigned VPU_STAGE_W = 8;

  // Commands held by the vector unit, as many as the scoreboard can issue
  localparam int unsigned VPU_CONTEXTS = SB_ENTRIES;
  localparam int unsigned VPU_CONTEXT_W = $clog2(VPU_CONTEXTS);
  typedef logic [VPU_CONTEXT_W-1:0] vpu_context_t;

  typedef enum logic [2:0] {
    VUNIT_NONE    = 3'd0,
    VUNIT_FMA     = 3'd1,
    VUNIT_DIVSQRT = 3'd2,
    VUNIT_MINMAX  = 3'd3,
    VUNIT_AMAX    = 3'd4,
    VUNIT_STORE   = 3'd5
  } vpu_unit_e;

  // Operand of an action: an input beat, a result register of the lane, or a
  // value shared by every lane
  typedef enum logic [1:0] {
    VSRC_INPUT  = 2'd0,
    VSRC_HOLD   = 2'd1,
    VSRC_SCALAR = 2'd2
  } vpu_src_kind_e;

  localparam logic [3:0] VSCALAR_ONE = 4'd8;
  localparam logic [3:0] VSCALAR_NEG_ZERO = 4'd9;
  localparam logic [3:0] VSCALAR_QUANT_SCALE = 4'd10;
  localparam logic [3:0] VSCALAR_QUANT_NUM = 4'd11;
  localparam logic [3:0] VSCALAR_127 = 4'd12;
  localparam logic [3:0] VSCALAR_AMAX = 4'd13;

  typedef struct packed {
    vpu_src_kind_e kind;
    logic [3:0] index;
  } vpu_src_t;

  // One step of an operation's program. The unit fires when a beat is
  // stage cycles past its entry, and its result is written to hold register
  // dest at capture. A store names its output operand in dest.
  typedef struct packed {
    vpu_unit_e unit;
    logic [VPU_STAGE_W-1:0] stage;
    logic [VPU_STAGE_W-1:0] capture;
    vpu_src_t a;
    vpu_src_t b;
    vpu_src_t c;
    logic negate_c;
    logic alternate;
    logic [3:0] dest;
  } vpu_action_t;

  typedef vpu_action_t [VPU_ACTIONS-1:0] vpu_program_t;

  // A beat in the schedule's token pipeline
  typedef struct packed {
    logic valid;
    vec_op_e op;
    vpu_context_t command;
    logic [$clog2(VPU_SLOTS)-1:0] slot;
    logic [4:0] cols_m1;
    logic [1:0] group;
    logic scale_push;
    logic tiny;
  } vpu_token_t;

  // An action that reads input buffer operand one stage before it fires
  function automatic logic vpu_reads_input(input vpu_unit_e unit, input vpu_src_t a,
                                           input vpu_src_t b, input vpu_src_t c, input int operand);
    logic result;
    result = 1'b0;
    if (unit != VUNIT_NONE && unit != VUNIT_STORE) begin
      result = (a.kind == VSRC_INPUT && int'(a.index) == operand)
          || (b.kind == VSRC_INPUT && int'(b.index) == operand)
          || (c.kind == VSRC_INPUT && int'(c.index) == operand);
    end
    return result;
  endfunction

  // DMA descriptors
  localparam int unsigned DMA_DIMS = 4;
  localparam int unsigned DMA_COUNT_W = 16;
  localparam int unsigned DMA_ROW_BYTES_W = 20;
  localparam int unsigned DMA_DRAM_STRIDE_W = 32;

  typedef struct packed {
    dram_addr_t dram_addr;
    umem_addr_t umem_addr;
    logic [DMA_ROW_BYTES_W-1:0] row_bytes;
    logic [2:0][DMA_COUNT_W-1:0] count;
    logic [2:0][DMA_DRAM_STRIDE_W-1:0] dram_stride;
    logic [2:0][UMEM_ADDR_W-1:0] umem_stride;
  } dma_xfer_t;

  typedef struct packed {
    dma_xfer_t xfer;
    sb_tag_t tag;
    cmd_index_t index;
  } dma_cmd_t;

  // Error codes in ERR_STATUS.CODE
  typedef enum logic [3:0] {
    ERR_NONE           = 4'd0,
    ERR_ILLEGAL_OPCODE = 4'd1,
    ERR_ILLEGAL_FORMAT = 4'd2,
    ERR_ILLEGAL_FIELD  = 4'd3,
    ERR_REGION_OVERLAP = 4'd4,
    ERR_UNSUPPORTED    = 4'd5,
    ERR_SLVERR         = 4'd8,
    ERR_DECERR         = 4'd9,
    ERR_FETCH_SLVERR   = 4'd10,
    ERR_FETCH_DECERR   = 4'd11
  } err_code_e;

endpackage
