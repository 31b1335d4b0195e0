// One parse command: reads, byte-level checks and load-buffer coordinates of its encodings.
module hbv_parse_engine #(
    parameter type parse_cmd_t = hbv_pkg::hbv_parse_cmd_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Command
    input  logic                            start_i,
    input  parse_cmd_t                      start_cmd_i,
    input  logic                            flush_valid_i,
    input  logic       [hbv_pkg::CTX_W-1:0] flush_ctx_i,
    output logic                            busy_o,
    output logic                            kill_o,
    output logic       [hbv_pkg::CTX_W-1:0] ctx_o,
    output logic       [hbv_pkg::GEN_W-1:0] gen_o,

    // Reads
    output logic                           req_want_o,
    output logic [hbv_pkg::AXI_ADDR_W-1:0] req_addr_o,
    output logic [ hbv_pkg::MSG_LEN_W-1:0] req_len_o,
    input  logic                           req_take_i,
    output logic                           beat_expect_o,
    input  logic                           beat_valid_i,
    input  logic [                  127:0] beat_data_i,
    input  logic [                    4:0] beat_bytes_i,
    input  logic                           beat_last_i,
    input  logic                           beat_err_i,

    // Done or failure report
    output logic                 report_valid_o,
    output logic                 report_fail_o,
    output hbv_pkg::hbv_status_e report_status_o,
    input  logic                 report_take_i,

    // Pair records
    output logic                           rec_valid_o,
    output logic [hbv_pkg::AXI_ADDR_W-1:0] rec_msg_addr_o,
    output logic [ hbv_pkg::MSG_LEN_W-1:0] rec_msg_len_o,
    input  logic                           rec_take_i,

    // Load-buffer coordinates
    output logic                                  wr_valid_o,
    output logic         [hbv_pkg::LB_SLOT_W-1:0] wr_slot_o,
    output logic                                  wr_sign_o,
    output logic                                  wr_inf_o,
    output hbv_pkg::fp_t                          wr_data_o,
    input  logic                                  wr_take_i
);

  import hbv_pkg::*;

  localparam int unsigned MaxRequest = 4096;
  localparam int unsigned TotalW = 15;  // bytes of one command, up to 255 x 96
  localparam int unsigned WriteDepth = 4;
  localparam logic [15:0] MaxMsgLen = 16'(MSG_MAX_BYTES);
  localparam logic [LB_SLOT_W-1:0] PointSlotFirst = 4'd8;
  localparam logic [TotalW-1:0] RecordBytes = 15'd32;

  typedef logic [15:0][7:0] bytes16_t;

  typedef struct packed {
    logic [LB_SLOT_W-1:0] slot;
    logic                 sign;
    logic                 infinity;
    fp_t                  data;
  } coord_t;

  // COMMAND STATE
  logic                                   active_q;
  logic        [               CTX_W-1:0] ctx_q;
  logic        [               GEN_W-1:0] gen_q;
  hbv_enc_e                               enc_q;  // encoding being checked
  logic                                   records_q;  // records, each followed by its point
  logic                                   record_only_q;  // batch records read for their messages
  hbv_enc_e                               point_enc_q;  // encoding that a record points to
  logic        [          AXI_ADDR_W-1:0] record_addr_q;  // next record
  logic                                   rec_valid_q;
  logic        [           MSG_LEN_W-1:0] msg_len_q;
  logic                                   pass2_q;
  logic                                   draining_q;  // failed or bus error, beats are discarded
  logic        [          AXI_ADDR_W-1:0] req_addr_q;
  logic        [              TotalW-1:0] req_left_q;
  logic                                   req_out_q;
  logic        [                    12:0] req_pending_q;
  logic        [             COUNT_W-1:0] check_left_q;
  logic        [                     2:0] word_index_q;
  logic        [           LB_SLOT_W-1:0] slot_q;

  logic                                   report_valid_q;
  logic                                   report_fail_q;
  hbv_status_e                            report_status_q;

  logic        [                     2:0] enc_words;
  logic        [                     6:0] enc_bytes;
  logic                                   release_cmd;
  logic                                   write_flush;
  logic                                   write_push;
  logic                                   write_ready;
  coord_t                                 write_in;
  logic        [$clog2(WriteDepth+1)-1:0] write_count;

  always_comb begin
    case (enc_q)
      ENC_G1_COMPRESSED: enc_words = 3'd3;
      ENC_PAIR_RECORD:   enc_words = 3'd2;
      default:           enc_words = 3'd6;
    endcase
  end

  assign enc_bytes = {enc_words, 4'b0000};
  assign kill_o = active_q && flush_valid_i && (flush_ctx_i == ctx_q);
  assign busy_o = active_q;
  assign ctx_o = ctx_q;
  assign gen_o = gen_q;

  function automatic logic [LB_SLOT_W-1:0] next_slot(logic [LB_SLOT_W-1:0] slot);
    return (slot == '1) ? PointSlotFirst : slot + 1'b1;
  endfunction

  function automatic logic is_record(hbv_enc_e enc);
    return enc inside {ENC_PAIR_RECORD, ENC_BATCH_KEY, ENC_BATCH_SIG, ENC_BATCH_RECORD};
  endfunction

  // A record command reads one record, then what it points to, so only the first record is
  // counted here.
  function automatic logic [TotalW-1:0] command_bytes(hbv_enc_e enc, logic [COUNT_W-1:0] count);
    logic [TotalW-1:0] count16;
    count16 = TotalW'(count) << 4;
    case (enc)
      ENC_G1_COMPRESSED: return (count16 << 1) + count16;
      ENC_G1_AFFINE, ENC_G2_COMPRESSED: return (count16 << 2) + (count16 << 1);
      default: return (count == '0) ? '0 : RecordBytes;
    endcase
  endfunction

  function automatic logic [TotalW-1:0] point_bytes(hbv_enc_e enc);
    return TotalW'({(enc == ENC_G1_COMPRESSED) ? 3'd3 : 3'd6, 4'b0000});
  endfunction

  // READ REQUESTS
  // Pass 2 reads one encoding at a time and only when its coordinates fit in the write queue,
  // so beats are never held and other contexts' beats are not blocked.
  logic       word_valid_q;
  logic [3:0] have_q;
  logic       check_fail;  // a byte check fails, so no read is asked for
  logic       pass2_room;
  logic       req_room;

  assign pass2_room = !word_valid_q && (32'(write_count) <= WriteDepth - 2);

  // A record is read only once the previous point has left the write queue and the previous
  // record has been reported, and its point only once the record has been reported, so the job
  // table sees records and points in order.
  always_comb begin
    if (records_q && (enc_q == ENC_PAIR_RECORD)) req_room = !wr_valid_o && !rec_valid_q;
    else if (records_q) req_room = !rec_valid_q && (!pass2_q || pass2_room);
    else req_room = !pass2_q || pass2_room;
  end

  assign req_want_o = active_q && !draining_q && !check_fail && !req_out_q && (req_left_q != '0)
      && req_room;
  assign req_addr_o = req_addr_q;

  // A read that starts inside a 16-byte line asks for the rest of that line alone first. The
  // memory master packs each request from its first byte, so it would otherwise hold a line's
  // tail until the next line came in, and a rejection would wait for the memory. After such a
  // head, the bytes held (have_q) give what is left of the encoding.
  logic line_inside;
  logic [4:0] line_left;

  assign line_inside = (req_addr_q[3:0] != '0);
  assign line_left   = 5'd16 - 5'(req_addr_q[3:0]);

  always_comb begin
    if ((pass2_q || records_q) && (have_q != '0)) req_len_o = MSG_LEN_W'(enc_bytes - 7'(have_q));
    else if (line_inside) req_len_o = MSG_LEN_W'(line_left);
    else if (pass2_q || records_q) req_len_o = MSG_LEN_W'(enc_bytes);
    else if (req_left_q > TotalW'(MaxRequest)) req_len_o = MSG_LEN_W'(MaxRequest);
    else req_len_o = MSG_LEN_W'(req_left_q);
  end

  assign beat_expect_o = active_q && req_out_q;

  // REALIGNMENT
  logic [ 31:0][7:0] combined;
  logic [ 15:0][7:0] beat_bytes;
  logic [  5:0]      total;
  logic [ 15:0][7:0] left_q;
  logic [127:0]      word_q;
  logic              beat_use;
  logic              beat_seen_q;  // a beat was taken in the last cycle

  assign beat_bytes = bytes16_t'(beat_data_i);
  assign total = 6'(have_q) + 6'(beat_bytes_i);
  assign beat_use = beat_valid_i && !beat_err_i && !draining_q;

  always_comb begin
    for (int unsigned i = 0; i < 32; i++) begin
      if (i < 32'(have_q)) combined[i] = (i < 16) ? left_q[i%16] : 8'h00;
      else if (i < 32'(total)) combined[i] = beat_bytes[4'(i-32'(have_q))];
      else combined[i] = 8'h00;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      have_q       <= '0;
      word_valid_q <= 1'b0;
      beat_seen_q  <= 1'b0;
    end else if (start_i) begin
      have_q       <= '0;
      word_valid_q <= 1'b0;
      beat_seen_q  <= 1'b0;
    end else begin
      word_valid_q <= beat_use && (total >= 6'd16);
      beat_seen_q  <= beat_use;
      if (beat_use) have_q <= (total >= 6'd16) ? 4'(total - 6'd16) : total[3:0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_use) begin
      if (total >= 6'd16) begin
        word_q <= 128'(combined[15:0]);
        left_q <= combined[31:16];
      end else begin
        left_q <= combined[15:0];
      end
    end
  end

  // BYTE CHECKS
  // Each beat is checked in the next cycle, both the word that it completes and the bytes of the
  // next word that it leaves in left_q, so that a fault settled by bytes already here never waits
  // for the memory. The missing bytes of a part word read as zero, which can only make a length
  // or a coordinate look smaller. Only one engine takes a beat in a cycle, so at most one engine
  // fails in a cycle.
  typedef struct packed {
    logic bad_flags;
    logic bad_range;
    logic bad_length;
  } faults_t;

  function automatic logic [1:0] part_of(logic [2:0] index);
    return (index >= 3'd3) ? 2'(index - 3'd3) : index[1:0];
  endfunction

  // Big-endian coordinate bytes of a word, without the flag bits of an encoding's first byte.
  function automatic logic [127:0] coord_of(logic [127:0] word, logic [2:0] index);
    logic [127:0] coord;
    for (int unsigned b = 0; b < 16; b++) coord[127-8*b-:8] = word[8*b+:8];
    if (index == '0) coord[127:125] = 3'b000;
    return coord;
  endfunction

  function automatic logic [127:0] p_part_of(logic [1:0] which);
    logic [127:0] p_part;
    case (which)
      2'd0:    p_part = P[383:256];
      2'd1:    p_part = P[255:128];
      default: p_part = P[127:0];
    endcase
    return p_part;
  endfunction

  // eq_in and inf_in carry the range state and the I flag of the words before this one. Only a
  // whole word can show a last part equal to p.
  function automatic faults_t faults_of(logic [127:0] word, hbv_enc_e enc, logic [2:0] index,
                                        logic eq_in, logic inf_in, logic whole);
    faults_t         faults;
    logic            compressed;
    logic            leading;
    logic            c_bit;
    logic            i_bit;
    logic            s_bit;
    logic            eq_before;
    logic    [127:0] coord;
    logic    [127:0] p_part;

    compressed = (enc != ENC_G1_AFFINE);
    leading = (index == '0);
    {c_bit, i_bit, s_bit} = word[7:5];
    eq_before = (part_of(index) == 2'd0) || eq_in;
    coord = coord_of(word, index);
    p_part = p_part_of(part_of(index));
    faults = '0;
    if (enc == ENC_PAIR_RECORD) begin
      faults.bad_length = (index == 3'd1) && (word[15:0] > MaxMsgLen);
    end else begin
      if (leading) begin
        faults.bad_flags = (c_bit != compressed) || (!compressed && s_bit)
            || (i_bit && (s_bit || (word[4:0] != '0) || (word[127:8] != '0)));
      end else begin
        faults.bad_flags = inf_in && (word != '0);
      end
      faults.bad_range = !(leading ? i_bit : inf_in) && eq_before
          && ((coord > p_part) || (whole && (part_of(index) == 2'd2) && (coord == p_part)));
    end
    return faults;
  endfunction

  logic    [127:0] coord_word;
  logic    [  1:0] part;
  logic            second;  // second coordinate of the encoding
  logic            first;
  logic            flag_i;
  logic            flag_s;
  logic            inf_now;
  logic            infinity;
  logic            enc_end;
  logic            range_eq_q;
  logic            inf_q;
  logic            sign_q;
  fp_t             coord_q;
  faults_t         word_faults;
  logic            word_fail;
  logic            word_p_equal;  // the coordinate up to this word equals p

  assign first = (word_index_q == '0);
  assign second = (word_index_q >= 3'd3);
  assign part = part_of(word_index_q);
  assign flag_i = word_q[6];
  assign flag_s = word_q[5];
  assign inf_now = first ? flag_i : inf_q;
  assign coord_word = coord_of(word_q, word_index_q);
  assign enc_end = (word_index_q == enc_words - 3'd1);
  assign word_faults = faults_of(word_q, enc_q, word_index_q, range_eq_q, inf_q, 1'b1);
  assign word_p_equal = ((part == 2'd0) || range_eq_q) && (coord_word == p_part_of(part));

  // A canonical infinity fails in either pass once its last byte is known to be zero. The
  // side bits still go out with any coordinate written before that.
  assign infinity = (enc_q != ENC_PAIR_RECORD) && inf_now && enc_end;
  assign word_fail = word_valid_q
      && (word_faults.bad_flags || word_faults.bad_range || word_faults.bad_length || infinity);

  // Bytes of the next word
  logic              part_valid;
  logic        [2:0] part_index;
  logic              part_eq;
  logic              part_inf;
  faults_t           part_faults;
  logic              part_fail;
  hbv_status_e       check_status;

  assign part_valid = beat_seen_q && (have_q != '0);
  assign part_index = !word_valid_q ? word_index_q : (enc_end ? 3'd0 : word_index_q + 3'd1);
  assign part_eq = word_valid_q ? word_p_equal : range_eq_q;
  assign part_inf = word_valid_q ? inf_now : inf_q;
  assign part_faults = faults_of(128'(left_q), enc_q, part_index, part_eq, part_inf, 1'b0);
  assign part_fail = part_valid
      && (part_faults.bad_flags || part_faults.bad_range || part_faults.bad_length);
  assign check_fail = !draining_q && (word_fail || part_fail);

  always_comb begin
    if (word_fail) begin
      if (word_faults.bad_flags) check_status = ST_BAD_FLAGS;
      else if (word_faults.bad_range) check_status = ST_X_OUT_OF_RANGE;
      else if (infinity) check_status = ST_INFINITY;
      else check_status = ST_BAD_LENGTH;
    end else begin
      if (part_faults.bad_flags) check_status = ST_BAD_FLAGS;
      else if (part_faults.bad_range) check_status = ST_X_OUT_OF_RANGE;
      else check_status = ST_BAD_LENGTH;
    end
  end

  // COORDINATES
  logic word_ok;
  logic record_end;  // length word of a record accepted
  logic point_end;  // last word of the key or signature of a record accepted

  assign word_ok = word_valid_q && !draining_q && !check_fail;
  assign record_end = word_ok && enc_end && (enc_q == ENC_PAIR_RECORD);
  assign point_end = word_ok && enc_end && records_q && (enc_q != ENC_PAIR_RECORD);

  always_comb begin
    write_push = 1'b0;
    write_in.slot = slot_q;
    write_in.sign = first ? flag_s : sign_q;
    write_in.infinity = inf_now;
    write_in.data = {coord_q[383:128], coord_word};
    if (word_ok && pass2_q && (enc_q != ENC_PAIR_RECORD)) begin
      write_push = (part == 2'd2);
      if ((enc_q == ENC_G2_COMPRESSED) && !second) write_in.slot = next_slot(slot_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (word_ok) begin
      if (enc_q == ENC_PAIR_RECORD) begin
        if (first) coord_q[127:0] <= word_q;
      end else if (part == 2'd0) coord_q[383:256] <= coord_word;
      else if (part == 2'd1) coord_q[255:128] <= coord_word;
      if (first) begin
        inf_q  <= flag_i;
        sign_q <= flag_s;
      end
      range_eq_q <= word_p_equal;
    end
  end

  hbv_fifo #(
      .data_t(coord_t),
      .Depth (WriteDepth)
  ) u_write_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (write_flush),
      .in_valid_i (write_push),
      .in_ready_o (write_ready),
      .in_data_i  (write_in),
      .out_valid_o(wr_valid_o),
      .out_ready_i(wr_take_i),
      .out_data_o ({wr_slot_o, wr_sign_o, wr_inf_o, wr_data_o}),
      .count_o    (write_count)
  );

  assign write_flush = start_i || kill_o || check_fail || (beat_valid_i && beat_err_i);

  // COMMAND PROGRESS
  logic finished;

  assign finished = active_q && !draining_q && (check_left_q == '0) && !wr_valid_o
      && !rec_valid_q && !report_valid_q;
  assign release_cmd = kill_o || (report_take_i && !report_fail_q)
      || (draining_q && !req_out_q && !report_valid_q);

  // RECORDS
  // The key address is in bytes 0 to 7 of the record, the message address in bytes 8 to 15 and
  // the signature address in bytes 24 to 31, all little-endian like the beat, so they are read
  // straight from the two words.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rec_valid_q <= 1'b0;
    else if (start_i || kill_o || rec_take_i) rec_valid_q <= 1'b0;
    else if (record_end) rec_valid_q <= 1'b1;
  end

  always_ff @(posedge clk_i) begin
    if (record_end) msg_len_q <= word_q[MSG_LEN_W-1:0];
  end

  assign rec_valid_o = rec_valid_q;
  assign rec_msg_addr_o = coord_q[127:64];
  assign rec_msg_len_o = msg_len_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q        <= 1'b0;
      draining_q      <= 1'b0;
      req_out_q       <= 1'b0;
      req_left_q      <= '0;
      req_pending_q   <= '0;
      check_left_q    <= '0;
      word_index_q    <= '0;
      slot_q          <= '0;
      enc_q           <= ENC_G1_COMPRESSED;
      report_valid_q  <= 1'b0;
      report_fail_q   <= 1'b0;
      report_status_q <= ST_OK;
    end else if (start_i) begin
      active_q       <= 1'b1;
      draining_q     <= 1'b0;
      req_out_q      <= 1'b0;
      req_left_q     <= command_bytes(start_cmd_i.enc, start_cmd_i.count);
      req_pending_q  <= '0;
      check_left_q   <= start_cmd_i.count;
      word_index_q   <= '0;
      slot_q         <= start_cmd_i.slot;
      enc_q          <= is_record(start_cmd_i.enc) ? ENC_PAIR_RECORD : start_cmd_i.enc;
      report_valid_q <= 1'b0;
      report_fail_q  <= 1'b0;
    end else begin
      if (release_cmd) active_q <= 1'b0;

      if (req_take_i) begin
        req_out_q     <= 1'b1;
        req_left_q    <= req_left_q - TotalW'(req_len_o);
        req_pending_q <= 13'(req_len_o);
      end

      if (beat_valid_i) begin
        req_pending_q <= req_pending_q - 13'(beat_bytes_i);
        if (beat_last_i) req_out_q <= 1'b0;
        if (beat_err_i) draining_q <= 1'b1;
      end

      if (check_fail) begin
        draining_q      <= 1'b1;
        report_valid_q  <= 1'b1;
        report_fail_q   <= 1'b1;
        report_status_q <= check_status;
      end else if (word_ok) begin
        word_index_q <= enc_end ? '0 : word_index_q + 3'd1;
        if (enc_end && ((enc_q != ENC_PAIR_RECORD) || record_only_q)) begin
          check_left_q <= check_left_q - 1'b1;
        end
        if (record_end && record_only_q) begin
          req_left_q <= (check_left_q == COUNT_W'(1'b1)) ? '0 : RecordBytes;
        end else if (record_end) begin
          enc_q      <= point_enc_q;
          req_left_q <= point_bytes(point_enc_q);
        end
        if (point_end) begin
          enc_q      <= ENC_PAIR_RECORD;
          req_left_q <= (check_left_q == COUNT_W'(1'b1)) ? '0 : RecordBytes;
        end
        if (write_push && ((enc_q != ENC_G2_COMPRESSED) || second)) begin
          slot_q <= (enc_q == ENC_G2_COMPRESSED) ? next_slot(next_slot(slot_q)) : next_slot(slot_q);
        end
      end

      if (finished) begin
        report_valid_q  <= 1'b1;
        report_fail_q   <= 1'b0;
        report_status_q <= ST_OK;
      end
      // A report of a flushed command is dropped, or it would block the next job of the context.
      if (report_take_i || kill_o) report_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      ctx_q         <= start_cmd_i.ctx;
      gen_q         <= start_cmd_i.gen;
      pass2_q       <= start_cmd_i.pass2;
      records_q     <= is_record(start_cmd_i.enc);
      record_only_q <= (start_cmd_i.enc == ENC_BATCH_RECORD);
      if (start_cmd_i.enc == ENC_BATCH_SIG) point_enc_q <= ENC_G2_COMPRESSED;
      else if (start_cmd_i.key_affine) point_enc_q <= ENC_G1_AFFINE;
      else point_enc_q <= ENC_G1_COMPRESSED;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      req_addr_q <= start_cmd_i.addr;
    end else if (req_take_i) begin
      req_addr_q <= req_addr_q + AXI_ADDR_W'(req_len_o);
    end else if (record_end && !record_only_q) begin
      req_addr_q    <= (point_enc_q == ENC_G2_COMPRESSED) ? word_q[127:64] : coord_q[63:0];
      record_addr_q <= req_addr_q;
    end else if (point_end) begin
      req_addr_q <= record_addr_q;
    end
  end

  assign report_valid_o  = report_valid_q;
  assign report_fail_o   = report_fail_q;
  assign report_status_o = report_status_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_when_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !active_q);
  a_beat_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_valid_i |-> req_out_q && (13'(beat_bytes_i) <= req_pending_q)
      && (beat_last_i == (13'(beat_bytes_i) == req_pending_q)));
  a_write_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_push |-> write_ready);
  a_take_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (req_take_i |-> req_want_o) and (report_take_i |-> report_valid_q)
      and (wr_take_i |-> wr_valid_o));
  a_record_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (rec_take_i |-> rec_valid_q) and (record_end |-> !rec_valid_q)
      and (rec_valid_q |-> !req_out_q && !wr_valid_o));
  a_record_only_writes_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      active_q && records_q && record_only_q |-> !write_push && !point_end);
  a_words_whole :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      active_q && !req_out_q && !draining_q && line_inside |-> have_q == '0);
  a_request_in_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_want_o && line_inside |-> 32'(req_len_o) <= 32'(line_left));
  a_part_zero_filled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      part_valid |-> (128'(left_q) >> {have_q, 3'b000}) == '0);
`endif

endmodule
