// Command decode
//
// The first stage takes one command a cycle from the buffer, applies LOOP,
// PARAM and CONFIG to the decoder state, checks fields and copies the loop
// nest into a CONTRACT or the scalars into a VECTOR. The second stage checks a
// command's own regions against each other and hands it to the scoreboard,
// illegal commands included, so that the illegal mark stays in program order.
// A VECTOR stays two more cycles in the second stage while its operand
// extents are multiplied out and summed. BARRIER waits in the first stage.
module fnp_cmd_decode
  import fnp_pkg::*;
  import fnp_cmd_pkg::*;
#(
    parameter int NUM_ENGINES = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_clear,
    input logic i_run,

    input  logic                   i_cmd_valid,
    input  logic       [CMD_W-1:0] i_cmd_data,
    input  cmd_index_t             i_cmd_index,
    output logic                   o_cmd_ready,

    // Precision fields
    input  logic      i_prec_write,
    input  prec_cfg_t i_prec_wdata,
    output prec_cfg_t o_prec,

    // Scoreboard
    output logic      o_item_valid,
    output sb_item_t  o_item,
    output contract_t o_contract,
    output dma_cmd_t  o_dma,
    output vpu_cmd_t  o_vpu,
    input  logic      i_item_ready,
    input  sb_tag_t   i_alloc_tag,
    input  logic      i_sb_empty,

    output logic       o_barrier_event,
    output cmd_index_t o_barrier_index,
    output logic       o_barrier_irq,

    output logic       o_busy,
    output logic       o_next_valid,
    output cmd_index_t o_next_index
);

  localparam int LANES = 4 * NUM_ENGINES;
  localparam int LANE_LOG2 = $clog2(LANES);
  localparam int ENGINE_LOG2 = $clog2(NUM_ENGINES);
  localparam int ROWS_LOG2_MAX = $clog2(LANES / UMEM_BF16_PER_WORD);
  localparam int ROWS_MAX = 16;
  localparam int PE_DIM_LOG2 = $clog2(PE_DIM);
  localparam int ENGINE_GROUP_POS = $clog2(PE_DIM);

  logic [31:0] w[CMD_WORDS];
  opcode_e opcode;

  for (genvar word = 0; word < CMD_WORDS; word++) begin : g_words
    assign w[word] = i_cmd_data[32*word+:32];
  end

  assign opcode = opcode_e'(w[0][3:0]);

  // Decoder state
  loop_level_t [LOOP_LEVELS-1:0] loop_r;
  prec_cfg_t prec_r;
  logic [PARAM_WORDS-1:0][FP32_W-1:0] param_r;

  // Second stage
  logic b_valid_r;
  sb_item_t b_item_r;
  contract_t b_contract_r;
  dma_xfer_t b_xfer_r;
  vpu_cmd_t b_vpu_r;
  logic b_ready;
  logic b_push;
  logic a_go;

  // VECTOR extents
  logic product_pending_r;
  logic extent_pending_r;

  assign b_ready = b_valid_r && !product_pending_r && !extent_pending_r;
  assign b_push = b_ready && i_item_ready;
  assign a_go = i_cmd_valid && i_run && !i_clear && (!b_valid_r || b_push);

  // Regions
  function automatic range_t decode_region(logic [31:4] low, logic [31:0] high);
    range_t region;
    logic [GRANULE_W:0] first;
    first = {1'b0, high[7:0], low[31:4]};
    region.space = space_e'(high[31:30]);
    region.first = first;
    region.last = first + (GRANULE_W + 1)'(high[29:8]) - 1'b1;
    return region;
  endfunction

  function automatic logic region_empty(logic [31:8] high);
    return high[31:30] != SPACE_NONE && high[29:8] == '0;
  endfunction

  // Limits that a field can never pass at some build sizes
  function automatic logic above(int unsigned value, int unsigned limit);
    return value > limit;
  endfunction

  // Codes 6 and 7, and band or grid bits past the lane index
  function automatic logic pattern_bad(pattern_e pattern, logic [LOG2_FIELD_W-1:0] group_log2,
                                       logic [LOG2_FIELD_W-1:0] skip_log2);
    logic band_or_grid;
    band_or_grid = pattern == ROUTE_BAND || pattern == ROUTE_GRID;
    return 32'(pattern) > 32'(ROUTE_GRID)
        || (band_or_grid && 32'(group_log2) + 32'(skip_log2) > LANE_LOG2);
  endfunction

  // Formats through the precision fields, 3 meaning none
  function automatic logic [1:0] resolve(logic [2:0] code, prec_cfg_t prec);
    logic [1:0] format;
    case (fmt_e'(code))
      FMT_BF16:  format = PREC_BF16;
      FMT_FP32:  format = PREC_FP32;
      FMT_INT8:  format = PREC_INT8;
      FMT_ACT:   format = prec.act;
      FMT_WGT:   format = prec.wgt;
      FMT_GRAD:  format = prec.grad;
      FMT_ACCUM: format = prec.accum;
      default:   format = PREC_RESERVED;
    endcase
    return format;
  endfunction

  // LOOP
  loop_level_t level;
  logic [2:0] level_index;
  logic loop_bad;

  always_comb begin
    level_index = w[0][14:12];
    level.last_index = w[1][15:0] - 1'b1;
    level.pe_reduce = w[1][16];
    level.acc_reduce = w[1][17];
    level.increment.a_addr = w[2][15:0];
    level.increment.b_addr = w[2][31:16];
    level.increment.a_offset = w[3][6:0] & lane_idx_t'(LANES - 1);
    level.increment.b_offset = w[3][14:8] & lane_idx_t'(LANES - 1);
    level.increment.row = w[3][24:16];
    level.increment.lane_offset = w[3][28:25] & ACC_BANK_IDX_W'(LANES / 8 - 1);
    level.increment.drain_addr = w[4][15:0];
    level.increment.slot = w[4][17:16];
    level.increment.a_entry = w[4][19:18];
    level.increment.b_entry = w[4][21:20];
    level.increment.pe_index = w[4][23:22];
    level.tail.a_rows = w[5][4:0];
    level.tail.a_cols = w[5][12:5];
    level.tail.b_rows = w[5][17:13];
    level.tail.b_cols = w[5][25:18];
    level.tail.out_lanes = w[6][7:0];
    loop_bad = 32'(level_index) >= LOOP_LEVELS || w[1][15:0] == '0
        || 32'(level.tail.a_rows) > ROWS_MAX || 32'(level.tail.b_rows) > ROWS_MAX
        || 32'(level.tail.a_cols) > LANES || 32'(level.tail.b_cols) > LANES
        || 32'(level.tail.out_lanes) > LANES;
  end

  // CONFIG
  prec_cfg_t config_prec;
  logic config_bad;

  assign config_prec = prec_cfg_t'(w[1][7:0]);
  assign config_bad = config_prec.act == PREC_RESERVED || config_prec.wgt == PREC_RESERVED
      || config_prec.grad == PREC_RESERVED || config_prec.accum == PREC_RESERVED;

  // CONTRACT
  contract_t contract;
  logic shape_bad;
  logic route_bad;
  logic extent_bad;
  logic regions_bad;
  logic contract_field_bad;
  logic contract_format_bad;
  logic [2:0] depth;
  logic [LOG2_FIELD_W-1:0] group_engines;
  logic [LOG2_FIELD_W-1:0] group_lanes;
  logic [LOG2_FIELD_W-1:0] group_pos;
  logic pattern_field_bad;
  logic reduce_bad;

  always_comb begin
    contract = '0;
    contract.setup.mode = mode_e'(w[0][13:12]);
    contract.setup.kind = step_kind_e'(w[0][16]);
    contract.setup.accumulate = w[0][17];
    contract.setup.drain = w[0][18];
    contract.setup.drain_fp32 = resolve(w[0][30:28], prec_r) == PREC_FP32;
    contract.base.a_addr = w[1][15:0];
    contract.base.b_addr = w[1][31:16];
    contract.a_stride = w[2][15:0];
    contract.b_stride = w[2][31:16];
    contract.setup.a_rows_log2 = w[3][2:0];
    contract.setup.b_rows_log2 = w[3][5:3];
    contract.setup.a_route.transpose_log2 = w[3][8:6];
    contract.setup.b_route.transpose_log2 = w[3][11:9];
    contract.setup.a_route.pattern = pattern_e'({w[3][28], w[3][13:12]});
    contract.setup.b_route.pattern = pattern_e'({w[3][29], w[3][15:14]});
    contract.setup.a_route.group_log2 = w[3][18:16];
    contract.setup.b_route.group_log2 = w[3][21:19];
    contract.setup.a_route.skip_log2 = w[6][28:26];
    contract.setup.b_route.skip_log2 = w[6][31:29];
    depth = w[3][27:25];
    contract.base.a_offset = w[4][6:0] & lane_idx_t'(LANES - 1);
    contract.base.b_offset = w[4][14:8] & lane_idx_t'(LANES - 1);
    contract.base.row = w[4][24:16];
    contract.base.lane_offset = w[4][28:25];
    contract.base.drain_addr = w[5][15:0];
    contract.setup.drain_pitch = w[5][31:16];
    contract.full.a_rows = w[6][4:0];
    contract.full.a_cols = w[6][12:5];
    contract.full.b_rows = w[6][17:13];
    contract.full.b_cols = w[6][25:18];
    contract.full.out_lanes = w[7][7:0];
    contract.base.slot = w[7][9:8];
    contract.base.a_entry = w[7][11:10];
    contract.base.b_entry = w[7][13:12];
    contract.base.pe_index = w[7][15:14];

    // Reduction lanes, or whole engines when w7 leaves them at 0
    group_engines = w[3][24:22];
    group_lanes = w[7][18:16];
    group_pos = w[7][21:19];
    if (group_lanes == '0) begin
      contract.setup.reduce_log2 = group_engines;
      contract.setup.reduce_pos  = LOG2_FIELD_W'(ENGINE_GROUP_POS);
    end else begin
      contract.setup.reduce_log2 = group_lanes;
      contract.setup.reduce_pos  = group_pos;
    end
    contract.setup.pair = w[7][22];
    contract.setup.segments_log2 = w[7][25:23];
    if (contract.setup.mode == MODE_OS) begin
      contract.setup.segment_stride = contract.setup.drain_pitch << PE_DIM_LOG2;
    end else begin
      contract.setup.segment_stride = contract.setup.drain_pitch;
    end

    // Levels past the depth run once and add nothing
    for (int index = 0; index < LOOP_LEVELS; index++) begin
      if (index < int'(depth)) begin
        contract.levels[index] = loop_r[index];
      end
    end

    shape_bad = contract.setup.mode == MODE_RSVD
        || (contract.setup.kind == STEP_PRELOAD && contract.setup.mode == MODE_OS)
        || depth == '0 || 32'(depth) > LOOP_LEVELS
        || 32'(contract.setup.a_rows_log2) > ROWS_LOG2_MAX
        || 32'(contract.setup.b_rows_log2) > ROWS_LOG2_MAX;

    route_bad = above(32'(contract.setup.a_route.transpose_log2), LANE_LOG2) ||
        above(32'(contract.setup.b_route.transpose_log2), LANE_LOG2) ||
        above(32'(contract.setup.a_route.group_log2), LANE_LOG2) ||
        above(32'(contract.setup.b_route.group_log2), LANE_LOG2);

    pattern_field_bad = pattern_bad(
      contract.setup.a_route.pattern,
      contract.setup.a_route.group_log2,
      contract.setup.a_route.skip_log2
    ) || pattern_bad(
      contract.setup.b_route.pattern,
      contract.setup.b_route.group_log2,
      contract.setup.b_route.skip_log2
    );

    reduce_bad = 32'(group_engines) > ENGINE_LOG2
        || (group_engines != '0 && group_lanes != '0)
        || (group_lanes != '0 && (32'(group_pos) + 32'(group_lanes) > LANE_LOG2
            || !(group_pos == '0 || 32'(group_pos) == ENGINE_GROUP_POS
                 || 32'(group_pos) + 32'(group_lanes) == LANE_LOG2)));

    extent_bad = contract.full.a_rows == '0
        || 32'(contract.full.a_rows) > (1 << contract.setup.a_rows_log2)
        || contract.full.b_rows == '0
        || 32'(contract.full.b_rows) > (1 << contract.setup.b_rows_log2)
        || contract.full.a_cols == '0
        || 32'(contract.full.a_cols) > (LANES >> contract.setup.a_rows_log2)
        || contract.full.b_cols == '0
        || 32'(contract.full.b_cols) > (LANES >> contract.setup.b_rows_log2);

    regions_bad = region_empty(w[9][31:8]) || region_empty(w[11][31:8]) ||
        region_empty(w[13][31:8]) || region_empty(w[15][31:8]);

    contract_field_bad = shape_bad || route_bad || pattern_field_bad || reduce_bad || extent_bad
        || regions_bad;

    contract_format_bad = resolve(w[0][21:19], prec_r) != PREC_BF16 ||
        resolve(w[0][24:22], prec_r) != PREC_BF16 || resolve(w[0][27:25], prec_r) != PREC_FP32 ||
        (contract.setup.drain && resolve(w[0][30:28], prec_r) != PREC_BF16 &&
         resolve(w[0][30:28], prec_r) != PREC_FP32);
  end

  // CONTRACT checks on sums of decoded fields, beside the field checks
  localparam int LANE_COUNT_W = LANE_IDX_W + 1;
  localparam int LANE_SUM_W = LANE_COUNT_W + 2;
  localparam int SPACING_W = UMEM_ADDR_W + PE_DIM_LOG2;
  localparam int SPAN_W = SPACING_W + (1 << LOG2_FIELD_W) + 1;
  localparam logic [SPAN_W-1:0] ADDRESS_WORDS = SPAN_W'(1) << UMEM_ADDR_W;

  loop_level_t pair_level;
  logic [OUT_LANES_W-1:0] out_lanes;
  logic [LOG2_FIELD_W:0] segment_shift;
  logic [LANE_COUNT_W-1:0] reduced_lanes;
  logic [LANE_COUNT_W-1:0] segment_lanes;
  logic [LANE_SUM_W-1:0] lane_end;
  logic [OUT_LANES_W-1:0] word_lane_mask;
  logic [OUT_LANES_W-1:0] segment_words;
  logic [SPACING_W-1:0] segment_spacing;
  logic [SPAN_W-1:0] segment_span;
  logic lanes_bad;
  logic segments_bad;
  logic pair_bad;
  logic sums_bad;

  assign pair_level = contract.levels[0];
  assign out_lanes  = contract.full.out_lanes;

  // Output lanes of a segment and the last lane written
  always_comb begin
    segment_shift = (LOG2_FIELD_W + 1)'(contract.setup.reduce_log2)
        + (LOG2_FIELD_W + 1)'(contract.setup.segments_log2);
    reduced_lanes = LANE_COUNT_W'(LANES) >> contract.setup.reduce_log2;
    segment_lanes = LANE_COUNT_W'(LANES) >> segment_shift;
    lane_end = (LANE_SUM_W'(contract.base.lane_offset) << $clog2(ACC_LANES_PER_BANK)) +
        LANE_SUM_W'(reduced_lanes) - LANE_SUM_W'(segment_lanes) + LANE_SUM_W'(out_lanes);
    lanes_bad = out_lanes == '0 || LANE_COUNT_W'(out_lanes) > segment_lanes
        || lane_end > LANE_SUM_W'(LANES);
  end

  // Drain segments are whole words and do not overlap
  always_comb begin
    word_lane_mask  = contract.setup.drain_fp32 ? OUT_LANES_W'(3) : OUT_LANES_W'(7);
    segment_words   = contract.setup.drain_fp32 ? out_lanes >> 2 : out_lanes >> 3;
    segment_spacing = SPACING_W'(contract.setup.drain_pitch);
    if (contract.setup.mode == MODE_OS) begin
      segment_spacing = segment_spacing << PE_DIM_LOG2;
    end
    segment_span = (SPAN_W'(segment_spacing) << contract.setup.segments_log2)
        - SPAN_W'(segment_spacing) + SPAN_W'(segment_words);
    segments_bad = contract.setup.drain && contract.setup.segments_log2 != '0
        && ((out_lanes & word_lane_mask) != '0
            || (OUT_LANES_W'(segment_lanes) & word_lane_mask) != '0
            || SPAN_W'(segment_spacing) < SPAN_W'(segment_words) || segment_span > ADDRESS_WORDS);
  end

  // PAIR takes the two indices of level 0 as one update
  always_comb begin
    pair_bad = contract.setup.pair && (pair_level.last_index != TRIP_W'(1) || pair_level.pe_reduce
        || pair_level.acc_reduce || pair_level.tail.out_lanes != '0
        || pair_level.increment.row != '0 || pair_level.increment.lane_offset != '0
        || pair_level.increment.drain_addr != '0 || contract.setup.reduce_log2 == '0
        || contract.setup.mode == MODE_OS);
  end

  assign sums_bad = lanes_bad || segments_bad || pair_bad;

  // DMA_LOAD and DMA_STORE
  dma_xfer_t xfer;
  logic dma_bad;

  always_comb begin
    xfer.dram_addr = {w[2][7:0], w[1]};
    xfer.umem_addr = w[2][31:16];
    xfer.row_bytes = w[3][19:0];
    xfer.count[0] = w[4][15:0];
    xfer.count[1] = w[4][31:16];
    xfer.count[2] = w[5][15:0];
    xfer.umem_stride[0] = w[5][31:16];
    xfer.umem_stride[1] = w[6][15:0];
    xfer.umem_stride[2] = w[6][31:16];
    xfer.dram_stride[0] = w[7];
    xfer.dram_stride[1] = w[8];
    xfer.dram_stride[2] = w[9];
    dma_bad = xfer.row_bytes == '0 || xfer.count[0] == '0 || xfer.count[1] == '0
        || xfer.count[2] == '0 || region_empty(w[13][31:8]) || region_empty(w[15][31:8]);
  end

  // VECTOR
  vpu_cmd_t vector;
  vec_op_e vector_op;
  vec_mask_t vector_used;
  logic [3:0] scalar_base;
  logic [4:0] scalar_index;
  prec_e [VEC_OPERANDS-1:0] vector_format;
  umem_addr_t [VEC_OPERANDS-1:0] row_words;
  umem_addr_t words_int8;
  umem_addr_t words_bf16;
  umem_addr_t words_fp32;
  umem_addr_t words_scale;
  logic [VEC_DIM_W-1:0] rows_minus_one;
  logic vector_format_bad;
  logic pitch_bad;
  logic vector_field_bad;

  // Row words of each element size and of a scale row
  always_comb begin
    words_int8  = umem_addr_t'((17'(w[1][31:16]) + 17'd15) >> 4);
    words_bf16  = umem_addr_t'((17'(w[1][31:16]) + 17'd7) >> 3);
    words_fp32  = umem_addr_t'((17'(w[1][31:16]) + 17'd3) >> 2);
    words_scale = umem_addr_t'((17'(w[1][31:16]) + 17'd127) >> 7);
  end

  always_comb begin
    vector = '0;
    vector_op = vec_op_e'(w[0][7:4]);
    vector_used = vec_operands(vector_op);
    scalar_base = w[0][11:8];
    vector.op = vector_op;
    vector.rows = w[1][15:0];
    vector.cols = w[1][31:16];
    rows_minus_one = vector.rows - 1'b1;
    vector_format_bad = 1'b0;
    pitch_bad = 1'b0;

    for (int operand = 0; operand < VEC_OPERANDS; operand++) begin
      vector_format[operand] = prec_e'(resolve(w[9][3*operand+:3], prec_r));
      row_words[operand] = '0;
      if (vector_used[operand]) begin
        vector.operand[operand].used  = 1'b1;
        vector.operand[operand].fmt   = vector_format[operand];
        vector.operand[operand].base  = w[2+operand][15:0];
        vector.operand[operand].pitch = w[2+operand][31:16];
        if (!vec_format_ok(vector_op, operand, vector_format[operand])) begin
          vector_format_bad = 1'b1;
        end
        if (vec_scale_operand(vector_op, operand)) begin
          row_words[operand] = words_scale;
        end else begin
          case (vector_format[operand])
            PREC_INT8: row_words[operand] = words_int8;
            PREC_BF16: row_words[operand] = words_bf16;
            default:   row_words[operand] = words_fp32;
          endcase
        end
        if (VEC_OUTPUTS[operand] && vector.rows > 16'd1
            && vector.operand[operand].pitch < row_words[operand]) begin
          pitch_bad = 1'b1;
        end
      end
    end

    // Scalars past P[14] read as zero
    for (int scalar = 0; scalar < VEC_PARAMS; scalar++) begin
      scalar_index = 5'(scalar_base) + 5'(scalar);
      if (32'(scalar_index) < PARAM_WORDS) begin
        vector.param[scalar] = param_r[scalar_index[3:0]];
      end
    end

    vector_field_bad = vector.rows == '0 || vector.cols == '0 || pitch_bad
        || 32'(scalar_base) + 32'(vec_scalars(vector_op)) > PARAM_WORDS;
  end

  // Scoreboard item of the first stage
  sb_item_t item;
  logic to_scoreboard;
  logic consume;
  logic barrier_go;

  always_comb begin
    item = '0;
    item.index = i_cmd_index;
    item.err = ERR_NONE;
    item.kind = SB_ILLEGAL;
    to_scoreboard = 1'b1;
    case (opcode)
      OP_NOP, OP_PARAM, OP_BARRIER: begin
        to_scoreboard = 1'b0;
      end
      OP_LOOP: begin
        to_scoreboard = loop_bad;
        item.err = ERR_ILLEGAL_FIELD;
      end
      OP_CONFIG: begin
        to_scoreboard = config_bad;
        item.err = ERR_ILLEGAL_FORMAT;
      end
      OP_CONTRACT: begin
        item.kind = SB_CONTRACT;
        item.reads[0] = decode_region(w[8][31:4], w[9]);
        item.reads[1] = decode_region(w[10][31:4], w[11]);
        item.writes[0] = decode_region(w[12][31:4], w[13]);
        item.writes[1] = decode_region(w[14][31:4], w[15]);
        if (contract_format_bad) begin
          item.err = ERR_ILLEGAL_FORMAT;
        end else if (contract_field_bad || sums_bad) begin
          item.err = ERR_ILLEGAL_FIELD;
        end
      end
      OP_DMA_LOAD, OP_DMA_STORE: begin
        item.kind = (opcode == OP_DMA_LOAD) ? SB_LOAD : SB_STORE;
        item.reads[0] = decode_region(w[12][31:4], w[13]);
        item.writes[0] = decode_region(w[14][31:4], w[15]);
        if (dma_bad) begin
          item.err = ERR_ILLEGAL_FIELD;
        end
      end
      OP_VECTOR: begin
        item.kind = SB_VECTOR;
        if (vector_op == VOP_RSVD) begin
          item.err = ERR_ILLEGAL_FIELD;
        end else if (vector_format_bad) begin
          item.err = ERR_ILLEGAL_FORMAT;
        end else if (vector_field_bad) begin
          item.err = ERR_ILLEGAL_FIELD;
        end
      end
      default: begin
        item.err = ERR_ILLEGAL_OPCODE;
      end
    endcase
    if (item.err != ERR_NONE) begin
      item.kind = SB_ILLEGAL;
    end
  end

  // A barrier leaves once nothing before it is unretired
  assign barrier_go = opcode == OP_BARRIER && !b_valid_r && i_sb_empty;
  assign consume = a_go && (opcode != OP_BARRIER || barrier_go);
  assign o_cmd_ready = consume;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loop_r  <= '0;
      prec_r  <= '0;
      param_r <= '0;
    end else begin
      if (consume && opcode == OP_LOOP && !loop_bad) begin
        loop_r[level_index] <= level;
      end
      if (consume && opcode == OP_PARAM) begin
        for (int scalar = 0; scalar < PARAM_WORDS; scalar++) begin
          param_r[scalar] <= w[scalar+1];
        end
      end
      if (consume && opcode == OP_CONFIG && !config_bad) begin
        prec_r <= config_prec;
      end else if (i_prec_write) begin
        prec_r <= i_prec_wdata;
      end
    end
  end

  assign o_prec = prec_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_barrier_event <= 1'b0;
    end else begin
      o_barrier_event <= consume && opcode == OP_BARRIER;
    end
  end

  always_ff @(posedge i_clk) begin
    if (consume && opcode == OP_BARRIER) begin
      o_barrier_index <= i_cmd_index;
      o_barrier_irq   <= w[0][8];
    end
  end

  // Second stage
  logic own_overlap;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      b_valid_r <= 1'b0;
      product_pending_r <= 1'b0;
      extent_pending_r <= 1'b0;
    end else begin
      if (consume && to_scoreboard) begin
        b_valid_r <= 1'b1;
      end else if (b_push) begin
        b_valid_r <= 1'b0;
      end
      product_pending_r <= consume && opcode == OP_VECTOR;
      extent_pending_r  <= product_pending_r;
    end
  end

  umem_addr_t b_rows_minus_one_r;
  umem_addr_t [VEC_OPERANDS-1:0] b_row_words_r;

  always_ff @(posedge i_clk) begin
    if (consume && to_scoreboard) begin
      b_item_r <= item;
      b_contract_r <= contract;
      b_xfer_r <= xfer;
      b_vpu_r <= vector;
      b_rows_minus_one_r <= rows_minus_one;
      b_row_words_r <= row_words;
    end
  end

  // VECTOR extents. The multiplies get a cycle of their own, together with
  // the base plus the row words, and the sums, the limit and the overlap of
  // outputs with inputs the next one. Each pitch is multiplied in two byte
  // halves, because a full 16 x 16 product misses the clock at the slow
  // corner, and the halves are added with the base.
  localparam int HALF_W = UMEM_ADDR_W / 2;
  localparam int PRODUCT_W = UMEM_ADDR_W + HALF_W;
  localparam int EXTENT_W = 2 * UMEM_ADDR_W + 1;

  logic [VEC_OPERANDS-1:0][PRODUCT_W-1:0] product_low_r;
  logic [VEC_OPERANDS-1:0][PRODUCT_W-1:0] product_high_r;
  logic [VEC_OPERANDS-1:0][EXTENT_W-1:0] row_end_r;
  logic [VEC_OPERANDS-1:0][EXTENT_W-1:0] extent_end;
  umem_addr_t [VEC_OPERANDS-1:0] last_word;
  umem_addr_t [VEC_OPERANDS-1:0] last_word_r;
  logic limit_bad;
  logic limit_bad_r;
  logic vector_overlap;
  logic vector_overlap_r;
  logic shares_word;
  logic same_place;

  always_ff @(posedge i_clk) begin
    if (product_pending_r) begin
      for (int operand = 0; operand < VEC_OPERANDS; operand++) begin
        product_low_r[operand] <= PRODUCT_W'(b_rows_minus_one_r)
            * PRODUCT_W'(b_vpu_r.operand[operand].pitch[HALF_W-1:0]);
        product_high_r[operand] <= PRODUCT_W'(b_rows_minus_one_r)
            * PRODUCT_W'(b_vpu_r.operand[operand].pitch[UMEM_ADDR_W-1:HALF_W]);
        row_end_r[operand] <= EXTENT_W'(b_vpu_r.operand[operand].base)
            + EXTENT_W'(b_row_words_r[operand]) - 1'b1;
      end
    end
  end

  always_comb begin
    limit_bad = 1'b0;
    for (int operand = 0; operand < VEC_OPERANDS; operand++) begin
      extent_end[operand] = row_end_r[operand] + EXTENT_W'(product_low_r[operand])
          + (EXTENT_W'(product_high_r[operand]) << HALF_W);
      last_word[operand] = extent_end[operand][UMEM_ADDR_W-1:0];
      if (b_vpu_r.operand[operand].used && extent_end[operand][2*UMEM_ADDR_W:UMEM_ADDR_W] != '0)
      begin
        limit_bad = 1'b1;
      end
    end

    // Past the limit the extents wrap, but the limit error then takes precedence
    vector_overlap = 1'b0;
    for (int target = VOPND_Z; target < VEC_OPERANDS; target++) begin
      for (int other = 0; other < target; other++) begin
        shares_word = b_vpu_r.operand[target].used && b_vpu_r.operand[other].used
            && b_vpu_r.operand[target].base <= last_word[other]
            && b_vpu_r.operand[other].base <= last_word[target];
        same_place = other < VOPND_Z
            && b_vpu_r.operand[target].base == b_vpu_r.operand[other].base
            && b_vpu_r.operand[target].pitch == b_vpu_r.operand[other].pitch
            && b_row_words_r[target] == b_row_words_r[other];
        if (shares_word && !same_place) begin
          vector_overlap = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (extent_pending_r) begin
      last_word_r <= last_word;
      limit_bad_r <= limit_bad;
      vector_overlap_r <= vector_overlap;
    end
  end

  always_comb begin
    own_overlap = 1'b0;
    for (int write = 0; write < WRITE_REGIONS; write++) begin
      for (int read = 0; read < READ_REGIONS; read++) begin
        if (ranges_overlap(b_item_r.writes[write], b_item_r.reads[read])) begin
          own_overlap = 1'b1;
        end
      end
    end
  end

  // A VECTOR's regions are its used operands' extents in the unified memory
  range_t [VEC_OPERANDS-1:0] vector_range;

  always_comb begin
    for (int operand = 0; operand < VEC_OPERANDS; operand++) begin
      vector_range[operand].space = b_vpu_r.operand[operand].used ? SPACE_UMEM : SPACE_NONE;
      vector_range[operand].first = (GRANULE_W + 1)'(b_vpu_r.operand[operand].base);
      vector_range[operand].last  = (GRANULE_W + 1)'(last_word_r[operand]);
    end
  end

  always_comb begin
    o_item = b_item_r;
    if (b_item_r.kind == SB_VECTOR) begin
      o_item.reads  = vector_range[VOPND_V:VOPND_X];
      o_item.writes = vector_range[VOPND_Z3:VOPND_Z];
      if (limit_bad_r) begin
        o_item.kind = SB_ILLEGAL;
        o_item.err  = ERR_ILLEGAL_FIELD;
      end else if (vector_overlap_r) begin
        o_item.kind = SB_ILLEGAL;
        o_item.err  = ERR_REGION_OVERLAP;
      end
    end else if (b_item_r.kind != SB_ILLEGAL && own_overlap) begin
      o_item.kind = SB_ILLEGAL;
      o_item.err  = ERR_REGION_OVERLAP;
    end
    if (o_item.kind == SB_ILLEGAL) begin
      o_item.reads  = '0;
      o_item.writes = '0;
    end
  end

  assign o_item_valid = b_ready;

  always_comb begin
    o_contract = b_contract_r;
    o_contract.setup.tag = i_alloc_tag;
  end

  assign o_dma.xfer  = b_xfer_r;
  assign o_dma.tag   = i_alloc_tag;
  assign o_dma.index = b_item_r.index;

  always_comb begin
    o_vpu = b_vpu_r;
    o_vpu.tag = i_alloc_tag;
    o_vpu.index = b_item_r.index;
  end

  assign o_busy = b_valid_r;
  assign o_next_valid = b_valid_r || i_cmd_valid;
  assign o_next_index = b_valid_r ? b_item_r.index : i_cmd_index;

`ifndef SYNTHESIS
  // Checks
  int cycles_since_reset;

  fnp_cycles_since_reset u_since_reset (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_cycles(cycles_since_reset)
  );

  a_item_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      !i_clear && o_item_valid && !i_item_ready ##1 cycles_since_reset >= 1
      |-> o_item_valid && $stable(
      o_item
  ))
  else $error("fnp_cmd_decode: item dropped or changed before the scoreboard took it");

  a_illegal_has_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_item_valid |-> (o_item.kind == SB_ILLEGAL) == (o_item.err != ERR_NONE))
  else $error("fnp_cmd_decode: illegal kind and error code disagree");

  // A VECTOR spends one cycle in the product stage and one in the extent stage
  a_vector_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      !i_clear && product_pending_r |-> b_valid_r && b_item_r.kind inside {SB_VECTOR, SB_ILLEGAL})
  else $error("fnp_cmd_decode: product stage without a VECTOR held");

  a_vector_extent_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      !i_clear && product_pending_r ##1 cycles_since_reset >= 1 |-> extent_pending_r)
  else $error("fnp_cmd_decode: VECTOR skipped its extent stage");

  a_vector_item_after :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      !i_clear && product_pending_r ##2 cycles_since_reset >= 2 |-> o_item_valid)
  else $error("fnp_cmd_decode: VECTOR not handed over once its extents were known");

  a_vector_regions :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_item_valid && o_item.kind == SB_VECTOR |-> o_item.reads[VOPND_X].space == SPACE_UMEM
      && o_item.writes[0].space == SPACE_UMEM && o_vpu.operand[VOPND_X].used)
  else $error("fnp_cmd_decode: VECTOR without its X input and Z output");

  a_barrier_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_barrier_event && cycles_since_reset >= 1 |-> $past(
      i_sb_empty && !b_valid_r
  ))
  else $error("fnp_cmd_decode: barrier left with an unretired command before it");
`endif

endmodule
