// Reference descriptor checks of the job table, written from the interface rules.
package tb_jobs_ref_pkg;
  import hbv_pkg::*;

  function automatic hbv_status_e validate(hbv_cfg_t cfg, hbv_desc_t d, bit locked,
                                           bit [CONST_PARTS-1:0] complete, bit [DST_SLOTS-1:0] dsts,
                                           bit seeded);
    bit known;
    bit keys;
    bit counted;
    bit message;
    bit hashing;
    bit part_complete;
    int limit;
    case (d.opcode)
      OPC_HASH_G2, OPC_CHECK_G2: known = 1;
      OPC_VERIFY_FAST: known = cfg.has_pairing && cfg.has_g1;
      OPC_VERIFY_AGG: known = cfg.has_pairing && (cfg.has_g1 || d.kfmt == KFMT_AFFINE_TRUSTED);
      OPC_CHECK_G1, OPC_HASH_G1: known = cfg.has_g1;
      OPC_VERIFY_BATCH: known = cfg.has_pairing && cfg.has_g1;
      default: known = 0;
    endcase
    keys = d.opcode inside {OPC_VERIFY_FAST, OPC_VERIFY_AGG, OPC_VERIFY_BATCH};
    counted = d.opcode inside {OPC_VERIFY_FAST, OPC_VERIFY_AGG, OPC_VERIFY_BATCH};
    message = d.opcode inside {OPC_HASH_G2, OPC_HASH_G1, OPC_VERIFY_FAST};
    hashing = d.opcode inside {
      OPC_HASH_G2, OPC_HASH_G1, OPC_VERIFY_FAST, OPC_VERIFY_AGG, OPC_VERIFY_BATCH
    };
    part_complete = (d.opcode == OPC_HASH_G1) ? complete[CONST_PART_G1] : complete[CONST_PART_G2];
    limit = (d.opcode inside {OPC_VERIFY_AGG, OPC_VERIFY_BATCH}) ? 127 : 128;
    if (!known) return ST_INVALID;
    if (keys && d.kfmt > 1) return ST_INVALID;
    if (counted && (d.count == 0 || int'(d.count) > limit)) return ST_INVALID;
    if (message && d.msg_len > 4096) return ST_BAD_LENGTH;
    if (hashing && (d.dst_slot >= 8 || !dsts[d.dst_slot[2:0]])) return ST_BAD_DST;
    if (hashing && !(locked && part_complete)) return ST_NO_CONSTANTS;
    if (d.opcode == OPC_VERIFY_BATCH && !seeded) return ST_NO_SEED;
    return ST_OK;
  endfunction

endpackage
