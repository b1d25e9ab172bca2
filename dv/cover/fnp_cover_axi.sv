// Cover points of the AXI manager
module fnp_cover_axi (
    input logic i_clk,
    input logic i_rst_n,

    input logic       i_aw_take,
    input logic       i_b_take,
    input logic [1:0] i_bresp,
    input logic       i_ar_take,
    input logic       i_r_take,
    input logic       i_rlast,
    input logic [1:0] i_rresp
);

  localparam int READS = 16;
  localparam int WRITES = 8;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // Bursts whose address was taken and whose last response was not
  logic [ $clog2(READS+1)-1:0] reads_r;
  logic [$clog2(WRITES+1)-1:0] writes_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reads_r  <= '0;
      writes_r <= '0;
    end else begin
      reads_r  <= reads_r + $bits(reads_r)'(i_ar_take) - $bits(reads_r)'(i_r_take && i_rlast);
      writes_r <= writes_r + $bits(writes_r)'(i_aw_take) - $bits(writes_r)'(i_b_take);
    end
  end

  // Outstanding bursts
  cover_axi_reads_16 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) int'(reads_r) == READS);

  cover_axi_writes_8 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) int'(writes_r) == WRITES);

  // Error responses
  cover_read_slverr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_r_take && i_rresp == RESP_SLVERR);

  cover_read_decerr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_r_take && i_rresp == RESP_DECERR);

  cover_write_slverr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_b_take && i_bresp == RESP_SLVERR);

  cover_write_decerr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_b_take && i_bresp == RESP_DECERR);

endmodule
