// Vector unit store side: conversion, packing and the store buffer
//
// A store action takes one result register of every lane. With fewer than 32
// lanes the passes of a beat are gathered in an assembly register of their
// output until the last one arrives. The whole beat is then converted to the
// output's format, the columns past its last column are zeroed, and it is
// packed into a write record at the address of the output's walker. Every
// command context has its own walkers, so the records of several commands can
// interleave. QUANT scales are collected four to a word and written when the
// word is full or the row ends. Records wait in a RAM, whose read data is the
// record offered to the port, with the context it belongs to.
module fnp_vpu_store
  import fnp_pkg::*;
  import fnp_vpu_program_pkg::*;
#(
    parameter int LANES = VPU_LANES_MAX,
    parameter int PASSES = VPU_LANES_MAX / LANES,
    parameter int STORE_SLOTS = VPU_STORE_SLOTS,
    parameter int STORE_COUNT_W = $clog2(STORE_SLOTS + 1),
    parameter int BEAT_W = UMEM_WORD_W * VPU_PORT_WORDS
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // Command
    input logic                                     i_start,
    input vpu_context_t                             i_start_context,
    input logic                                     i_quant,
    input logic         [            VEC_DIM_W-1:0] i_cols,
    input vec_operand_t [VEC_OPERANDS-1:VEC_INPUTS] i_operand,

    // Store actions
    input logic                                                 i_fire,
    input vpu_context_t                                         i_fire_context,
    input logic         [       2:0]                            i_output,
    input logic         [       3:0]                            i_hold,
    input logic         [       1:0]                            i_group,
    input logic                                                 i_scale_push,
    input logic         [PASS_W-1:0]                            i_pass,
    input logic         [ LANES-1:0][VPU_HOLDS-1:0][FP32_W-1:0] i_holds,

    // Occupancy
    output logic         [STORE_COUNT_W-1:0] o_count,
    output logic                             o_push,
    output logic                             o_nan,
    output vpu_context_t                     o_nan_context,

    // Head record to the port
    output logic                                               o_head_valid,
    output vpu_context_t                                       o_head_context,
    output umem_addr_t                                         o_head_addr,
    output logic         [VPU_PORT_WORDS-1:0]                  o_head_en,
    output logic         [VPU_PORT_WORDS-1:0][UMEM_WORD_W-1:0] o_head_data,
    input  logic                                               i_head_take
);

  localparam int OUTPUTS = VEC_OPERANDS - VEC_INPUTS;
  localparam int PTR_W = $clog2(STORE_SLOTS);
  localparam int RECORD_W = VPU_CONTEXT_W + UMEM_ADDR_W + VPU_PORT_WORDS + BEAT_W;
  localparam int SCALES = UMEM_WORD_W / FP32_W;
  localparam int COLUMNS = VPU_LANES_MAX;
  localparam int SCALE_COLUMN = (PASSES - 1) * LANES;
  localparam logic [PASS_W-1:0] LAST_PASS = PASS_W'(PASSES - 1);

  typedef struct packed {
    vpu_context_t command;
    umem_addr_t addr;
    logic [VPU_PORT_WORDS-1:0] en;
    logic [BEAT_W-1:0] data;
  } record_t;

  function automatic logic is_nan(input logic [FP32_W-2:0] magnitude);
    return magnitude[30:23] == 8'hFF && magnitude[22:0] != '0;
  endfunction

  function automatic logic [BF16_W-1:0] to_bf16(input logic [FP32_W-1:0] value);
    logic round_up;
    round_up = value[15] && (value[14:0] != '0 || value[16]);
    return is_nan(value[FP32_W-2:0]) ? BF16_CANONICAL_NAN : value[31:16] + BF16_W'(round_up);
  endfunction

  // Nearest integer, ties to even, saturated to -128 (or -127 for codes) to 127
  function automatic logic [7:0] to_int8(input logic [FP32_W-1:0] value, input logic code);
    logic [7:0] exponent;
    logic [23:0] significand;
    logic [8:0] whole;
    logic [23:0] below;
    logic [23:0] half;
    logic round_up;
    logic [8:0] magnitude;
    logic [7:0] result;
    int shift;
    exponent = value[30:23];
    significand = {1'b1, value[22:0]};
    magnitude = '0;
    if (exponent >= 8'd135) begin
      magnitude = 9'd256;
    end else if (exponent >= 8'd126) begin
      shift = 150 - int'(exponent);
      whole = 9'(significand >> shift);
      below = significand & ((24'd1 << shift) - 24'd1);
      half = 24'd1 << (shift - 1);
      round_up = below > half || (below == half && whole[0]);
      magnitude = whole + 9'(round_up);
    end
    if (is_nan(value[FP32_W-2:0])) begin
      result = '0;
    end else if (!value[31]) begin
      result = (magnitude > 9'd127) ? 8'd127 : magnitude[7:0];
    end else if (magnitude > (code ? 9'd127 : 9'd128)) begin
      result = code ? 8'h81 : 8'h80;
    end else begin
      result = 8'(-magnitude[7:0]);
    end
    return result;
  endfunction

  // QUANT writes codes saturated at -127 and collects its scales
  logic [VPU_CONTEXTS-1:0] quant_r;

  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < VPU_CONTEXTS; entry++) begin
      if (!i_rst_n) begin
        quant_r[entry] <= 1'b0;
      end else if (i_start && int'(i_start_context) == entry) begin
        quant_r[entry] <= i_quant;
      end
    end
  end

  // Only the last pass of a beat moves on to the next record
  logic last_pass;

  assign last_pass = i_pass == LAST_PASS;

  // Walkers, one set per context
  umem_addr_t [VPU_CONTEXTS-1:0][OUTPUTS-1:0] walk_addr;
  logic [VPU_CONTEXTS-1:0][OUTPUTS-1:0][2:0] walk_words_m1;
  logic [VPU_CONTEXTS-1:0][OUTPUTS-1:0][4:0] walk_cols_m1;
  prec_e [VPU_CONTEXTS-1:0][OUTPUTS-1:0] walk_fmt;
  logic [VPU_CONTEXTS-1:0][OUTPUTS-1:0] walk_advance;
  logic [VPU_CONTEXTS-1:0] walk_start;

  for (genvar entry = 0; entry < VPU_CONTEXTS; entry++) begin : g_context
    assign walk_start[entry] = i_start && int'(i_start_context) == entry;

    for (genvar out = 0; out < OUTPUTS; out++) begin : g_walk
      assign walk_advance[entry][out] = i_fire && last_pass && int'(i_fire_context) == entry
          && int'(i_output) == VEC_INPUTS + out;

      fnp_vpu_store_walk u_walk (
          .i_clk     (i_clk),
          .i_rst_n   (i_rst_n),
          .i_start   (walk_start[entry]),
          .i_cols    (i_cols),
          .i_scale   (i_quant && out == VOPND_Z2 - VEC_INPUTS),
          .i_operand (i_operand[VEC_INPUTS+out]),
          .i_advance (walk_advance[entry][out]),
          .o_addr    (walk_addr[entry][out]),
          .o_words_m1(walk_words_m1[entry][out]),
          .o_cols_m1 (walk_cols_m1[entry][out]),
          .o_fmt     (walk_fmt[entry][out])
      );
    end
  end

  // Stage 1: the beat's values and its place
  logic [1:0] out_index;
  logic scale_store;
  logic pack_valid_r;
  vpu_context_t pack_context_r;
  logic pack_quant_r;
  logic pack_scale_r;
  logic pack_push_r;
  logic [1:0] pack_group_r;
  umem_addr_t pack_addr_r;
  logic [2:0] pack_words_m1_r;
  logic [4:0] pack_cols_m1_r;
  prec_e pack_fmt_r;
  logic [COLUMNS-1:0][FP32_W-1:0] pack_lanes_r;

  assign out_index   = 2'(int'(i_output) - VEC_INPUTS);
  assign scale_store = quant_r[i_fire_context] && int'(i_output) == VOPND_Z2;

  logic [COLUMNS-1:0][FP32_W-1:0] beat_lanes;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      pack_valid_r <= 1'b0;
    end else begin
      pack_valid_r <= i_fire && last_pass;
    end
  end

  // The walker and the result register of the store, selected by compare.
  // Only the result registers that some program stores are wired.
  localparam logic [VPU_HOLDS-1:0] STORED_HOLDS = holds_used(VUNIT_STORE, ROLE_A);

  umem_addr_t fire_addr;
  logic [2:0] fire_words_m1;
  logic [4:0] fire_cols_m1;
  prec_e fire_fmt;
  logic [LANES-1:0][FP32_W-1:0] fire_lanes;

  always_comb begin
    fire_addr = walk_addr[i_fire_context][0];
    fire_words_m1 = walk_words_m1[i_fire_context][0];
    fire_cols_m1 = walk_cols_m1[i_fire_context][0];
    fire_fmt = walk_fmt[i_fire_context][0];
    for (int out = 1; out < OUTPUTS; out++) begin
      if (int'(out_index) == out) begin
        fire_addr = walk_addr[i_fire_context][out];
        fire_words_m1 = walk_words_m1[i_fire_context][out];
        fire_cols_m1 = walk_cols_m1[i_fire_context][out];
        fire_fmt = walk_fmt[i_fire_context][out];
      end
    end
    for (int lane = 0; lane < LANES; lane++) begin
      fire_lanes[lane] = '0;
      for (int hold = 0; hold < VPU_HOLDS; hold++) begin
        if (STORED_HOLDS[hold] && int'(i_hold) == hold) fire_lanes[lane] = i_holds[lane][hold];
      end
    end
  end

  // Passes before the last wait in their output's assembly register. The
  // reservation table keeps a second beat off an output until the last pass
  // of the first has been stored. QUANT's scale is taken from its last pass
  // alone and never enters an assembly register.
  if (PASSES > 1) begin : g_assembly
    logic [OUTPUTS-1:0][PASSES-2:0][LANES-1:0][FP32_W-1:0] assembly_r;

    always_ff @(posedge i_clk) begin
      for (int out = 0; out < OUTPUTS; out++) begin
        for (int pass = 0; pass < PASSES - 1; pass++) begin
          if (i_fire && !scale_store && int'(out_index) == out && int'(i_pass) == pass) begin
            assembly_r[out][pass] <= fire_lanes;
          end
        end
      end
    end

    always_comb begin
      beat_lanes = '0;
      for (int out = 0; out < OUTPUTS; out++) begin
        if (int'(out_index) == out) beat_lanes[SCALE_COLUMN-1:0] = assembly_r[out];
      end
      beat_lanes[COLUMNS-1:SCALE_COLUMN] = fire_lanes;
    end
  end else begin : g_one_pass
    assign beat_lanes = fire_lanes;
  end

  always_ff @(posedge i_clk) begin
    if (i_fire && last_pass) begin
      pack_context_r <= i_fire_context;
      pack_quant_r <= quant_r[i_fire_context];
      pack_scale_r <= scale_store;
      pack_push_r <= !scale_store || i_scale_push;
      pack_group_r <= i_group;
      pack_addr_r <= fire_addr;
      pack_words_m1_r <= fire_words_m1;
      pack_cols_m1_r <= fire_cols_m1;
      pack_fmt_r <= fire_fmt;
      pack_lanes_r <= beat_lanes;
    end
  end

  // Stage 2: conversion and packing. The scales wait by context, because the
  // scale rows of two QUANT commands can be collected at the same time.
  logic [VPU_CONTEXTS-1:0][SCALES-1:0][FP32_W-1:0] scales_r;
  logic [SCALES-1:0][FP32_W-1:0] scale_word;
  logic [FP32_W-1:0] scale_value;
  record_t record;
  logic record_nan;
  logic push;

  assign scale_value = is_nan(
      pack_lanes_r[SCALE_COLUMN][FP32_W-2:0]
  ) ? FP32_CANONICAL_NAN : pack_lanes_r[SCALE_COLUMN];

  always_comb begin
    for (int group = 0; group < SCALES; group++) begin
      if (group < int'(pack_group_r)) begin
        scale_word[group] = scales_r[pack_context_r][group];
      end else if (group == int'(pack_group_r)) begin
        scale_word[group] = scale_value;
      end else begin
        scale_word[group] = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pack_valid_r && pack_scale_r) begin
      scales_r[pack_context_r][pack_group_r] <= scale_value;
    end
  end

  always_comb begin
    record.command = pack_context_r;
    record.addr = pack_addr_r;
    record.data = '0;
    record_nan = 1'b0;
    for (int word = 0; word < VPU_PORT_WORDS; word++) begin
      record.en[word] = word <= int'(pack_words_m1_r);
    end
    if (pack_scale_r) begin
      record.data[UMEM_WORD_W-1:0] = scale_word;
      record_nan = is_nan(pack_lanes_r[SCALE_COLUMN][FP32_W-2:0]);
    end else begin
      for (int column = 0; column < COLUMNS; column++) begin
        if (column <= int'(pack_cols_m1_r)) begin
          case (pack_fmt_r)
            PREC_INT8: record.data[8*column+:8] = to_int8(pack_lanes_r[column], pack_quant_r);
            PREC_BF16: record.data[BF16_W*column+:BF16_W] = to_bf16(pack_lanes_r[column]);
            default: begin
              record.data[FP32_W*column+:FP32_W] = is_nan(pack_lanes_r[column][FP32_W-2:0]) ?
                  FP32_CANONICAL_NAN : pack_lanes_r[column];
            end
          endcase
          // A NaN that an INT8 output stores as 0 still counts, except in QUANT
          // codes, whose group scale carries the NaN
          if (!pack_quant_r && is_nan(pack_lanes_r[column][FP32_W-2:0])) record_nan = 1'b1;
        end
      end
    end
  end

  assign push = pack_valid_r && pack_push_r;
  assign o_push = push;
  assign o_nan = pack_valid_r && record_nan;
  assign o_nan_context = pack_context_r;

  // Store buffer
  //
  // The head record is the RAM's read data, which stays until the next read.
  // The next read goes out in the cycle that the port takes the head, so the
  // port's ready reaches only the read enable and the read pointer. The
  // pointers carry a lap bit, and their difference counts the records still
  // in the RAM without a counter on that path.
  logic [PTR_W:0] write_ptr_r;
  logic [PTR_W:0] read_ptr_r;
  logic [PTR_W:0] waiting;
  logic head_valid_r;
  logic read_issue;
  logic take;
  logic [RECORD_W-1:0] read_data;
  record_t head;

  assign take = head_valid_r && i_head_take;
  assign waiting = write_ptr_r - read_ptr_r;
  assign read_issue = write_ptr_r != read_ptr_r && (take || !head_valid_r);

  fnp_ram_1r1w #(
      .WORDS(STORE_SLOTS),
      .WIDTH(RECORD_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_ren  (read_issue),
      .i_raddr(read_ptr_r[PTR_W-1:0]),
      .o_rdata(read_data),
      .i_wen  (push),
      .i_waddr(write_ptr_r[PTR_W-1:0]),
      .i_wdata(record)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      write_ptr_r  <= '0;
      read_ptr_r   <= '0;
      head_valid_r <= 1'b0;
    end else begin
      if (push) write_ptr_r <= write_ptr_r + (PTR_W + 1)'(1);
      if (read_issue) read_ptr_r <= read_ptr_r + (PTR_W + 1)'(1);
      if (read_issue) begin
        head_valid_r <= 1'b1;
      end else if (take) begin
        head_valid_r <= 1'b0;
      end
    end
  end

  assign head = record_t'(read_data);
  assign o_head_valid = head_valid_r;
  assign o_head_context = head.command;
  assign o_head_addr = head.addr;
  assign o_head_en = head.en;
  assign o_head_data = head.data;
  assign o_count = STORE_COUNT_W'(waiting) + STORE_COUNT_W'(head_valid_r);

`ifndef SYNTHESIS
  // Checks
  //
  // A reset of one cycle has ended by the time the properties sample, so the
  // ones that span cycles also wait out the first cycle after a reset
  logic started_r;

  always_ff @(posedge i_clk) begin
    started_r <= i_rst_n;
  end

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(o_count) <= STORE_SLOTS)
  else $error("fnp_vpu_store: more records than the buffer holds");

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> int'(o_count) < STORE_SLOTS)
  else $error("fnp_vpu_store: record pushed into a full buffer");

  a_head_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !started_r || i_flush)
      o_head_valid && !i_head_take |=> o_head_valid && $stable(
      {o_head_addr, o_head_en}
  ))
  else $error("fnp_vpu_store: head record changed before it was taken");

  // The passes of a beat reach an output's assembly in order, from one
  // command, and none is missing when the last pass comes
  if (PASSES > 1) begin : g_assembly_checks
    logic [OUTPUTS-1:0][PASSES-2:0] gathered_r;
    vpu_context_t [OUTPUTS-1:0] gathered_context_r;
    logic gather;
    logic [PASSES-2:0] expected;
    logic in_order;

    assign gather = i_fire && !scale_store;

    always_comb begin
      expected = '0;
      for (int pass = 0; pass < PASSES - 1; pass++) expected[pass] = pass < int'(i_pass);
    end

    always_comb begin
      in_order = 1'b1;
      for (int out = 0; out < OUTPUTS; out++) begin
        if (gather && int'(out_index) == out) begin
          in_order = gathered_r[out] == expected
              && (i_pass == '0 || gathered_context_r[out] == i_fire_context);
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) begin
        gathered_r <= '0;
      end else begin
        for (int out = 0; out < OUTPUTS; out++) begin
          if (gather && int'(out_index) == out) begin
            gathered_r[out] <= last_pass ? '0 : expected | (PASSES - 1)'(1) << i_pass;
            gathered_context_r[out] <= i_fire_context;
          end
        end
      end
    end

    a_passes_gathered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) gather |-> in_order)
    else $error("fnp_vpu_store: pass %0d of output %0d stored out of turn", i_pass, out_index);
  end
`endif

endmodule
