// Cover points of the accumulation memory input and writeback
module fnp_cover_acc #(
    parameter int LANES = 128,
    parameter int WB_WORDS = LANES / 4,
    parameter int BANK_BITS = fnp_umem_pkg::HASH_BANK_BITS,
    parameter int ROW_BITS = fnp_umem_pkg::HASH_ROW_BITS
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic             i_valid,
    input logic [LANES-1:0] i_present,
    input logic [      1:0] i_op,
    input logic             i_drain,
    input logic             i_drain_fp32,
    input logic [      7:0] i_out_lanes,
    input logic [      2:0] i_segments_log2 = '0,

    input logic                      i_wb_valid = 1'b0,
    input logic                      i_wb_ready = 1'b0,
    input logic [WB_WORDS-1:0][15:0] i_wb_addr = '0,
    input logic [WB_WORDS-1:0]       i_wb_en = '0
);

  localparam logic [1:0] OP_OVERWRITE = 2'd0;
  localparam logic [1:0] OP_ACCUMULATE = 2'd1;

  // Present lanes among the update's output lanes
  logic [LANES-1:0] in_range;
  logic [LANES-1:0] present;
  logic some_present;
  logic padded;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      in_range[lane] = lane < int'(i_out_lanes);
    end
    present = i_present & in_range;
    some_present = present != '0;
    padded = some_present && present != in_range;
  end

  // Update operations
  cover_acc_overwrite :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_op == OP_OVERWRITE && some_present);

  cover_acc_accumulate :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_op == OP_ACCUMULATE && some_present);

  // Drain formats
  cover_drain_bf16 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_drain && !i_drain_fp32 && some_present);

  cover_drain_fp32 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_drain && i_drain_fp32 && some_present);

  // Padded lanes next to present ones in one update
  cover_padded_update_lanes :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && padded);

  // Drain segments
  cover_drain_segments_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_drain && i_segments_log2 == 3'd1 && i_present != '0);

  cover_drain_segments_4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_drain && i_segments_log2 == 3'd2 && i_present != '0);

  cover_drain_segments_8 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_drain && i_segments_log2 == 3'd3 && i_present != '0);

  // Two enabled words of one accepted writeback on one unified-memory bank
  function automatic logic [BANK_BITS-1:0] bank_of(input logic [15:0] addr);
    return BANK_BITS'(fnp_umem_pkg::bank_of(addr, BANK_BITS, ROW_BITS));
  endfunction

  logic wb_same_bank;

  always_comb begin
    wb_same_bank = 1'b0;
    for (int first = 0; first < WB_WORDS; first++) begin
      for (int second = first + 1; second < WB_WORDS; second++) begin
        if (i_wb_en[first] && i_wb_en[second] && bank_of(
                i_wb_addr[first]
            ) == bank_of(
                i_wb_addr[second]
            )) begin
          wb_same_bank = 1'b1;
        end
      end
    end
  end

  cover_writeback_same_bank :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_wb_valid && i_wb_ready && wb_same_bank);

endmodule
