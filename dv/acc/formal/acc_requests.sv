// No accumulation request is lost or duplicated. Every draining update ends
// in exactly one credit and, when it has a present lane and no abort drops it,
// in exactly one writeback. Every last update ends in one landed report.
module acc_requests (
    input logic i_clk,
    input logic i_valid,
    input logic [15:0][31:0] i_lanes,
    input logic [15:0] i_present,
    input fnp_pkg::acc_update_t i_update,
    input logic i_wb_ready,
    input logic i_wb_done,
    input logic i_abort
);
  import fnp_pkg::*;

  localparam int LANES = 16;
  localparam int ACC_ROWS = 4;
  localparam int WB_WORDS = LANES / 4;
  localparam int TAGS = 1 << SB_TAG_W;
  localparam int COUNT_W = 8;

  typedef logic [COUNT_W-1:0] count_t;

  logic rst_n = 1'b0;
  always_ff @(posedge i_clk) rst_n <= 1'b1;

  logic wb_valid;
  umem_addr_t wb_addr;
  logic [WB_WORDS-1:0] wb_en;
  logic [WB_WORDS-1:0][UMEM_WORD_W-1:0] wb_data;
  logic landed;
  sb_tag_t landed_tag;
  logic nan;
  sb_tag_t nan_tag;
  logic wb_credit;
  logic quiet;

  fnp_acc #(
      .LANES   (LANES),
      .ACC_ROWS(ACC_ROWS)
  ) u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_valid     (i_valid),
      .i_lanes     (i_lanes),
      .i_present   (i_present),
      .i_update    (i_update),
      .o_wb_valid  (wb_valid),
      .o_wb_addr   (wb_addr),
      .o_wb_en     (wb_en),
      .o_wb_data   (wb_data),
      .i_wb_ready  (i_wb_ready),
      .i_wb_done   (i_wb_done),
      .o_landed    (landed),
      .o_landed_tag(landed_tag),
      .o_nan       (nan),
      .o_nan_tag   (nan_tag),
      .o_wb_credit (wb_credit),
      .i_abort     (i_abort),
      .o_quiet     (quiet)
  );

  // Request and response counts
  count_t drains_in;
  count_t writebacks_in;
  count_t credits_back;
  count_t accepted;
  count_t done;
  count_t lasts_in[TAGS];
  count_t landed_out[TAGS];
  logic abort_seen;
  logic abort_r;
  logic quiet_r;
  logic [1:0] recent_valid;
  acc_row_t recent_row[2];
  logic drain_in;
  logic last_in;
  logic any_present;

  always_comb begin
    any_present = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      any_present = any_present || (i_present[lane] && lane < int'(i_update.out_lanes));
    end
  end

  assign drain_in = i_valid && i_update.drain;
  assign last_in  = i_valid && i_update.last && !i_abort;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      drains_in <= '0;
      writebacks_in <= '0;
      credits_back <= '0;
      accepted <= '0;
      done <= '0;
      abort_seen <= 1'b0;
      abort_r <= 1'b0;
      quiet_r <= 1'b1;
      recent_valid <= '0;
      for (int tag = 0; tag < TAGS; tag++) begin
        lasts_in[tag]   <= '0;
        landed_out[tag] <= '0;
      end
    end else begin
      drains_in <= drains_in + count_t'(drain_in);
      writebacks_in <= writebacks_in + count_t'(drain_in && any_present);
      credits_back <= credits_back + count_t'(wb_credit);
      accepted <= accepted + count_t'(wb_valid && i_wb_ready);
      done <= done + count_t'(i_wb_done);
      abort_seen <= abort_seen || i_abort;
      abort_r <= i_abort;
      quiet_r <= quiet;
      recent_valid <= {recent_valid[0], i_valid};
      if (last_in) begin
        lasts_in[i_update.tag] <= lasts_in[i_update.tag] + 1'b1;
      end
      if (landed) begin
        landed_out[landed_tag] <= landed_out[landed_tag] + 1'b1;
      end
    end
    recent_row[0] <= i_update.row;
    recent_row[1] <= recent_row[0];
  end

  // Issue-stage rules: row gap, lanes inside the row, credits, one last per
  // tag in flight, done only for an accepted writeback, abort held until quiet
  always_comb begin
    if (rst_n) begin
      assume (int'(i_update.row) < ACC_ROWS);
      assume (int'(i_update.lane_offset) * 8 + int'(i_update.out_lanes) <= LANES);
      assume (i_update.out_lanes != '0);
      assume (!(i_valid && recent_valid[0] && recent_row[0] == i_update.row));
      assume (!(i_valid && recent_valid[1] && recent_row[1] == i_update.row));
      assume (!drain_in || int'(drains_in) - int'(credits_back) < WB_ENTRIES);
      assume (!(i_valid && i_update.last && lasts_in[i_update.tag] != landed_out[i_update.tag]));
      assume (!i_wb_done || done != accepted);
      assume (!(abort_r && !quiet_r) || i_abort);
    end else begin
      assume (!i_valid && !i_wb_done && !i_abort);
    end
  end

  logic extra_landed;
  logic missing_landed;

  always_comb begin
    extra_landed   = 1'b0;
    missing_landed = 1'b0;
    for (int tag = 0; tag < TAGS; tag++) begin
      extra_landed   = extra_landed || (int'(landed_out[tag]) > int'(lasts_in[tag]));
      missing_landed = missing_landed || (landed_out[tag] != lasts_in[tag]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      a_no_extra_credit : assert (int'(credits_back) <= int'(drains_in));
      a_no_extra_writeback : assert (int'(accepted) <= int'(writebacks_in));
      a_credit_at_quiet : assert (!quiet || credits_back == drains_in);
      a_writeback_at_quiet : assert (!quiet || abort_seen || accepted == writebacks_in);
      a_no_extra_landed : assert (!extra_landed);
      a_landed_at_quiet : assert (!quiet || abort_seen || !missing_landed);
    end
  end

endmodule
