  // Store actions come only inside a command, after its start
  reg started_r;

  always @(posedge i_clk) begin
    if (!i_rst_n) started_r <= 1'b0;
    else if (i_start) started_r <= 1'b1;
  end

  always @* begin
    if (!started_r || !i_rst_n) assume (!i_fire);
  end

  // Every start loads the QUANT flag, and a packed beat comes from a fire
  always @* begin
    if (started_r) assert (gold_quant_r == gate_quant_r);
    if (gold_pack_valid_r) assert (started_r);
  end
