// Bucket hash as a parity tree

module dmp_table_hash
  import dmp_pkg::*;
#(
    parameter logic [BUCKET_W-1:0] POLY = HASH0_POLY
) (
    input  dmp_key_t                key,
    output logic     [BUCKET_W-1:0] hash
);

  typedef logic [BUCKET_W-1:0][KEY_W-1:0] hash_matrix_t;

  // The CRC is linear, so each hash bit is the parity of a fixed key mask.
  // Evaluating it that way gives a balanced tree instead of a 76-step chain.
  function automatic hash_matrix_t hash_matrix(input logic [BUCKET_W-1:0] poly);
    hash_matrix_t                matrix;
    dmp_key_t                    unit_key;
    logic         [BUCKET_W-1:0] column;
    for (int key_bit = 0; key_bit < KEY_W; key_bit++) begin
      unit_key          = '0;
      unit_key[key_bit] = 1'b1;
      column            = dmp_hash(unit_key, poly);
      for (int hash_bit = 0; hash_bit < BUCKET_W; hash_bit++) begin
        matrix[hash_bit][key_bit] = column[hash_bit];
      end
    end
    return matrix;
  endfunction

  localparam hash_matrix_t HASH_MATRIX = hash_matrix(POLY);

  always_comb begin
    for (int hash_bit = 0; hash_bit < BUCKET_W; hash_bit++) begin
      hash[hash_bit] = ^(key & HASH_MATRIX[hash_bit]);
    end
  end

endmodule
