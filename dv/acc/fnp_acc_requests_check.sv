// Request checker of fnp_acc, the simulation twin of the acc_requests proof
//
// The counts are those of the proof: drains in, credits back, writebacks
// offered and accepted, and last updates and landed reports by tag. The
// proof stops checking writebacks and landed reports at its first abort. Here
// we restart both counts once the unit is quiet after an abort, so every
// stretch between aborts is checked.
module fnp_acc_requests_check
  import fnp_pkg::*;
#(
    parameter int LANES = MAX_LANES
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                    i_valid,
    input logic        [LANES-1:0] i_present,
    input acc_update_t             i_update,

    input logic o_wb_valid,
    input logic i_wb_ready,
    input logic i_wb_done,

    input logic    o_landed,
    input sb_tag_t o_landed_tag,
    input logic    o_wb_credit,

    input logic i_abort,
    input logic o_quiet
);

  localparam int TAGS = 1 << SB_TAG_W;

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

  // A drain writes back only if a present lane falls inside its segments
  logic any_present;
  logic drain_in;
  logic last_in;
  logic accept;

  always_comb begin
    any_present = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      any_present = any_present || (i_present[lane] && kept(lane));
    end
  end

  assign drain_in = i_valid && i_update.drain;
  assign last_in  = i_valid && i_update.last && !i_abort;
  assign accept   = o_wb_valid && i_wb_ready;

  // Counts
  int drains_in;
  int credits_back;
  int writebacks_in;
  int accepted;
  int done;
  int lasts_in[TAGS];
  int landed_out[TAGS];
  logic abort_seen;
  logic abort_r;
  logic quiet_r;
  logic valid_r;
  logic restart;

  assign restart = abort_seen && o_quiet && !i_abort;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drains_in <= 0;
      credits_back <= 0;
      writebacks_in <= 0;
      accepted <= 0;
      done <= 0;
      abort_seen <= 1'b0;
      abort_r <= 1'b0;
      quiet_r <= 1'b1;
      valid_r <= 1'b0;
      for (int tag = 0; tag < TAGS; tag++) begin
        lasts_in[tag]   <= 0;
        landed_out[tag] <= 0;
      end
    end else begin
      drains_in <= drains_in + int'(drain_in);
      credits_back <= credits_back + int'(o_wb_credit);
      accepted <= accepted + int'(accept);
      done <= done + int'(i_wb_done);
      abort_r <= i_abort;
      quiet_r <= o_quiet;
      valid_r <= i_valid;

      // Counts of the dropped stretch start again from what came out
      if (restart) begin
        abort_seen <= 1'b0;
        writebacks_in <= accepted + int'(accept) + int'(drain_in && any_present);
        for (int tag = 0; tag < TAGS; tag++) begin
          lasts_in[tag] <= landed_out[tag] + int'(o_landed && o_landed_tag == sb_tag_t'(tag)) +
              int'(last_in && i_update.tag == sb_tag_t'(tag));
        end
      end else begin
        abort_seen <= abort_seen || i_abort;
        writebacks_in <= writebacks_in + int'(drain_in && any_present);
        if (last_in) begin
          lasts_in[i_update.tag] <= lasts_in[i_update.tag] + 1;
        end
      end
      if (o_landed) begin
        landed_out[o_landed_tag] <= landed_out[o_landed_tag] + 1;
      end
    end
  end

  logic extra_landed;
  logic missing_landed;

  always_comb begin
    extra_landed   = 1'b0;
    missing_landed = 1'b0;
    for (int tag = 0; tag < TAGS; tag++) begin
      extra_landed   = extra_landed || (landed_out[tag] > lasts_in[tag]);
      missing_landed = missing_landed || (landed_out[tag] != lasts_in[tag]);
    end
  end

  // Issue-stage rules that the proof assumes
  a_output_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_update.out_lanes != '0)
  else $error("fnp_acc_requests_check: update with no output lane");

  a_drain_has_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      drain_in |-> drains_in - credits_back < int'(WB_ENTRIES))
  else $error("fnp_acc_requests_check: drain sent with no writeback credit");

  a_one_last_per_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || abort_seen || i_abort)
      i_valid && i_update.last |-> lasts_in[i_update.tag] == landed_out[i_update.tag])
  else $error("fnp_acc_requests_check: second last update of tag %0d in flight", i_update.tag);

  a_done_after_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wb_done |-> done != accepted)
  else $error("fnp_acc_requests_check: writeback done with none accepted");

  // The flag misses an update in its own cycle, so that cycle does not count
  a_abort_until_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      abort_r && !(quiet_r && !valid_r) |-> i_abort)
  else $error("fnp_acc_requests_check: abort released before the unit was quiet");

  // Properties of the acc_requests proof
  a_no_extra_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credits_back <= drains_in)
  else $error("fnp_acc_requests_check: %0d credits for %0d drains", credits_back, drains_in);

  a_no_extra_writeback :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accepted <= writebacks_in)
  else $error("fnp_acc_requests_check: %0d writebacks for %0d drains", accepted, writebacks_in);

  a_credit_at_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_quiet |-> credits_back == drains_in)
  else
    $error(
        "fnp_acc_requests_check: quiet with %0d credits for %0d drains", credits_back, drains_in
    );

  a_writeback_at_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_quiet && !abort_seen |-> accepted == writebacks_in)
  else
    $error(
        "fnp_acc_requests_check: quiet with %0d writebacks for %0d drains", accepted, writebacks_in
    );

  a_no_extra_landed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !extra_landed)
  else $error("fnp_acc_requests_check: a tag landed more often than it had last updates");

  a_landed_at_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_quiet && !abort_seen |-> !missing_landed)
  else $error("fnp_acc_requests_check: quiet with a last update not landed");

endmodule
