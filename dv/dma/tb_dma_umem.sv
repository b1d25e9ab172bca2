// Behavioral unified memory with the DMA's two-word write and read ports
//
// Writes land WRITE_LATENCY cycles after acceptance and then pulse done, in
// order. Reads return after the read latency of the package, in order.
// Abort drops queued writes, and a write offered during abort is an error.
module tb_dma_umem
  import fnp_pkg::*;
#(
    parameter int WRITE_LATENCY = 2
) (
    input logic clk,
    input logic rst_n,
    input logic abort,

    input  logic                        uw_valid,
    input  logic [1:0][UMEM_ADDR_W-1:0] uw_addr,
    input  logic [1:0]                  uw_en,
    input  logic [1:0][UMEM_WORD_W-1:0] uw_data,
    output logic                        uw_ready,
    output logic                        uw_done,

    input  logic                        ur_valid,
    input  logic [1:0][UMEM_ADDR_W-1:0] ur_addr,
    input  logic [1:0]                  ur_en,
    output logic                        ur_ready,
    output logic                        ur_data_valid,
    output logic [1:0][UMEM_WORD_W-1:0] ur_data,

    input int stall_percent,

    output int errors
);

  typedef struct {
    logic [1:0][UMEM_ADDR_W-1:0] addr;
    logic [1:0]                  en;
    logic [1:0][UMEM_WORD_W-1:0] data;
    longint                      due;
  } access_t;

  logic [UMEM_WORD_W-1:0] words[1 << UMEM_ADDR_W];
  access_t writes[$];
  access_t reads[$];
  longint cycle;
  int writes_landed;

  task automatic load_image(string path);
    $readmemh(path, words);
  endtask

  function automatic bit stall();
    return int'($urandom_range(99)) < stall_percent;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      writes.delete();
      reads.delete();
      uw_ready <= 1'b0;
      ur_ready <= 1'b0;
      uw_done <= 1'b0;
      ur_data_valid <= 1'b0;
      cycle = 0;
    end else begin
      cycle++;
      uw_done <= 1'b0;
      ur_data_valid <= 1'b0;

      if (abort) begin
        writes.delete();
        if (uw_valid) begin
          errors++;
          $error("umem: write offered during abort at word %h", uw_addr[0]);
        end
      end

      if (uw_valid && uw_ready && !abort) begin
        access_t write;
        write.addr = uw_addr;
        write.en   = uw_en;
        write.data = uw_data;
        write.due  = cycle + longint'(WRITE_LATENCY);
        writes.push_back(write);
      end
      if (writes.size() != 0 && writes[0].due <= cycle) begin
        access_t write;
        write = writes.pop_front();
        for (int k = 0; k < 2; k++) begin
          if (write.en[k]) begin
            words[write.addr[k]] = write.data[k];
          end
        end
        uw_done <= 1'b1;
        writes_landed++;
      end

      if (ur_valid && ur_ready) begin
        access_t read;
        read.addr = ur_addr;
        read.en   = ur_en;
        read.due  = cycle + longint'(UMEM_READ_LATENCY);
        reads.push_back(read);
      end
      if (reads.size() != 0 && reads[0].due <= cycle) begin
        access_t read;
        read = reads.pop_front();
        ur_data_valid <= 1'b1;
        for (int k = 0; k < 2; k++) begin
          ur_data[k] <= read.en[k] ? words[read.addr[k]] : {8{16'hDEAD}};
        end
      end

      uw_ready <= !stall();
      ur_ready <= !stall();
    end
  end

  initial begin
    errors = 0;
    writes_landed = 0;
  end

endmodule
