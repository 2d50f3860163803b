// Flip test of one SECDED code size: every single flip, sampled double flips.
module ia_secded_check #(
  parameter int unsigned DataBits    = 64,
  parameter int unsigned CheckBits   = 8,
  parameter int unsigned SingleWords = 64,    // words whose every bit is flipped once
  parameter int unsigned PairWords   = 4,     // words with every pair of bits flipped
  parameter int unsigned RandomPairs = 20000  // random words with two random flips
) (
  output logic done_o,
  output int   errors_o,
  output int   checks_o
);

  localparam int unsigned CodeBits = DataBits + CheckBits;

  logic [DataBits-1:0]  data;
  logic [CheckBits-1:0] check;
  logic [DataBits-1:0]  rx_data;
  logic [CheckBits-1:0] rx_check;
  logic [DataBits-1:0]  corrected;
  logic [CheckBits-1:0] syndrome;
  logic                 single;
  logic                 double;

  ia_secded_enc #(
    .DataBits (DataBits),
    .CheckBits(CheckBits)
  ) u_enc (
    .data_i (data),
    .check_o(check)
  );

  ia_secded_dec #(
    .DataBits (DataBits),
    .CheckBits(CheckBits)
  ) u_dec (
    .data_i    (rx_data),
    .check_i   (rx_check),
    .data_o    (corrected),
    .syndrome_o(syndrome),
    .single_o  (single),
    .double_o  (double)
  );

  function automatic logic [DataBits-1:0] random_word();
    logic [DataBits-1:0] word;
    for (int unsigned chunk = 0; chunk < DataBits; chunk += 32) begin
      word = (word << 32) | DataBits'($urandom());
    end
    return word;
  endfunction

  // Independent parity reference for the odd-weight property: every data bit
  // must reach an odd number of check bits and no two data bits the same set.
  task automatic check_columns();
    logic [CheckBits-1:0] seen[$];
    for (int unsigned bit_index = 0; bit_index < DataBits; bit_index++) begin
      data = DataBits'(1) << bit_index;
      #1;
      checks_o++;
      if ($countones(check) < 3 || $countones(check) % 2 == 0) begin
        $error("(%0d,%0d) column %0d has weight %0d", CodeBits, DataBits, bit_index,
               $countones(check));
        errors_o++;
      end
      foreach (seen[i]) begin
        if (seen[i] == check) begin
          $error("(%0d,%0d) columns %0d and %0d are equal", CodeBits, DataBits, i, bit_index);
          errors_o++;
        end
      end
      seen.push_back(check);
    end
  endtask

  // Apply a flip pattern to the code word of data and check the decoder.
  task automatic try_flips(logic [CodeBits-1:0] flips);
    int unsigned count;
    count = $countones(flips);
    #1;
    {rx_check, rx_data} = {check, data} ^ flips;
    #1;
    checks_o++;
    case (count)
      0: begin
        if (syndrome != '0 || single || double || corrected != data) begin
          $error("(%0d,%0d) clean word %h flagged: syndrome %h single %b double %b", CodeBits,
                 DataBits, data, syndrome, single, double);
          errors_o++;
        end
      end
      1: begin
        if (!single || double || corrected != data || syndrome == '0) begin
          $error("(%0d,%0d) word %h flip %h: single %b double %b corrected %h", CodeBits,
                 DataBits, data, flips, single, double, corrected);
          errors_o++;
        end
      end
      default: begin
        if (single || !double || syndrome == '0) begin
          $error("(%0d,%0d) word %h flips %h: single %b double %b", CodeBits, DataBits, data,
                 flips, single, double);
          errors_o++;
        end
      end
    endcase
  endtask

  initial begin
    done_o   = 1'b0;
    errors_o = 0;
    checks_o = 0;
    data     = '0;
    rx_data  = '0;
    rx_check = '0;

    // zero word must be a code word with zero check bits
    #1;
    checks_o++;
    if (check != '0) begin
      $error("(%0d,%0d) zero word encodes to %h", CodeBits, DataBits, check);
      errors_o++;
    end

    check_columns();

    // every single flip
    for (int unsigned word = 0; word < SingleWords; word++) begin
      case (word)
        0: data = '0;
        1: data = '1;
        default: data = random_word();
      endcase
      try_flips('0);
      for (int unsigned position = 0; position < CodeBits; position++) begin
        try_flips(CodeBits'(1) << position);
      end
    end

    // every double flip on a few words
    for (int unsigned word = 0; word < PairWords; word++) begin
      data = (word == 0) ? '0 : random_word();
      for (int unsigned first = 0; first < CodeBits; first++) begin
        for (int unsigned second = first + 1; second < CodeBits; second++) begin
          try_flips((CodeBits'(1) << first) | (CodeBits'(1) << second));
        end
      end
    end

    // random double flips
    for (int unsigned trial = 0; trial < RandomPairs; trial++) begin
      int unsigned first;
      int unsigned second;
      data   = random_word();
      first  = $urandom_range(CodeBits - 1);
      second = $urandom_range(CodeBits - 2);
      if (second >= first) second++;
      try_flips((CodeBits'(1) << first) | (CodeBits'(1) << second));
    end

    $display("(%0d,%0d): %0d checks, %0d errors", CodeBits, DataBits, checks_o, errors_o);
    done_o = 1'b1;
  end

endmodule
