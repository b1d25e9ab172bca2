// Simulation model of the PDK's fakeram_256x64 single-port macro
//
// Read data changes only on a read and holds through writes and idle cycles.
// An access with an unknown address or write enable is reported.
module fakeram_256x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  logic [63:0] storage[256];

  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        storage[addr_in] <= wd_in;
      end else begin
        rd_out <= storage[addr_in];
      end
    end
  end

`ifndef SYNTHESIS
  a_access_known :
  assert property (@(posedge clk) !$isunknown(ce_in) && (ce_in -> !$isunknown({we_in, addr_in})))
  else $error("fakeram_256x64: access with unknown control or address");
`endif

endmodule
