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

  typedef logic signed [COUNT_W-1:0] count_t;

  logic rst_n = 1'b0;
  always_ff @(posedge i_clk) rst_n <= 1'b1;

  logic wb_valid;
  logic [WB_WORDS-1:0][UMEM_ADDR_W-1:0] wb_addr;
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

  // Requests not yet answered. Each count is what came in less what came
  // out, which is the difference of the two counts and easier on the solver.
  count_t credits_owed;
  count_t writebacks_owed;
  count_t dones_owed;
  count_t landed_owed[TAGS];
  logic abort_seen;
  logic abort_r;
  logic quiet_r;
  logic [1:0] recent_valid;
  acc_row_t recent_row[2];
  logic drain_in;
  logic last_in;
  logic any_present;

  // Lane x of each drain segment of LANES >> (g + G) lanes, x below the
  // output lanes, within the reduced vector
  function automatic logic kept(input int lane);
    int width_log2;
    int vector_log2;
    width_log2  = $clog2(LANES) - int'(i_update.reduce_log2) - int'(i_update.segments_log2);
    vector_log2 = $clog2(LANES) - int'(i_update.reduce_log2);
    if (width_log2 < 0) width_log2 = 0;
    if (vector_log2 < 0) vector_log2 = 0;
    return ((lane & ((1 << width_log2) - 1)) < int'(i_update.out_lanes))
        && ((lane >> vector_log2) == 0);
  endfunction


  always_comb begin
    any_present = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      any_present = any_present || (i_present[lane] && kept(lane));
    end
  end

  assign drain_in = i_valid && i_update.drain;
  assign last_in  = i_valid && i_update.last && !i_abort;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      credits_owed <= '0;
      writebacks_owed <= '0;
      dones_owed <= '0;
      abort_seen <= 1'b0;
      abort_r <= 1'b0;
      quiet_r <= 1'b1;
      recent_valid <= '0;
      for (int tag = 0; tag < TAGS; tag++) begin
        landed_owed[tag] <= '0;
      end
    end else begin
      credits_owed <= credits_owed + count_t'(drain_in) - count_t'(wb_credit);
      writebacks_owed <= writebacks_owed + count_t'(drain_in && any_present) -
          count_t'(wb_valid && i_wb_ready);
      dones_owed <= dones_owed + count_t'(wb_valid && i_wb_ready) - count_t'(i_wb_done);
      abort_seen <= abort_seen || i_abort;
      abort_r <= i_abort;
      quiet_r <= quiet;
      recent_valid <= {recent_valid[0], i_valid};
      for (int tag = 0; tag < TAGS; tag++) begin
        landed_owed[tag] <= landed_owed[tag] +
            count_t'(last_in && i_update.tag == sb_tag_t'(tag)) -
            count_t'(landed && landed_tag == sb_tag_t'(tag));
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
      assume (int'(i_update.reduce_log2) + int'(i_update.segments_log2) <= $clog2(LANES));
      assume (int'(i_update.lane_offset) * 8 + ((1 << i_update.segments_log2) - 1)
              * (LANES >> (i_update.reduce_log2 + i_update.segments_log2))
              + int'(i_update.out_lanes) <= LANES);
      assume (i_update.out_lanes != '0);
      assume (!(i_valid && recent_valid[0] && recent_row[0] == i_update.row));
      assume (!(i_valid && recent_valid[1] && recent_row[1] == i_update.row));
      assume (!drain_in || int'(credits_owed) < WB_ENTRIES);
      assume (!(i_valid && i_update.last && landed_owed[i_update.tag] != '0));
      assume (!i_wb_done || dones_owed != '0);
      // The flag is registered and misses an update in its own cycle, so
      // the abort is released only after a quiet cycle with no update
      assume (!(abort_r && !(quiet_r && !recent_valid[0])) || i_abort);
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
      extra_landed   = extra_landed || (landed_owed[tag] < 0);
      missing_landed = missing_landed || (landed_owed[tag] != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      a_no_extra_credit : assert (credits_owed >= 0);
      a_no_extra_writeback : assert (writebacks_owed >= 0);
      a_credit_at_quiet : assert (!quiet || credits_owed == '0);
      a_writeback_at_quiet : assert (!quiet || abort_seen || writebacks_owed == '0);
      a_no_extra_landed : assert (!extra_landed);
      a_landed_at_quiet : assert (!quiet || abort_seen || !missing_landed);
    end
  end

endmodule
