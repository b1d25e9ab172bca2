// Bank map of the unified memory
package fnp_umem_pkg;

  localparam int unsigned HASH_BANK_BITS = 5;
  localparam int unsigned HASH_ROW_BITS = 11;

  // Row bits that each bank bit folds in, bank bit 0 first. Generated table:
  // make umem-hash (dv/umem/choose_hash.py) rewrites the entries below, and the
  // document "Unified-memory bank map" describes the choice.
  localparam logic [HASH_ROW_BITS-1:0] HASH_MATRIX[HASH_BANK_BITS] = '{
      11'h7de,
      11'h572,
      11'h559,
      11'h4c0,
      11'h3c0
  };

  // Bank of a word address for a build with 2^bank_bits banks of
  // 2^row_bits rows. Smaller builds use the low rows and columns of the matrix.
  function automatic logic [HASH_BANK_BITS-1:0] bank_of(input logic [15:0] addr,
                                                        input int bank_bits, input int row_bits);
    logic [15:0] row;
    logic [HASH_BANK_BITS-1:0] bank;
    row  = addr >> bank_bits;
    bank = '0;
    for (int bit_index = 0; bit_index < bank_bits; bit_index++) begin
      bank[bit_index] = addr[bit_index];
      for (int row_bit = 0; row_bit < row_bits && row_bit < HASH_ROW_BITS; row_bit++) begin
        bank[bit_index] = bank[bit_index] ^ (row[row_bit] & HASH_MATRIX[bit_index][row_bit]);
      end
    end
    return bank;
  endfunction

endpackage
