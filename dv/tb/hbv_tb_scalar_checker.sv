// Scalar checker: every generate call of the DRBG against a Hash_DRBG of the testbench's own.
`ifndef HBV_TB_DRBG
`define HBV_TB_DRBG hbv_tb_top.dut.g_drbg.u_drbg
`endif

module hbv_tb_scalar_checker
  import hbv_tb_pkg::*;
();

  localparam int unsigned SeedLen = 440;
  localparam int unsigned SeedBytes = SeedLen / 8;
  localparam logic [255:0] SelftestBlock =
      256'h48f1bd755b6b0625155a440483340d86901795fb5f804e0e5e2720d8c1692912;
  localparam int unsigned OpInstantiate = 1;
  localparam int unsigned OpReseed = 2;
  localparam int unsigned OpUninstantiate = 3;

  // A lowered interval reaches the DRBG before the host task records it, so a call that ends
  // within this many cycles of the change is not held to the new value
  localparam longint IntervalSettle = 4_000;

  typedef byte unsigned bytes_t[$];

  // SHA-256
  localparam logic [31:0] K[64] = '{
      32'h428a2f98, 32'h71374491, 32'hb5c0fbcf, 32'he9b5dba5, 32'h3956c25b, 32'h59f111f1,
      32'h923f82a4, 32'hab1c5ed5, 32'hd807aa98, 32'h12835b01, 32'h243185be, 32'h550c7dc3,
      32'h72be5d74, 32'h80deb1fe, 32'h9bdc06a7, 32'hc19bf174, 32'he49b69c1, 32'hefbe4786,
      32'h0fc19dc6, 32'h240ca1cc, 32'h2de92c6f, 32'h4a7484aa, 32'h5cb0a9dc, 32'h76f988da,
      32'h983e5152, 32'ha831c66d, 32'hb00327c8, 32'hbf597fc7, 32'hc6e00bf3, 32'hd5a79147,
      32'h06ca6351, 32'h14292967, 32'h27b70a85, 32'h2e1b2138, 32'h4d2c6dfc, 32'h53380d13,
      32'h650a7354, 32'h766a0abb, 32'h81c2c92e, 32'h92722c85, 32'ha2bfe8a1, 32'ha81a664b,
      32'hc24b8b70, 32'hc76c51a3, 32'hd192e819, 32'hd6990624, 32'hf40e3585, 32'h106aa070,
      32'h19a4c116, 32'h1e376c08, 32'h2748774c, 32'h34b0bcb5, 32'h391c0cb3, 32'h4ed8aa4a,
      32'h5b9cca4f, 32'h682e6ff3, 32'h748f82ee, 32'h78a5636f, 32'h84c87814, 32'h8cc70208,
      32'h90befffa, 32'ha4506ceb, 32'hbef9a3f7, 32'hc67178f2
  };
  localparam logic [255:0] H0 =
      256'h6a09e667_bb67ae85_3c6ef372_a54ff53a_510e527f_9b05688c_1f83d9ab_5be0cd19;

  function automatic logic [31:0] rotr(logic [31:0] x, int unsigned n);
    return (x >> n) | (x << (32 - n));
  endfunction

  function automatic logic [255:0] compress(logic [255:0] state, logic [511:0] block);
    logic [31:0] w[64];
    logic [31:0] a, b, c, d, e, f, g, h;
    logic [31:0] t1, t2;
    for (int i = 0; i < 16; i++) w[i] = block[511-32*i-:32];
    for (int i = 16; i < 64; i++) begin
      logic [31:0] s0 = rotr(w[i-15], 7) ^ rotr(w[i-15], 18) ^ (w[i-15] >> 3);
      logic [31:0] s1 = rotr(w[i-2], 17) ^ rotr(w[i-2], 19) ^ (w[i-2] >> 10);
      w[i] = w[i-16] + s0 + w[i-7] + s1;
    end
    {a, b, c, d, e, f, g, h} = state;
    for (int i = 0; i < 64; i++) begin
      t1 = h + (rotr(e, 6) ^ rotr(e, 11) ^ rotr(e, 25)) + ((e & f) ^ (~e & g)) + K[i] + w[i];
      t2 = (rotr(a, 2) ^ rotr(a, 13) ^ rotr(a, 22)) + ((a & b) ^ (a & c) ^ (b & c));
      h = g;
      g = f;
      f = e;
      e = d + t1;
      d = c;
      c = b;
      b = a;
      a = t1 + t2;
    end
    return {
      state[255:224] + a,
      state[223:192] + b,
      state[191:160] + c,
      state[159:128] + d,
      state[127:96] + e,
      state[95:64] + f,
      state[63:32] + g,
      state[31:0] + h
    };
  endfunction

  function automatic logic [255:0] sha256(bytes_t data);
    logic [255:0] state = H0;
    longint unsigned bits = 64'(data.size()) * 8;
    bytes_t padded = data;
    padded.push_back(8'h80);
    while (padded.size() % 64 != 56) padded.push_back(8'h00);
    for (int i = 7; i >= 0; i--) padded.push_back(bits[8*i+:8]);
    for (int unsigned offset = 0; offset < padded.size(); offset += 64) begin
      logic [511:0] block;
      for (int unsigned k = 0; k < 64; k++) block[511-8*k-:8] = padded[offset+k];
      state = compress(state, block);
    end
    return state;
  endfunction

  // HASH_DRBG
  function automatic bytes_t seed_bytes(logic [SeedLen-1:0] value);
    bytes_t out;
    for (int k = SeedBytes - 1; k >= 0; k--) out.push_back(value[8*k+:8]);
    return out;
  endfunction

  // Hash_df to seedlen: two digests, the leftmost 440 bits
  function automatic logic [SeedLen-1:0] hash_df(bytes_t data);
    logic [511:0] digests;
    for (int unsigned counter = 1; counter <= 2; counter++) begin
      bytes_t input_bytes = data;
      input_bytes.push_front(8'hb8);
      input_bytes.push_front(8'h01);
      input_bytes.push_front(8'h00);
      input_bytes.push_front(8'h00);
      input_bytes.push_front(8'(counter));
      digests[512-256*counter+:256] = sha256(input_bytes);
    end
    return digests[511-:SeedLen];
  endfunction

  bit                instantiated = 0;
  logic [SeedLen-1:0] v = '0;
  logic [SeedLen-1:0] c = '0;
  longint unsigned   reseed_counter = 0;

  function automatic void set_seed(logic [SeedLen-1:0] seed);
    bytes_t data = seed_bytes(seed);
    data.push_front(8'h00);
    v = seed;
    c = hash_df(data);
    reseed_counter = 1;
    instantiated = 1;
  endfunction

  function automatic void instantiate(bytes_t entropy, bytes_t nonce);
    bytes_t data = entropy;
    foreach (nonce[k]) data.push_back(nonce[k]);
    set_seed(hash_df(data));
  endfunction

  function automatic void reseed(bytes_t entropy);
    bytes_t data = seed_bytes(v);
    data.push_front(8'h01);
    foreach (entropy[k]) data.push_back(entropy[k]);
    set_seed(hash_df(data));
  endfunction

  function automatic void uninstantiate();
    v = '0;
    c = '0;
    reseed_counter = 0;
    instantiated = 0;
  endfunction

  function automatic logic [255:0] generate_block();
    bytes_t data = seed_bytes(v);
    logic [255:0] block = sha256(data);
    logic [255:0] h;
    data.push_front(8'h03);
    h = sha256(data);
    v = v + SeedLen'(h) + c + SeedLen'(reseed_counter);
    reseed_counter++;
    return block;
  endfunction

  // Known-answer test of the checker itself, before the first edge
  initial begin
    bytes_t entropy;
    bytes_t nonce;
    for (int k = 0; k < 32; k++) entropy.push_back(8'(k));
    for (int k = 32; k < 48; k++) nonce.push_back(8'(k));
    instantiate(entropy, nonce);
    if (generate_block() != SelftestBlock) $fatal(1, "scalar checker: Hash_DRBG model fails its known answer");
    uninstantiate();
  end

  // WATCH
  longint unsigned calls = 0;
  longint unsigned calls_since_instantiate = 0;
  longint unsigned stale_calls = 0;
  int unsigned     commands = 0;
  int unsigned     mismatches = 0;
  bit              selftest_seen = 0;
  bit              selftest_matched = 0;
  logic [63:0]     scalars[$];  // of calls not dropped, in the order the responses must give them

  function automatic void fail(string what);
    mismatches++;
    check(0, $sformatf("scalar checker: %s", what));
  endfunction

  function automatic void take_call(logic [255:0] block, bit stale);
    logic [255:0] expected;
    calls++;
    if (!instantiated) begin
      fail($sformatf("generate call %0d while the DRBG is not instantiated", calls));
      return;
    end
    if (reseed_counter > 64'(hbv_tb_top.drbg_interval)
        && cycle - hbv_tb_top.drbg_interval_cycle > IntervalSettle) begin
      fail($sformatf("generate call %0d with reseed counter %0d above the interval %0d", calls,
                     reseed_counter, hbv_tb_top.drbg_interval));
    end
    calls_since_instantiate++;
    expected = generate_block();
    if (block != expected) begin
      fail($sformatf("generate call %0d (%0d since INSTANTIATE) block %h, expected %h", calls,
                     calls_since_instantiate, block, expected));
    end
    if (stale) stale_calls++;
    else scalars.push_back(expected[255:192] | 64'h8000_0000_0000_0000);
  endfunction

  function automatic void take_command(int unsigned op, bit pass);
    int unsigned queued;
    logic [32*12-1:0] seed;
    bytes_t entropy;
    bytes_t nonce;
    commands++;
    if (hbv_tb_top.drbg_command_ops.size() == 0) begin
      fail($sformatf("command %0d (op %0d) took effect with no accepted command queued", commands, op));
      return;
    end
    queued = hbv_tb_top.drbg_command_ops.pop_front();
    seed = hbv_tb_top.drbg_command_seeds.pop_front();
    if (queued != op) fail($sformatf("command %0d took effect as op %0d, written as %0d", commands, op, queued));
    for (int k = 0; k < 32; k++) entropy.push_back(seed[8*k+:8]);
    for (int k = 32; k < 48; k++) nonce.push_back(seed[8*k+:8]);
    case (queued)
      OpInstantiate: begin
        if (selftest_seen && pass != selftest_matched) begin
          fail($sformatf("INSTANTIATE %0d: known-answer block %s the constant but pass is %0d",
                         commands, selftest_matched ? "equals" : "differs from", pass));
        end
        if (pass) instantiate(entropy, nonce);
        else uninstantiate();
        calls_since_instantiate = 0;
      end
      OpReseed: begin
        if (!instantiated) fail($sformatf("RESEED %0d took effect while not instantiated", commands));
        else reseed(entropy);
      end
      OpUninstantiate: uninstantiate();
      default: fail($sformatf("command %0d with op %0d", commands, queued));
    endcase
    selftest_seen = 0;
  endfunction

  logic [63:0] expected_scalar;

  // A call that ends in the cycle of a command was made with the state before it
  always @(posedge hbv_tb_top.clk) begin
    if (!hbv_tb_top.rst_n) begin
      uninstantiate();
      scalars.delete();
      selftest_seen = 0;
    end else begin
      if (`HBV_TB_DRBG.call_done) begin
        if (`HBV_TB_DRBG.selftest_active) begin
          selftest_seen = 1;
          selftest_matched = `HBV_TB_DRBG.call_block == SelftestBlock;
        end else begin
          take_call(`HBV_TB_DRBG.call_block, `HBV_TB_DRBG.call_stale);
        end
      end
      if (`HBV_TB_DRBG.cmd_done) begin
        take_command(int'(`HBV_TB_DRBG.cmd_op), `HBV_TB_DRBG.cmd_pass);
      end
      if (`HBV_TB_DRBG.rsp_valid_o && !`HBV_TB_DRBG.rsp_o.fail) begin
        if (scalars.size() == 0) begin
          fail($sformatf("scalar %h delivered with no generate call behind it", `HBV_TB_DRBG.rsp_o.scalar));
        end else begin
          expected_scalar = scalars.pop_front();
          if (`HBV_TB_DRBG.rsp_o.scalar != expected_scalar) begin
            fail($sformatf("scalar %h delivered, expected %h", `HBV_TB_DRBG.rsp_o.scalar, expected_scalar));
          end
        end
      end
    end
  end

  // Accepted commands that never took effect, and scalars never delivered, at the end of a test
  function automatic void finish();
    check(hbv_tb_top.drbg_command_ops.size() == 0, $sformatf(
          "scalar checker: %0d accepted DRBG commands never took effect", hbv_tb_top.drbg_command_ops.size()));
    check(scalars.size() == 0, $sformatf(
          "scalar checker: %0d scalars of generate calls never delivered", scalars.size()));
    $display("scalar checker: %0d generate calls (%0d dropped), %0d commands, %0d mismatches", calls,
             stale_calls, commands, mismatches);
  endfunction

endmodule
