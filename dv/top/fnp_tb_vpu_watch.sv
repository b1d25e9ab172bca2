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

  // Walk-rule check of streams. Every command the unit takes is listed with its
  // operation, the last stage of its program and whether its operation gathers, and is
  // known by its number in the order taken, which runs on across resets.
  localparam int unsigned CONTEXTS = 8;
  // A command taken this many cycles before the last read of the command started before
  // it counts as seen by the walker. One taken later may or may not be seen, so the
  // check accepts the walker's pick for either view.
  localparam longint unsigned WALK_SEEN = 8;
  bit walk_check = 0;
  int unsigned walk_op[int unsigned];
  int unsigned walk_length[int unsigned];
  bit walk_gathers[int unsigned];
  longint unsigned walk_taken_at[int unsigned];
  bit walk_began[int unsigned];
  bit walk_passed[int unsigned];
  bit walk_full_noted[int unsigned];
  int unsigned walk_taken = 0;
  int unsigned walk_first = 0;
  int walk_last = -1;
  bit walk_read_seen = 0;
  longint unsigned walk_read_at = 0;
  int unsigned walk_checked = 0;
  int unsigned walk_passes = 0;
  int unsigned walk_full = 0;
  int unsigned need_walk_passes = 0;
  int unsigned need_walk_full = 0;

  // vpu_watch.txt in the case folder switches the monitor on
  initial begin
    string folder;
    string line;
    string key;
    int value;
    int command;
    int op;
    int length;
    int gathers;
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
            "abort_held", "abort_pair", "abort_stores", "aborts", "lanes", "walk_passes",
                "walk_full":
            good = $sscanf(line, "%s %d", key, value) == 2;
            "walk": good = $sscanf(line, "%s %d %d %d %d", key, command, op, length, gathers) == 5;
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
            "walk_passes": need_walk_passes = value;
            "walk_full": need_walk_full = value;
            "walk": begin
              walk_check = 1;
              walk_op[command] = op;
              walk_length[command] = length;
              walk_gathers[command] = gathers != 0;
            end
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

  // The walker's pick among the first count waiting commands: the oldest waiting
  // command of the operation it started last, if that operation gathers and no older
  // waiting command has a longer program, and else the oldest waiting one
  function automatic int unsigned walk_pick(input int unsigned waiting[$],
                                            input int unsigned count);
    int unsigned last;
    if (walk_last < 0) return waiting[0];
    last = unsigned'(walk_last);
    if (!walk_gathers[last]) return waiting[0];
    for (int unsigned i = 0; i < count; i++) begin
      if (walk_op[waiting[i]] == walk_op[last]) return waiting[i];
      if (walk_length[waiting[i]] > walk_length[last]) return waiting[0];
    end
    return waiting[0];
  endfunction

  // Start of a listed command against the walk rule, over every view the walker may
  // have had: the commands seen for certain and any of those taken since
  function automatic void walk_start(input int unsigned command);
    int unsigned waiting[$];
    int unsigned seen;
    bit allowed;
    bit waits;
    string names;
    waits = 0;
    names = "";
    for (int unsigned id = walk_first; id < walk_taken; id++) begin
      if (walk_began.exists(id)) continue;
      waiting.push_back(id);
      names = {names, $sformatf(" %0d", id)};
      if (id == command) waits = 1;
    end
    if (!waits) begin
      fnp_tb_pkg::tb_error(
          $sformatf(
          "listed command %0d starts but is not waiting in the unit (waiting:%s)", command, names));
      return;
    end
    seen = 0;
    if (walk_last >= 0 && walk_read_seen) begin
      foreach (waiting[i]) begin
        if (walk_taken_at[waiting[i]] + WALK_SEEN <= walk_read_at) seen = i + 1;
      end
    end
    allowed = 0;
    for (int unsigned count = (seen > 0 ? seen : 1); count <= waiting.size(); count++) begin
      if (walk_pick(waiting, count) == command) allowed = 1;
    end
    walk_checked++;
    if (!allowed) begin
      fnp_tb_pkg::tb_error($sformatf(
                           "listed command %0d starts against the walk rule: waiting%s, %0d seen, last started %0d",
                           command,
                           names,
                           seen,
                           walk_last
                           ));
    end
    if (command != waiting[0]) begin
      walk_passes++;
      foreach (waiting[i]) if (waiting[i] < command) walk_passed[waiting[i]] = 1;
      $display("VPUWATCH cycle %0d: listed command %0d starts ahead of waiting command %0d", cycle,
               command, waiting[0]);
    end
    walk_began[command] = 1;
    walk_last = int'(command);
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
    if (walk_check && walk_op.exists(command)) walk_start(command);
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

  // Eight contexts held while the oldest command waits behind newer ones that started
  function automatic void note_full();
    int unsigned oldest;
    if (held > CONTEXTS) begin
      fnp_tb_pkg::tb_error($sformatf("vector unit holds %0d commands", held));
    end
    if (held != CONTEXTS) return;
    oldest = walk_taken - held;
    if (!walk_passed.exists(oldest) || walk_began.exists(oldest)) return;
    if (walk_full_noted.exists(oldest)) return;
    walk_full_noted[oldest] = 1;
    walk_full++;
    $display("VPUWATCH cycle %0d: eight commands held behind waiting command %0d", cycle, oldest);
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
      dones = 0;
      walk_first = walk_taken;
      walk_last = -1;
      walk_read_seen = 0;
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
        dones = 0;
        walk_first = walk_taken;
        walk_last = -1;
        walk_read_seen = 0;
      end
      if (!i_abort) begin
        if (o_vp_valid && i_vp_ready && !o_vp_write) begin
          note_read();
          walk_read_seen = 1;
          walk_read_at   = cycle;
        end
        if (i_cmd_valid && o_cmd_ready) begin
          held++;
          $display("VPUWATCH cycle %0d: command taken, %0d held", cycle, held);
          if (walk_check) begin
            if (!walk_op.exists(walk_taken)) begin
              fnp_tb_pkg::tb_error(
                  $sformatf("command %0d taken, the case lists %0d", walk_taken, walk_op.num()));
            end
            walk_taken_at[walk_taken] = cycle;
            walk_taken++;
          end
        end
        if (o_done && held > 0) begin
          held--;
          dones++;
          $display("VPUWATCH cycle %0d: command done, %0d held", cycle, held);
        end
        if (held > most_held) most_held = held;
        if (walk_check) note_full();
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
      if (walk_check) begin
        $display(
            "VPUWATCH walk: %0d of %0d listed commands taken, %0d starts checked, %0d passes, %0d waiting commands behind eight held",
            walk_taken, walk_op.num(), walk_checked, walk_passes, walk_full);
        if (walk_taken != walk_op.num() || walk_checked != walk_op.num()) begin
          $display("ERROR: %0d listed commands, %0d taken and %0d started", walk_op.num(),
                   walk_taken, walk_checked);
        end
        if (walk_passes < need_walk_passes || walk_full < need_walk_full) begin
          $display(
              "ERROR: %0d passes and %0d waiting commands behind eight held, expected %0d and %0d",
              walk_passes, walk_full, need_walk_passes, need_walk_full);
        end
      end
    end
  end

endmodule
