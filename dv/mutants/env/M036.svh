  // Store actions come only for a context whose command has started
  reg [7:0] started_r;

  always @(posedge i_clk) begin
    if (!i_rst_n) started_r <= 8'd0;
    else if (i_start) started_r[i_start_context] <= 1'b1;
  end

  always @* begin
    if (!i_rst_n || !started_r[i_fire_context]) assume (!i_fire);
  end

  // Every start loads its context's QUANT flag, and a packed beat comes from
  // a fire of a started context
  always @* begin
    for (integer entry = 0; entry < 8; entry = entry + 1) begin
      if (started_r[entry]) assert (gold_quant_r[entry] == gate_quant_r[entry]);
    end
    if (gold_pack_valid_r) assert (started_r[gold_pack_context_r]);
  end
