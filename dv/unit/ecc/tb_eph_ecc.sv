module tb_eph_ecc;
  import eph_ecc_pkg::*;

  localparam int Beats = 4;
  localparam int RandomWords = 200000;
  localparam logic [7:0] Poison = 8'h1f;
  localparam logic [7:0] Invert = 8'h03;

  typedef struct {
    logic [31:0] data;
    logic corrected;
    logic uncorrectable;
    logic poisoned;
    logic [7:0] syndrome;
  } outcome_t;

  logic clk;
  logic rst_n;
  int unsigned seed;
  int errors;
  int checked;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // model of the code, from the architecture's description of H

  logic [7:0] columns[40];

  function automatic logic [7:0] rotate_left(logic [7:0] value, int amount);
    return 8'((value << amount) | (value >> (8 - amount)));
  endfunction

  function automatic void build_columns();
    logic [7:0] openers[$];
    logic taken[256];
    foreach (taken[value]) taken[value] = 1'b0;
    for (int value = 0; value < 256 && openers.size() < 4; value++) begin
      if ($countones(value) == 3 && !taken[value]) begin
        openers.push_back(8'(value));
        for (int amount = 0; amount < 8; amount++) taken[rotate_left(8'(value), amount)] = 1'b1;
      end
    end
    for (int index = 0; index < 32; index++) begin
      columns[index] = rotate_left(openers[index/8], index % 8);
    end
    for (int index = 0; index < 8; index++) columns[32+index] = 8'(1) << index;
  endfunction

  function automatic logic [7:0] model_check(logic [31:0] data);
    logic [7:0] check = '0;
    for (int row = 0; row < 8; row++) begin
      for (int index = 0; index < 32; index++) begin
        if (columns[index][row]) check[row] = check[row] ^ data[index];
      end
    end
    return check;
  endfunction

  function automatic logic [39:0] model_encode(logic [31:0] data, logic poison);
    return {model_check(data) ^ Invert ^ (poison ? Poison : 8'h00), data};
  endfunction

  function automatic outcome_t model_decode(logic [39:0] word);
    outcome_t outcome;
    logic [7:0] syndrome;
    int position;
    syndrome = word[39:32] ^ Invert ^ model_check(word[31:0]);
    position = -1;
    for (int index = 0; index < 40; index++) begin
      if (columns[index] == syndrome) position = index;
    end
    outcome.data = word[31:0];
    outcome.syndrome = syndrome;
    outcome.corrected = (position >= 0);
    outcome.uncorrectable = (syndrome != 0) && (position < 0);
    outcome.poisoned = (syndrome == Poison);
    if (position >= 0 && position < 32) outcome.data[position] = ~outcome.data[position];
    return outcome;
  endfunction

  // devices, each in a direct and a registered build

  logic [Beats-1:0][31:0] encode_data;
  logic [Beats-1:0] encode_poison;
  eph_ecc_word_t [Beats-1:0] word_direct;
  eph_ecc_word_t [Beats-1:0] word_registered;

  eph_ecc_word_t [Beats-1:0] decode_word;
  logic [1:0][Beats-1:0][31:0] decoded_data;
  logic [1:0][Beats-1:0] decoded_corrected;
  logic [1:0][Beats-1:0] decoded_uncorrectable;
  logic [1:0][Beats-1:0] decoded_poisoned;
  logic [1:0][Beats-1:0][7:0] decoded_syndrome;

  eph_ecc_encode #(
      .Beats(Beats),
      .Registered(1'b0)
  ) u_encode_direct (
      .clk(clk),
      .rst_n(rst_n),
      .valid(1'b1),
      .data(encode_data),
      .poison(encode_poison),
      .word(word_direct)
  );

  eph_ecc_encode #(
      .Beats(Beats),
      .Registered(1'b1)
  ) u_encode_registered (
      .clk(clk),
      .rst_n(rst_n),
      .valid(1'b1),
      .data(encode_data),
      .poison(encode_poison),
      .word(word_registered)
  );

  for (genvar build = 0; build < 2; build++) begin : g_decode
    eph_ecc_decode #(
        .Beats(Beats),
        .Registered(build == 1)
    ) u_decode (
        .clk(clk),
        .rst_n(rst_n),
        .word(decode_word),
        .data(decoded_data[build]),
        .corrected(decoded_corrected[build]),
        .uncorrectable(decoded_uncorrectable[build]),
        .poisoned(decoded_poisoned[build]),
        .syndrome(decoded_syndrome[build])
    );
  end

  // the proof's harness, so its assertions run on random data here too
  logic [31:0] harness_data;
  logic [ 5:0] harness_flip_a;
  logic [ 5:0] harness_flip_b;

  for (genvar build = 0; build < 2; build++) begin : g_harness
    ecc_formal #(
        .Registered(build == 1)
    ) u_harness (
        .clk(clk),
        .data(harness_data),
        .flip_a(harness_flip_a),
        .flip_b(harness_flip_b)
    );
  end

  // stimulus and checks

  task automatic fail(string what, int beat, logic [39:0] word);
    errors++;
    if (errors <= 20) $display("FAIL %s beat %0d word %010h", what, beat, word);
  endtask

  function automatic logic [39:0] flips(int count);
    logic [39:0] mask = '0;
    while ($countones(mask) < count) mask[$urandom_range(39, 0)] = 1'b1;
    return mask;
  endfunction

  // one cycle: words in, direct outputs checked now, registered ones at the next cycle
  task automatic apply(logic [Beats-1:0][31:0] data, logic [Beats-1:0] poison,
                       logic [Beats-1:0][39:0] error);
    logic [Beats-1:0][39:0] expected_word;
    outcome_t expected[Beats];
    encode_data   = data;
    encode_poison = poison;
    for (int beat = 0; beat < Beats; beat++) begin
      expected_word[beat] = model_encode(data[beat], poison[beat]);
      decode_word[beat] = expected_word[beat] ^ error[beat];
      expected[beat] = model_decode(decode_word[beat]);
    end
    harness_data   = $urandom();
    harness_flip_a = 6'($urandom_range(39, 0));
    harness_flip_b = 6'((int'(harness_flip_a) + $urandom_range(39, 1)) % 40);
    #1;
    for (int beat = 0; beat < Beats; beat++) begin
      if (word_direct[beat] != expected_word[beat]) fail("encode", beat, expected_word[beat]);
      check_decode(0, beat, expected[beat], decode_word[beat]);
    end
    @(posedge clk);
    #1;
    for (int beat = 0; beat < Beats; beat++) begin
      if (word_registered[beat] != expected_word[beat]) begin
        fail("encode registered", beat, expected_word[beat]);
      end
      check_decode(1, beat, expected[beat], expected_word[beat] ^ error[beat]);
    end
    checked += Beats;
  endtask

  task automatic check_decode(int build, int beat, outcome_t expected, logic [39:0] word);
    if (decoded_data[build][beat] != expected.data
        || decoded_corrected[build][beat] != expected.corrected
        || decoded_uncorrectable[build][beat] != expected.uncorrectable
        || decoded_poisoned[build][beat] != expected.poisoned
        || decoded_syndrome[build][beat] != expected.syndrome) begin
      fail(build == 0 ? "decode" : "decode registered", beat, word);
    end
  endtask

  // every flip set of the given size on beat 0, the other beats random
  task automatic directed(logic [31:0] data, logic poison, int size);
    logic [Beats-1:0][31:0] words;
    logic [Beats-1:0] poisons;
    logic [Beats-1:0][39:0] error;
    for (int first = 0; first < 40; first++) begin
      for (int second = (size == 2 ? first + 1 : 40); second <= 40; second++) begin
        if (size == 2 && second == 40) continue;
        words = {Beats{$urandom()}};
        words[0] = data;
        poisons = Beats'($urandom());
        poisons[0] = poison;
        error = '0;
        error[0][first] = 1'b1;
        if (size == 2) error[0][second] = 1'b1;
        apply(words, poisons, error);
      end
    end
  endtask

  // the model itself against the architecture's rules, so the comparison means something
  task automatic check_model();
    int row_weight[8];
    foreach (row_weight[row]) row_weight[row] = 0;
    for (int first = 0; first < 40; first++) begin
      if ($countones(columns[first]) % 2 != 1) begin
        errors++;
        $display("FAIL model column %0d has even weight", first);
      end
      for (int second = first + 1; second < 40; second++) begin
        if (columns[first] == columns[second]) begin
          errors++;
          $display("FAIL model columns %0d and %0d alike", first, second);
        end
      end
      if (first < 32) for (int row = 0; row < 8; row++) row_weight[row] += columns[first][row];
    end
    foreach (row_weight[row]) begin
      if (row_weight[row] != 12) begin
        errors++;
        $display("FAIL model row %0d holds %0d ones", row, row_weight[row]);
      end
    end
    if ($countones(Poison) % 2 != 1) begin
      errors++;
      $display("FAIL poison pattern has even weight");
    end
    if (Invert == 0 || $countones(Invert) % 2 != 0) begin
      errors++;
      $display("FAIL check-bit inversion is zero or of odd weight");
    end
    for (int index = 0; index < 40; index++) begin
      if (columns[index] == Poison) begin
        errors++;
        $display("FAIL poison pattern is column %0d", index);
      end
    end
  endtask

  initial begin
    logic [Beats-1:0][31:0] words;
    logic [Beats-1:0] poisons;
    logic [Beats-1:0][39:0] error;
    logic [31:0] patterns[$];

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors  = 0;
    checked = 0;
    build_columns();
    check_model();

    encode_data = '0;
    encode_poison = '0;
    decode_word = '0;
    harness_data = '0;
    harness_flip_a = 6'd0;
    harness_flip_b = 6'd1;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    @(posedge clk);

    // directed: every single and double flip of fixed and random data, clean and poisoned
    patterns = '{32'h0000_0000, 32'hffff_ffff, 32'ha5a5_a5a5, 32'h0000_0001, 32'h8000_0000};
    patterns.push_back($urandom());
    foreach (patterns[index]) begin
      for (int poison = 0; poison < 2; poison++) begin
        apply({Beats{patterns[index]}}, {Beats{poison[0]}}, '0);
        directed(patterns[index], poison[0], 1);
        directed(patterns[index], poison[0], 2);
      end
    end

    // stuck beats: all zero and all one, whatever was written
    for (int beat = 0; beat < Beats; beat++) begin
      words[beat]   = $urandom();
      poisons[beat] = 1'b0;
      error[beat]   = model_encode(words[beat], 1'b0) ^ ((beat % 2 == 0) ? 40'h0 : '1);
    end
    apply(words, poisons, error);

    // random: zero to three flips per beat, a quarter of the beats poisoned
    for (int round = 0; round < RandomWords / Beats; round++) begin
      for (int beat = 0; beat < Beats; beat++) begin
        words[beat]   = $urandom();
        poisons[beat] = ($urandom_range(3, 0) == 0);
        error[beat]   = flips($urandom_range(3, 0));
      end
      apply(words, poisons, error);
    end

    if (errors == 0) $display("PASS %0d codewords, seed %0d", checked, seed);
    else $display("FAIL %0d errors in %0d codewords, seed %0d", errors, checked, seed);
    $finish;
  end

endmodule
