// Commands held by the vector unit, its stores and its reports around an abort, and the
// order in which it starts the watched commands
module fnp_tb_vpu_watch
  import fnp_pkg::*;
#(
    parameter int unsigned LANES = 32
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_abort,
    input logic             i_cmd_valid,
    input logic             o_cmd_ready,
    input logic             o_done,
    input logic             o_nan,
    input logic             o_vp_valid,
    input logic             o_vp_write,
    input umem_addr_t [7:0] o_vp_addr,
    input logic       [7:0] o_vp_en,
    input logic             i_vp_ready
);

  bit active = 0;
  int unsigned need_held = 0;
  int unsigned need_pair = 0;
  int unsigned need_stores = 0;
  int unsigned need_aborts = 0;
  int unsigned need_lanes = 0;
  int unsigned need_passed = 0;
  int unsigned passed_first = 0;
  int unsigned passed_last = 0;

  int unsigned held = 0;
  int unsigned most_held = 0;
  int unsigned stores_since_done = 0;
  int unsigned aborts_checked = 0;
  int unsigned nan_reports = 0;
  logic abort_seen = 1'b0;
  longint unsigned cycle = 0;

  // Watched commands, each known by the words of the inputs that only it reads. The
  // start positions and done counts go back to zero at every reset and abort.
  int unsigned range_command[$];
  longint unsigned range_first[$];
  longint unsigned range_last[$];
  int unsigned need_rank[int unsigned];
  int unsigned need_dones[int unsigned];
  longint unsigned started[int unsigned];
  bit ever_started[int unsigned];
  int unsigned starts = 0;
  int unsigned dones = 0;

  // vpu_watch.txt in the case folder switches the monitor on
  initial begin
    string folder;
    string line;
    string key;
    int value;
    int command;
    longint unsigned first;
    longint unsigned last;
    bit good;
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
          key = "";
          void'($sscanf(line, "%s", key));
          case (key)
            "abort_held", "abort_pair", "abort_stores", "aborts", "lanes":
            good = $sscanf(line, "%s %d", key, value) == 2;
            "abort_passed": good = $sscanf(line, "%s %d %d %d", key, value, first, last) == 4;
            "read": good = $sscanf(line, "%s %d %h %h", key, command, first, last) == 4;
            "rank", "after": good = $sscanf(line, "%s %d %d", key, command, value) == 3;
            default: good = 0;
          endcase
          if (!good) begin
            fnp_tb_pkg::tb_error($sformatf("vpu_watch.txt:%0d: bad line '%s'", line_number, line));
            continue;
          end
          case (key)
            "abort_held": need_held = value;
            "abort_pair": need_pair = value;
            "abort_stores": need_stores = value;
            "aborts": need_aborts = value;
            "lanes": need_lanes = value;
            "abort_passed": begin
              need_passed  = value;
              passed_first = int'(first);
              passed_last  = int'(last);
            end
            "read": begin
              range_command.push_back(command);
              range_first.push_back(first);
              range_last.push_back(last);
            end
            "rank": need_rank[command] = value;
            default: need_dones[command] = value;
          endcase
        end
        $fclose(file);
        if (need_lanes != 0 && need_lanes != LANES) begin
          fnp_tb_pkg::tb_error(
              $sformatf("vector unit has %0d lanes, the case is written for %0d", LANES, need_lanes
              ));
        end
      end
    end
  end

  // Watched command that reads this word, or -1
  function automatic int owner(input longint unsigned address);
    foreach (range_first[i]) begin
      if (address >= range_first[i] && address <= range_last[i]) return int'(range_command[i]);
    end
    return -1;
  endfunction

  // Watched commands of the batch that started ahead of an older one of the batch
  function automatic int unsigned passed_count();
    int unsigned count;
    count = 0;
    for (int unsigned command = passed_first; command <= passed_last; command++) begin
      if (!started.exists(command)) continue;
      for (int unsigned older = passed_first; older < command; older++) begin
        if (!started.exists(older) || started[older] > started[command]) begin
          count++;
          break;
        end
      end
    end
    return count;
  endfunction

  // The first read of a watched command is its start. A read and a done in the same
  // cycle count the read first, so a command that must wait for a retirement has to
  // read in a later cycle.
  function automatic void note_read();
    int command;
    command = -1;
    for (int word = 0; word < 8; word++) begin
      if (o_vp_en[word]) begin
        command = owner(longint'(o_vp_addr[word]));
        break;
      end
    end
    if (command < 0 || started.exists(command)) return;
    started[command] = cycle;
    ever_started[command] = 1;
    $display("VPUWATCH cycle %0d: command %0d starts, position %0d, %0d done before", cycle,
             command, starts, dones);
    if (need_rank.exists(command) && need_rank[command] != starts) begin
      fnp_tb_pkg::tb_error($sformatf(
                           "watched command %0d started at position %0d, expected %0d",
                           command,
                           starts,
                           need_rank[command]
                           ));
    end
    if (need_dones.exists(command) && dones < need_dones[command]) begin
      fnp_tb_pkg::tb_error($sformatf(
                           "watched command %0d started after %0d commands were done, expected %0d",
                           command,
                           dones,
                           need_dones[command]
                           ));
    end
    starts++;
  endfunction

  // The state every abort must find. A unit that was seen holding two commands
  // since the reset must hold two, which a unit that runs one command at a time
  // never does.
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      held = 0;
      most_held = 0;
      stores_since_done = 0;
      abort_seen <= 1'b0;
      started.delete();
      starts = 0;
      dones  = 0;
    end else if (active) begin
      int unsigned passed;
      cycle++;
      abort_seen <= i_abort;
      if (i_abort && !abort_seen) begin
        passed = passed_count();
        $display(
            "VPUWATCH cycle %0d: abort with %0d commands held (at most %0d before), %0d stores since the last retirement, %0d started ahead of an older one",
            cycle, held, most_held, stores_since_done, passed);
        if (held < need_held || (need_pair != 0 && most_held >= 2 && held < 2)
            || stores_since_done < need_stores || passed < need_passed) begin
          fnp_tb_pkg::tb_error($sformatf(
                               "abort found %0d commands held, %0d stores and %0d started ahead, expected %0d%s, %0d and %0d",
                               held,
                               stores_since_done,
                               passed,
                               need_held,
                               (need_pair != 0 && most_held >= 2) ? " (two)" : "",
                               need_stores,
                               need_passed
                               ));
        end
        aborts_checked++;
        held = 0;
        started.delete();
        starts = 0;
        dones  = 0;
      end
      if (!i_abort) begin
        if (o_vp_valid && i_vp_ready && !o_vp_write) note_read();
        if (i_cmd_valid && o_cmd_ready) begin
          held++;
          $display("VPUWATCH cycle %0d: command taken, %0d held", cycle, held);
        end
        if (o_done && held > 0) begin
          held--;
          dones++;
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
      $display(
          "VPUWATCH %0d aborts checked of %0d, at most %0d commands held, %0d NaN reports, %0d lanes",
          aborts_checked, need_aborts, most_held, nan_reports, LANES);
      if (aborts_checked != need_aborts) begin
        $display("ERROR: %0d aborts reached the vector unit, expected %0d", aborts_checked,
                 need_aborts);
      end
      foreach (need_rank[command]) begin
        if (!ever_started.exists(command)) begin
          $display("ERROR: watched command %0d never started", command);
        end
      end
      foreach (need_dones[command]) begin
        if (!ever_started.exists(command)) begin
          $display("ERROR: watched command %0d never started", command);
        end
      end
    end
  end

endmodule
