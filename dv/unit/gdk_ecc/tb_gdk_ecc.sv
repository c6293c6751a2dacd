// Buffer word decoder against a reference SECDED code built from the column table.
module tb_gdk_ecc;
  import gdk_pkg::*;

  localparam int unsigned RandomWords = 400;
  localparam int unsigned RandomTriples = 40;  // per word of the random test
  localparam int unsigned TripleWords = 6;  // random words with every triple flip
  localparam int unsigned SyndromeWords = 64;  // random words per syndrome
  localparam int unsigned SettleTime = 1;

  typedef logic [CodeBits-1:0] code_word_t;

  typedef struct packed {
    logic [WordW-1:0] data;
    logic             corrected;
    logic             uncorrectable;
  } outcome_t;

  // REFERENCE CODE
  `include "gdk_tb_secded.svh"

  function automatic outcome_t reference_outcome(input code_word_t stored);
    logic [WordW-1:0] sent;
    gdk_tb_ecc_e code_event;
    code_event = gdk_tb_secded::decode(stored, sent);
    return '{sent, code_event == ECC_CORRECTED, code_event == ECC_UNCORRECTABLE};
  endfunction

  logic        [ WordW-1:0] data;
  logic        [CheckW-1:0] check;
  logic        [ WordW-1:0] corrected_data;
  logic                     corrected;
  logic                     uncorrectable;

  string                    test_name;
  int unsigned              checks;
  int unsigned              errors;
  int unsigned              words;
  int unsigned              clean_words;
  int unsigned              single_flips;
  int unsigned              pair_flips;
  int unsigned              triple_flips;
  int unsigned              triples_corrected;
  int unsigned              triples_uncorrectable;
  int unsigned              triples_silent;
  int unsigned              syndrome_words;
  int unsigned              syndrome_hits         [1 << CheckW];

  gdk_ecc_dec dut (
      .data          (data),
      .check         (check),
      .corrected_data(corrected_data),
      .corrected     (corrected),
      .uncorrectable (uncorrectable)
  );

  // CHECKER
  function automatic void check_that(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= 20) $error("%s", what);
    end
  endfunction

  task automatic apply(input code_word_t stored);
    data  = stored[WordW-1:0];
    check = stored[CodeBits-1:WordW];
    #(SettleTime);
  endtask

  function automatic string describe(input code_word_t stored, input string flips);
    return $sformatf(
        "data %08h check %02h (%s): out %08h corrected %0b uncorrectable %0b",
        stored[WordW-1:0],
        stored[CodeBits-1:WordW],
        flips,
        corrected_data,
        corrected,
        uncorrectable
    );
  endfunction

  function automatic void expect_outcome(input code_word_t stored, input outcome_t expected,
                                         input string flips);
    outcome_t seen;
    string wanted;
    seen = '{corrected_data, corrected, uncorrectable};
    wanted = $sformatf(", expected %08h %0b %0b", expected.data, expected.corrected,
                       expected.uncorrectable);
    check_that(seen == expected, {describe(stored, flips), wanted});
  endfunction

  // WORD CHECKS
  // Clean word, its 39 single flips and its 741 pairs of flips
  task automatic check_word(input logic [WordW-1:0] original);
    code_word_t clean;
    logic [CheckW-1:0] design_check;
    clean = gdk_tb_secded::encode(original);
    words++;

    design_check = ecc_check_bits(original);
    check_that(design_check == clean[CodeBits-1:WordW], $sformatf(
               "package encoder gives %02h for data %08h, expected %02h",
               design_check,
               original,
               clean[CodeBits-1:WordW]
               ));

    apply(clean);
    expect_outcome(clean, '{original, 1'b0, 1'b0}, "clean");
    clean_words++;

    for (int first = 0; first < CodeBits; first++) begin
      code_word_t stored;
      stored = clean;
      stored[first] = ~stored[first];
      apply(stored);
      expect_outcome(stored, '{original, 1'b1, 1'b0}, $sformatf("bit %0d", first));
      single_flips++;
    end

    for (int first = 0; first < CodeBits; first++) begin
      for (int second = first + 1; second < CodeBits; second++) begin
        code_word_t stored;
        stored = clean;
        stored[first] = ~stored[first];
        stored[second] = ~stored[second];
        apply(stored);
        expect_outcome(stored, '{stored[WordW-1:0], 1'b0, 1'b1}, $sformatf(
                       "bits %0d and %0d", first, second));
        pair_flips++;
      end
    end
  endtask

  // The outcome of three flips is not specified, but the two events must exclude each other.
  task automatic check_triple(input logic [WordW-1:0] original, input int first, input int second,
                              input int third);
    code_word_t stored;
    stored = gdk_tb_secded::encode(original);
    stored[first] = ~stored[first];
    stored[second] = ~stored[second];
    stored[third] = ~stored[third];
    apply(stored);
    check_that(!(corrected && uncorrectable), describe(
               stored, $sformatf("bits %0d, %0d and %0d", first, second, third)));
    triple_flips++;
    triples_corrected += corrected;
    triples_uncorrectable += uncorrectable;
    triples_silent += !corrected && !uncorrectable;
  endtask

  task automatic check_random_triples(input logic [WordW-1:0] original, input int unsigned count);
    repeat (count) begin
      int first, second, third;
      first = $urandom_range(CodeBits - 1);
      do second = $urandom_range(CodeBits - 1); while (second == first);
      do third = $urandom_range(CodeBits - 1); while (third == first || third == second);
      check_triple(original, first, second, third);
    end
  endtask

  task automatic check_all_triples(input logic [WordW-1:0] original);
    for (int first = 0; first < CodeBits; first++) begin
      for (int second = first + 1; second < CodeBits; second++) begin
        for (int third = second + 1; third < CodeBits; third++) begin
          check_triple(original, first, second, third);
        end
      end
    end
  endtask

  // Every syndrome against the table, with the check bits of a valid word offset by it
  task automatic check_syndromes(input logic [WordW-1:0] original);
    for (int syndrome = 0; syndrome < (1 << CheckW); syndrome++) begin
      code_word_t stored;
      stored = gdk_tb_secded::encode(original);
      stored[CodeBits-1:WordW] ^= CheckW'(syndrome);
      apply(stored);
      expect_outcome(stored, reference_outcome(stored), $sformatf("syndrome %02h", syndrome));
      syndrome_hits[syndrome]++;
    end
    syndrome_words++;
  endtask

  // EXTREME DATA
  function automatic void extreme_words(ref logic [WordW-1:0] list[$]);
    list = '{32'h0000_0000, 32'hFFFF_FFFF, 32'hAAAA_AAAA, 32'h5555_5555};
    for (int j = 0; j < WordW; j++) begin
      list.push_back(WordW'(1) << j);
      list.push_back(~(WordW'(1) << j));
    end
  endfunction

  // TESTS
  initial begin
    logic [WordW-1:0] extremes[$];
    extreme_words(extremes);
    data  = '0;
    check = '0;
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "random";
    end

    check_that(gdk_tb_secded::columns_consistent(),
               "the column table is not the weight-three values in ascending order");

    case (test_name)
      "extremes": begin
        foreach (extremes[index]) check_word(extremes[index]);
      end
      "random": begin
        repeat (RandomWords) begin
          logic [WordW-1:0] original;
          original = $urandom;
          check_word(original);
          check_random_triples(original, RandomTriples);
        end
      end
      "triples": begin
        foreach (extremes[index]) check_random_triples(extremes[index], RandomTriples);
        check_all_triples(32'h0000_0000);
        check_all_triples(32'hFFFF_FFFF);
        repeat (TripleWords) check_all_triples($urandom);
      end
      "syndromes": begin
        foreach (extremes[index]) check_syndromes(extremes[index]);
        repeat (SyndromeWords) check_syndromes($urandom);
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    // END OF TEST
    if (test_name inside {"extremes", "random"} &&
        (single_flips != CodeBits * words || pair_flips != CodeBits * (CodeBits - 1) / 2 * words)) begin
      $error("%0d words gave %0d single and %0d pair flips", words, single_flips, pair_flips);
      errors++;
    end
    if (test_name == "triples" && (triples_corrected == 0 || triples_uncorrectable == 0)) begin
      $error("three flips never gave both a corrected and an uncorrectable word");
      errors++;
    end
    if (test_name == "syndromes") begin
      foreach (syndrome_hits[syndrome]) begin
        if (syndrome_hits[syndrome] != syndrome_words) begin
          $error("syndrome %02h checked %0d times", syndrome, syndrome_hits[syndrome]);
          errors++;
        end
      end
    end
    if (checks == 0 || errors != 0) begin
      $fatal(1, "TEST FAILED: ecc_%s checks=%0d errors=%0d", test_name, checks, errors);
    end
    $display("words %0d, clean %0d, single flips %0d, pairs %0d, syndrome sweeps %0d", words,
             clean_words, single_flips, pair_flips, syndrome_words);
    $display("triple flips %0d: corrected %0d, uncorrectable %0d, no event %0d", triple_flips,
             triples_corrected, triples_uncorrectable, triples_silent);
    $display("TEST PASSED: ecc_%s checks=%0d", test_name, checks);
    $finish;
  end

endmodule
