// DMA bursts at the AXI port against the cutting rules of DMA_LOAD and DMA_STORE
module fnp_tb_burst_watch
  import fnp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_done,

    input dram_addr_t                  i_awaddr,
    input logic       [ AXI_LEN_W-1:0] i_awlen,
    input logic                        i_awvalid,
    input logic                        i_awready,
    input logic       [AXI_STRB_W-1:0] i_wstrb,
    input logic                        i_wvalid,
    input logic                        i_wready,
    input logic       [  AXI_ID_W-1:0] i_arid,
    input dram_addr_t                  i_araddr,
    input logic       [ AXI_LEN_W-1:0] i_arlen,
    input logic                        i_arvalid,
    input logic                        i_arready,
    input logic       [  AXI_ID_W-1:0] i_rid,
    input logic       [           1:0] i_rresp,
    input logic                        i_rvalid,
    input logic                        i_rready
);

  localparam longint unsigned BEAT_BYTES = AXI_DATA_W / 8;
  localparam longint unsigned READ_BOUNDARY = 512;
  localparam longint unsigned WRITE_BOUNDARY = 1024;
  localparam int unsigned MAX_REPORTED = 20;

  bit active = 0;
  bit exact = 0;
  bit compared = 0;
  longint unsigned ring_first = 0;
  longint unsigned ring_bytes = 0;
  int unsigned expected_count = 0;
  int expected[string];
  int seen[string];
  int unsigned writes_seen = 0;
  int unsigned reads_seen = 0;
  int unsigned fetches_seen = 0;
  int unsigned first_read_error = 0;
  logic [1:0] read_error_seen = 2'b00;
  dram_addr_t read_address[AXI_MAX_READS];

  // Write beats wait for their burst's address, which may come later
  longint unsigned burst_address[$];
  longint unsigned burst_beats[$];
  longint unsigned burst_sent = 0;
  logic [AXI_STRB_W-1:0] beat_strobes[$];

  function automatic string burst_key(input string direction, input longint unsigned address,
                                      input longint unsigned beats);
    return $sformatf("%s %0h %0d", direction, address, beats);
  endfunction

  function automatic string strobe_key(input longint unsigned address,
                                       input logic [AXI_STRB_W-1:0] strobes);
    return $sformatf("S %0h %0h", address, strobes);
  endfunction

  function automatic void expect_entry(input string key);
    if (expected.exists(key)) expected[key]++;
    else expected[key] = 1;
    expected_count++;
  endfunction

  // bursts.txt in the case folder switches the monitor on
  initial begin
    string folder;
    string line;
    string word;
    string direction;
    longint unsigned address;
    longint unsigned beats;
    logic [AXI_STRB_W-1:0] strobes;
    int file;
    int line_number;
    if ($value$plusargs("case=%s", folder)) begin
      file = $fopen({folder, "/bursts.txt"}, "r");
      if (file != 0) begin
        active = 1;
        line_number = 0;
        while (fnp_tb_pkg::next_line(
            file, line_number, line
        )) begin
          void'($sscanf(line, "%s", word));
          if (word == "ring" && $sscanf(line, "%s %h %h", word, address, beats) == 3) begin
            ring_first = address;
            ring_bytes = beats;
          end else if (word == "exact" && $sscanf(line, "%s %d", word, beats) == 2) begin
            exact = (beats != 0);
          end else if (word == "first_read_error" && $sscanf(line, "%s %d", word, beats) == 2) begin
            first_read_error = int'(beats);
          end else if ((word == "R" || word == "W") && $sscanf(
                  line, "%s %h %d", direction, address, beats
              ) == 3) begin
            expect_entry(burst_key(direction, address, beats));
          end else if (word == "S" && $sscanf(line, "%s %h %h", word, address, strobes) == 3) begin
            expect_entry(strobe_key(address, strobes));
          end else begin
            fnp_tb_pkg::tb_error($sformatf("bursts.txt:%0d: bad line '%s'", line_number, line));
          end
        end
        $fclose(file);
      end
    end
  end

  function automatic void note(input string direction, input longint unsigned address,
                               input longint unsigned beats, input longint unsigned boundary);
    string key;
    key = burst_key(direction, address, beats);
    if (seen.exists(key)) seen[key]++;
    else seen[key] = 1;
    if (address % boundary + beats * BEAT_BYTES > boundary) begin
      fnp_tb_pkg::tb_error($sformatf(
                           "%s burst at %0h of %0d beats crosses a %0d-byte boundary",
                           direction,
                           address,
                           beats,
                           boundary
                           ));
    end
  endfunction

  function automatic void note_strobes(input longint unsigned address,
                                       input logic [AXI_STRB_W-1:0] strobes);
    string key;
    if (!exact) return;
    key = strobe_key(address, strobes);
    if (seen.exists(key)) seen[key]++;
    else seen[key] = 1;
  endfunction

  // Bursts as they are accepted, and the strobes of every write beat at its address
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      burst_address.delete();
      burst_beats.delete();
      beat_strobes.delete();
      burst_sent = 0;
    end else if (active) begin
      if (i_awvalid && i_awready) begin
        note("W", longint'(i_awaddr), longint'(i_awlen) + 1, WRITE_BOUNDARY);
        writes_seen++;
        burst_address.push_back(longint'(i_awaddr));
        burst_beats.push_back(longint'(i_awlen) + 1);
      end
      if (i_wvalid && i_wready) beat_strobes.push_back(i_wstrb);
      while (burst_address.size() > 0 && beat_strobes.size() > 0) begin
        note_strobes(burst_address[0] + burst_sent * BEAT_BYTES, beat_strobes.pop_front());
        burst_sent++;
        if (burst_sent == burst_beats[0]) begin
          void'(burst_address.pop_front());
          void'(burst_beats.pop_front());
          burst_sent = 0;
        end
      end
      if (i_rvalid && i_rready && i_rresp != AXI_RESP_OKAY && read_error_seen == 2'b00) begin
        read_error_seen = i_rresp;
        $display("BURSTWATCH first failing read beat in time: response %0d, burst at %0h", i_rresp,
                 read_address[i_rid]);
      end
      if (i_arvalid && i_arready) begin
        read_address[i_arid] = i_araddr;
        if (longint'(i_araddr) >= ring_first && longint'(i_araddr) < ring_first + ring_bytes) begin
          fetches_seen++;
        end else begin
          note("R", longint'(i_araddr), longint'(i_arlen) + 1, READ_BOUNDARY);
          reads_seen++;
        end
      end
    end
  end

  // The script has ended. The testbench judges the errors a few cycles later.
  always @(posedge i_clk) begin
    int unsigned differing;
    if (active && i_done && !compared) begin
      compared  = 1;
      differing = 0;
      if (first_read_error != 0 && int'(read_error_seen) != first_read_error) begin
        fnp_tb_pkg::tb_error($sformatf(
                             "first failing read beat had response %0d, the case needs %0d first",
                             read_error_seen,
                             first_read_error
                             ));
      end
      if (exact) begin
        foreach (expected[key]) begin
          if (!seen.exists(key) || seen[key] != expected[key]) begin
            if (differing < MAX_REPORTED) begin
              $display("Burst %s: expected %0d, seen %0d", key, expected[key], seen.exists(key
                       ) ? seen[key] : 0);
            end
            differing++;
          end
        end
        foreach (seen[key]) begin
          if (!expected.exists(key)) begin
            if (differing < MAX_REPORTED)
              $display("Burst %s: not expected, seen %0d", key, seen[key]);
            differing++;
          end
        end
        if (differing != 0) begin
          fnp_tb_pkg::tb_error(
              $sformatf("%0d DMA bursts or write beats differ from the specification", differing));
        end
      end
      $display("BURSTWATCH %0d write and %0d read bursts, %0d fetches, %0d expected, %0d differ%s",
               writes_seen, reads_seen, fetches_seen, expected_count, differing,
               exact ? "" : " (rules only)");
    end
  end

endmodule
