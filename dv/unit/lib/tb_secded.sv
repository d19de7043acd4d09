// SECDED encoder and decoder test

module tb_secded;

  import tsd_lib_tb_pkg::*;

  localparam int unsigned Rounds = 2;

  logic [DataBits-1:0]  enc_data;
  logic                 enc_poison;
  logic [CodeBits-1:0]  enc_code;
  logic [CodeBits-1:0]  dec_code;
  logic [DataBits-1:0]  dec_data;
  logic                 dec_corrected;
  logic                 dec_uncorrectable;
  logic [CheckBits-1:0] dec_syndrome;
  logic [CheckBits-1:0] single_syndrome[CodeBits];

  int unsigned passed;
  int unsigned failed;

  tsd_secded_enc u_enc (
    .data_i  (enc_data),
    .poison_i(enc_poison),
    .code_o  (enc_code)
  );

  tsd_secded_dec u_dec (
    .code_i         (dec_code),
    .data_o         (dec_data),
    .corrected_o    (dec_corrected),
    .uncorrectable_o(dec_uncorrectable),
    .syndrome_o     (dec_syndrome)
  );

  // Record one check
  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $error("%s", what);
      end
    end
  endtask

  // Encode a word and compare with the reference code
  task automatic encode(input logic [DataBits-1:0] data, input logic poison,
                        output logic [CodeBits-1:0] code);
    enc_data   = data;
    enc_poison = poison;
    #1;
    code = enc_code;
    check(code === ref_encode(data, poison),
          $sformatf("encode %h poison %0b gave %h, expected %h", data, poison, code,
                    ref_encode(data, poison)));
  endtask

  // Decode a codeword and return the outputs
  task automatic decode(input logic [CodeBits-1:0] code);
    dec_code = code;
    #1;
  endtask

  initial begin
    logic [DataBits-1:0] data;
    logic [CodeBits-1:0] code;
    int unsigned         pairs;
    int unsigned         poison_kept;

    passed = 0;
    failed = 0;

    // Clean words, including the all-zero and all-one corners
    $display("tb_secded: clean words");
    for (int unsigned n = 0; n < 200; n++) begin
      data = (n == 0) ? '0 : (n == 1) ? '1 : random_word();
      encode(data, 1'b0, code);
      decode(code);
      check((dec_data === data) && !dec_corrected && !dec_uncorrectable
            && (dec_syndrome == '0),
            $sformatf("clean %h decoded %h c%0b u%0b", data, dec_data, dec_corrected,
                      dec_uncorrectable));
    end

    // Every single-bit error is corrected
    $display("tb_secded: single-bit errors");
    for (int unsigned round = 0; round < Rounds; round++) begin
      for (int unsigned i = 0; i < CodeBits; i++) begin
        data = random_word();
        encode(data, 1'b0, code);
        code[i] = ~code[i];
        decode(code);
        check((dec_data === data) && dec_corrected && !dec_uncorrectable,
              $sformatf("bit %0d of %h decoded %h c%0b u%0b", i, data, dec_data,
                        dec_corrected, dec_uncorrectable));
        if (round == 0) single_syndrome[i] = dec_syndrome;
      end
    end

    // Give every single-bit position its own nonzero syndrome
    for (int unsigned i = 0; i < CodeBits; i++) begin
      check(single_syndrome[i] != '0, $sformatf("bit %0d gave a zero syndrome", i));
      for (int unsigned j = i + 1; j < CodeBits; j++) begin
        check(single_syndrome[i] != single_syndrome[j],
              $sformatf("bits %0d and %0d share syndrome %h", i, j, single_syndrome[i]));
      end
    end

    // Every double-bit error is flagged
    $display("tb_secded: double-bit errors");
    for (int unsigned round = 0; round < Rounds; round++) begin
      pairs = 0;
      for (int unsigned i = 0; i < CodeBits; i++) begin
        for (int unsigned j = i + 1; j < CodeBits; j++) begin
          data = random_word();
          encode(data, 1'b0, code);
          code[i] = ~code[i];
          code[j] = ~code[j];
          decode(code);
          pairs++;
          check(dec_uncorrectable && !dec_corrected,
                $sformatf("bits %0d and %0d of %h gave c%0b u%0b", i, j, data, dec_corrected,
                          dec_uncorrectable));
        end
      end
      check(pairs == 2556, $sformatf("round %0d covered %0d pairs", round, pairs));
      $display("tb_secded: round %0d covered %0d pairs", round, pairs);
    end

    // Poison is always flagged
    $display("tb_secded: poison");
    for (int unsigned n = 0; n < 500; n++) begin
      data = (n == 0) ? '0 : (n == 1) ? '1 : random_word();
      encode(data, 1'b1, code);
      decode(code);
      check(dec_uncorrectable && !dec_corrected && (dec_data === data),
            $sformatf("poisoned %h gave c%0b u%0b", data, dec_corrected, dec_uncorrectable));
    end

    // Count poison that survives one more flipped bit, for information
    poison_kept = 0;
    data = random_word();
    for (int unsigned i = 0; i < CodeBits; i++) begin
      encode(data, 1'b1, code);
      code[i] = ~code[i];
      decode(code);
      if (dec_uncorrectable) begin
        poison_kept++;
      end
    end
    $display("tb_secded: poison plus one flipped bit stays uncorrectable at %0d of %0d bits",
             poison_kept, CodeBits);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_secded: %0d checks failed", failed);
    end
    $finish;
  end

endmodule
