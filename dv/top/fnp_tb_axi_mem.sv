// Behavioral AXI4 memory with latency, backpressure, reordering and error injection
module fnp_tb_axi_mem
  import fnp_pkg::*;
#(
    parameter int unsigned MAX_INJECTIONS = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Run settings, stable before the first reset ends
    input int unsigned i_latency,
    input int unsigned i_write_latency,
    input int unsigned i_backpressure,
    input int unsigned i_ooo_mode,
    input int unsigned i_seed,

    // Error injection and abort window from the script
    input logic             i_inject_valid,
    input logic             i_inject_clear,
    input dram_addr_t       i_inject_first,
    input dram_addr_t       i_inject_last,
    input logic       [1:0] i_inject_resp,
    input logic             i_inject_write,
    input logic             i_inject_hold,
    input logic             i_abort_active,

    // A held response: waiting at the port, released by the script, and its handshake
    output logic o_held,
    input  logic i_release,
    output logic o_held_handshake,

    // Write address
    input  logic       [ AXI_ID_W-1:0] i_awid,
    input  dram_addr_t                 i_awaddr,
    input  logic       [AXI_LEN_W-1:0] i_awlen,
    input  logic       [          2:0] i_awsize,
    input  logic       [          1:0] i_awburst,
    input  logic       [          3:0] i_awcache,
    input  logic       [          2:0] i_awprot,
    input  logic                       i_awvalid,
    output logic                       o_awready,

    // Write data
    input  logic [AXI_DATA_W-1:0] i_wdata,
    input  logic [AXI_STRB_W-1:0] i_wstrb,
    input  logic                  i_wlast,
    input  logic                  i_wvalid,
    output logic                  o_wready,

    // Write response
    output logic [AXI_ID_W-1:0] o_bid,
    output logic [         1:0] o_bresp,
    output logic                o_bvalid,
    input  logic                i_bready,

    // Read address
    input  logic       [ AXI_ID_W-1:0] i_arid,
    input  dram_addr_t                 i_araddr,
    input  logic       [AXI_LEN_W-1:0] i_arlen,
    input  logic       [          2:0] i_arsize,
    input  logic       [          1:0] i_arburst,
    input  logic       [          3:0] i_arcache,
    input  logic       [          2:0] i_arprot,
    input  logic                       i_arvalid,
    output logic                       o_arready,

    // Read data
    output logic [  AXI_ID_W-1:0] o_rid,
    output logic [AXI_DATA_W-1:0] o_rdata,
    output logic [           1:0] o_rresp,
    output logic                  o_rlast,
    output logic                  o_rvalid,
    input  logic                  i_rready,

    output int unsigned o_reads_outstanding,
    output int unsigned o_writes_outstanding
);

  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;
  localparam int unsigned BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam logic [2:0] BEAT_SIZE = 3'd5;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_NORMAL = 4'b0011;
  localparam int unsigned PAGE_BYTES = 4096;
  localparam logic [AXI_DATA_W-1:0] ERROR_DATA = {(AXI_DATA_W / 32) {32'hBAD0_BAD0}};

  // Reordering modes
  localparam int unsigned OOO_NONE = 0;
  localparam int unsigned OOO_RANDOM = 1;
  localparam int unsigned OOO_OLDEST_LAST = 2;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    dram_addr_t addr;
    int unsigned beats;
    int unsigned sent;
    longint unsigned ready_cycle;
    logic [1:0] resp;
  } read_burst_t;

  typedef struct {
    dram_addr_t  addr;
    int unsigned beats;
    int unsigned landed;
    logic [1:0]  resp;
    logic        held;
  } write_burst_t;

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic last;
  } write_beat_t;

  typedef struct {
    longint unsigned ready_cycle;
    logic [1:0] resp;
    logic held;
  } write_response_t;

  // Storage, one entry a 32-byte beat
  logic [AXI_DATA_W-1:0] memory[longint unsigned];

  // Transactions in flight
  read_burst_t reads[$];
  write_burst_t write_addresses[$];
  write_beat_t write_beats[$];
  write_response_t write_responses[$];
  int active_read;
  longint unsigned cycle;
  int unsigned random_state;
  logic [AXI_MAX_READS-1:0] read_id_busy;

  // Injected ranges
  int unsigned injection_count;
  dram_addr_t injection_first[MAX_INJECTIONS];
  dram_addr_t injection_last[MAX_INJECTIONS];
  logic [1:0] injection_resp[MAX_INJECTIONS];
  logic injection_write[MAX_INJECTIONS];

  // The held injection answers only the read beats or the write bursts in its range, and
  // the first of them waits at the port until the script releases it. It is used once.
  bit hold_armed;
  dram_addr_t hold_first;
  dram_addr_t hold_last;
  logic [1:0] hold_resp;
  logic hold_write;
  bit hold_released;
  bit held_read;
  bit held_write;

  // Checks that are decided in the process and asserted below
  logic wlast_error;

  // Preload and inspection from the testbench top
  function automatic void load_beat(input longint unsigned address,
                                    input logic [AXI_DATA_W-1:0] data);
    memory[address>>BEAT_SHIFT] = data;
  endfunction

  function automatic logic [7:0] peek_byte(input longint unsigned address);
    longint unsigned beat;
    beat = address >> BEAT_SHIFT;
    if (!memory.exists(beat)) return 8'h00;
    return memory[beat][8*int'(address[BEAT_SHIFT-1:0])+:8];
  endfunction

  function automatic void dump(input string path);
    int file;
    file = $fopen(path, "w");
    if (file == 0) begin
      fnp_tb_pkg::tb_error($sformatf("cannot write %s", path));
      return;
    end
    foreach (memory[beat]) $fdisplay(file, "%010h %064h", beat << BEAT_SHIFT, memory[beat]);
    $fclose(file);
  endfunction

  function automatic int unsigned next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic bit stall();
    return (next_random() % 100) < i_backpressure;
  endfunction

  function automatic logic [1:0] injected_resp(input dram_addr_t first, input dram_addr_t last,
                                               input logic write);
    for (int i = 0; i < injection_count; i++) begin
      if (injection_write[i] == write && first <= injection_last[i]
          && last >= injection_first[i]) begin
        return injection_resp[i];
      end
    end
    return AXI_RESP_OKAY;
  endfunction

  function automatic int pick_read();
    int ready_list[$];
    for (int i = 0; i < reads.size(); i++) begin
      if (reads[i].ready_cycle <= cycle) ready_list.push_back(i);
    end
    if (ready_list.size() == 0) return -1;
    case (i_ooo_mode)
      OOO_RANDOM: return ready_list[next_random()%ready_list.size()];
      OOO_OLDEST_LAST: begin
        // Hold the oldest back while anything else is pending, up to one
        // extra latency, so the requester sees its first burst return last.
        if (ready_list.size() > 1) return ready_list[ready_list.size()-1];
        if (reads.size() > 1 && reads[0].ready_cycle + longint'(i_latency) > cycle && ready_list[0] == 0)
          return -1;
        return ready_list[0];
      end
      default: return ready_list[0];
    endcase
  endfunction

  function automatic void store_beat(input dram_addr_t address, input logic [AXI_DATA_W-1:0] data,
                                     input logic [AXI_STRB_W-1:0] strb);
    longint unsigned beat;
    logic [AXI_DATA_W-1:0] merged;
    beat   = longint'(address) >> BEAT_SHIFT;
    merged = memory.exists(beat) ? memory[beat] : '0;
    for (int i = 0; i < AXI_STRB_W; i++) begin
      if (strb[i]) merged[8*i+:8] = data[8*i+:8];
    end
    memory[beat] = merged;
  endfunction

  // Subordinate
  always @(posedge i_clk) begin
    wlast_error <= 1'b0;

    // Injections belong to the script and survive a reset
    if (i_inject_clear) begin
      injection_count = 0;
      hold_armed = 1'b0;
    end
    if (i_inject_valid && i_inject_hold) begin
      hold_armed = 1'b1;
      hold_first = i_inject_first;
      hold_last  = i_inject_last;
      hold_resp  = i_inject_resp;
      hold_write = i_inject_write;
    end else if (i_inject_valid) begin
      if (injection_count < MAX_INJECTIONS) begin
        injection_first[injection_count] = i_inject_first;
        injection_last[injection_count]  = i_inject_last;
        injection_resp[injection_count]  = i_inject_resp;
        injection_write[injection_count] = i_inject_write;
        injection_count++;
      end else begin
        fnp_tb_pkg::tb_error("too many ERRINJ ranges");
      end
    end

    if (!i_rst_n) begin
      reads.delete();
      write_addresses.delete();
      write_beats.delete();
      write_responses.delete();
      active_read = -1;
      read_id_busy = '0;
      cycle = 0;
      random_state = (i_seed == 0) ? 32'h1234_5678 : i_seed;
      hold_released = 1'b0;
      held_read <= 1'b0;
      held_write <= 1'b0;
      o_held <= 1'b0;
      o_awready <= 1'b0;
      o_wready <= 1'b0;
      o_bvalid <= 1'b0;
      o_bid <= '0;
      o_bresp <= '0;
      o_arready <= 1'b0;
      o_rvalid <= 1'b0;
      o_rid <= '0;
      o_rdata <= '0;
      o_rresp <= '0;
      o_rlast <= 1'b0;
      o_reads_outstanding <= 0;
      o_writes_outstanding <= 0;
    end else begin
      cycle++;
      o_held <= 1'b0;
      // A release counts only while a response is held, so a long pulse does no harm
      if (i_release && o_held) hold_released = 1'b1;

      // Read address accepted
      if (i_arvalid && o_arready) begin
        read_burst_t burst;
        dram_addr_t  last_byte;
        burst.id = i_arid;
        burst.addr = i_araddr;
        burst.beats = int'(i_arlen) + 1;
        burst.sent = 0;
        burst.ready_cycle = cycle + longint'(i_latency);
        if (i_ooo_mode != OOO_NONE) burst.ready_cycle += 64'(next_random() % 32'd64);
        last_byte  = i_araddr + dram_addr_t'(burst.beats * BEAT_BYTES - 1);
        burst.resp = injected_resp(i_araddr, last_byte, 1'b0);
        reads.push_back(burst);
        read_id_busy[i_arid] = 1'b1;
      end

      // Read beat accepted
      if (o_rvalid && i_rready) begin
        reads[active_read].sent++;
        if (reads[active_read].sent == reads[active_read].beats) begin
          read_id_busy[reads[active_read].id] = 1'b0;
          reads.delete(active_read);
          active_read = -1;
        end
      end

      // Write address and data accepted
      if (i_awvalid && o_awready) begin
        write_burst_t burst;
        dram_addr_t   last_byte;
        burst.addr = i_awaddr;
        burst.beats = int'(i_awlen) + 1;
        burst.landed = 0;
        last_byte = i_awaddr + dram_addr_t'(burst.beats * BEAT_BYTES - 1);
        burst.resp = injected_resp(i_awaddr, last_byte, 1'b1);
        burst.held = hold_armed && hold_write && i_awaddr <= hold_last && last_byte >= hold_first;
        if (burst.held) begin
          burst.resp = hold_resp;
          hold_armed = 1'b0;
        end
        write_addresses.push_back(burst);
      end
      if (i_wvalid && o_wready) begin
        write_beat_t beat;
        beat.data = i_wdata;
        beat.strb = i_wstrb;
        beat.last = i_wlast;
        write_beats.push_back(beat);
      end

      // Land write beats whose address has arrived
      while (write_addresses.size() > 0 && write_beats.size() > 0) begin
        write_beat_t beat;
        beat = write_beats.pop_front();
        if (beat.last != (write_addresses[0].landed + 1 == write_addresses[0].beats)) begin
          wlast_error <= 1'b1;
        end
        if (write_addresses[0].resp == AXI_RESP_OKAY) begin
          store_beat(write_addresses[0].addr + dram_addr_t'(write_addresses[0].landed * BEAT_BYTES),
                     beat.data, beat.strb);
        end
        write_addresses[0].landed++;
        if (write_addresses[0].landed == write_addresses[0].beats) begin
          write_response_t response;
          response.ready_cycle = cycle + longint'(i_write_latency);
          response.resp = write_addresses[0].resp;
          response.held = write_addresses[0].held;
          write_responses.push_back(response);
          void'(write_addresses.pop_front());
        end
      end

      // Write response accepted
      if (o_bvalid && i_bready) begin
        void'(write_responses.pop_front());
        o_bvalid   <= 1'b0;
        held_write <= 1'b0;
      end

      // Next read beat. The held beat waits, with the rest of its burst, until released.
      if (!o_rvalid || i_rready) begin
        o_rvalid  <= 1'b0;
        held_read <= 1'b0;
        if (active_read < 0) active_read = pick_read();
        if (active_read >= 0) begin
          read_burst_t       burst;
          dram_addr_t        address;
          logic        [1:0] resp;
          logic              hold;
          burst = reads[active_read];
          address = burst.addr + dram_addr_t'(burst.sent * BEAT_BYTES);
          resp = burst.resp;
          hold = hold_armed && !hold_write && address <= hold_last
              && address + dram_addr_t'(BEAT_BYTES) > hold_first;
          if (hold) resp = hold_resp;
          if (hold && !hold_released) o_held <= 1'b1;
          if ((!hold || hold_released) && !stall()) begin
            if (hold) begin
              hold_armed = 1'b0;
              hold_released = 1'b0;
              held_read <= 1'b1;
            end
            o_rvalid <= 1'b1;
            o_rid <= burst.id;
            o_rresp <= resp;
            o_rlast <= (burst.sent + 1 == burst.beats);
            if (resp != AXI_RESP_OKAY) o_rdata <= ERROR_DATA;
            else if (memory.exists(longint'(address) >> BEAT_SHIFT))
              o_rdata <= memory[longint'(address)>>BEAT_SHIFT];
            else o_rdata <= '0;
          end
        end
      end

      // Next write response, in order on the single write ID. A held one waits until released.
      if (!o_bvalid || i_bready) begin
        if (write_responses.size() > 0 && write_responses[0].ready_cycle <= cycle) begin
          if (write_responses[0].held && !hold_released) begin
            o_held <= 1'b1;
          end else if (!stall()) begin
            if (write_responses[0].held) begin
              hold_released = 1'b0;
              held_write <= 1'b1;
            end
            o_bvalid <= 1'b1;
            o_bid <= '0;
            o_bresp <= write_responses[0].resp;
          end
        end
      end

      // Ready on the request channels
      o_arready <= !stall();
      o_awready <= !stall();
      o_wready <= !stall();

      o_reads_outstanding <= reads.size();
      o_writes_outstanding <= write_addresses.size() + write_responses.size();
    end
  end

  assign o_held_handshake = (o_rvalid && i_rready && held_read) || (o_bvalid && i_bready && held_write);

  // Requester protocol
  int cycles_since_reset;

  fnp_cycles_since_reset u_since_reset (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_cycles(cycles_since_reset)
  );

  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_awvalid && !o_awready ##1 cycles_since_reset >= 1 |-> i_awvalid && $stable(
      {i_awid, i_awaddr, i_awlen, i_awsize, i_awburst, i_awcache, i_awprot}
  ))
  else begin
    $error("AW payload changed or valid dropped before ready");
    fnp_tb_pkg::error_count++;
  end

  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wvalid && !o_wready ##1 cycles_since_reset >= 1 |-> i_wvalid && $stable(
      {i_wdata, i_wstrb, i_wlast}
  ))
  else begin
    $error("W payload changed or valid dropped before ready");
    fnp_tb_pkg::error_count++;
  end

  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_arvalid && !o_arready ##1 cycles_since_reset >= 1 |-> i_arvalid && $stable(
      {i_arid, i_araddr, i_arlen, i_arsize, i_arburst, i_arcache, i_arprot}
  ))
  else begin
    $error("AR payload changed or valid dropped before ready");
    fnp_tb_pkg::error_count++;
  end

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_awvalid, i_wvalid, i_arvalid, i_rready, i_bready}
  ))
  else begin
    $error("AXI valid or ready unknown");
    fnp_tb_pkg::error_count++;
  end

  a_aw_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_awvalid |-> i_awid == '0 && i_awsize == BEAT_SIZE && i_awburst == BURST_INCR
                  && i_awcache == CACHE_NORMAL && i_awprot == '0
                  && i_awlen < AXI_LEN_W'(AXI_WRITE_BURST_MAX)
                  && i_awaddr[BEAT_SHIFT-1:0] == '0 && !$isunknown(
      {i_awaddr, i_awlen}
  ))
  else begin
    $error("AW fields out of range: id %0h addr %0h len %0d size %0d burst %0d cache %0h", i_awid,
           i_awaddr, i_awlen, i_awsize, i_awburst, i_awcache);
    fnp_tb_pkg::error_count++;
  end

  a_ar_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_arvalid |-> i_arsize == BEAT_SIZE && i_arburst == BURST_INCR
                  && i_arcache == CACHE_NORMAL && i_arprot == '0
                  && i_arlen < AXI_LEN_W'(AXI_READ_BURST_MAX)
                  && i_araddr[BEAT_SHIFT-1:0] == '0 && !$isunknown(
      {i_arid, i_araddr, i_arlen}
  ))
  else begin
    $error("AR fields out of range: id %0h addr %0h len %0d size %0d burst %0d cache %0h", i_arid,
           i_araddr, i_arlen, i_arsize, i_arburst, i_arcache);
    fnp_tb_pkg::error_count++;
  end

  a_aw_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_awvalid |-> (32'(i_awaddr[11:0]) + (32'(i_awlen) + 1) * BEAT_BYTES) <= PAGE_BYTES)
  else begin
    $error("AW burst crosses 4 KiB: addr %0h len %0d", i_awaddr, i_awlen);
    fnp_tb_pkg::error_count++;
  end

  a_ar_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_arvalid |-> (32'(i_araddr[11:0]) + (32'(i_arlen) + 1) * BEAT_BYTES) <= PAGE_BYTES)
  else begin
    $error("AR burst crosses 4 KiB: addr %0h len %0d", i_araddr, i_arlen);
    fnp_tb_pkg::error_count++;
  end

  a_w_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wvalid |-> !$isunknown(
      {i_wstrb, i_wlast}
  ))
  else begin
    $error("W strobes or last unknown");
    fnp_tb_pkg::error_count++;
  end

  a_wlast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !wlast_error)
  else begin
    $error("WLAST does not match the burst length");
    fnp_tb_pkg::error_count++;
  end

  // A burst that ends in the same cycle as a new address no longer counts
  a_read_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_arvalid && o_arready |-> o_reads_outstanding < AXI_MAX_READS
                               || (o_rvalid && i_rready && o_rlast))
  else begin
    $error("more than %0d reads outstanding", AXI_MAX_READS);
    fnp_tb_pkg::error_count++;
  end

  a_write_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_awvalid && o_awready |-> o_writes_outstanding < AXI_MAX_WRITES || (o_bvalid && i_bready))
  else begin
    $error("more than %0d writes outstanding", AXI_MAX_WRITES);
    fnp_tb_pkg::error_count++;
  end

  // A read ID may be reissued in the cycle its last beat is accepted
  a_read_id_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_arvalid && o_arready |-> !read_id_busy[i_arid]
                               || (o_rvalid && i_rready && o_rlast && o_rid == i_arid))
  else begin
    $error("read ID %0h reused while outstanding", i_arid);
    fnp_tb_pkg::error_count++;
  end

  // Abort
  a_abort_no_new_ar :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_abort_active && i_arvalid && cycles_since_reset >= 1 |-> $past(
      i_arvalid && !o_arready
  ))
  else begin
    $error("new read address issued after abort");
    fnp_tb_pkg::error_count++;
  end

  a_abort_no_new_aw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_abort_active && i_awvalid && cycles_since_reset >= 1 |-> $past(
      i_awvalid && !o_awready
  ))
  else begin
    $error("new write address issued after abort");
    fnp_tb_pkg::error_count++;
  end

  // A beat already presented before the abort must be held, so only new beats are checked
  a_abort_no_strobes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_abort_active && i_wvalid && i_wstrb != '0 && cycles_since_reset >= 1 |-> $past(
      i_wvalid && !o_wready
  ))
  else begin
    $error("write beat with strobes set after abort");
    fnp_tb_pkg::error_count++;
  end

endmodule
