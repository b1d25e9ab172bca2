// Commands held by the vector unit, its stores and its reports around an abort
module fnp_tb_vpu_watch (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,
    input logic i_cmd_valid,
    input logic o_cmd_ready,
    input logic o_done,
    input logic o_nan,
    input logic o_vp_valid,
    input logic o_vp_write,
    input logic i_vp_ready
);

  bit active = 0;
  int unsigned need_held = 0;
  int unsigned need_pair = 0;
  int unsigned need_stores = 0;
  int unsigned need_aborts = 0;

  int unsigned held = 0;
  int unsigned most_held = 0;
  int unsigned stores_since_done = 0;
  int unsigned aborts_checked = 0;
  int unsigned nan_reports = 0;
  logic abort_seen = 1'b0;
  longint unsigned cycle = 0;

  // vpu_watch.txt in the case folder switches the monitor on
  initial begin
    string folder;
    string line;
    string key;
    int value;
    int file;
    int line_number;
    if ($value$plusargs("case=%s", folder)) begin
      file = $fopen({folder, "/vpu_watch.txt"}, "r");
      if (file != 0) begin
        active = 1;
        line_number = 0;
        while (fnp_tb_pkg::next_line(
            file, line_number, line
        )) begin
          if ($sscanf(line, "%s %d", key, value) != 2) key = "";
          case (key)
            "abort_held": need_held = value;
            "abort_pair": need_pair = value;
            "abort_stores": need_stores = value;
            "aborts": need_aborts = value;
            default:
            fnp_tb_pkg::tb_error($sformatf("vpu_watch.txt:%0d: bad line '%s'", line_number, line));
          endcase
        end
        $fclose(file);
      end
    end
  end

  // The state every abort must find. A unit that was seen holding two commands
  // since the reset must hold two, which a unit that runs one command at a time
  // never does.
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      held = 0;
      most_held = 0;
      stores_since_done = 0;
      abort_seen <= 1'b0;
    end else if (active) begin
      cycle++;
      abort_seen <= i_abort;
      if (i_abort && !abort_seen) begin
        $display(
            "VPUWATCH cycle %0d: abort with %0d commands held (at most %0d before), %0d stores since the last retirement",
            cycle, held, most_held, stores_since_done);
        if (held < need_held || (need_pair != 0 && most_held >= 2 && held < 2)
            || stores_since_done < need_stores) begin
          fnp_tb_pkg::tb_error($sformatf(
                               "abort found %0d commands held and %0d stores, expected %0d%s and %0d",
                               held,
                               stores_since_done,
                               need_held,
                               (need_pair != 0 && most_held >= 2) ? " (two)" : "",
                               need_stores
                               ));
        end
        aborts_checked++;
        held = 0;
      end
      if (!i_abort) begin
        if (i_cmd_valid && o_cmd_ready) begin
          held++;
          $display("VPUWATCH cycle %0d: command taken, %0d held", cycle, held);
        end
        if (o_done && held > 0) begin
          held--;
          $display("VPUWATCH cycle %0d: command done, %0d held", cycle, held);
        end
        if (held > most_held) most_held = held;
      end
      if (o_done) stores_since_done = 0;
      if (o_vp_valid && i_vp_ready && o_vp_write) begin
        if (stores_since_done == 0) $display("VPUWATCH cycle %0d: first store", cycle);
        stores_since_done++;
      end
      if (o_nan) begin
        nan_reports++;
        $display("VPUWATCH NaN report with %0d commands held", held);
      end
    end
  end

  // Dropped commands report nothing
  a_abort_silent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) active && i_abort |-> !o_done && !o_nan)
  else begin
    $error("vector unit reports done or NaN under abort");
    fnp_tb_pkg::error_count++;
  end

  final begin
    if (active) begin
      $display("VPUWATCH %0d aborts checked of %0d, at most %0d commands held, %0d NaN reports",
               aborts_checked, need_aborts, most_held, nan_reports);
      if (aborts_checked != need_aborts) begin
        $display("ERROR: %0d aborts reached the vector unit, expected %0d", aborts_checked,
                 need_aborts);
      end
    end
  end

endmodule
