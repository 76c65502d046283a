// SECDED code testbench for one code size

`timescale 1ns / 1ps

module mar_ecc_code_tb #(
    parameter int    DATA_W = 41,
    parameter int    CHECK_W = 7,
    parameter string NAME = "ecc41",
    parameter int    CLEAN_WORDS = 2000,
    parameter int    SINGLE_WORDS = 64,
    parameter int    DOUBLE_WORDS = 16,
    parameter bit    DOUBLE_EXHAUSTIVE = 1'b1,
    parameter int    DOUBLE_SAMPLES = 25000,
    parameter int    TRIPLE_SAMPLES = 5000
) (
    input  logic start,
    output logic done,
    output int   passed,
    output int   failed
);

  localparam int HAMMING_W = CHECK_W - 1;
  localparam int CODE_W = DATA_W + HAMMING_W;
  localparam int WORD_W = DATA_W + CHECK_W;
  localparam int PARITY_INDEX = WORD_W - 1;
  localparam int RANDOM_W = (DATA_W + 31) / 32 * 32;

  typedef logic [DATA_W-1:0] data_t;
  typedef logic [CHECK_W-1:0] check_t;

  // Whole word as the ports carry it, check bits above the data
  typedef logic [WORD_W-1:0] word_t;

  typedef struct {
    word_t word;
    int    syndrome;
    bit    parity_error;
    bit    corrected;
    bit    uncorrectable;
  } decode_t;

  data_t  enc_data;
  check_t enc_check;
  data_t  dec_data;
  check_t dec_check;
  data_t  dec_corrected_data;
  check_t dec_corrected_check;
  check_t dec_syndrome;
  logic   dec_corrected;
  logic   dec_uncorrectable;

  // Codeword position of each bit of the word, 0 for the overall parity
  int     position_of         [WORD_W];
  int     errors;
  int     checks;

  mar_ecc_enc #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_enc (
      .data (enc_data),
      .check(enc_check)
  );

  mar_ecc_dec #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_dec (
      .data(dec_data),
      .check(dec_check),
      .corrected_data(dec_corrected_data),
      .corrected_check(dec_corrected_check),
      .syndrome(dec_syndrome),
      .corrected(dec_corrected),
      .uncorrectable(dec_uncorrectable)
  );

  // Number the positions, check bits at the powers of two and data in the gaps
  function automatic void number_positions();
    int position = 1;
    for (int j = 0; j < DATA_W; j++) begin
      while ((position & (position - 1)) == 0) position++;
      position_of[j] = position;
      position++;
    end
    for (int i = 0; i < HAMMING_W; i++) position_of[DATA_W+i] = 1 << i;
    position_of[PARITY_INDEX] = 0;
  endfunction

  // Encode from the rule: each check bit covers the positions with its bit set
  function automatic check_t model_encode(data_t data);
    check_t check = '0;
    bit parity = 1'b0;
    for (int i = 0; i < HAMMING_W; i++) begin
      for (int j = 0; j < DATA_W; j++) begin
        if (position_of[j][i]) check[i] ^= data[j];
      end
    end
    for (int j = 0; j < DATA_W; j++) parity ^= data[j];
    for (int i = 0; i < HAMMING_W; i++) parity ^= check[i];
    check[HAMMING_W] = parity;
    return check;
  endfunction

  // Decode from the rule: the syndrome is the XOR of the positions of the set bits
  function automatic decode_t model_decode(word_t word);
    decode_t result;
    result.word = word;
    result.syndrome = 0;
    result.parity_error = 1'b0;
    for (int b = 0; b < WORD_W; b++) begin
      if (word[b]) begin
        result.syndrome ^= position_of[b];
        result.parity_error ^= 1'b1;
      end
    end
    result.corrected = result.parity_error && (result.syndrome <= CODE_W);
    result.uncorrectable = result.parity_error ? (result.syndrome > CODE_W) : (result.syndrome != 0);
    if (result.corrected) begin
      for (int b = 0; b < WORD_W; b++) begin
        if (position_of[b] == result.syndrome) result.word[b] = !result.word[b];
      end
    end
    return result;
  endfunction

  // Draw random data, sometimes dense, sometimes sparse
  function automatic data_t random_data();
    logic [RANDOM_W-1:0] data;
    logic [RANDOM_W-1:0] mask;
    for (int b = 0; b < RANDOM_W; b += 32) begin
      data[b+:32] = $urandom();
      mask[b+:32] = $urandom() & $urandom();
    end
    return data_t'(($urandom_range(3) == 0) ? (data & mask) : data);
  endfunction

  // Pick data for the many-word tests, starting with the extremes
  function automatic data_t test_data(int index);
    if (index == 0) return '0;
    if (index == 1) return '1;
    if (index == 2) return {(DATA_W / 2) {2'b01}};
    return random_data();
  endfunction

  // Encode through the DUT
  task automatic dut_encode(data_t data, output check_t check);
    enc_data = data;
    #1;
    check = enc_check;
  endtask

  // Decode through the DUT and compare every output with the model
  task automatic dut_decode(word_t word, string what);
    decode_t expected;
    expected  = model_decode(word);
    dec_data  = word[DATA_W-1:0];
    dec_check = word[WORD_W-1:DATA_W];
    #1;
    checks++;
    if ({dec_corrected_check, dec_corrected_data} !== expected.word ||
        dec_syndrome !== {expected.parity_error, expected.syndrome[HAMMING_W-1:0]} ||
        dec_corrected !== expected.corrected || dec_uncorrectable !== expected.uncorrectable) begin
      errors++;
      if (errors <= 3) begin
        $display(
            "  %s: %s: syndrome %0h expected %0h, corrected %0b expected %0b, uncorrectable %0b expected %0b, word %s",
            NAME, what, dec_syndrome, {expected.parity_error, expected.syndrome[HAMMING_W-1:0]},
            dec_corrected, expected.corrected, dec_uncorrectable, expected.uncorrectable,
            ({dec_corrected_check, dec_corrected_data} === expected.word) ? "right" : "wrong");
      end
    end
  endtask

  // Report one test
  task automatic finish_test(string test, string reason);
    if (errors == 0 && reason == "") begin
      $display("PASS %s.%s", NAME, test);
      passed++;
    end else begin
      $display("FAIL %s.%s: %0d of %0d words wrong%s", NAME, test, errors, checks, reason);
      failed++;
    end
  endtask

  // Check the rule itself before trusting the model
  task automatic test_layout();
    int powers = 0;
    errors = 0;
    checks = 0;
    for (int position = 1; position <= CODE_W; position++) begin
      if ((position & (position - 1)) == 0) powers++;
    end
    checks++;
    if (powers != HAMMING_W) begin
      $display("  %s: %0d positions are powers of two but %0d Hamming bits are given", NAME,
               powers, HAMMING_W);
      errors++;
    end
    finish_test("layout", "");
  endtask

  // Zero data gives zero check bits and decodes clean
  task automatic test_zero();
    check_t check;
    errors = 0;
    checks = 0;
    dut_encode('0, check);
    if (check !== '0 || model_encode('0) !== '0) begin
      $display("  %s: zero data gives check bits %0h, model %0h", NAME, check, model_encode('0));
      errors++;
    end
    dut_decode('0, "zero word");
    if (dec_corrected || dec_uncorrectable || dec_syndrome !== '0 || dec_corrected_data !== '0) begin
      errors++;
    end
    finish_test("zero", "");
  endtask

  // Clean words for random data and for each single data bit
  task automatic test_clean();
    data_t   data;
    check_t  check;
    decode_t decoded;
    errors = 0;
    checks = 0;
    for (int n = 0; n < CLEAN_WORDS + DATA_W; n++) begin
      data = (n < DATA_W) ? (data_t'(1) << n) : test_data(n - DATA_W);
      dut_encode(data, check);
      if (check !== model_encode(data)) begin
        errors++;
        if (errors <= 3)
          $display(
              "  %s: data %0h gives check bits %0h, model %0h",
              NAME,
              data,
              check,
              model_encode(
                  data
              )
          );
      end
      decoded = model_decode({check, data});
      if (decoded.syndrome != 0 || decoded.parity_error) begin
        errors++;
        if (errors <= 3)
          $display(
              "  %s: model decodes its own codeword with syndrome %0h", NAME, decoded.syndrome
          );
      end
      dut_decode({check, data}, "clean word");
      if (dec_corrected || dec_uncorrectable || dec_syndrome !== '0 || dec_corrected_data !== data ||
          dec_corrected_check !== check) begin
        errors++;
      end
    end
    finish_test("clean", "");
  endtask

  // Every single flip over the whole word is corrected
  task automatic test_single();
    data_t data;
    word_t word;
    for (int n = 0; n < SINGLE_WORDS; n++) begin
      data = test_data(n);
      word = {model_encode(data), data};
      for (int b = 0; b < WORD_W; b++) begin
        dut_decode(word ^ (word_t'(1) << b), $sformatf("bit %0d flipped", b));
        if (!dec_corrected || dec_uncorrectable || {dec_corrected_check, dec_corrected_data} !== word) begin
          errors++;
        end
      end
    end
  endtask

  // Every double flip is flagged uncorrectable
  task automatic test_double();
    data_t data;
    word_t word;
    int first;
    int second;
    if (DOUBLE_EXHAUSTIVE) begin
      for (int n = 0; n < DOUBLE_WORDS; n++) begin
        data = test_data(n);
        word = {model_encode(data), data};
        for (int a = 0; a < WORD_W; a++) begin
          for (int b = a + 1; b < WORD_W; b++) begin
            dut_decode(word ^ (word_t'(1) << a) ^ (word_t'(1) << b), $sformatf(
                       "bits %0d and %0d flipped", a, b));
            if (dec_corrected || !dec_uncorrectable) errors++;
          end
        end
      end
    end else begin
      for (int n = 0; n < DOUBLE_SAMPLES; n++) begin
        data   = test_data(n);
        word   = {model_encode(data), data};
        first  = $urandom_range(WORD_W - 1);
        second = $urandom_range(WORD_W - 2);
        if (second >= first) second++;
        dut_decode(word ^ (word_t'(1) << first) ^ (word_t'(1) << second), $sformatf(
                   "bits %0d and %0d flipped", first, second));
        if (dec_corrected || !dec_uncorrectable) errors++;
      end
    end
  endtask

  // A syndrome past the last position with odd parity is uncorrectable
  task automatic test_outside(output int covered);
    data_t data;
    word_t word;
    int third;
    bit found;
    covered = 0;
    for (int syndrome = CODE_W + 1; syndrome < (1 << HAMMING_W); syndrome++) begin
      data  = random_data();
      word  = {model_encode(data), data};
      found = 1'b0;

      // Flip three bits whose positions XOR to the syndrome
      for (int a = 0; a < WORD_W && !found; a++) begin
        for (int b = a + 1; b < WORD_W && !found; b++) begin
          third = syndrome ^ position_of[a] ^ position_of[b];
          for (int c = b + 1; c < WORD_W && !found; c++) begin
            if (position_of[c] == third) begin
              found = 1'b1;
              dut_decode(word ^ (word_t'(1) << a) ^ (word_t'(1) << b) ^ (word_t'(1) << c),
                         $sformatf("syndrome %0d", syndrome));
              if (dec_corrected || !dec_uncorrectable) errors++;
              covered++;
            end
          end
        end
      end
    end
  endtask

  // Random triple flips decode as the model says, miscorrections included
  task automatic test_triple();
    data_t data;
    word_t word;
    word_t flips;
    int bit_index;
    for (int n = 0; n < TRIPLE_SAMPLES; n++) begin
      data  = test_data(n);
      word  = {model_encode(data), data};
      flips = '0;
      while ($countones(
          flips
      ) < 3) begin
        bit_index = $urandom_range(WORD_W - 1);
        flips[bit_index] = 1'b1;
      end
      dut_decode(word ^ flips, "three bits flipped");
    end
  endtask

  initial begin
    int covered;
    int expected_pairs;
    done = 1'b0;
    passed = 0;
    failed = 0;
    enc_data = '0;
    dec_data = '0;
    dec_check = '0;
    number_positions();
    wait (start);

    $display("%s: %0d data bits, %0d check bits", NAME, DATA_W, CHECK_W);
    test_layout();
    test_zero();
    test_clean();

    // Run the single-flip test
    errors = 0;
    checks = 0;
    test_single();
    finish_test("single", (checks == SINGLE_WORDS * WORD_W) ? "" : ", not every flip was tried");

    // Run the double-flip test and confirm its size
    errors = 0;
    checks = 0;
    test_double();
    expected_pairs = DOUBLE_EXHAUSTIVE ? DOUBLE_WORDS * WORD_W * (WORD_W - 1) / 2 : DOUBLE_SAMPLES;
    $display("%s: %0d double flips tried", NAME, checks);
    finish_test("double", (checks == expected_pairs) ? "" : ", fewer pairs than planned");

    // Run the outside test where the code leaves syndromes unused
    if (CODE_W + 1 < (1 << HAMMING_W)) begin
      errors = 0;
      checks = 0;
      test_outside(covered);
      finish_test(
          "outside",
          (covered == (1 << HAMMING_W) - 1 - CODE_W) ? "" : ", a syndrome could not be formed");
    end else begin
      $display("%s: every syndrome names a position, so no outside test", NAME);
    end

    // Run the triple-flip test
    errors = 0;
    checks = 0;
    test_triple();
    finish_test("triple", "");

    done = 1'b1;
  end

endmodule
