// Behavioral AXI memory for the DMA testbench
//
// Every burst is answered LATENCY cycles after its address handshake. Due read
// bursts are returned whole in random order across IDs, or beat by beat in
// random order with interleave set, and every hold_every-th read burst is
// held back hold_cycles cycles more.
// A burst that touches an error window answers SLVERR or DECERR, and a write
// burst with an error changes nothing. With beat_resp a read beat answers for
// its own 32 bytes instead. With hold_errors no read beat or write response
// that carries an error is presented, and errors_held says that one is due.
// Reset drops every transaction.
module tb_dma_axi_mem #(
    parameter int LATENCY = 250
) (
    input logic clk,
    input logic rst_n,

    input  logic [  3:0] awid,
    input  logic [ 39:0] awaddr,
    input  logic [  7:0] awlen,
    input  logic [  2:0] awsize,
    input  logic [  1:0] awburst,
    input  logic [  3:0] awcache,
    input  logic [  2:0] awprot,
    input  logic         awvalid,
    output logic         awready,
    input  logic [255:0] wdata,
    input  logic [ 31:0] wstrb,
    input  logic         wlast,
    input  logic         wvalid,
    output logic         wready,
    output logic [  3:0] bid,
    output logic [  1:0] bresp,
    output logic         bvalid,
    input  logic         bready,
    input  logic [  3:0] arid,
    input  logic [ 39:0] araddr,
    input  logic [  7:0] arlen,
    input  logic [  2:0] arsize,
    input  logic [  1:0] arburst,
    input  logic [  3:0] arcache,
    input  logic [  2:0] arprot,
    input  logic         arvalid,
    output logic         arready,
    output logic [  3:0] rid,
    output logic [255:0] rdata,
    output logic [  1:0] rresp,
    output logic         rlast,
    output logic         rvalid,
    input  logic         rready,

    // Test controls
    input int          stall_percent,
    input bit          interleave,
    input bit          beat_resp,
    input int          hold_every,
    input int          hold_cycles,
    input logic [39:0] slverr_low,
    input logic [39:0] slverr_high,
    input logic [39:0] decerr_low,
    input logic [39:0] decerr_high,
    input bit          hold_errors,

    output bit errors_held,
    output int reads_outstanding,
    output int writes_outstanding,
    output int errors
);

  localparam int BEAT_BYTES = 32;

  typedef struct {
    int          serial;
    logic [3:0]  id;
    logic [39:0] addr;
    int          beats;
    int          beat;
    longint      due;
    logic [1:0]  resp;
  } read_burst_t;

  typedef struct {
    logic [39:0] addr;
    int          beats;
    longint      issued;
  } write_burst_t;

  typedef struct {
    logic [255:0] data;
    logic [31:0]  strb;
    logic         last;
  } write_beat_t;

  typedef struct {
    logic [1:0] resp;
    longint     due;
  } response_t;

  logic [7:0] memory[logic [39:0]];
  read_burst_t reads[$];
  write_burst_t write_bursts[$];
  write_beat_t write_beats[$];
  response_t responses[$];
  longint cycle;
  int read_serial;
  int ar_count;
  int presented_serial;
  int write_count;

  function automatic logic [7:0] read_byte(logic [39:0] addr);
    if (memory.exists(addr)) begin
      return memory[addr];
    end
    return addr[7:0] ^ 8'hA5;
  endfunction

  function automatic logic [1:0] window_resp(logic [39:0] first, int bytes);
    logic [40:0] last;
    last = {1'b0, first} + 41'(bytes);
    if ({1'b0, first} < {1'b0, slverr_high} && {1'b0, slverr_low} < last) begin
      return 2'b10;
    end
    if ({1'b0, first} < {1'b0, decerr_high} && {1'b0, decerr_low} < last) begin
      return 2'b11;
    end
    return 2'b00;
  endfunction

  function automatic bit stall();
    return int'($urandom_range(99)) < stall_percent;
  endfunction

  function automatic logic [1:0] next_beat_resp(read_burst_t burst);
    if (beat_resp) begin
      return window_resp(burst.addr + 40'(BEAT_BYTES * burst.beat), BEAT_BYTES);
    end
    return burst.resp;
  endfunction

  // Image loading and readback for the testbench
  task automatic load_image(string path);
    int fd;
    int count;
    logic [39:0] addr;
    logic [255:0] data;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "TEST FAILED: cannot open %s", path);
    end
    while ($fscanf(
        fd, "%h %d %h", addr, count, data
    ) == 3) begin
      for (int b = 0; b < count; b++) begin
        memory[addr+40'(b)] = data[8*b+:8];
      end
    end
    $fclose(fd);
  endtask

  task automatic check(bit ok, string message);
    if (!ok) begin
      errors++;
      $error("axi memory: %s", message);
    end
  endtask

  // Address channels and handshakes
  always @(posedge clk) begin
    if (!rst_n) begin
      reads.delete();
      write_bursts.delete();
      write_beats.delete();
      responses.delete();
      errors_held <= 1'b0;
      arready <= 1'b0;
      awready <= 1'b0;
      wready <= 1'b0;
      rvalid <= 1'b0;
      bvalid <= 1'b0;
      reads_outstanding <= 0;
      writes_outstanding <= 0;
      presented_serial <= -1;
      write_count = 0;
      cycle = 0;
      read_serial = 0;
      ar_count = 0;
    end else begin
      cycle++;

      // Read address
      if (arvalid && arready) begin
        read_burst_t burst;
        check(
            arlen < 16 && arsize == 3'd5 && arburst == 2'b01 && arcache == 4'b0011 &&
              arprot == 3'b000,
            $sformatf("AR fields len %0d size %0d", arlen, arsize));
        check(araddr[4:0] == 0 && int'(araddr[11:5]) + int'(arlen) < 128, $sformatf(
              "AR at %h len %0d crosses 4 KiB", araddr, arlen));
        foreach (reads[i]) begin
          check(reads[i].id != arid, $sformatf("read ID %0d reused while outstanding", arid));
        end
        check(reads.size() < 16, "more than 16 reads outstanding");
        ar_count++;
        burst.serial = read_serial++;
        burst.id = arid;
        burst.addr = araddr;
        burst.beats = int'(arlen) + 1;
        burst.beat = 0;
        burst.due = cycle + longint'(LATENCY);
        if (hold_every > 0 && ar_count % hold_every == 1) begin
          burst.due += longint'(hold_cycles);
        end
        burst.resp = window_resp(araddr, burst.beats * BEAT_BYTES);
        reads.push_back(burst);
      end

      // Read data: the presented beat moves on, then a due beat is picked
      if (rvalid && rready) begin
        foreach (reads[i]) begin
          if (reads[i].serial == presented_serial) begin
            reads[i].beat++;
            if (reads[i].beat == reads[i].beats) begin
              reads.delete(i);
            end
            break;
          end
        end
      end
      errors_held <= 1'b0;
      if (!rvalid || rready) begin
        int due_bursts[$];
        due_bursts.delete();
        rvalid <= 1'b0;
        foreach (reads[i]) begin
          if (reads[i].due <= cycle) begin
            if (hold_errors && next_beat_resp(reads[i]) != 2'b00) begin
              errors_held <= 1'b1;
            end else begin
              due_bursts.push_back(i);
            end
          end
        end
        if (due_bursts.size() != 0 && !stall()) begin
          int pick;
          pick = due_bursts[$urandom_range(due_bursts.size()-1)];
          // Without interleave, a burst that has started goes on to its end,
          // and waits while its next beat is held
          if (!interleave) begin
            foreach (reads[i]) begin
              if (reads[i].beat != 0) begin
                pick = i;
              end
            end
          end
          if (!hold_errors || next_beat_resp(reads[pick]) == 2'b00) begin
            presented_serial <= reads[pick].serial;
            rvalid <= 1'b1;
            rid <= reads[pick].id;
            rresp <= next_beat_resp(reads[pick]);
            rlast <= (reads[pick].beat == reads[pick].beats - 1);
            for (int b = 0; b < BEAT_BYTES; b++) begin
              rdata[8*b+:8] <= read_byte(reads[pick].addr + 40'(BEAT_BYTES * reads[pick].beat + b));
            end
          end
        end
      end

      // Write address and data
      if (awvalid && awready) begin
        write_burst_t burst;
        check(
            awid == 0 && awlen < 32 && awsize == 3'd5 && awburst == 2'b01 &&
              awcache == 4'b0011 && awprot == 3'b000,
            $sformatf("AW fields id %0d len %0d", awid, awlen));
        check(awaddr[4:0] == 0 && int'(awaddr[11:5]) + int'(awlen) < 128, $sformatf(
              "AW at %h len %0d crosses 4 KiB", awaddr, awlen));
        write_count++;
        check(write_count <= 8, "more than 8 writes outstanding");
        burst.addr   = awaddr;
        burst.beats  = int'(awlen) + 1;
        burst.issued = cycle;
        write_bursts.push_back(burst);
      end
      if (wvalid && wready) begin
        write_beat_t beat;
        beat.data = wdata;
        beat.strb = wstrb;
        beat.last = wlast;
        write_beats.push_back(beat);
      end

      // A burst is applied once its address and all of its beats are in
      while (write_bursts.size() != 0 && write_beats.size() >= write_bursts[0].beats) begin
        write_burst_t burst;
        response_t response;
        logic [1:0] resp;
        burst = write_bursts.pop_front();
        resp  = 2'b00;
        for (int k = 0; k < burst.beats; k++) begin
          check(write_beats[k].last == (k == burst.beats - 1), $sformatf(
                "WLAST %0d on beat %0d of %0d", write_beats[k].last, k, burst.beats));
          for (int b = 0; b < BEAT_BYTES; b++) begin
            if (write_beats[k].strb[b] && resp == 2'b00) begin
              resp = window_resp(burst.addr + 40'(BEAT_BYTES * k + b), 1);
            end
          end
        end
        for (int k = 0; k < burst.beats; k++) begin
          write_beat_t beat;
          beat = write_beats.pop_front();
          for (int b = 0; b < BEAT_BYTES; b++) begin
            if (beat.strb[b] && resp == 2'b00) begin
              memory[burst.addr+40'(BEAT_BYTES*k+b)] = beat.data[8*b+:8];
            end
          end
        end
        response.resp = resp;
        response.due = (burst.issued + longint'(LATENCY) > cycle) ? burst.issued + longint'(LATENCY) :
            cycle + 1;
        responses.push_back(response);
      end

      // Write response
      if (bvalid && bready) begin
        void'(responses.pop_front());
        write_count--;
      end
      if (!bvalid || bready) begin
        bvalid <= 1'b0;
        if (responses.size() != 0 && responses[0].due <= cycle) begin
          if (hold_errors && responses[0].resp != 2'b00) begin
            errors_held <= 1'b1;
          end else if (!stall()) begin
            bvalid <= 1'b1;
            bid <= 4'd0;
            bresp <= responses[0].resp;
          end
        end
      end

      arready <= !stall();
      awready <= !stall();
      wready <= !stall();
      reads_outstanding <= reads.size();
      writes_outstanding <= write_count;
    end
  end

  initial begin
    errors = 0;
  end

endmodule
