// Job kinds and the phase table of the job table.
package hbv_jobs_pkg;
  import hbv_pkg::*;

  localparam int unsigned JOB_ROW_W = 4;
  localparam int unsigned JOB_W = 3;

  typedef enum logic [JOB_W-1:0] {
    JOB_HASH_G2,
    JOB_VERIFY_FAST,
    JOB_VERIFY_AGG,
    JOB_CHECK_G1,
    JOB_CHECK_G2,
    JOB_HASH_G1,
    JOB_VERIFY_BATCH
  } hbv_job_e;

  typedef enum logic [1:0] {
    UNIT_MAP  = 2'd0,
    UNIT_G2   = 2'd1,
    UNIT_G1   = 2'd2,
    UNIT_PAIR = 2'd3
  } hbv_unit_e;

  typedef enum logic [1:0] {
    AMOUNT_ONE,
    AMOUNT_TWO,
    AMOUNT_N,
    AMOUNT_N_PLUS_ONE
  } hbv_amount_e;

  typedef enum logic [2:0] {
    SOURCE_SIG,
    SOURCE_KEY,
    SOURCE_RECORD,
    SOURCE_BATCH_KEY,    // batch record, then its key
    SOURCE_BATCH_SIG,    // batch record, then its signature
    SOURCE_BATCH_RECORD  // batch record alone, for its message
  } hbv_source_e;

  // pair number of a routine that STOREs to the pair store
  typedef enum logic [1:0] {
    PAIR_NUMBER_SIG,
    PAIR_NUMBER_FIRST_DATA,
    PAIR_NUMBER_RECORD       // the current record's pair, record index + 1
  } hbv_pair_number_e;

  typedef struct packed {
    logic routine;
    hbv_unit_e unit;
    hbv_routine_e routine_id;
    hbv_amount_e routine_count;
    hbv_pair_number_e pair;
    logic xmd;
    logic parse;
    hbv_source_e parse_source;
    logic parse_pass2;
    hbv_amount_e parse_count;
    logic per_record;  // one pair record, the current one, and xmd on its message
    logic loop_end;  // repeat from loop_start for every record
    logic [JOB_ROW_W-1:0] loop_start;
    logic out;
    logic pages;  // pool pages for the pairs beyond the private two
    logic scalar;  // DRBG request for the current record
    logic no_return;  // the result write follows this row
    logic hash_g1;  // 128-byte expansion and 96-byte result
    logic last;
  } hbv_phase_t;

  // command bits of a phase row, also the order of issue within one context
  localparam int unsigned CMD_ROUTINE = 0;
  localparam int unsigned CMD_XMD = 1;
  localparam int unsigned CMD_PARSE = 2;
  localparam int unsigned CMD_OUT = 3;
  localparam int unsigned CMD_PAGES = 4;
  localparam int unsigned CMD_SCALAR = 5;
  localparam int unsigned NUM_CMDS = 6;

  // command ports, the four microcode units first in unit order
  localparam int unsigned JOB_PORT_MAP = 0;
  localparam int unsigned JOB_PORT_G2 = 1;
  localparam int unsigned JOB_PORT_G1 = 2;
  localparam int unsigned JOB_PORT_PAIR = 3;
  localparam int unsigned JOB_PORT_XMD = 4;
  localparam int unsigned JOB_PORT_PARSE = 5;
  localparam int unsigned JOB_PORT_OUT = 6;
  localparam int unsigned JOB_PORT_PAGES = 7;
  localparam int unsigned JOB_PORT_SCALAR = 8;
  localparam int unsigned JOB_PORTS = 9;
  localparam int unsigned JOB_PORT_W = 4;

  // descriptor addresses, kept in the parameter RAM
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] out_addr;
    logic [AXI_ADDR_W-1:0] sig_addr;
    logic [AXI_ADDR_W-1:0] key_addr;
    logic [AXI_ADDR_W-1:0] msg_addr;
  } hbv_job_params_t;

  // descriptor fields under validation
  typedef struct packed {
    logic                  known;
    hbv_job_e              job;
    logic [TAG_W-1:0]      tag;
    logic                  kfmt_affine;
    logic                  kfmt_bad;
    logic [15:0]           count;
    logic [7:0]            dst_slot;
    logic [MSG_LEN_W-1:0]  msg_len;
    logic [RING_IDX_W-1:0] ring_index;
  } hbv_job_stage_t;

  // completion fields of one finished job
  typedef struct packed {
    logic [RING_IDX_W-1:0] ring_index;
    hbv_status_e           status;
    logic [TAG_W-1:0]      tag;
  } hbv_cpl_entry_t;

  // Each opcode is a list of rows. A row starts its commands together and is complete when
  // every one of them has reported, and the last row's completion commits the job. Without
  // the G1 unit, the G2 unit screens trusted keys and takes them into their pairs.
  function automatic hbv_phase_t hbv_job_phase(hbv_job_e job, logic [JOB_ROW_W-1:0] row,
                                               logic has_g1);
    hbv_phase_t row_phase;
    row_phase = '0;
    row_phase.routine_id = RT_HASH_MAP;
    case (job)
      JOB_HASH_G2: begin
        case (row)
          4'd0: begin
            row_phase.routine = 1'b1;
            row_phase.unit = UNIT_MAP;
            row_phase.routine_id = RT_HASH_MAP;
            row_phase.xmd = 1'b1;
          end
          4'd1: begin
            row_phase.routine = 1'b1;
            row_phase.unit = UNIT_G2;
            row_phase.routine_id = RT_G2_CLEAR_OUT;
            row_phase.no_return = 1'b1;
          end
          default: begin
            row_phase.out  = 1'b1;
            row_phase.last = 1'b1;
          end
        endcase
      end

      JOB_HASH_G1: begin
        row_phase.hash_g1 = 1'b1;
        case (row)
          4'd0: begin
            row_phase.routine = 1'b1;
            row_phase.unit = UNIT_MAP;
            row_phase.routine_id = RT_MAP_G1;
            row_phase.xmd = 1'b1;
          end
          4'd1: begin
            row_phase.routine = 1'b1;
            row_phase.unit = UNIT_G1;
            row_phase.routine_id = RT_G1_HASH_OUT;
            row_phase.no_return = 1'b1;
          end
          default: begin
            row_phase.out  = 1'b1;
            row_phase.last = 1'b1;
          end
        endcase
      end

      JOB_CHECK_G1: begin
        row_phase.routine = 1'b1;
        row_phase.unit = UNIT_G1;
        row_phase.parse = 1'b1;
        row_phase.parse_source = SOURCE_KEY;
        case (row)
          4'd0: row_phase.routine_id = RT_G1_SCREEN;
          4'd1: begin
            row_phase.routine_id  = RT_G1_DECOMP;
            row_phase.parse_pass2 = 1'b1;
          end
          default: begin
            row_phase.routine_id = RT_G1_SUBGROUP;
            row_phase.parse = 1'b0;
            row_phase.last = 1'b1;
          end
        endcase
      end

      JOB_CHECK_G2: begin
        row_phase.routine = 1'b1;
        row_phase.unit = UNIT_G2;
        row_phase.parse = 1'b1;
        row_phase.parse_source = SOURCE_SIG;
        case (row)
          4'd0: row_phase.routine_id = RT_G2_SCREEN;
          4'd1: begin
            row_phase.routine_id  = RT_G2_DECOMP;
            row_phase.parse_pass2 = 1'b1;
          end
          default: begin
            row_phase.routine_id = RT_G2_SUBGROUP;
            row_phase.parse = 1'b0;
            row_phase.last = 1'b1;
          end
        endcase
      end

      JOB_VERIFY_FAST, JOB_VERIFY_AGG: begin
        row_phase.routine = 1'b1;
        case (row)
          // pass 1
          4'd0: begin
            row_phase.unit = UNIT_G2;
            row_phase.routine_id = RT_G2_SCREEN;
            row_phase.parse = 1'b1;
            row_phase.parse_source = SOURCE_SIG;
          end
          4'd1: begin
            row_phase.unit = has_g1 ? UNIT_G1 : UNIT_G2;
            row_phase.routine_id = RT_G1_SCREEN;
            row_phase.routine_count = AMOUNT_N;
            row_phase.parse = 1'b1;
            row_phase.parse_source = (job == JOB_VERIFY_AGG) ? SOURCE_RECORD : SOURCE_KEY;
            row_phase.parse_count = AMOUNT_N;
          end

          // signature into pair 0
          4'd2: begin
            row_phase.unit = UNIT_G2;
            row_phase.routine_id = RT_G2_DECOMP;
            row_phase.parse = 1'b1;
            row_phase.parse_source = SOURCE_SIG;
            row_phase.parse_pass2 = 1'b1;
          end
          4'd3: begin
            row_phase.unit = UNIT_G2;
            row_phase.routine_id = RT_G2_SIG_PAIR;
            row_phase.pair = PAIR_NUMBER_SIG;
          end

          default: begin
            if (job == JOB_VERIFY_AGG) begin
              case (row)
                // every key checked before pages are taken, pair 1 as scratch
                4'd4: begin
                  row_phase.unit = has_g1 ? UNIT_G1 : UNIT_G2;
                  row_phase.routine_id = RT_G1_PAIR_KEY;
                  row_phase.pair = PAIR_NUMBER_FIRST_DATA;
                  row_phase.parse = 1'b1;
                  row_phase.parse_source = SOURCE_RECORD;
                  row_phase.parse_pass2 = 1'b1;
                  row_phase.per_record = 1'b1;
                  row_phase.loop_end = 1'b1;
                  row_phase.loop_start = 4'd4;
                end
                4'd5: begin
                  row_phase.routine = 1'b0;
                  row_phase.pages   = 1'b1;
                end

                // per pair: key, hash of its message, hash into the pair
                4'd6: begin
                  row_phase.unit = has_g1 ? UNIT_G1 : UNIT_G2;
                  row_phase.routine_id = RT_G1_PAIR_KEY;
                  row_phase.pair = PAIR_NUMBER_RECORD;
                  row_phase.parse = 1'b1;
                  row_phase.parse_source = SOURCE_RECORD;
                  row_phase.parse_pass2 = 1'b1;
                  row_phase.per_record = 1'b1;
                end
                4'd7: begin
                  row_phase.unit = UNIT_MAP;
                  row_phase.routine_id = RT_HASH_MAP;
                  row_phase.xmd = 1'b1;
                  row_phase.per_record = 1'b1;
                end
                4'd8: begin
                  row_phase.unit = UNIT_G2;
                  row_phase.routine_id = RT_G2_CLEAR_PAIR;
                  row_phase.pair = PAIR_NUMBER_RECORD;
                  row_phase.loop_end = 1'b1;
                  row_phase.loop_start = 4'd6;
                end

                // pairing
                4'd9: begin
                  row_phase.unit = UNIT_PAIR;
                  row_phase.routine_id = RT_PAIR_MILLER;
                  row_phase.routine_count = AMOUNT_N_PLUS_ONE;
                end
                default: begin
                  row_phase.unit = UNIT_PAIR;
                  row_phase.routine_id = RT_PAIR_FINAL;
                  row_phase.last = 1'b1;
                end
              endcase
            end else begin
              case (row)
                // aggregate key and hash into pair 1
                4'd4: begin
                  row_phase.unit = UNIT_G1;
                  row_phase.routine_id = RT_G1_AGGREGATE;
                  row_phase.routine_count = AMOUNT_N;
                  row_phase.parse = 1'b1;
                  row_phase.parse_source = SOURCE_KEY;
                  row_phase.parse_pass2 = 1'b1;
                  row_phase.parse_count = AMOUNT_N;
                end
                4'd5: begin
                  row_phase.unit = UNIT_G1;
                  row_phase.routine_id = RT_G1_AFFINE;
                  row_phase.pair = PAIR_NUMBER_FIRST_DATA;
                end
                4'd6: begin
                  row_phase.unit = UNIT_MAP;
                  row_phase.routine_id = RT_HASH_MAP;
                  row_phase.xmd = 1'b1;
                end
                4'd7: begin
                  row_phase.unit = UNIT_G2;
                  row_phase.routine_id = RT_G2_CLEAR_PAIR;
                  row_phase.pair = PAIR_NUMBER_FIRST_DATA;
                end

                // pairing
                4'd8: begin
                  row_phase.unit = UNIT_PAIR;
                  row_phase.routine_id = RT_PAIR_MILLER;
                  row_phase.routine_count = AMOUNT_TWO;
                end
                default: begin
                  row_phase.unit = UNIT_PAIR;
                  row_phase.routine_id = RT_PAIR_FINAL;
                  row_phase.last = 1'b1;
                end
              endcase
            end
          end
        endcase
      end

      // Every record is read for its key and its signature in pass 1, and again for each of
      // them in the checks. The per-record loop reads it a last time for its message.
      JOB_VERIFY_BATCH: begin
        row_phase.routine = 1'b1;
        case (row)
          // pass 1
          4'd0: begin
            row_phase.unit = UNIT_G1;
            row_phase.routine_id = RT_G1_SCREEN;
            row_phase.routine_count = AMOUNT_N;
            row_phase.parse = 1'b1;
            row_phase.parse_source = SOURCE_BATCH_KEY;
            row_phase.parse_count = AMOUNT_N;
          end
          4'd1: begin
            row_phase.unit = UNIT_G2;
            row_phase.routine_id = RT_G2_SCREEN_N;
            row_phase.routine_count = AMOUNT_N;
            row_phase.parse = 1'b1;
            row_phase.parse_source = SOURCE_BATCH_SIG;
            row_phase.parse_count = AMOUNT_N;
          end

          // pages and the empty signature sum
          4'd2: begin
            row_phase.unit = UNIT_G2;
            row_phase.routine_id = RT_G2_BATCH_INIT;
            row_phase.pair = PAIR_NUMBER_SIG;
            row_phase.pages = 1'b1;
          end

          // checks: signature, then key, into the record's pair
          4'd3: begin
            row_phase.unit = UNIT_G2;
            row_phase.routine_id = RT_G2_BATCH_CHECK;
            row_phase.pair = PAIR_NUMBER_RECORD;
            row_phase.parse = 1'b1;
            row_phase.parse_source = SOURCE_BATCH_SIG;
            row_phase.parse_pass2 = 1'b1;
            row_phase.per_record = 1'b1;
          end
          4'd4: begin
            row_phase.unit = UNIT_G1;
            row_phase.routine_id = RT_G1_PAIR_KEY;
            row_phase.pair = PAIR_NUMBER_RECORD;
            row_phase.parse = 1'b1;
            row_phase.parse_source = SOURCE_BATCH_KEY;
            row_phase.parse_pass2 = 1'b1;
            row_phase.per_record = 1'b1;
            row_phase.loop_end = 1'b1;
            row_phase.loop_start = 4'd3;
          end

          // per record: scalar, scaled signature into the sum, scaled key, hash
          4'd5: begin
            row_phase.unit = UNIT_G2;
            row_phase.routine_id = RT_G2_BATCH_SIG;
            row_phase.pair = PAIR_NUMBER_RECORD;
            row_phase.scalar = 1'b1;
            row_phase.parse = 1'b1;
            row_phase.parse_source = SOURCE_BATCH_RECORD;
            row_phase.parse_pass2 = 1'b1;
            row_phase.per_record = 1'b1;
          end
          4'd6: begin
            row_phase.unit = UNIT_G1;
            row_phase.routine_id = RT_G1_BATCH_KEY;
            row_phase.pair = PAIR_NUMBER_RECORD;
          end
          4'd7: begin
            row_phase.unit = UNIT_MAP;
            row_phase.routine_id = RT_HASH_MAP;
            row_phase.xmd = 1'b1;
            row_phase.per_record = 1'b1;
          end
          4'd8: begin
            row_phase.unit = UNIT_G2;
            row_phase.routine_id = RT_G2_CLEAR_PAIR;
            row_phase.pair = PAIR_NUMBER_RECORD;
            row_phase.loop_end = 1'b1;
            row_phase.loop_start = 4'd5;
          end

          // signature pair and pairing
          4'd9: begin
            row_phase.unit = UNIT_G2;
            row_phase.routine_id = RT_G2_BATCH_SUM;
            row_phase.pair = PAIR_NUMBER_SIG;
          end
          4'd10: begin
            row_phase.unit = UNIT_PAIR;
            row_phase.routine_id = RT_PAIR_MILLER;
            row_phase.routine_count = AMOUNT_N_PLUS_ONE;
          end
          default: begin
            row_phase.unit = UNIT_PAIR;
            row_phase.routine_id = RT_PAIR_FINAL;
            row_phase.last = 1'b1;
          end
        endcase
      end

      default: row_phase.last = 1'b1;
    endcase
    return row_phase;
  endfunction

  // Jobs that write a result commit after its last write response.
  function automatic logic hbv_job_writes_result(hbv_job_e job);
    return job inside {JOB_HASH_G2, JOB_HASH_G1};
  endfunction

  // Jobs that read the loaded constants, and the part of the table each one reads.
  function automatic logic hbv_job_uses_constants(hbv_job_e job);
    return job inside {JOB_HASH_G2, JOB_HASH_G1, JOB_VERIFY_FAST, JOB_VERIFY_AGG, JOB_VERIFY_BATCH};
  endfunction

  function automatic logic hbv_job_part_complete(hbv_job_e job, logic [CONST_PARTS-1:0] complete);
    return (job == JOB_HASH_G1) ? complete[CONST_PART_G1] : complete[CONST_PART_G2];
  endfunction

  // Opcode to job kind, with the known bit clear for an opcode the build lacks. Without G1 a
  // VERIFY_AGG runs only on trusted affine keys, which the G2 unit checks and stores.
  // VERIFY_BATCH needs both units, as hbv_has_batch does.
  function automatic logic [JOB_W:0] hbv_job_decode(logic [7:0] opcode, logic [7:0] kfmt,
                                                    logic has_pairing, logic has_g1);
    case (hbv_opcode_e'(opcode))
      OPC_HASH_G2: return {1'b1, JOB_HASH_G2};
      OPC_VERIFY_FAST: return {has_pairing && has_g1, JOB_VERIFY_FAST};
      OPC_VERIFY_AGG:
      return {has_pairing && (has_g1 || kfmt == KFMT_AFFINE_TRUSTED), JOB_VERIFY_AGG};
      OPC_CHECK_G1: return {has_g1, JOB_CHECK_G1};
      OPC_CHECK_G2: return {1'b1, JOB_CHECK_G2};
      OPC_HASH_G1: return {has_g1, JOB_HASH_G1};
      OPC_VERIFY_BATCH: return {has_pairing && has_g1, JOB_VERIFY_BATCH};
      default: return {1'b0, JOB_HASH_G2};
    endcase
  endfunction

endpackage
