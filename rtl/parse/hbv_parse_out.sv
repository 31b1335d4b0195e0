// Result encoder: buffers the OUT words of each context and writes them as big-endian bytes.
module hbv_parse_out #(
    parameter type store_t    = hbv_pkg::hbv_store_t,
    parameter type out_req_t  = hbv_pkg::hbv_out_req_t,
    parameter type out_done_t = hbv_pkg::hbv_out_done_t,
    parameter type wr_req_t   = hbv_pkg::hbv_wr_req_t,
    parameter type wr_beat_t  = hbv_pkg::hbv_wr_beat_t,
    parameter type wr_rsp_t   = hbv_pkg::hbv_wr_rsp_t
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           store_valid_i,
    input  store_t                         store_i,
    input  logic                           flush_valid_i,
    input  logic      [hbv_pkg::CTX_W-1:0] flush_ctx_i,
    input  logic                           out_valid_i,
    output logic                           out_ready_o,
    input  out_req_t                       out_i,
    output logic                           out_done_valid_o,
    output out_done_t                      out_done_o,
    output logic                           wr_req_valid_o,
    input  logic                           wr_req_ready_i,
    output wr_req_t                        wr_req_o,
    output logic                           wr_beat_valid_o,
    input  logic                           wr_beat_ready_i,
    output wr_beat_t                       wr_beat_o,
    input  logic                           wr_rsp_valid_i,
    input  wr_rsp_t                        wr_rsp_i,
    output logic                           busy_o,
    output logic      [hbv_pkg::CTX_W-1:0] busy_ctx_o
);

  import hbv_pkg::*;

  localparam int unsigned OutWords = 4;  // x.c1, x.c0, y.c1, y.c0
  localparam int unsigned OutWordsG1 = 2;  // x, y
  localparam int unsigned OutBeats = OutWords * FP_BYTES / 16;
  localparam int unsigned OutBeatsG1 = OutWordsG1 * FP_BYTES / 16;
  localparam int unsigned OutBytes = OutWords * FP_BYTES;
  localparam int unsigned OutBytesG1 = OutWordsG1 * FP_BYTES;
  localparam logic [7:0] InfinityByte = 8'h40;  // I set, C and S clear
  localparam int unsigned BufDepth = MAX_CONTEXTS * OutWords;

  typedef enum logic [1:0] {
    OUT_IDLE,
    OUT_READ,
    OUT_WRITE,
    OUT_RESPONSE
  } out_state_e;

  // STORE BUFFER
  logic                        store_out;
  logic [        BufDepth-1:0] word_valid_q;
  logic [           GEN_W-1:0] word_gen_q   [BufDepth];
  logic [        BufDepth-1:0] word_zero_q;
  logic [$clog2(BufDepth)-1:0] store_addr;
  logic [        BufDepth-1:0] flush_words;

  assign store_out  = store_valid_i && (store_i.dst.space == SPACE_OUT);
  assign store_addr = {store_i.ctx, store_i.dst.index[1:0]};

  always_comb begin
    flush_words = '0;
    for (int unsigned w = 0; w < OutWords; w++) begin
      flush_words[{flush_ctx_i, 2'(w)}] = flush_valid_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q <= '0;
    end else begin
      word_valid_q <= word_valid_q & ~flush_words;
      if (store_out) word_valid_q[store_addr] <= 1'b1;
    end
  end

  // Each word's zero flag is taken as it is stored, so the write needs no wide compare.
  always_ff @(posedge clk_i) begin
    if (store_out) begin
      word_gen_q[store_addr]  <= store_i.gen;
      word_zero_q[store_addr] <= (store_i.data == '0);
    end
  end

  // WRITER
  out_state_e                          state_q;
  out_req_t                            job_q;
  logic                                infinity_q;
  logic                                job_zero;
  logic       [         1:0]           last_word;
  logic       [         3:0]           last_beat;
  logic       [         1:0]           read_word_q;
  logic                                read_valid_q;
  logic       [         1:0]           fill_word_q;
  logic       [OutWords-1:0][FP_W-1:0] words_q;
  logic       [         3:0]           beat_q;
  logic       [         1:0]           beat_word_q;
  logic       [         1:0]           beat_part_q;
  logic                                req_valid_q;
  logic                                ram_re;
  fp_t                                 ram_rdata;
  logic                                done_valid_q;
  out_done_t                           done_q;

  assign out_ready_o = (state_q == OUT_IDLE) && !done_valid_q;
  assign ram_re = (state_q == OUT_READ);
  assign last_word = job_q.g1 ? 2'(OutWordsG1 - 1) : 2'(OutWords - 1);
  assign last_beat = job_q.g1 ? 4'(OutBeatsG1 - 1) : 4'(OutBeats - 1);

  // Every result word zero is the point at infinity, because (0, 0) lies on neither curve.
  assign job_zero = word_zero_q[{out_i.ctx, 2'd0}] && word_zero_q[{out_i.ctx, 2'd1}]
      && (out_i.g1 || (word_zero_q[{out_i.ctx, 2'd2}] && word_zero_q[{out_i.ctx, 2'd3}]));

  // A context's result words are stored before its DONE barrier, and read only after it.
  hbv_ram_1r1w #(
      .Width      (FP_W),
      .Depth      (BufDepth),
      .NoCollision(1'b1)
  ) u_words (
      .clk_i  (clk_i),
      .we_i   (store_out),
      .waddr_i(store_addr),
      .wdata_i(store_i.data),
      .re_i   (ram_re),
      .raddr_i({job_q.ctx, read_word_q}),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= OUT_IDLE;
      read_word_q  <= '0;
      read_valid_q <= 1'b0;
      beat_q       <= '0;
      beat_word_q  <= '0;
      beat_part_q  <= '0;
      req_valid_q  <= 1'b0;
      done_valid_q <= 1'b0;
    end else begin
      done_valid_q <= 1'b0;
      read_valid_q <= ram_re;
      case (state_q)
        OUT_IDLE: begin
          if (out_valid_i && out_ready_o) begin
            state_q     <= OUT_READ;
            read_word_q <= '0;
            req_valid_q <= 1'b1;
          end
        end
        OUT_READ: begin
          read_word_q <= read_word_q + 2'd1;
          if (read_word_q == last_word) state_q <= OUT_WRITE;
        end
        OUT_WRITE: begin
          if (wr_beat_valid_o && wr_beat_ready_i) begin
            beat_q      <= beat_q + 4'd1;
            beat_part_q <= (beat_part_q == 2'd2) ? 2'd0 : beat_part_q + 2'd1;
            if (beat_part_q == 2'd2) beat_word_q <= beat_word_q + 2'd1;
            if (beat_q == last_beat) begin
              beat_q      <= '0;
              beat_word_q <= '0;
              beat_part_q <= '0;
              state_q     <= OUT_RESPONSE;
            end
          end
        end
        default: begin
          if (wr_rsp_valid_i) begin
            state_q      <= OUT_IDLE;
            done_valid_q <= 1'b1;
          end
        end
      endcase
      if (req_valid_q && wr_req_ready_i) req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_valid_i && out_ready_o) begin
      job_q      <= out_i;
      infinity_q <= job_zero;
    end
    if (read_valid_q) words_q[fill_word_q] <= ram_rdata;
    fill_word_q <= read_word_q;
    if (wr_rsp_valid_i && (state_q == OUT_RESPONSE)) begin
      done_q.ctx <= job_q.ctx;
      done_q.gen <= job_q.gen;
      done_q.err <= wr_rsp_i.err;
    end
  end

  // BEATS
  // Beat k carries bytes 16k to 16k+15 of the result, the first byte in bits [7:0].
  fp_t          beat_value;
  logic [127:0] beat_part;

  assign beat_value = words_q[beat_word_q];

  always_comb begin
    case (beat_part_q)
      2'd0:    beat_part = beat_value[383:256];
      2'd1:    beat_part = beat_value[255:128];
      default: beat_part = beat_value[127:0];
    endcase
  end

  always_comb begin
    wr_beat_o = '0;
    for (int unsigned b = 0; b < 16; b++) begin
      wr_beat_o.data[8*b+:8] = beat_part[127-8*b-:8];
    end
    if (infinity_q && (beat_q == '0)) wr_beat_o.data[7:0] = InfinityByte;
    wr_beat_o.last = (beat_q == last_beat);
  end

  assign wr_beat_valid_o = (state_q == OUT_WRITE) && !req_valid_q;
  assign wr_req_valid_o  = req_valid_q;

  always_comb begin
    wr_req_o = '0;
    wr_req_o.ctx = job_q.ctx;
    wr_req_o.gen = job_q.gen;
    wr_req_o.client = CLIENT_PARSE;
    wr_req_o.addr = job_q.out_addr;
    wr_req_o.len = job_q.g1 ? MSG_LEN_W'(OutBytesG1) : MSG_LEN_W'(OutBytes);
  end

  assign out_done_valid_o = done_valid_q;
  assign out_done_o = done_q;
  assign busy_o = (state_q != OUT_IDLE) || done_valid_q;
  assign busy_ctx_o = (state_q != OUT_IDLE) ? job_q.ctx : done_q.ctx;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_words_stored :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_i && out_ready_o |->
      (word_valid_q[{out_i.ctx, 2'd0}+:OutWordsG1] == '1)
      && (word_gen_q[{out_i.ctx, 2'd0}] == out_i.gen)
      && (word_gen_q[{out_i.ctx, 2'd1}] == out_i.gen)
      && (out_i.g1 || ((word_valid_q[{out_i.ctx, 2'd2}+:OutWords-OutWordsG1] == '1)
      && (word_gen_q[{out_i.ctx, 2'd2}] == out_i.gen)
      && (word_gen_q[{out_i.ctx, 2'd3}] == out_i.gen))));
  a_infinity_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_beat_valid_o && infinity_q |-> beat_part == '0);
  a_read_in_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ram_re |-> read_word_q <= last_word);
  a_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_rsp_valid_i |-> (state_q == OUT_RESPONSE) && (wr_rsp_i.client == CLIENT_PARSE)
      && (wr_rsp_i.ctx == job_q.ctx) && (wr_rsp_i.gen == job_q.gen));
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_req_valid_o && !wr_req_ready_i |=> wr_req_valid_o && $stable(
      wr_req_o
  ));
  a_beat_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_beat_valid_o && !wr_beat_ready_i |=> wr_beat_valid_o && $stable(
      wr_beat_o
  ));
`endif

endmodule
