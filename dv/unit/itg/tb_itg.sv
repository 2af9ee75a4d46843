// Integrity unit testbench
module tb_itg;
  import ura_pkg::*;

  import "DPI-C" function int itg_tb_crc32(
    input bit [511:0] flit,
    input int num_bytes
  );

  localparam int WAYS = 3;
  localparam int FEC_CRC_BYTE = 54;
  localparam int RAW_CRC_BYTE = 60;
  localparam int LATENCY = 2;
  localparam int SINGLE_VALUES = 255;
  localparam bit [15:0] FIELD_POLY = 16'h1A9;

  typedef bit [URA_FLIT_BITS-1:0] flit_t;

  typedef struct {
    flit_t flit;
    bit ok;
    ura_itg_evt_t evt;
    int due;
  } expect_t;

  logic clk;
  logic rst_n;
  ura_flit_t rty_itg_flit_t3;
  ura_flit_t itg_lan_flit_t3;
  logic lan_itg_valid_r2;
  ura_flit_t lan_itg_flit_r2;
  logic itg_rty_valid_r4;
  ura_flit_t itg_rty_flit_r4;
  logic itg_rty_ok_r4;
  ura_fec_e lan_all_fec_mode;
  logic lan_all_down;
  ura_itg_evt_t itg_csr_evt;
  logic [7:0] log_element;
  logic [7:0] log_result;

  int cycle;
  int checks;
  int errors;
  expect_t pending[$];
  flit_t stimulus[$];
  expect_t stimulus_expect[$];

  ura_itg dut (
      .clk(clk),
      .rst_n(rst_n),
      .rty_itg_flit_t3(rty_itg_flit_t3),
      .itg_lan_flit_t3(itg_lan_flit_t3),
      .lan_itg_valid_r2(lan_itg_valid_r2),
      .lan_itg_flit_r2(lan_itg_flit_r2),
      .itg_rty_valid_r4(itg_rty_valid_r4),
      .itg_rty_flit_r4(itg_rty_flit_r4),
      .itg_rty_ok_r4(itg_rty_ok_r4),
      .lan_all_fec_mode(lan_all_fec_mode),
      .lan_all_down(lan_all_down),
      .itg_csr_evt(itg_csr_evt)
  );

  ura_itg_gflog u_log (
      .element(log_element),
      .element_log(log_result)
  );

  // Clock and cycle count
  initial clk = 1'b0;
  always #5 clk = ~clk;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Bookkeeping
  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, message);
    end
  endfunction

  // Reference model of the field, the encoder and the decoder
  class itg_model;
    bit [7:0] exp_table[255];
    int log_table[256];

    // Field model: carry-less product, then reduction
    function bit [7:0] gf_mul(bit [7:0] lhs, bit [7:0] rhs);
      bit [15:0] product;
      product = '0;
      for (int i = 0; i < 8; i++) begin
        if (rhs[i]) product ^= 16'(lhs) << i;
      end
      for (int i = 15; i >= 8; i--) begin
        if (product[i]) product ^= FIELD_POLY << (i - 8);
      end
      return product[7:0];
    endfunction

    function new();
      bit [7:0] power;
      power = 8'd1;
      for (int i = 0; i < 256; i++) log_table[i] = -1;
      for (int exponent = 0; exponent < 255; exponent++) begin
        exp_table[exponent] = power;
        log_table[power] = exponent;
        power = gf_mul(power, 8'd2);
      end
    endfunction

    function bit [7:0] alpha_pow(int exponent);
      return exp_table[((exponent%255)+255)%255];
    endfunction

    function bit [7:0] gf_div(bit [7:0] lhs, bit [7:0] rhs);
      if (lhs == 0) return 8'd0;
      return alpha_pow(log_table[lhs] - log_table[rhs]);
    endfunction

    function int way_symbols(int way);
      return (way == 0) ? 22 : 21;
    endfunction

    function void syndromes(flit_t flit, int way, output bit [7:0] sum, output bit [7:0] weighted);
      bit [7:0] symbol_value;
      sum = '0;
      weighted = '0;
      for (int symbol = 0; symbol < way_symbols(way); symbol++) begin
        symbol_value = flit[(3*symbol+way)*8+:8];
        sum ^= symbol_value;
        weighted ^= gf_mul(symbol_value, exp_table[symbol]);
      end
    endfunction

    function bit [31:0] zlib_crc(flit_t flit, int num_bytes);
      return 32'(itg_tb_crc32(flit, num_bytes));
    endfunction

    // Reference encoder: solve c_p + c_q = T0 and c_p a^p + c_q a^q = T1 per way
    function flit_t add_checks(flit_t flit);
      flit_t out;
      int first;
      bit [7:0] sum;
      bit [7:0] weighted;
      bit [7:0] high;
      out = flit;
      for (int way = 0; way < WAYS; way++) begin
        first = way_symbols(way) - 2;
        sum = '0;
        weighted = '0;
        for (int symbol = 0; symbol < first; symbol++) begin
          sum ^= out[(3*symbol+way)*8+:8];
          weighted ^= gf_mul(out[(3*symbol+way)*8+:8], exp_table[symbol]);
        end
        high = gf_div(gf_mul(weighted, alpha_pow(-first)) ^ sum, 8'h03);
        out[(3*first+way)*8+:8] = sum ^ high;
        out[(3*(first+1)+way)*8+:8] = high;
      end
      return out;
    endfunction

    function flit_t ref_encode(flit_t flit, bit fec);
      flit_t out;
      out = flit;
      if (fec) begin
        out[FEC_CRC_BYTE*8+:32] = zlib_crc(flit, FEC_CRC_BYTE);
        out = add_checks(out);
      end else begin
        out[RAW_CRC_BYTE*8+:32] = zlib_crc(flit, RAW_CRC_BYTE);
      end
      return out;
    endfunction

    // Reference decoder
    function void ref_decode(flit_t flit, bit fec, output flit_t out, output bit ok,
                             output ura_itg_evt_t evt);
      bit [7:0] sum;
      bit [7:0] weighted;
      bit uncorrectable;
      bit crc_good;
      int location;
      int index;
      out = flit;
      evt = '0;
      uncorrectable = 1'b0;
      if (fec) begin
        for (int way = 0; way < WAYS; way++) begin
          syndromes(flit, way, sum, weighted);
          if (sum != 0 && weighted != 0) begin
            location = (log_table[weighted] - log_table[sum] + 255) % 255;
            if (location < way_symbols(way)) begin
              index = 3 * location + way;
              out[index*8+:8] ^= sum;
              evt.corrected[way] = 1'b1;
              evt.word_corrected[index/4] = 1'b1;
            end else begin
              uncorrectable = 1'b1;
            end
          end else if (sum != 0 || weighted != 0) begin
            uncorrectable = 1'b1;
          end
        end
        crc_good = (zlib_crc(out, FEC_CRC_BYTE) == out[FEC_CRC_BYTE*8+:32]);
      end else begin
        crc_good = (zlib_crc(out, RAW_CRC_BYTE) == out[RAW_CRC_BYTE*8+:32]);
      end
      ok = crc_good && !uncorrectable;
      evt.uncorrectable = uncorrectable;
      evt.crc_err = !crc_good && !uncorrectable;
    endfunction
  endclass

  itg_model model;

  // Stimulus helpers
  function automatic flit_t random_flit();
    flit_t flit;
    for (int word = 0; word < URA_FLIT_BITS / 32; word++) flit[word*32+:32] = $urandom();
    return flit;
  endfunction

  function automatic bit [7:0] random_nonzero();
    return 8'($urandom_range(1, 255));
  endfunction

  function automatic flit_t add_error(flit_t flit, int way, int symbol, bit [7:0] value);
    flit_t out;
    out = flit;
    out[(3*symbol+way)*8+:8] ^= value;
    return out;
  endfunction

  // Queue one flit for r2 and return its expected result
  function automatic expect_t queue_flit(flit_t flit);
    expect_t item;
    model.ref_decode(flit, lan_all_fec_mode == URA_FEC_SSC3, item.flit, item.ok, item.evt);
    stimulus.push_back(flit);
    stimulus_expect.push_back(item);
    return item;
  endfunction

  // Drive the queued flits, back to back with random gaps
  task automatic play();
    expect_t item;
    @(negedge clk);
    while (stimulus.size() != 0) begin
      item = stimulus_expect.pop_front();
      item.due = cycle + LATENCY;
      pending.push_back(item);
      lan_itg_valid_r2 = 1'b1;
      lan_itg_flit_r2  = stimulus.pop_front();
      @(negedge clk);
      lan_itg_valid_r2 = 1'b0;
      lan_itg_flit_r2  = random_flit();
      if ($urandom_range(0, 3) == 0) begin
        repeat ($urandom_range(1, 3)) @(negedge clk);
      end
    end
  endtask

  task automatic idle(int cycles);
    lan_itg_valid_r2 = 1'b0;
    repeat (cycles) @(negedge clk);
  endtask

  task automatic drain();
    play();
    idle(LATENCY + 2);
    check(pending.size() == 0, "results missing after drain");
  endtask

  task automatic set_mode(ura_fec_e mode);
    drain();
    lan_all_down = 1'b1;
    idle(2);
    lan_all_fec_mode = mode;
    idle(2);
    lan_all_down = 1'b0;
    idle(1);
  endtask

  // Output monitor, just after the falling edge so that a reset raised there has landed
  always @(negedge clk) begin
    expect_t item;
    #1;
    if (!rst_n) begin
      check(!itg_rty_valid_r4 && itg_csr_evt == '0, "output active in reset");
    end else if (itg_rty_valid_r4) begin
      if (pending.size() == 0) begin
        check(1'b0, "unexpected output");
      end else begin
        item = pending.pop_front();
        check(item.due == cycle, $sformatf("latency %0d", cycle - item.due + LATENCY));
        check(itg_rty_flit_r4 == item.flit, "flit mismatch");
        check(itg_rty_ok_r4 == item.ok, $sformatf("ok %0b, want %0b", itg_rty_ok_r4, item.ok));
        check(itg_csr_evt == item.evt, $sformatf("events %h, want %h", itg_csr_evt, item.evt));
      end
    end else begin
      check(pending.size() == 0 || pending[0].due > cycle, "output missing");
      check(itg_csr_evt == '0 && !itg_rty_ok_r4, "events without valid");
    end
  end

  // Composite log against the direct log, every nonzero element
  task automatic test_log();
    for (int element = 1; element < 256; element++) begin
      log_element = 8'(element);
      #1;
      check(int'(log_result) == model.log_table[element], $sformatf(
            "log %0d gives %0d, want %0d", element, log_result, model.log_table[element]));
    end
    for (int power = 0; power < 15; power++) begin
      log_element = model.exp_table[17*power];
      #1;
      check(u_log.high == 0, "subfield element has b != 0");
      check(int'(log_result) == 17 * power, "log with b = 0");
      log_element = model.exp_table[17*power+1];
      #1;
      check(u_log.low == 0, "alpha times subfield element has a != 0");
      check(int'(log_result) == 17 * power + 1, "log with a = 0");
    end
  endtask

  // Transmit encoder
  task automatic test_encoder(bit fec, int count);
    flit_t flit;
    flit_t encoded;
    flit_t junk;
    bit [7:0] sum;
    bit [7:0] weighted;
    int junk_first;
    junk_first = fec ? FEC_CRC_BYTE : RAW_CRC_BYTE;
    // Zero header and payload, the example of the interface specification
    rty_itg_flit_t3 = '0;
    #1;
    check(!fec || itg_lan_flit_t3[FEC_CRC_BYTE*8+:32] == 32'h35A3_6DFD, "CRC of zero flit");
    for (int n = 0; n < count; n++) begin
      flit = random_flit();
      rty_itg_flit_t3 = flit;
      #1;
      encoded = itg_lan_flit_t3;
      check(encoded == model.ref_encode(flit, fec), "encoder output");
      if (fec) begin
        for (int way = 0; way < WAYS; way++) begin
          model.syndromes(encoded, way, sum, weighted);
          check(sum == 0 && weighted == 0, "encoded model.syndromes nonzero");
        end
      end
      junk = random_flit();
      for (int index = junk_first; index < URA_FLIT_BYTES; index++) begin
        flit[index*8+:8] = junk[index*8+:8];
      end
      rty_itg_flit_t3 = flit;
      #1;
      check(itg_lan_flit_t3 == encoded, "encoder depends on bytes past the payload");
    end
  endtask

  // Receive with FEC on
  task automatic test_fec_receive();
    flit_t clean;
    flit_t damaged;
    expect_t item;
    int first;
    int second;
    int location;
    bit [7:0] value;
    bit [7:0] other;
    bit [7:0] sum;

    // Clean flits, back to back and with gaps
    for (int n = 0; n < 200; n++) begin
      clean = model.ref_encode(random_flit(), 1'b1);
      item  = queue_flit(clean);
      check(item.ok && item.evt == '0, "clean flit not clean in model");
    end

    // Every single-symbol error at every position, every value
    for (int way = 0; way < WAYS; way++) begin
      for (int symbol = 0; symbol < model.way_symbols(way); symbol++) begin
        for (int error = 1; error <= SINGLE_VALUES; error++) begin
          clean = model.ref_encode(random_flit(), 1'b1);
          item  = queue_flit(add_error(clean, way, symbol, 8'(error)));
          check(
              item.ok && item.flit == clean && item.evt.corrected == 3'(1 << way)
                && item.evt.word_corrected == 16'(1 << ((3 * symbol + way) / 4)),
              "single error not corrected in model");
        end
      end
    end
    drain();

    // One error in each way
    for (int n = 0; n < 300; n++) begin
      clean   = model.ref_encode(random_flit(), 1'b1);
      damaged = clean;
      for (int way = 0; way < WAYS; way++) begin
        damaged = add_error(damaged, way, $urandom_range(0, model.way_symbols(way) - 1),
                            random_nonzero());
      end
      item = queue_flit(damaged);
      check(item.ok && item.flit == clean && item.evt.corrected == 3'b111,
            "three single errors not corrected in model");
    end

    // Double errors in one way are never accepted
    for (int n = 0; n < 2000; n++) begin
      int way;
      way = $urandom_range(0, WAYS - 1);
      first = $urandom_range(0, model.way_symbols(way) - 1);
      second = (first + $urandom_range(1, model.way_symbols(way) - 1)) % model.way_symbols(way);
      clean = model.ref_encode(random_flit(), 1'b1);
      damaged =
          add_error(add_error(clean, way, first, random_nonzero()), way, second, random_nonzero());
      item = queue_flit(damaged);
      check(!item.ok, "double error accepted in model");
    end

    // S0 nonzero, S1 zero: e2 = e1 * alpha^(j1-j2)
    for (int n = 0; n < 300; n++) begin
      int way;
      way = $urandom_range(0, WAYS - 1);
      first = $urandom_range(0, model.way_symbols(way) - 1);
      second = (first + $urandom_range(1, model.way_symbols(way) - 1)) % model.way_symbols(way);
      value = random_nonzero();
      other = model.gf_mul(value, model.alpha_pow(first - second));
      clean = model.ref_encode(random_flit(), 1'b1);
      damaged = add_error(add_error(clean, way, first, value), way, second, other);
      item = queue_flit(damaged);
      check(!item.ok && item.evt.uncorrectable && !item.evt.crc_err,
            "S1 = 0 case not uncorrectable in model");
    end

    // S1 nonzero, S0 zero: equal errors at two symbols
    for (int n = 0; n < 300; n++) begin
      int way;
      way = $urandom_range(0, WAYS - 1);
      first = $urandom_range(0, model.way_symbols(way) - 1);
      second = (first + $urandom_range(1, model.way_symbols(way) - 1)) % model.way_symbols(way);
      value = random_nonzero();
      clean = model.ref_encode(random_flit(), 1'b1);
      damaged = add_error(add_error(clean, way, first, value), way, second, value);
      item = queue_flit(damaged);
      check(!item.ok && item.evt.uncorrectable && !item.evt.crc_err,
            "S0 = 0 case not uncorrectable in model");
    end

    // k at or past the way length: S0 = s, S1 = s * alpha^k
    for (int way = 0; way < WAYS; way++) begin
      for (location = model.way_symbols(way); location < 255; location++) begin
        first = $urandom_range(0, model.way_symbols(way) - 1);
        second = (first + $urandom_range(1, model.way_symbols(way) - 1)) % model.way_symbols(way);
        sum = random_nonzero();
        value = model.gf_div(
            model.gf_mul(
                sum, model.alpha_pow(location) ^ model.alpha_pow(second)
            ),
            model.alpha_pow(
                first
            ) ^ model.alpha_pow(
                second)
        );
        clean = model.ref_encode(random_flit(), 1'b1);
        damaged = add_error(add_error(clean, way, first, value), way, second, sum ^ value);
        item = queue_flit(damaged);
        check(!item.ok && item.evt.uncorrectable && item.evt.corrected == '0,
              "k past the way not uncorrectable in model");
      end
    end
    drain();

    // Syndromes that are composite elements with b = 0 or a = 0
    for (int power = 0; power < 15; power++) begin
      for (int shift = 0; shift < 2; shift++) begin
        for (int way = 0; way < WAYS; way++) begin
          first = $urandom_range(0, model.way_symbols(way) - 1);
          clean = model.ref_encode(random_flit(), 1'b1);
          item  = queue_flit(add_error(clean, way, first, model.exp_table[17*power+shift]));
          check(item.ok && item.flit == clean, "S0 in subfield not corrected in model");
          item =
              queue_flit(add_error(clean, way, first, model.alpha_pow(17 * power + shift - first)));
          check(item.ok && item.flit == clean, "S1 in subfield not corrected in model");
        end
      end
    end

    // CRC failure with clean model.syndromes
    for (int n = 0; n < 200; n++) begin
      clean = model.ref_encode(random_flit(), 1'b1);
      damaged = clean;
      location = $urandom_range(0, FEC_CRC_BYTE * 8 - 1);
      damaged[location] ^= 1'b1;
      damaged = model.add_checks(damaged);
      item = queue_flit(damaged);
      check(!item.ok && item.evt.crc_err && !item.evt.uncorrectable,
            "CRC failure not flagged in model");
    end

    // Random mix of up to four byte errors anywhere
    for (int n = 0; n < 3000; n++) begin
      clean   = model.ref_encode(random_flit(), 1'b1);
      damaged = clean;
      repeat ($urandom_range(
          0, 4
      )) begin
        int index;
        index = $urandom_range(0, URA_FLIT_BYTES - 1);
        damaged[index*8+:8] ^= random_nonzero();
      end
      item = queue_flit(damaged);
    end
    drain();
  endtask

  // Receive with FEC off
  task automatic test_raw_receive();
    flit_t   clean;
    flit_t   damaged;
    expect_t item;
    for (int n = 0; n < 500; n++) begin
      clean = model.ref_encode(random_flit(), 1'b0);
      item  = queue_flit(clean);
      check(item.ok && item.evt == '0, "clean raw flit not clean in model");
    end
    for (int n = 0; n < 1000; n++) begin
      clean   = model.ref_encode(random_flit(), 1'b0);
      damaged = clean;
      repeat ($urandom_range(
          1, 3
      )) begin
        int position;
        position = $urandom_range(0, URA_FLIT_BITS - 1);
        damaged[position] ^= 1'b1;
      end
      item = queue_flit(damaged);
      if (damaged != clean) begin
        check(!item.ok && item.evt.crc_err && item.flit == damaged, "raw error not flagged");
      end
    end
    drain();
  endtask

  // Link down and reset in the middle of traffic
  task automatic test_flush();
    expect_t item;
    for (int round = 0; round < 20; round++) begin
      repeat ($urandom_range(1, 6)) item = queue_flit(model.ref_encode(random_flit(), 1'b1));
      play();
      lan_all_down = 1'b1;
      pending = pending.find(entry) with (entry.due <= cycle);
      lan_itg_valid_r2 = 1'b1;
      repeat ($urandom_range(
          1, 4
      )) begin
        lan_itg_flit_r2 = random_flit();
        @(negedge clk);
      end
      lan_itg_valid_r2 = 1'b0;
      lan_all_down = 1'b0;
      item = queue_flit(model.ref_encode(random_flit(), 1'b1));
      drain();
    end
    for (int round = 0; round < 10; round++) begin
      repeat ($urandom_range(1, 6)) item = queue_flit(model.ref_encode(random_flit(), 1'b1));
      play();
      rst_n = 1'b0;
      pending.delete();
      idle($urandom_range(1, 3));
      rst_n = 1'b1;
      item  = queue_flit(model.ref_encode(random_flit(), 1'b1));
      drain();
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    model = new();

    rst_n = 1'b0;
    lan_all_down = 1'b0;
    lan_all_fec_mode = URA_FEC_SSC3;
    lan_itg_valid_r2 = 1'b0;
    lan_itg_flit_r2 = '0;
    rty_itg_flit_t3 = '0;
    log_element = 8'd1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    idle(2);

    test_log();
    test_encoder(1'b1, 2000);
    test_fec_receive();
    test_flush();
    set_mode(URA_FEC_NONE);
    test_encoder(1'b0, 2000);
    test_raw_receive();
    set_mode(URA_FEC_SSC3);
    test_fec_receive();

    if (errors == 0) begin
      $display("PASS itg %0d checks", checks);
      $finish;
    end else begin
      $display("FAIL itg %0d of %0d checks failed", errors, checks);
      $fatal(1, "itg unit test failed");
    end
  end

endmodule
