// APB4 requester that runs a case's apb.txt script, and owns reset
module fnp_tb_apb_driver
  import fnp_pkg::*;
#(
    parameter int unsigned FIRST_RESET_CYCLES = 16
) (
    input logic i_clk,
    input logic i_start,

    output logic o_rst_n,

    // APB requester
    output logic [APB_ADDR_W-1:0] o_paddr,
    output logic                  o_psel,
    output logic                  o_penable,
    output logic                  o_pwrite,
    output logic [APB_DATA_W-1:0] o_pwdata,
    output logic [           3:0] o_pstrb,
    output logic [           2:0] o_pprot,
    input  logic [APB_DATA_W-1:0] i_prdata,
    input  logic                  i_pready,
    input  logic                  i_pslverr,
    input  logic                  i_irq,

    // AXI bursts in flight, as the memory counts them
    input int unsigned i_reads_outstanding,
    input int unsigned i_writes_outstanding,

    // Memory controls
    output logic             o_inject_valid,
    output logic             o_inject_clear,
    output dram_addr_t       o_inject_first,
    output dram_addr_t       o_inject_last,
    output logic       [1:0] o_inject_resp,
    output logic             o_inject_write,
    output logic             o_inject_hold,
    output logic             o_abort_active,

    // The memory's held response, its release and its handshake
    input  logic i_held,
    output logic o_release,
    input  logic i_held_handshake,

    // State that an ABORTWHEN promised for its abort write, held until that write ends
    output logic                         o_abort_armed,
    output int unsigned                  o_abort_reads,
    output int unsigned                  o_abort_writes,
    output logic        [APB_ADDR_W-1:0] o_abort_counter,
    output logic        [APB_DATA_W-1:0] o_abort_minimum,

    // An ABORTAT in progress and the distance it asked for, for the check at the write
    output logic o_abort_timed,
    output int   o_abort_offset,

    output logic o_done
);

  localparam logic [APB_ADDR_W-1:0] CTRL_OFFSET = 12'h008;
  localparam int unsigned CTRL_ENABLE = 0;
  localparam int unsigned CTRL_ABORT = 1;
  localparam int unsigned ACCESS_TIMEOUT = 16;

  logic enabled;
  int line_number;
  string script;

  // Responses are sampled before the edge, so the driver never races the completer
  clocking sample @(posedge i_clk);
    input i_prdata;
    input i_pready;
    input i_pslverr;
    input i_irq;
    input i_reads_outstanding;
    input i_writes_outstanding;
    input i_held;
    input i_held_handshake;
  endclocking

  function automatic string where();
    return $sformatf("%s:%0d", script, line_number);
  endfunction

  // One transfer, setup phase in the current cycle. Returns after the edge
  // that ends the access phase.
  task automatic apb_access(input logic write, input logic [APB_ADDR_W-1:0] address,
                            input logic [APB_DATA_W-1:0] data, output logic [APB_DATA_W-1:0] rdata,
                            output logic error);
    int waited;
    o_psel <= 1'b1;
    o_penable <= 1'b0;
    o_pwrite <= write;
    o_paddr <= address;
    o_pwdata <= write ? data : '0;
    o_pstrb <= write ? 4'hF : 4'h0;
    @(sample);
    o_penable <= 1'b1;
    waited = 0;
    do begin
      @(sample);
      waited++;
    end while (sample.i_pready !== 1'b1 && waited < ACCESS_TIMEOUT);
    if (sample.i_pready !== 1'b1) begin
      fnp_tb_pkg::tb_error($sformatf("%s: PREADY never came", where()));
    end
    rdata = sample.i_prdata;
    error = sample.i_pslverr;
    o_penable <= 1'b0;

    // Track enable and abort for the memory's abort checks
    if (write && address == CTRL_OFFSET && !error) begin
      if (data[CTRL_ABORT] && enabled) o_abort_active <= 1'b1;
      if (!data[CTRL_ABORT]) o_abort_active <= 1'b0;
      enabled = data[CTRL_ENABLE];
    end
  endtask

  // The select stays high between back-to-back transfers and drops before
  // any other command. Two writes of o_psel in one time step are avoided
  // because their order is not kept by every simulator.
  task automatic apb_release();
    o_psel <= 1'b0;
    o_penable <= 1'b0;
    o_pwrite <= 1'b0;
  endtask

  task automatic run_reset(input int unsigned cycles);
    o_rst_n <= 1'b0;
    o_abort_active <= 1'b0;
    enabled = 1'b0;
    repeat (cycles) @(sample);
    o_rst_n <= 1'b1;
  endtask

  // Both halves of a 64-bit counter, LO and then HI
  task automatic read_counter(input logic [APB_ADDR_W-1:0] offset, input string label,
                              output logic [63:0] value);
    logic [APB_DATA_W-1:0] rdata;
    logic error;
    logic error_seen;
    apb_access(1'b0, offset, '0, rdata, error);
    value[31:0] = rdata;
    error_seen  = error || $isunknown(rdata);
    apb_access(1'b0, offset + APB_ADDR_W'(4), '0, rdata, error);
    value[63:32] = rdata;
    if (error_seen || error || $isunknown(rdata)) begin
      fnp_tb_pkg::tb_error(
          $sformatf(
          "%s: 64-bit read at %03h for %s gave %016h with an error", where(), offset, label, value
          ));
    end
  endtask

  // Abort from an observed state. The AXI counts can fall by one a cycle each, and
  // the abort write takes effect two edges after the decision, so the wait asks for
  // ABORT_MARGIN more bursts than the testbench checks at the write. A stamp (a
  // counter read and printed just before the abort write) takes STAMP_CYCLES more,
  // so the counts are looked at again after it and the wait goes on if they fell.
  localparam int unsigned ABORT_MARGIN = 2;
  localparam longint unsigned STAMP_CYCLES = 4;

  function automatic int unsigned with_margin(input int unsigned count);
    return (count == 0) ? 0 : count + ABORT_MARGIN;
  endfunction

  task automatic abort_when(input int unsigned reads, input int unsigned writes,
                            input logic [APB_ADDR_W-1:0] counter,
                            input logic [APB_DATA_W-1:0] minimum, input longint unsigned timeout,
                            input logic [APB_ADDR_W-1:0] stamp, input string label);
    longint unsigned cycles;
    logic [APB_DATA_W-1:0] value;
    logic [APB_DATA_W-1:0] previous;
    logic [APB_DATA_W-1:0] rdata;
    logic [63:0] stamp_value;
    logic have_previous;
    logic error;
    bit seen;
    o_abort_armed   <= 1'b1;
    o_abort_reads   <= reads;
    o_abort_writes  <= writes;
    o_abort_counter <= counter;
    o_abort_minimum <= minimum;
    cycles = 0;
    previous = '0;
    have_previous = 1'b0;
    seen = 0;
    while (!seen && cycles < timeout) begin
      if (counter != '0) begin
        apb_access(1'b0, counter, '0, value, error);
        cycles += 2;
        seen = !error && !$isunknown(value) && have_previous && value != previous &&
            value >= minimum;
        previous = value;
        have_previous = !error && !$isunknown(value);
      end else begin
        @(sample);
        cycles++;
        seen = 1;
      end
      seen = seen && sample.i_reads_outstanding >= with_margin(reads) &&
          sample.i_writes_outstanding >= with_margin(writes);
      if (seen && stamp != '0) begin
        read_counter(stamp, label, stamp_value);
        cycles += STAMP_CYCLES;
        seen = sample.i_reads_outstanding >= with_margin(reads) &&
            sample.i_writes_outstanding >= with_margin(writes);
      end
    end
    if (!seen) begin
      fnp_tb_pkg::tb_error($sformatf(
                           "%s: ABORTWHEN state (%0d reads, %0d writes, counter %03h from %0d) not seen in %0d cycles",
                           where(),
                           reads,
                           writes,
                           counter,
                           minimum,
                           timeout
                           ));
    end else if (stamp != '0) begin
      $display("METRIC %s %0d", label, stamp_value);
    end
    apb_access(1'b1, CTRL_OFFSET, APB_DATA_W'((1 << CTRL_ENABLE) | (1 << CTRL_ABORT)), rdata,
               error);
    if (error) fnp_tb_pkg::tb_error($sformatf("%s: abort write answered PSLVERR", where()));
    o_abort_armed <= 1'b0;
  endtask

  // Abort against the memory's held response. The access phase of the CTRL write comes
  // offset cycles after the cycle in which the response is accepted, or -offset cycles
  // before it. From offset 2 on the driver waits for the handshake itself. Offsets 0 and
  // 1 start the write before the handshake can be seen, so the response is released at
  // the distance that puts it there when the block takes it at once. The testbench
  // checks the distance that came out.
  localparam int unsigned RELEASE_LEAD = 2;

  logic held_handshake_seen;

  always @(posedge i_clk) begin
    if (!o_abort_timed) held_handshake_seen <= 1'b0;
    else if (i_held_handshake) held_handshake_seen <= 1'b1;
  end

  task automatic abort_write();
    logic [APB_DATA_W-1:0] rdata;
    logic error;
    apb_access(1'b1, CTRL_OFFSET, APB_DATA_W'((1 << CTRL_ENABLE) | (1 << CTRL_ABORT)), rdata,
               error);
    if (error) fnp_tb_pkg::tb_error($sformatf("%s: abort write answered PSLVERR", where()));
  endtask

  task automatic abort_at(input int offset, input longint unsigned timeout);
    longint unsigned cycles;
    o_abort_timed  <= 1'b1;
    o_abort_offset <= offset;
    cycles = 0;
    while (sample.i_held !== 1'b1 && cycles < timeout) begin
      @(sample);
      cycles++;
    end
    if (sample.i_held !== 1'b1) begin
      fnp_tb_pkg::tb_error($sformatf("%s: no held response within %0d cycles", where(), timeout));
      o_abort_timed <= 1'b0;
      return;
    end

    if (offset < 0) begin
      abort_write();
      apb_release();
      repeat (-offset - int'(RELEASE_LEAD)) @(sample);
      o_release <= 1'b1;
      @(sample);
      o_release <= 1'b0;
    end else if (offset < int'(RELEASE_LEAD)) begin
      o_release <= 1'b1;
      if (offset == 1) begin
        @(sample);
        o_release <= 1'b0;
      end
      abort_write();
      o_release <= 1'b0;
    end else begin
      o_release <= 1'b1;
      @(sample);
      o_release <= 1'b0;
      cycles = 0;
      while (sample.i_held_handshake !== 1'b1 && cycles < timeout) begin
        @(sample);
        cycles++;
      end
      repeat (offset - int'(RELEASE_LEAD)) @(sample);
      abort_write();
    end

    // The response may still be on its way when the write was placed ahead of it
    cycles = 0;
    while (!held_handshake_seen && cycles < timeout) begin
      apb_release();
      @(sample);
      cycles++;
    end
    if (!held_handshake_seen) begin
      fnp_tb_pkg::tb_error($sformatf(
                           "%s: held response not accepted within %0d cycles", where(), timeout));
    end
    o_abort_timed <= 1'b0;
  endtask

  // Reset from an observed state: once two reads in a row of a counter's LO register
  // show growth and a value of at least minimum, i_rst_n goes low offset + 1 cycles after
  // the access phase of the second read, for the given number of cycles
  task automatic reset_when(input logic [APB_ADDR_W-1:0] counter,
                            input logic [APB_DATA_W-1:0] minimum, input int unsigned offset,
                            input int unsigned cycles, input longint unsigned timeout);
    longint unsigned waited;
    logic [APB_DATA_W-1:0] value;
    logic [APB_DATA_W-1:0] previous;
    logic have_previous;
    logic error;
    bit seen;
    waited = 0;
    have_previous = 1'b0;
    previous = '0;
    seen = 0;
    while (!seen && waited < timeout) begin
      apb_access(1'b0, counter, '0, value, error);
      waited += 2;
      seen = !error && !$isunknown(value) && have_previous && value != previous && value >= minimum;
      previous = value;
      have_previous = !error && !$isunknown(value);
    end
    apb_release();
    if (!seen) begin
      fnp_tb_pkg::tb_error($sformatf(
                           "%s: RESETWHEN counter %03h not seen growing to %0d in %0d cycles",
                           where(),
                           counter,
                           minimum,
                           timeout
                           ));
      return;
    end
    repeat (offset) @(sample);
    $display("Reset of %0d cycles at %0t, %0d cycles after counter %03h read %0d", cycles, $time,
             offset + 1, counter, value);
    run_reset(cycles);
  endtask

  task automatic run_script();
    int file;
    string line;
    string keyword;
    string text;
    logic [63:0] arg0;
    logic [63:0] arg1;
    logic [63:0] arg2;
    logic [63:0] arg3;
    logic [63:0] arg4;
    logic [63:0] arg5;
    int offset;
    string direction;
    int fields;
    logic [APB_DATA_W-1:0] rdata;
    logic error;
    longint unsigned cycles;
    logic [63:0] counter;
    bit stop;

    file = $fopen(script, "r");
    if (file == 0) begin
      fnp_tb_pkg::tb_error($sformatf("cannot open %s", script));
      return;
    end
    line_number = 0;
    stop = 0;
    while (!stop && fnp_tb_pkg::next_line(
        file, line_number, line
    )) begin
      void'($sscanf(line, "%s", keyword));
      if (!(keyword inside {"W", "WE", "R", "RE", "POLL", "PRINT", "PRINT64"})) apb_release();

      case (keyword)
        "W", "WE": begin
          fields = $sscanf(line, "%s %h %h", keyword, arg0, arg1);
          if (fields != 3) begin
            fnp_tb_pkg::tb_error($sformatf("%s: bad line '%s'", where(), line));
            continue;
          end
          apb_access(1'b1, arg0[APB_ADDR_W-1:0], arg1[APB_DATA_W-1:0], rdata, error);
          if (error != (keyword == "WE")) begin
            fnp_tb_pkg::tb_error($sformatf(
                                 "%s: write %03h <- %08h answered PSLVERR=%0b",
                                 where(),
                                 arg0[APB_ADDR_W-1:0],
                                 arg1[APB_DATA_W-1:0],
                                 error
                                 ));
          end
        end

        "R": begin
          fields = $sscanf(line, "%s %h %h %h", keyword, arg0, arg1, arg2);
          if (fields != 4) begin
            fnp_tb_pkg::tb_error($sformatf("%s: bad line '%s'", where(), line));
            continue;
          end
          apb_access(1'b0, arg0[APB_ADDR_W-1:0], '0, rdata, error);
          if (error || $isunknown(
                  rdata
              ) || (rdata & arg2[APB_DATA_W-1:0]) != arg1[APB_DATA_W-1:0]) begin
            fnp_tb_pkg::tb_error($sformatf(
                                 "%s: read %03h expected %08h mask %08h, seen %08h PSLVERR=%0b",
                                 where(),
                                 arg0[APB_ADDR_W-1:0],
                                 arg1[APB_DATA_W-1:0],
                                 arg2[APB_DATA_W-1:0],
                                 rdata,
                                 error
                                 ));
          end
        end

        "RE": begin
          fields = $sscanf(line, "%s %h", keyword, arg0);
          if (fields != 2) begin
            fnp_tb_pkg::tb_error($sformatf("%s: bad line '%s'", where(), line));
            continue;
          end
          apb_access(1'b0, arg0[APB_ADDR_W-1:0], '0, rdata, error);
          if (!error) begin
            fnp_tb_pkg::tb_error($sformatf(
                                 "%s: read %03h expected PSLVERR, seen data %08h",
                                 where(),
                                 arg0[APB_ADDR_W-1:0],
                                 rdata
                                 ));
          end
        end

        "POLL": begin
          fields = $sscanf(line, "%s %h %h %h %h", keyword, arg0, arg1, arg2, arg3);
          if (fields != 5) begin
            fnp_tb_pkg::tb_error($sformatf("%s: bad line '%s'", where(), line));
            continue;
          end
          cycles = 0;
          forever begin
            apb_access(1'b0, arg0[APB_ADDR_W-1:0], '0, rdata, error);
            cycles += 2;
            if (!error && (rdata & arg1[APB_DATA_W-1:0]) == arg2[APB_DATA_W-1:0]) break;
            if (cycles >= arg3) begin
              fnp_tb_pkg::tb_error($sformatf(
                                   "%s: POLL %03h mask %08h for %08h gave up after %0d cycles, last %08h PSLVERR=%0b",
                                   where(),
                                   arg0[APB_ADDR_W-1:0],
                                   arg1[APB_DATA_W-1:0],
                                   arg2[APB_DATA_W-1:0],
                                   cycles,
                                   rdata,
                                   error
                                   ));
              break;
            end
          end
        end

        // Counter reads for the performance checks, printed as METRIC lines
        "PRINT": begin
          fields = $sscanf(line, "%s %h %s", keyword, arg0, text);
          if (fields != 3) begin
            fnp_tb_pkg::tb_error($sformatf("%s: bad line '%s'", where(), line));
            continue;
          end
          apb_access(1'b0, arg0[APB_ADDR_W-1:0], '0, rdata, error);
          if (error || $isunknown(rdata)) begin
            fnp_tb_pkg::tb_error($sformatf(
                                 "%s: read %03h for %s gave %08h PSLVERR=%0b",
                                 where(),
                                 arg0[APB_ADDR_W-1:0],
                                 text,
                                 rdata,
                                 error
                                 ));
          end
          $display("METRIC %s %0d", text, rdata);
        end

        "PRINT64": begin
          fields = $sscanf(line, "%s %h %s", keyword, arg0, text);
          if (fields != 3) begin
            fnp_tb_pkg::tb_error($sformatf("%s: bad line '%s'", where(), line));
            continue;
          end
          read_counter(arg0[APB_ADDR_W-1:0], text, counter);
          $display("METRIC %s %0d", text, counter);
        end

        "WAITIRQ": begin
          fields = $sscanf(line, "%s %h", keyword, arg0);
          if (fields != 2) begin
            fnp_tb_pkg::tb_error($sformatf("%s: bad line '%s'", where(), line));
            continue;
          end
          cycles = 0;
          while (sample.i_irq !== 1'b1 && cycles < arg0) begin
            @(sample);
            cycles++;
          end
          if (sample.i_irq !== 1'b1) begin
            fnp_tb_pkg::tb_error($sformatf("%s: no interrupt within %0d cycles", where(), arg0));
          end
        end

        "IDLE": begin
          fields = $sscanf(line, "%s %h", keyword, arg0);
          if (fields != 2) begin
            fnp_tb_pkg::tb_error($sformatf("%s: bad line '%s'", where(), line));
            continue;
          end
          repeat (int'(arg0)) @(sample);
        end

        "RESET": begin
          fields = $sscanf(line, "%s %h", keyword, arg0);
          if (fields != 2 || arg0 == 0) begin
            fnp_tb_pkg::tb_error($sformatf("%s: bad line '%s'", where(), line));
            continue;
          end
          run_reset(int'(arg0));
        end

        "ERRINJ": begin
          fields = $sscanf(line, "%s %h %h %h %s", keyword, arg0, arg1, arg2, direction);
          if (fields != 5 || !(arg2 inside {2, 3}) || !(direction inside {"R", "W"})) begin
            fnp_tb_pkg::tb_error($sformatf("%s: bad line '%s'", where(), line));
            continue;
          end
          o_inject_valid <= 1'b1;
          o_inject_first <= arg0[AXI_ADDR_W-1:0];
          o_inject_last  <= arg1[AXI_ADDR_W-1:0];
          o_inject_resp  <= arg2[1:0];
          o_inject_write <= (direction == "W");
          @(sample);
          o_inject_valid <= 1'b0;
        end

        // Like ERRINJ, but beat by beat on reads, and the first response it answers waits
        // at the port until an ABORTAT releases it
        "ERRHOLD": begin
          fields = $sscanf(line, "%s %h %h %h %s", keyword, arg0, arg1, arg2, direction);
          if (fields != 5 || !(arg2 inside {2, 3}) || !(direction inside {"R", "W"})) begin
            fnp_tb_pkg::tb_error($sformatf("%s: bad line '%s'", where(), line));
            continue;
          end
          o_inject_valid <= 1'b1;
          o_inject_hold  <= 1'b1;
          o_inject_first <= arg0[AXI_ADDR_W-1:0];
          o_inject_last  <= arg1[AXI_ADDR_W-1:0];
          o_inject_resp  <= arg2[1:0];
          o_inject_write <= (direction == "W");
          @(sample);
          o_inject_valid <= 1'b0;
          o_inject_hold  <= 1'b0;
        end

        // The offset is signed decimal, the timeout hex
        "ABORTAT": begin
          fields = $sscanf(line, "%s %d %h", keyword, offset, arg0);
          if (fields != 3 || arg0 == 0 || (offset < 0 && -offset < int'(RELEASE_LEAD))) begin
            fnp_tb_pkg::tb_error($sformatf("%s: bad line '%s'", where(), line));
            continue;
          end
          abort_at(offset, arg0);
        end

        "RESETWHEN": begin
          fields = $sscanf(line, "%s %h %h %h %h %h", keyword, arg0, arg1, arg2, arg3, arg4);
          if (fields != 6 || arg0 == 0 || arg3 == 0 || arg4 == 0) begin
            fnp_tb_pkg::tb_error($sformatf("%s: bad line '%s'", where(), line));
            continue;
          end
          reset_when(arg0[APB_ADDR_W-1:0], arg1[APB_DATA_W-1:0], int'(arg2), int'(arg3), arg4);
        end

        "ERRCLR": begin
          o_inject_clear <= 1'b1;
          @(sample);
          o_inject_clear <= 1'b0;
        end

        "ABORTWHEN": begin
          fields = $sscanf(line, "%s %h %h %h %h %h", keyword, arg0, arg1, arg2, arg3, arg4);
          if (fields != 6 || arg4 == 0) begin
            fnp_tb_pkg::tb_error($sformatf("%s: bad line '%s'", where(), line));
            continue;
          end
          abort_when(int'(arg0), int'(arg1), arg2[APB_ADDR_W-1:0], arg3[APB_DATA_W-1:0], arg4, '0,
                     "");
        end

        // The stamp needs a state at the ports alone, because a watched counter
        // must be read right before the abort write
        "ABORTSTAMP": begin
          fields = $sscanf(line, "%s %h %h %h %h %h %h %s", keyword, arg0, arg1, arg2, arg3, arg4,
                           arg5, text);
          if (fields != 8 || arg4 == 0 || arg5 == 0 || arg2 != 0) begin
            fnp_tb_pkg::tb_error($sformatf("%s: bad line '%s'", where(), line));
            continue;
          end
          abort_when(int'(arg0), int'(arg1), arg2[APB_ADDR_W-1:0], arg3[APB_DATA_W-1:0], arg4,
                     arg5[APB_ADDR_W-1:0], text);
        end

        "MARK": begin
          text = (line.len() > 5) ? line.substr(5, line.len() - 1) : "";
          $display("MARK %0t: %s", $time, text);
        end

        "END": stop = 1;

        default: fnp_tb_pkg::tb_error($sformatf("%s: unknown command '%s'", where(), line));
      endcase
    end
    apb_release();
    if (!stop) fnp_tb_pkg::tb_error($sformatf("%s: script ends without END", script));
    $fclose(file);
  endtask

  initial begin
    o_rst_n = 1'b0;
    o_psel = 1'b0;
    o_penable = 1'b0;
    o_pwrite = 1'b0;
    o_paddr = '0;
    o_pwdata = '0;
    o_pstrb = '0;
    o_pprot = '0;
    o_inject_valid = 1'b0;
    o_inject_clear = 1'b0;
    o_inject_first = '0;
    o_inject_last = '0;
    o_inject_resp = '0;
    o_inject_write = 1'b0;
    o_inject_hold = 1'b0;
    o_release = 1'b0;
    o_abort_active = 1'b0;
    o_abort_timed = 1'b0;
    o_abort_offset = 0;
    o_abort_armed = 1'b0;
    o_abort_reads = 0;
    o_abort_writes = 0;
    o_abort_counter = '0;
    o_abort_minimum = '0;
    o_done = 1'b0;
    enabled = 1'b0;

    if (!$value$plusargs("case=%s", script)) script = ".";
    script = {script, "/apb.txt"};

    wait (i_start);
    @(sample);
    run_reset(FIRST_RESET_CYCLES);
    run_script();
    o_done <= 1'b1;
  end

  // Completer protocol as the requester sees it
  a_ready_in_access :
  assert property (@(posedge i_clk) disable iff (!o_rst_n) o_psel && o_penable |-> i_pready)
  else begin
    $error("PREADY low in an access phase");
    fnp_tb_pkg::error_count++;
  end

  a_quiet_outside_access :
  assert property (@(posedge i_clk) disable iff (!o_rst_n)
    !(o_psel && o_penable) |-> !i_pready && !i_pslverr)
  else begin
    $error("PREADY or PSLVERR outside an access phase");
    fnp_tb_pkg::error_count++;
  end

  a_error_reads_zero :
  assert property (@(posedge i_clk) disable iff (!o_rst_n)
    o_psel && o_penable && !o_pwrite && i_pslverr |-> i_prdata == '0)
  else begin
    $error("read answered with PSLVERR returns %08h, not zero", i_prdata);
    fnp_tb_pkg::error_count++;
  end

  a_response_known :
  assert property (@(posedge i_clk) disable iff (!o_rst_n) !$isunknown(
      {i_pready, i_pslverr, i_irq}
  ))
  else begin
    $error("PREADY, PSLVERR or IRQ unknown");
    fnp_tb_pkg::error_count++;
  end

  a_read_data_known :
  assert property (@(posedge i_clk) disable iff (!o_rst_n)
    o_psel && o_penable && !o_pwrite |-> !$isunknown(
      i_prdata
  ))
  else begin
    $error("PRDATA unknown in a read access phase");
    fnp_tb_pkg::error_count++;
  end

endmodule
