// SHA-256 round datapath, four stages deep, shared by the streams of one hash unit.
module hbv_sha256_round #(
    parameter int unsigned StreamW = 2
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               issue_valid_i,
    input  logic [StreamW-1:0] issue_stream_i,
    input  logic [        5:0] issue_round_i,
    input  logic [      255:0] issue_state_i,   // {a, b, c, d, e, f, g, h}
    input  logic [       31:0] issue_w0_i,      // W[t]
    input  logic [       31:0] issue_w1_i,      // W[t+1]
    input  logic [       31:0] issue_w9_i,      // W[t+9]
    input  logic [       31:0] issue_w14_i,     // W[t+14]
    output logic               wb_valid_o,
    output logic [StreamW-1:0] wb_stream_o,
    output logic [       31:0] wb_a_o,
    output logic [       31:0] wb_e_o,
    output logic [       31:0] wb_w_o           // W[t+16]
);

  localparam int unsigned WordW = 32;
  typedef logic [WordW-1:0] word_t;

  localparam word_t RoundConst[64] = '{
      32'h428a2f98,
      32'h71374491,
      32'hb5c0fbcf,
      32'he9b5dba5,
      32'h3956c25b,
      32'h59f111f1,
      32'h923f82a4,
      32'hab1c5ed5,
      32'hd807aa98,
      32'h12835b01,
      32'h243185be,
      32'h550c7dc3,
      32'h72be5d74,
      32'h80deb1fe,
      32'h9bdc06a7,
      32'hc19bf174,
      32'he49b69c1,
      32'hefbe4786,
      32'h0fc19dc6,
      32'h240ca1cc,
      32'h2de92c6f,
      32'h4a7484aa,
      32'h5cb0a9dc,
      32'h76f988da,
      32'h983e5152,
      32'ha831c66d,
      32'hb00327c8,
      32'hbf597fc7,
      32'hc6e00bf3,
      32'hd5a79147,
      32'h06ca6351,
      32'h14292967,
      32'h27b70a85,
      32'h2e1b2138,
      32'h4d2c6dfc,
      32'h53380d13,
      32'h650a7354,
      32'h766a0abb,
      32'h81c2c92e,
      32'h92722c85,
      32'ha2bfe8a1,
      32'ha81a664b,
      32'hc24b8b70,
      32'hc76c51a3,
      32'hd192e819,
      32'hd6990624,
      32'hf40e3585,
      32'h106aa070,
      32'h19a4c116,
      32'h1e376c08,
      32'h2748774c,
      32'h34b0bcb5,
      32'h391c0cb3,
      32'h4ed8aa4a,
      32'h5b9cca4f,
      32'h682e6ff3,
      32'h748f82ee,
      32'h78a5636f,
      32'h84c87814,
      32'h8cc70208,
      32'h90befffa,
      32'ha4506ceb,
      32'hbef9a3f7,
      32'hc67178f2
  };

  function automatic word_t rotr(word_t x, int unsigned n);
    return (x >> n) | (x << (WordW - n));
  endfunction

  // STAGE 1: SIGMAS, CHOICE, MAJORITY
  word_t a, b, c, d, e, f, g, h;
  word_t big_sigma0, big_sigma1, choice, majority, small_sigma0, small_sigma1;

  assign {a, b, c, d, e, f, g, h} = issue_state_i;
  assign big_sigma0 = rotr(a, 2) ^ rotr(a, 13) ^ rotr(a, 22);
  assign big_sigma1 = rotr(e, 6) ^ rotr(e, 11) ^ rotr(e, 25);
  assign choice = (e & f) ^ (~e & g);
  assign majority = (a & b) ^ (a & c) ^ (b & c);
  assign small_sigma0 = rotr(issue_w1_i, 7) ^ rotr(issue_w1_i, 18) ^ (issue_w1_i >> 3);
  assign small_sigma1 = rotr(issue_w14_i, 17) ^ rotr(issue_w14_i, 19) ^ (issue_w14_i >> 10);

  logic                s1_valid_q;
  logic  [StreamW-1:0] s1_stream_q;
  word_t               s1_hkw_q;  // h + K[t] + W[t]
  word_t               s1_sum1_q;  // Sigma1(e) + Ch(e, f, g)
  word_t               s1_t2_q;
  word_t               s1_d_q;
  word_t               s1_sched0_q;
  word_t               s1_sched1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q  <= 1'b0;
      s1_stream_q <= '0;
    end else begin
      s1_valid_q  <= issue_valid_i;
      s1_stream_q <= issue_stream_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_valid_i) begin
      s1_hkw_q    <= h + RoundConst[issue_round_i] + issue_w0_i;
      s1_sum1_q   <= big_sigma1 + choice;
      s1_t2_q     <= big_sigma0 + majority;
      s1_d_q      <= d;
      s1_sched0_q <= small_sigma0 + issue_w0_i;
      s1_sched1_q <= small_sigma1 + issue_w9_i;
    end
  end

  // STAGE 2: T1 AND NEXT SCHEDULE WORD
  logic                s2_valid_q;
  logic  [StreamW-1:0] s2_stream_q;
  word_t               s2_t1_q;
  word_t               s2_t2_q;
  word_t               s2_d_q;
  word_t               s2_w_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q  <= 1'b0;
      s2_stream_q <= '0;
    end else begin
      s2_valid_q  <= s1_valid_q;
      s2_stream_q <= s1_stream_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_t1_q <= s1_hkw_q + s1_sum1_q;
      s2_t2_q <= s1_t2_q;
      s2_d_q  <= s1_d_q;
      s2_w_q  <= s1_sched0_q + s1_sched1_q;
    end
  end

  // STAGE 3: NEW A AND E
  logic                s3_valid_q;
  logic  [StreamW-1:0] s3_stream_q;
  word_t               s3_a_q;
  word_t               s3_e_q;
  word_t               s3_w_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q  <= 1'b0;
      s3_stream_q <= '0;
    end else begin
      s3_valid_q  <= s2_valid_q;
      s3_stream_q <= s2_stream_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_a_q <= s2_t1_q + s2_t2_q;
      s3_e_q <= s2_d_q + s2_t1_q;
      s3_w_q <= s2_w_q;
    end
  end

  // STAGE 4: WRITE-BACK INTO THE STREAM
  assign wb_valid_o  = s3_valid_q;
  assign wb_stream_o = s3_stream_q;
  assign wb_a_o      = s3_a_q;
  assign wb_e_o      = s3_e_q;
  assign wb_w_o      = s3_w_q;

endmodule
