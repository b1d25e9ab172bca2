// Simulation model of the PDK's fakeregfile_64x64 1R1W macro
//
// The write mask is per bit, active high. A read and a write of the same word
// on one edge return the old word. Read data holds until the next read.
module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  logic [63:0] storage[64];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      storage[waddr_in] <= (storage[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= storage[raddr_in];
    end
  end

`ifndef SYNTHESIS
  a_read_known :
  assert property (@(posedge rclk) !$isunknown(ren_in) && (ren_in -> !$isunknown(raddr_in)))
  else $error("fakeregfile_64x64: read with unknown enable or address");

  a_write_known :
  assert property (@(posedge wclk) !$isunknown(wen_in) && (wen_in -> !$isunknown(waddr_in)))
  else $error("fakeregfile_64x64: write with unknown enable or address");
`endif

endmodule
