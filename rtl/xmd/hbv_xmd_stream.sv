// One expand_message_xmd stream: block builder, SHA-256 state and chaining control.
module hbv_xmd_stream (
    input logic clk_i,
    input logic rst_ni,

    // Job start and release
    input  logic                           start_i,
    input  logic [     hbv_pkg::CTX_W-1:0] start_ctx_i,
    input  logic [     hbv_pkg::GEN_W-1:0] start_gen_i,
    input  logic [hbv_pkg::AXI_ADDR_W-1:0] start_addr_i,
    input  logic [ hbv_pkg::MSG_LEN_W-1:0] start_len_i,
    input  logic [                    7:0] start_dst_len_i,
    input  logic                           start_g1_i,
    input  logic                           flush_valid_i,
    input  logic [     hbv_pkg::CTX_W-1:0] flush_ctx_i,
    output logic                           busy_o,
    output logic                           kill_o,
    output logic [     hbv_pkg::CTX_W-1:0] ctx_o,
    output logic [     hbv_pkg::GEN_W-1:0] gen_o,

    // DST copy
    output logic       copy_want_o,
    input  logic       copy_take_i,
    input  logic       copy_done_i,
    output logic [7:0] dst_len_o,

    // Message reads
    output logic                           req_want_o,
    output logic [hbv_pkg::AXI_ADDR_W-1:0] req_addr_o,
    output logic [                    6:0] req_len_o,
    input  logic                           req_take_i,
    output logic                           beat_expect_o,
    input  logic                           beat_take_i,
    input  logic [                    4:0] beat_bytes_i,
    input  logic                           beat_last_i,
    input  logic                           beat_err_i,
    output logic [                    5:0] fill_o,

    // Builder chunks
    output logic         chunk_want_o,
    input  logic         chunk_take_i,
    output logic [127:0] chunk_word_o,
    output logic         chunk_dst_o,
    output logic [  3:0] chunk_dst_word_o,
    output logic [  3:0] chunk_offset_o,
    output logic [  4:0] chunk_bytes_o,
    output logic         chunk_close_o,

    // Block buffer write
    input logic             ins_valid_i,
    input logic [63:0][7:0] ins_data_i,
    input logic [63:0]      ins_enable_i,
    input logic             ins_close_i,

    // Round slot
    input  logic         slot_i,
    output logic         round_issue_o,
    output logic [  5:0] round_o,
    output logic [255:0] state_o,
    output logic [ 31:0] w0_o,
    output logic [ 31:0] w1_o,
    output logic [ 31:0] w9_o,
    output logic [ 31:0] w14_o,
    input  logic         wb_valid_i,
    input  logic [ 31:0] wb_a_i,
    input  logic [ 31:0] wb_e_i,
    input  logic [ 31:0] wb_w_i,

    // Output words
    output logic         out_want_o,
    input  logic         out_take_i,
    output logic [  2:0] out_slot_o,
    output logic [255:0] out_data_o,
    output logic         out_last_o
);

  import hbv_pkg::*;

  localparam logic [255:0] ShaInit = 256'h6a09e667_bb67ae85_3c6ef372_a54ff53a_510e527f_9b05688c_1f83d9ab_5be0cd19;
  // SHA-256 state after the 64 zero bytes of Z_pad.
  localparam logic [255:0] ZeroPadMidstate = 256'hda5698be_17b9b469_62335799_779fbeca_8ce5d491_c0d26243_bafef9ea_1837a9d8;
  localparam int unsigned BlockBytes = 64;
  localparam int unsigned LastHashG2 = 8;
  localparam int unsigned LastHashG1 = hbv_pkg::HASH_G1_LB_WORDS;

  typedef enum logic [2:0] {
    SEG_MSG,
    SEG_HEAD,    // b0: I2OSP(len, 2) || I2OSP(0, 1), bi: b0 xor b(i-1)
    SEG_INDEX,
    SEG_DST,     // DST_prime
    SEG_PAD,
    SEG_ZERO,
    SEG_LENGTH,
    SEG_END
  } seg_e;

  typedef enum logic [1:0] {
    SHA_WAIT,
    SHA_ROUNDS,
    SHA_FINAL,
    SHA_END
  } sha_e;

  // JOB
  logic                        active_q;
  logic [     CTX_W-1:0]       ctx_q;
  logic [     GEN_W-1:0]       gen_q;
  logic [AXI_ADDR_W-1:0]       msg_addr_q;
  logic [ MSG_LEN_W-1:0]       msg_left_q;
  logic [          12:0]       msg_len_q;
  logic [           7:0]       dst_len_q;
  logic                        g1_q;  // 128-byte expansion
  logic [           3:0]       last_hash;
  logic                        dst_copying_q;
  logic                        dst_ready_q;
  logic                        release_job;

  // BUILDER
  seg_e                        seg_q;
  logic [           3:0]       hash_q;  // hash whose input is being built, 0 is b0
  logic [           8:0]       pos_q;
  logic [           5:0]       fill_q;
  logic                        closed_q;  // block complete, waiting for the round slot
  logic                        blk_ready_q;  // every byte of the closed block written
  logic                        blk_last_q;
  logic [           6:0]       pending_q;
  logic                        req_out_q;
  logic [          63:0][ 7:0] blk_q;

  // COMPRESSION
  sha_e                        sha_state_q;
  logic [           5:0]       round_q;
  logic [           3:0]       comp_q;  // hash being compressed
  logic                        cur_last_q;
  logic [         255:0]       sha_q;
  logic [         255:0]       chain_q;
  logic [          15:0][31:0] w_q;
  logic [         255:0]       b0_q;
  logic [         255:0]       prev_q;
  logic                        out_pending_q;
  logic [           2:0]       out_slot_q;

  assign kill_o = active_q && flush_valid_i && (flush_ctx_i == ctx_q);
  assign release_job = kill_o || beat_err_i || (out_take_i && out_last_o);

  assign last_hash = g1_q ? 4'(LastHashG1) : 4'(LastHashG2);

  assign busy_o = active_q;
  assign ctx_o = ctx_q;
  assign gen_o = gen_q;
  assign dst_len_o = dst_len_q;
  assign fill_o = fill_q;

  // MESSAGE REQUESTS
  assign req_want_o = active_q && (seg_q == SEG_MSG) && !req_out_q && !closed_q;
  assign req_addr_o = msg_addr_q;
  assign req_len_o = (msg_left_q > MSG_LEN_W'(BlockBytes)) ? 7'(BlockBytes) : msg_left_q[6:0];
  assign beat_expect_o = active_q && req_out_q;

  logic [6:0] beat_fill;
  logic [6:0] beat_pending;

  assign beat_fill = 7'(fill_q) + 7'(beat_bytes_i);
  assign beat_pending = pending_q - 7'(beat_bytes_i);

  assign copy_want_o = active_q && !dst_copying_q && !dst_ready_q;

  // CHUNK SELECTION
  logic [255:0] xor_digest;
  logic [  8:0] seg_len;
  logic [  8:0] seg_left;
  logic [  3:0] offset;
  logic [  4:0] offset_room;
  logic [  6:0] block_room;
  logic [  4:0] chunk_bytes;
  logic [  6:0] chunk_fill;
  logic [ 12:0] hash_bytes;
  logic [ 15:0] hash_bits;
  logic [127:0] literal;
  logic         seg_done;
  seg_e         seg_next;

  assign xor_digest = b0_q ^ prev_q;
  assign hash_bytes = (hash_q == '0) ? msg_len_q + 13'd68 + 13'(dst_len_q)
                                     : 13'd34 + 13'(dst_len_q);
  assign hash_bits = {hash_bytes, 3'b000};

  always_comb begin
    seg_len = 9'd1;
    case (seg_q)
      SEG_HEAD:   seg_len = (hash_q == '0) ? 9'd3 : 9'd32;
      SEG_DST:    seg_len = 9'(dst_len_q) + 9'd1;
      SEG_ZERO:   seg_len = (fill_q <= 6'd56) ? 9'd56 - 9'(fill_q) : 9'd120 - 9'(fill_q);
      SEG_LENGTH: seg_len = 9'd8;
      default:    seg_len = 9'd1;
    endcase
  end

  assign offset = (seg_q == SEG_ZERO) ? 4'd0 : pos_q[3:0];
  assign seg_left = (seg_q == SEG_ZERO) ? seg_len : seg_len - pos_q;
  assign offset_room = 5'd16 - 5'(offset);
  assign block_room = 7'(BlockBytes) - 7'(fill_q);

  always_comb begin
    logic [8:0] bytes;
    bytes = seg_left;
    if (9'(offset_room) < bytes) bytes = 9'(offset_room);
    if (9'(block_room) < bytes) bytes = 9'(block_room);
    chunk_bytes = bytes[4:0];
  end

  assign chunk_fill = 7'(fill_q) + 7'(chunk_bytes);

  always_comb begin
    literal = '0;
    case (seg_q)
      SEG_HEAD: begin
        if (hash_q != '0) begin
          for (int i = 0; i < 16; i++) begin
            literal[8*i+:8] = xor_digest[255-8*(16*int'(pos_q[4])+i)-:8];
          end
        end else if (g1_q) begin
          literal[15:8] = 8'h80;
        end else begin
          literal[7:0] = 8'h01;
        end
      end
      SEG_INDEX:  literal[7:0] = 8'(hash_q);
      SEG_PAD:    literal[7:0] = 8'h80;
      SEG_LENGTH: literal[63:48] = {hash_bits[7:0], hash_bits[15:8]};
      default:    literal = '0;
    endcase
  end

  assign chunk_want_o = active_q && !closed_q && (seg_q != SEG_MSG) && (seg_q != SEG_END)
      && !((seg_q == SEG_DST) && !dst_ready_q) && !((seg_q == SEG_HEAD) && (hash_q != comp_q));
  assign chunk_word_o = literal;
  assign chunk_dst_o = (seg_q == SEG_DST);
  assign chunk_dst_word_o = pos_q[7:4];
  assign chunk_offset_o = offset;
  assign chunk_bytes_o = chunk_bytes;
  assign chunk_close_o = (chunk_fill == 7'(BlockBytes));

  assign seg_done = (seg_q == SEG_ZERO) ? (chunk_fill == 7'd56)
                                       : (pos_q + 9'(chunk_bytes) == seg_len);

  always_comb begin
    seg_next = seg_q;
    case (seg_q)
      SEG_HEAD:   seg_next = (hash_q == '0) ? SEG_DST : SEG_INDEX;
      SEG_INDEX:  seg_next = SEG_DST;
      SEG_DST:    seg_next = SEG_PAD;
      SEG_PAD:    seg_next = (chunk_fill == 7'd56) ? SEG_LENGTH : SEG_ZERO;
      SEG_ZERO:   seg_next = SEG_LENGTH;
      SEG_LENGTH: seg_next = (hash_q == last_hash) ? SEG_END : SEG_HEAD;
      default:    seg_next = seg_q;
    endcase
  end

  // BUILDER STATE
  logic block_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_q       <= SEG_END;
      hash_q      <= '0;
      pos_q       <= '0;
      fill_q      <= '0;
      closed_q    <= 1'b0;
      blk_ready_q <= 1'b0;
      blk_last_q  <= 1'b0;
      pending_q   <= '0;
      req_out_q   <= 1'b0;
      msg_left_q  <= '0;
    end else if (start_i) begin
      seg_q       <= (start_len_i == '0) ? SEG_HEAD : SEG_MSG;
      hash_q      <= '0;
      pos_q       <= '0;
      fill_q      <= '0;
      closed_q    <= 1'b0;
      blk_ready_q <= 1'b0;
      blk_last_q  <= 1'b0;
      pending_q   <= '0;
      req_out_q   <= 1'b0;
      msg_left_q  <= start_len_i;
    end else begin
      if (req_take_i) begin
        msg_left_q <= msg_left_q - MSG_LEN_W'(req_len_o);
        pending_q  <= req_len_o;
        req_out_q  <= 1'b1;
      end

      if (beat_take_i) begin
        pending_q <= beat_pending;
        fill_q    <= (beat_fill == 7'(BlockBytes)) ? '0 : beat_fill[5:0];
        closed_q  <= (beat_fill == 7'(BlockBytes));
        if (beat_pending == '0) begin
          req_out_q <= 1'b0;
          if (msg_left_q == '0) seg_q <= SEG_HEAD;
        end
      end

      if (chunk_take_i) begin
        fill_q   <= chunk_close_o ? '0 : chunk_fill[5:0];
        closed_q <= chunk_close_o;
        if (seg_q == SEG_LENGTH) blk_last_q <= 1'b1;
        if (seg_done) begin
          seg_q <= seg_next;
          pos_q <= '0;
          if (seg_q == SEG_LENGTH) hash_q <= hash_q + 4'd1;
        end else begin
          pos_q <= pos_q + 9'(chunk_bytes);
        end
      end

      if (ins_valid_i && ins_close_i) blk_ready_q <= 1'b1;

      if (block_load) begin
        closed_q    <= 1'b0;
        blk_ready_q <= 1'b0;
        blk_last_q  <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ins_valid_i) begin
      for (int unsigned k = 0; k < BlockBytes; k++) begin
        if (ins_enable_i[k]) blk_q[k] <= ins_data_i[k];
      end
    end
  end

  // JOB STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q      <= 1'b0;
      dst_copying_q <= 1'b0;
      dst_ready_q   <= 1'b0;
    end else if (start_i) begin
      active_q      <= 1'b1;
      dst_copying_q <= 1'b0;
      dst_ready_q   <= 1'b0;
    end else begin
      if (release_job) active_q <= 1'b0;
      if (copy_take_i) dst_copying_q <= 1'b1;
      if (copy_done_i) begin
        dst_copying_q <= 1'b0;
        dst_ready_q   <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      ctx_q     <= start_ctx_i;
      gen_q     <= start_gen_i;
      msg_len_q <= start_len_i[12:0];
      dst_len_q <= start_dst_len_i;
      g1_q      <= start_g1_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) msg_addr_q <= start_addr_i;
    else if (req_take_i) msg_addr_q <= msg_addr_q + AXI_ADDR_W'(req_len_o);
  end

  // COMPRESSION CONTROL
  logic [255:0] digest;

  for (genvar i = 0; i < 8; i++) begin : g_digest
    assign digest[32*i+:32] = chain_q[32*i+:32] + sha_q[32*i+:32];
  end

  logic [15:0][31:0] blk_words;
  logic              final_slot;
  logic              digest_last;

  for (genvar i = 0; i < 16; i++) begin : g_blk_words
    assign blk_words[i] = {blk_q[4*i], blk_q[4*i+1], blk_q[4*i+2], blk_q[4*i+3]};
  end

  assign final_slot = active_q && slot_i && (sha_state_q == SHA_FINAL);
  assign digest_last = final_slot && cur_last_q && !out_pending_q;
  assign block_load = active_q && slot_i && blk_ready_q
      && ((sha_state_q == SHA_WAIT) || ((sha_state_q == SHA_FINAL) && !cur_last_q));
  assign round_issue_o = active_q && slot_i && (sha_state_q == SHA_ROUNDS);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sha_state_q   <= SHA_WAIT;
      round_q       <= '0;
      comp_q        <= '0;
      cur_last_q    <= 1'b0;
      out_pending_q <= 1'b0;
      out_slot_q    <= '0;
    end else if (start_i) begin
      sha_state_q   <= SHA_WAIT;
      round_q       <= '0;
      comp_q        <= '0;
      cur_last_q    <= 1'b0;
      out_pending_q <= 1'b0;
    end else begin
      if (block_load) begin
        sha_state_q <= SHA_ROUNDS;
        round_q     <= '0;
        cur_last_q  <= blk_last_q;
      end else if (round_issue_o) begin
        round_q <= round_q + 6'd1;
        if (round_q == 6'd63) sha_state_q <= SHA_FINAL;
      end else if (final_slot && !cur_last_q) begin
        sha_state_q <= SHA_WAIT;
      end else if (digest_last) begin
        comp_q      <= comp_q + 4'd1;
        sha_state_q <= (comp_q == last_hash) ? SHA_END : SHA_WAIT;
        if (comp_q != '0) begin
          out_pending_q <= 1'b1;
          out_slot_q    <= 3'(comp_q - 4'd1);
        end
      end

      if (out_take_i) out_pending_q <= 1'b0;
    end
  end

  // COMPRESSION DATA
  logic wb_accept;

  assign wb_accept = wb_valid_i && active_q
      && ((sha_state_q == SHA_ROUNDS) || (sha_state_q == SHA_FINAL));

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      chain_q <= ZeroPadMidstate;
    end else if (final_slot && !cur_last_q) begin
      chain_q <= digest;
    end else if (digest_last) begin
      chain_q <= ShaInit;
    end

    if (block_load) begin
      sha_q <= (sha_state_q == SHA_FINAL) ? digest : chain_q;
      w_q   <= blk_words;
    end else if (wb_accept) begin
      sha_q <= {wb_a_i, sha_q[255:160], wb_e_i, sha_q[127:32]};
      w_q[14:0] <= w_q[15:1];
      w_q[15] <= wb_w_i;
    end

    if (digest_last) begin
      if (comp_q == '0) begin
        b0_q   <= digest;
        prev_q <= '0;
      end else begin
        prev_q <= digest;
      end
    end
  end

  assign round_o = round_q;
  assign state_o = sha_q;
  assign w0_o    = w_q[0];
  assign w1_o    = w_q[1];
  assign w9_o    = w_q[9];
  assign w14_o   = w_q[14];

  assign out_want_o = active_q && out_pending_q;
  assign out_slot_o = out_slot_q;
  assign out_data_o = prev_q;
  assign out_last_o = (sha_state_q == SHA_END);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_when_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !active_q);
  a_beat_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_take_i |-> req_out_q && (7'(beat_bytes_i) <= pending_q)
      && (beat_fill <= 7'(BlockBytes)));
  a_beat_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_take_i |-> beat_last_i == (beat_pending == '0));
  a_one_insert :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(beat_take_i && chunk_take_i));
  a_take_wanted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (chunk_take_i |-> chunk_want_o) and (req_take_i |-> req_want_o)
      and (out_take_i |-> out_want_o) and (copy_take_i |-> copy_want_o));
  a_chunk_nonempty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chunk_want_o |-> (chunk_bytes != '0) && (chunk_fill <= 7'(BlockBytes)));
  a_insert_into_closed_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) active_q && ins_valid_i |-> !blk_ready_q);
  a_out_slot_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_want_o |-> 4'(out_slot_q) < last_hash);
  a_hash_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      active_q && (seg_q != SEG_END) |-> hash_q <= last_hash);
  a_length_closes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chunk_take_i && (seg_q == SEG_LENGTH) |-> chunk_close_o && seg_done);
`endif

endmodule
