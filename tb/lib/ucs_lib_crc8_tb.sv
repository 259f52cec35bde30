// Self-checking bench of ucs_lib_crc8: every (register, byte) pair against a bit-serial
// computation and a polynomial long division written here from the generator x^8 + x^2 + x + 1,
// random chains of bytes, and the worked HEC examples of the library cells specification.
module ucs_lib_crc8_tb;
  localparam logic [7:0] Poly = 8'h07;  // x^8 + x^2 + x + 1, the x^8 term implied
  localparam logic [8:0] PolyFull = 9'h107;
  localparam logic [7:0] HecCoset = 8'h55;
  localparam int MaxPrinted = 10;
  localparam int DefaultChains = 2000;
  localparam int HeaderBits = 40;  // four header octets and the HEC

  logic [7:0] crc_in = 8'h00;
  logic [7:0] crc_data = 8'h00;
  wire  [7:0] crc_out;

  ucs_lib_crc8 dut (
      .crc_in  (crc_in),
      .crc_data(crc_data),
      .crc_out (crc_out)
  );

  string test_name = "";
  int errors = 0;
  string first_error = "";
  longint steps_checked = 0;
  function automatic void fail(string what);
    errors++;
    if (first_error == "") first_error = what;
    if (errors <= MaxPrinted) $display("ERROR: %s", what);
  endfunction
  task automatic finish_test(bit passed, string reason);
    if (passed && errors == 0) begin
      $display("TEST PASSED %s", test_name);
      $finish;
    end else begin
      $display("TEST FAILED %s: %s", test_name, errors != 0 ? first_error : reason);
      $fatal(1, "%s", errors != 0 ? first_error : reason);
    end
  endtask

  int unsigned rng_state;
  function automatic int unsigned next_rand();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  // Bit-serial, MSB first, as the specification defines the step.
  function automatic logic [7:0] serial_step(logic [7:0] crc, logic [7:0] data);
    logic feedback;
    for (int bit_no = 7; bit_no >= 0; bit_no--) begin
      feedback = crc[7] ^ data[bit_no];
      crc = {crc[6:0], 1'b0};
      if (feedback) crc = crc ^ Poly;
    end
    return crc;
  endfunction

  // The same step as ((crc + data) * x^8) mod G(x), by long division of a 16-bit polynomial.
  function automatic logic [7:0] division_step(logic [7:0] crc, logic [7:0] data);
    logic [15:0] dividend = {crc ^ data, 8'h00};
    for (int degree = 15; degree >= 8; degree--)
    if (dividend[degree]) dividend = dividend ^ (16'(PolyFull) << (degree - 8));
    return dividend[7:0];
  endfunction

  task automatic apply(logic [7:0] crc, logic [7:0] data, output logic [7:0] result);
    crc_in   = crc;
    crc_data = data;
    #1;
    result = crc_out;
    steps_checked++;
  endtask

  task automatic check_step(logic [7:0] crc, logic [7:0] data);
    logic [7:0] got, serial, divided;
    apply(crc, data, got);
    serial  = serial_step(crc, data);
    divided = division_step(crc, data);
    if (serial !== divided)
      fail($sformatf(
           "bench's own computations disagree for %h, %h: %h and %h", crc, data, serial, divided));
    if (got !== serial) fail($sformatf("step(%h, %h) = %h, bit-serial %h", crc, data, got, serial));
  endtask

  // Every register value against every byte: all 65,536 pairs.
  task automatic test_exhaustive();
    for (int crc = 0; crc < 256; crc++)
      for (int data = 0; data < 256; data++) check_step(8'(crc), 8'(data));
  endtask

  // Chains of 1 to 64 bytes from a random register, one step per byte, against the bit-serial
  // computation over the whole stream.
  task automatic test_chains(int chains);
    logic [7:0] dut_crc, ref_crc, data, got;
    int length;
    for (int chain = 0; chain < chains; chain++) begin
      dut_crc = 8'(next_rand());
      ref_crc = dut_crc;
      length  = 1 + int'(next_rand() % 64);
      for (int k = 0; k < length; k++) begin
        data = 8'(next_rand());
        apply(dut_crc, data, got);
        dut_crc = got;
        ref_crc = serial_step(ref_crc, data);
      end
      if (dut_crc !== ref_crc)
        fail($sformatf(
             "chain %0d of %0d bytes ends at %h, bit-serial %h", chain, length, dut_crc, ref_crc));
    end
  endtask

  // The worked examples typed from the specification's table, and the HEC use: initial value
  // 0, four steps, the coset 0x55; a fifth step over HEC ^ 0x55 gives the syndrome.
  task automatic expect_step(logic [7:0] crc, logic [7:0] data, logic [7:0] expected);
    logic [7:0] got;
    apply(crc, data, got);
    if (got !== expected)
      fail($sformatf("worked example step(%h, %h) = %h, specified %h", crc, data, got, expected));
  endtask
  task automatic hec_of(logic [31:0] header, output logic [7:0] hec);
    logic [7:0] crc = 8'h00;
    logic [7:0] got;
    for (int octet = 3; octet >= 0; octet--) begin
      apply(crc, header[8*octet+:8], got);
      crc = got;
    end
    hec = crc ^ HecCoset;
  endtask
  task automatic syndrome_of(logic [39:0] cell_header, output logic [7:0] syndrome);
    logic [7:0] crc = 8'h00;
    logic [7:0] got;
    for (int octet = 4; octet >= 1; octet--) begin
      apply(crc, cell_header[8*octet+:8], got);
      crc = got;
    end
    apply(crc, cell_header[7:0] ^ HecCoset, got);
    syndrome = got;
  endtask
  task automatic test_hec();
    logic [7:0] hec, syndrome;
    logic [7:0] seen[logic [7:0]];
    logic [39:0] cell_header;
    expect_step(8'h00, 8'h01, 8'h07);
    expect_step(8'h00, 8'h00, 8'h00);
    expect_step(8'h00, 8'h12, 8'h7E);
    expect_step(8'h7E, 8'h34, 8'hF1);
    expect_step(8'hF1, 8'h56, 8'h7C);
    expect_step(8'h7C, 8'h78, 8'h1C);
    hec_of(32'h0000_0001, hec);
    if (hec !== 8'h52)
      fail($sformatf("HEC of the idle header 00 00 00 01 is %h, I.432 gives 52", hec));
    hec_of(32'h1234_5678, hec);
    if (hec !== 8'h49) fail($sformatf("HEC of the header 12 34 56 78 is %h, specified 49", hec));
    // step(c, c) = 0 for every c.
    for (int c = 0; c < 256; c++) expect_step(8'(c), 8'(c), 8'h00);
    // Correct headers give syndrome 0; each single-bit error a distinct non-zero syndrome.
    for (int trial = 0; trial < 200; trial++) begin
      cell_header[39:8] = next_rand();
      hec_of(cell_header[39:8], hec);
      cell_header[7:0] = hec;
      syndrome_of(cell_header, syndrome);
      if (syndrome !== 8'h00) fail($sformatf("syndrome %h for a correct header", syndrome));
      seen.delete();
      for (int bit_no = 0; bit_no < HeaderBits; bit_no++) begin
        syndrome_of(cell_header ^ (40'd1 << bit_no), syndrome);
        if (syndrome == 8'h00 || seen.exists(syndrome))
          fail($sformatf(
               "single-bit error at bit %0d gives syndrome %h, not distinct", bit_no, syndrome));
        seen[syndrome] = 8'(bit_no);
      end
    end
  endtask

  initial begin
    static int seed = 1;
    static int chains = DefaultChains;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("chains=%d", chains));
    rng_state = 32'h6A09_E667 ^ seed;
    if (rng_state == 0) rng_state = 1;
    case (test_name)
      "exhaustive": test_exhaustive();
      "chains": test_chains(chains);
      "hec": test_hec();
      default: finish_test(1'b0, $sformatf("unknown test '%s'", test_name));
    endcase
    $display("lib_crc8: %0d steps checked", steps_checked);
    $display("METRIC lib_crc8 %s steps_checked=%0d", test_name, steps_checked);
    if (steps_checked == 0) fail("no step was checked");
    finish_test(1'b1, "");
  end
endmodule
