// SECDED check-bit encoder with an odd-weight-column (Hsiao) parity-check matrix.
module ia_secded_enc #(
    parameter int unsigned DataBits  = 64,
    parameter int unsigned CheckBits = 8
) (
    input  logic [ DataBits-1:0] data_i,
    output logic [CheckBits-1:0] check_o
);

  `include "ia_assert.svh"

  typedef logic [CheckBits-1:0] column_t;
  typedef column_t [DataBits-1:0] matrix_t;

  // Data columns take every weight-3 pattern first, then weight-5 and up, each
  // time the candidate whose rows are lightest so far. Balanced rows keep the
  // parity trees equally deep.
  function automatic matrix_t hsiao_matrix();
    matrix_t matrix;
    int unsigned row_weight[CheckBits];
    int unsigned placed;
    int unsigned best_cost;
    int unsigned cost;
    int unsigned candidates;
    logic [CheckBits-1:0] best;
    logic [CheckBits-1:0] used[1 << CheckBits];

    matrix = '0;
    placed = 0;
    for (int unsigned row = 0; row < CheckBits; row++) row_weight[row] = 0;
    for (int unsigned value = 0; value < (1 << CheckBits); value++) used[value] = '0;

    for (int unsigned weight = 3; weight <= CheckBits; weight += 2) begin
      candidates = 0;
      for (int unsigned value = 0; value < (1 << CheckBits); value++) begin
        if ($countones(value) == weight) candidates++;
      end
      for (int unsigned pick = 0; pick < candidates; pick++) begin
        if (placed < DataBits) begin
          best      = '0;
          best_cost = '1;
          for (int unsigned value = 0; value < (1 << CheckBits); value++) begin
            if ($countones(value) == weight && used[value] == '0) begin
              cost = 0;
              for (int unsigned row = 0; row < CheckBits; row++) begin
                if (value[row]) cost += row_weight[row];
              end
              if (cost < best_cost) begin
                best_cost = cost;
                best      = CheckBits'(value);
              end
            end
          end
          if (best != '0) begin
            used[best]     = '1;
            matrix[placed] = best;
            placed++;
            for (int unsigned row = 0; row < CheckBits; row++) begin
              if (best[row]) row_weight[row] += 1;
            end
          end
        end
      end
    end
    return matrix;
  endfunction

  localparam matrix_t Matrix = hsiao_matrix();

  always_comb begin
    check_o = '0;
    for (int unsigned bit_index = 0; bit_index < DataBits; bit_index++) begin
      if (data_i[bit_index]) check_o ^= Matrix[bit_index];
    end
  end

  `IA_ASSERT_INIT(EnoughColumns, (1 << (CheckBits - 1)) - CheckBits >= DataBits)

endmodule
