// Radix-4 Booth multiplier of two unsigned significands, left in carry-save form
//
// Each Booth digit selects 0, 1 or 2 times the multiplicand, inverted when the
// digit is negative. We flip the top bit of every partial product and add one
// constant row that holds the correction for those flips and the +1 of every
// negative digit, so no row needs sign extension. A tree of 3:2 compressors
// brings the rows down to two, whose sum is the product modulo 2^(2*SIG_W+1).
module fnp_vpu_fma_mul #(
    parameter int SIG_W = 24
) (
    input logic [SIG_W-1:0] i_multiplicand,
    input logic [SIG_W-1:0] i_multiplier,

    output logic [2*SIG_W-1:0] o_sum,
    output logic [2*SIG_W-1:0] o_carry,
    output logic               o_overflow
);

  localparam int PROD_W = 2 * SIG_W;
  localparam int TREE_W = PROD_W + 1;
  localparam int DIGITS = SIG_W / 2 + 1;
  localparam int PP_W = SIG_W + 2;
  localparam int ROWS = DIGITS + 1;
  localparam int MULTIPLIER_EXT_W = 2 * DIGITS + 1;

  // Rows left after each level of 3:2 compressors
  function automatic int rows_after(input int levels);
    int count;
    count = ROWS;
    for (int level = 0; level < levels; level++) begin
      count = 2 * (count / 3) + count % 3;
    end
    return count;
  endfunction

  // Minus the sum of the flipped top bits, one 2^(PP_W-1) per digit
  localparam logic [TREE_W-1:0] FLIP_CORRECTION = -(TREE_W'((4 ** DIGITS - 1) / 3) << (PP_W - 1));

  // Booth digits and partial products
  logic [MULTIPLIER_EXT_W-1:0] multiplier_ext;
  logic [TREE_W-1:0] partials[ROWS];

  assign multiplier_ext = MULTIPLIER_EXT_W'({i_multiplier, 1'b0});

  always_comb begin
    logic [2:0] triplet;
    logic select_one;
    logic select_two;
    logic negative;
    logic [PP_W-1:0] magnitude;
    logic [PP_W-1:0] partial;
    logic [TREE_W-1:0] negate_ones;

    negate_ones = '0;
    for (int digit = 0; digit < DIGITS; digit++) begin
      triplet = multiplier_ext[2*digit+:3];
      select_one = triplet[1] ^ triplet[0];
      select_two = (triplet == 3'b011) || (triplet == 3'b100);
      negative = triplet[2];

      magnitude = '0;
      if (select_one) begin
        magnitude = PP_W'(i_multiplicand);
      end else if (select_two) begin
        magnitude = PP_W'({i_multiplicand, 1'b0});
      end
      partial = magnitude ^ {PP_W{negative}};

      partials[digit] = TREE_W'({~partial[PP_W-1], partial[PP_W-2:0]}) << (2 * digit);
      negate_ones[2*digit] = negative;
    end

    // The lowest bit of the correction lies above every +1
    partials[ROWS-1] = FLIP_CORRECTION | negate_ones;
  end

  // Compressor tree, one level of 3:2 compressors after the other
  logic [TREE_W-1:0] sum_row;
  logic [TREE_W-1:0] carry_row;

  always_comb begin
    logic [TREE_W-1:0] rows[ROWS];
    logic [TREE_W-1:0] next_rows[ROWS];
    int groups;

    // Levels past the last one pass the two rows through
    rows = partials;
    for (int level = 0; level < ROWS; level++) begin
      groups = (rows_after(level) > 2) ? rows_after(level) / 3 : 0;
      for (int row = 0; row < ROWS; row++) begin
        next_rows[row] = '0;
      end
      for (int group = 0; group < ROWS / 3; group++) begin
        if (group < groups) begin
          next_rows[2*group] = rows[3*group] ^ rows[3*group+1] ^ rows[3*group+2];
          next_rows[2*group+1] = {
            (rows[3*group][TREE_W-2:0] & rows[3*group+1][TREE_W-2:0]) |
                (rows[3*group][TREE_W-2:0] & rows[3*group+2][TREE_W-2:0]) |
                (rows[3*group+1][TREE_W-2:0] & rows[3*group+2][TREE_W-2:0]),
            1'b0
          };
        end
      end
      for (int row = 0; row < ROWS; row++) begin
        if (row >= 2 * groups && row < rows_after(level + 1)) begin
          next_rows[row] = rows[row+groups];
        end
      end
      rows = next_rows;
    end
    sum_row   = rows[0];
    carry_row = rows[1];
  end

  // Bit PROD_W of the true product is zero, so the carry out of the low
  // PROD_W bits is the XOR of the two rows' top bits.
  assign o_sum = sum_row[PROD_W-1:0];
  assign o_carry = carry_row[PROD_W-1:0];
  assign o_overflow = sum_row[PROD_W] ^ carry_row[PROD_W];

`ifndef SYNTHESIS
  // Checks
  always_comb begin
    if (!$isunknown({i_multiplicand, i_multiplier})) begin
      a_product :
      assert final (({1'b0, o_sum} + {1'b0, o_carry}) ==
                    {o_overflow, PROD_W'(i_multiplicand) * PROD_W'(i_multiplier)})
      else
        $error(
            "fnp_vpu_fma_mul: %h * %h gives %h + %h", i_multiplicand, i_multiplier, o_sum, o_carry
        );
    end
  end
`endif

endmodule
