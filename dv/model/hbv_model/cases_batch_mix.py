import argparse
import pathlib
import sys

from . import cases as cs
from . import consts
from . import corners as cn
from . import drbg as hd
from . import encoding as enc
from . import hash_to_curve as h2c
from . import txn
from .curve import E2, G1, G1_GEN
from .encoding import DecodeError, Status
from .field import P
from .pairing import verify_pairs

OPC_VERIFY_BATCH = 0x07
BATCH_RECORD_BYTES = 32
BATCH_SIG_OFFSET = 0x20000
MAX_RECORDS = 127

# Per-record checks that pass 1 and the parser decide, ahead of any subgroup check or pairing
EARLY_STATUSES = (Status.BAD_FLAGS, Status.X_OUT_OF_RANGE, Status.NOT_ON_CURVE, Status.INFINITY,
                  Status.BAD_LENGTH, Status.BUS_ERROR)


def pack_batch_record(key_addr, msg_addr, msg_len, sig_addr):
    return txn.pack_pair_record(key_addr, msg_addr, msg_len)[:24] + sig_addr.to_bytes(8, "little")


def unpack_batch_record(data):
    key_addr, msg_addr, msg_len = txn.unpack_pair_record(data)
    return key_addr, msg_addr, msg_len, int.from_bytes(data[24:32], "little")


def batch_record(case, index):
    addr = case.desc.key_addr + index * BATCH_RECORD_BYTES
    return unpack_batch_record(case.memory.read(addr, BATCH_RECORD_BYTES))


# EXPECTED STATUS
# Each record is checked as a signature of its own, which the batch equation agrees with except
# with probability about 2^-63. The descriptor checks are those of VERIFY_AGG.


class _Failed(Exception):
    def __init__(self, status, reason):
        super().__init__(reason)
        self.status = status


def _record_inputs(memory, kfmt, index, record_addr):
    try:
        key_addr, msg_addr, msg_len, sig_addr = unpack_batch_record(memory.read(record_addr, BATCH_RECORD_BYTES))
        if msg_len > txn.MSG_MAX_BYTES:
            raise _Failed(Status.BAD_LENGTH, f"record {index} message longer than 4096 bytes")
        key_bytes = txn.G1_AFFINE_BYTES if kfmt == txn.KFMT_AFFINE_TRUSTED else txn.G1_COMPRESSED_BYTES
        signature_data = memory.read(sig_addr, txn.G2_COMPRESSED_BYTES)
        key_data = memory.read(key_addr, key_bytes)
        message = memory.read(msg_addr, msg_len)
    except txn.BusError as error:
        raise _Failed(Status.BUS_ERROR, f"record {index}: {error}") from error
    return signature_data, key_data, message


def _decode(index, what, function, *args):
    try:
        return function(*args)
    except DecodeError as error:
        raise _Failed(error.status, f"record {index} {what}: {error}") from error


def batch_outcome(desc, memory, dst_table=cs.DST_TABLE, table=None):
    """Status of a VERIFY_BATCH descriptor whose inputs hold at most one fault."""
    try:
        txn._validate(txn.Descriptor(**{**desc.__dict__, "opcode": txn.OPC_VERIFY_AGG}), dst_table, True, "default")
    except txn.JobFailed as failure:
        return txn.Outcome(failure.status, [], failure.reason)
    table = table or consts.derive()
    dst = dst_table[desc.dst_slot]
    try:
        inputs = [_record_inputs(memory, desc.kfmt, k, desc.key_addr + BATCH_RECORD_BYTES * k)
                  for k in range(desc.count)]
        failures = []
        points = []
        for k, (signature_data, key_data, message) in enumerate(inputs):
            try:
                signature = _decode(k, "signature", enc.decode_g2_signature, signature_data)
                key = _decode(k, "key", enc.decode_g1_key, key_data, desc.kfmt == txn.KFMT_AFFINE_TRUSTED)
                points.append((key, signature, message))
            except _Failed as failure:
                failures.append(failure)
        early = [failure for failure in failures if failure.status in EARLY_STATUSES]
        if early or failures:
            raise (early or failures)[0]
        for k, (key, signature, message) in enumerate(points):
            if not verify_pairs([(key, h2c.hash_to_g2(message, dst, table))], signature):
                raise _Failed(Status.INVALID, f"record {k} does not verify")
    except _Failed as failure:
        return txn.Outcome(failure.status, [], str(failure))
    return txn.Outcome(Status.OK, [])


# CASE BUILDERS


def key_bytes(point, kfmt):
    return enc.g1_uncompressed(point) if kfmt == txn.KFMT_AFFINE_TRUSTED else enc.g1_compress(point)


def batch_job(cases, name, count, kfmt=txn.KFMT_AFFINE_TRUSTED, secrets=None, messages=None, key_override=None,
              sig_override=None, record_override=None, signed_messages=None):
    """A VERIFY_BATCH of count records, each signed over its own message unless overridden."""
    case = cases.new(name, OPC_VERIFY_BATCH, kfmt=kfmt, count=count)
    secrets = secrets or [cases.secret() for _ in range(count)]
    messages = messages or [cases.message(32) for _ in range(count)]
    signed_messages = signed_messages or {}
    key_size = txn.G1_AFFINE_BYTES if kfmt == txn.KFMT_AFFINE_TRUSTED else txn.G1_COMPRESSED_BYTES
    stride = max(cs.PAIR_MSG_STRIDE, -(-max(len(m) for m in messages) // 16) * 16)
    records = b""
    for k in range(count):
        key_data = (key_override or {}).get(k) or key_bytes(G1.mul(G1_GEN, secrets[k]), kfmt)
        key_addr = case.put(cs.KEY_OFFSET + key_size * k, key_data)
        msg_addr = case.put(cs.PAIR_MSG_OFFSET + stride * k, messages[k])
        signature = (sig_override or {}).get(k)
        if signature is None:
            signed = signed_messages.get(k, messages[k])
            signature = enc.g2_compress(E2.mul(h2c.hash_to_g2(signed, cs.DST_TABLE[cs.DST_MAIN], cases.table),
                                               secrets[k]))
        sig_addr = case.put(BATCH_SIG_OFFSET + txn.G2_COMPRESSED_BYTES * k, signature)
        length = (record_override or {}).get(k, len(messages[k]))
        records += pack_batch_record(key_addr, msg_addr, length, sig_addr)
    case.desc.key_addr = case.put(cs.RECORD_OFFSET, records)
    case.secrets = secrets
    case.messages = messages
    return case


def model_outcome(cases, case):
    """The model's VERIFY_BATCH on a DRBG of its own. No case depends on which scalars it draws."""
    drbg = hd.HashDrbg()
    drbg.instantiate(bytes(hd.ENTROPY_BYTES), bytes(hd.NONCE_BYTES))
    return txn.run_job(case.desc, case.memory, cs.DST_TABLE, cases.consts_locked, cases.table, cases.build,
                       scalars=drbg)


def close_batch(cases, case, expected=None):
    case.outcome = model_outcome(cases, case)
    records = batch_outcome(case.desc, case.memory, cs.DST_TABLE, cases.table)
    if records.status != case.outcome.status:
        raise AssertionError(f"case {case.name}: model gives {case.outcome.status_name}, "
                             f"records give {records.status_name}")
    if expected is not None and case.outcome.status != expected:
        raise AssertionError(f"case {case.name}: model gives {case.outcome.status_name}, "
                             f"list expects {Status.NAMES[expected]}")
    return case


def agg_of_record(cases, name, batch, index):
    """VERIFY_AGG of one record with the key, message and signature of a batch record."""
    key_addr, msg_addr, msg_len, sig_addr = batch_record(batch, index)
    kfmt = batch.desc.kfmt
    size = txn.G1_AFFINE_BYTES if kfmt == txn.KFMT_AFFINE_TRUSTED else txn.G1_COMPRESSED_BYTES
    case = cases.new(name, txn.OPC_VERIFY_AGG, kfmt=kfmt, count=1)
    key = case.put(cs.KEY_OFFSET, batch.memory.read(key_addr, size))
    msg = case.put(cs.PAIR_MSG_OFFSET, batch.memory.read(msg_addr, msg_len))
    case.desc.key_addr = case.put(cs.RECORD_OFFSET, txn.pack_pair_record(key, msg, msg_len))
    case.desc.sig_addr = case.put(cs.SIG_OFFSET, batch.memory.read(sig_addr, txn.G2_COMPRESSED_BYTES))
    return cases.close(case, Status.OK)


def sig_off_curve(rng):
    x = cn.g2_x_off_curve(rng)
    return cn.raw_x_encoding([x[1], x[0]], enc.FLAG_C)


def key_off_curve(rng):
    return cn.raw_x_encoding([cn.g1_x_off_curve(rng)], enc.FLAG_C)


# Byte of a record's input that decides a rejection, for the latency figures
OFFENDING_AT = {}


def malformed_batch(cases, name, kind, count, record):
    """A batch with one fault in one record: 0 a cleared compression flag, 1 a non-residue
    signature, 2 a signature outside G2, 3 a compressed key outside G1."""
    rng = cases.rng
    if kind == 0:
        target = rng.randrange(2)
        if target == 0:
            valid = enc.g2_compress(E2.mul(h2c.hash_to_g2(b"m", b"d", cases.table), cases.secret()))
            return batch_job(cases, name, count, sig_override={record: cn.with_flags(valid, 0, enc.FLAG_C)}), \
                Status.BAD_FLAGS
        key = enc.g1_compress(G1.mul(G1_GEN, cases.secret()))
        return batch_job(cases, name, count, kfmt=txn.KFMT_COMPRESSED,
                         key_override={record: cn.with_flags(key, 0, enc.FLAG_C)}), Status.BAD_FLAGS
    if kind == 1:
        return batch_job(cases, name, count, sig_override={record: sig_off_curve(rng)}), Status.NOT_ON_CURVE
    if kind == 2:
        return batch_job(cases, name, count, sig_override={record: enc.g2_compress(cn.g2_outside_subgroup(rng))}), \
            Status.NOT_IN_SUBGROUP
    return batch_job(cases, name, count, kfmt=txn.KFMT_COMPRESSED,
                     key_override={record: enc.g1_compress(cn.g1_outside_subgroup(rng))}), Status.NOT_IN_SUBGROUP


# LISTS


def drbg_cases(cases):
    """Small batches for the DRBG command, abort and reset tests, and the jobs around them."""
    for k in range(16):
        close_batch(cases, batch_job(cases, f"batch_two_{k}", 2), Status.OK)
    for k in range(4):
        close_batch(cases, batch_job(cases, f"batch_one_{k}", 1), Status.OK)
    close_batch(cases, batch_job(cases, "batch_three", 3), Status.OK)
    close_batch(cases, batch_job(cases, "batch_three_compressed", 3, kfmt=txn.KFMT_COMPRESSED), Status.OK)
    case = batch_job(cases, "batch_wrong_message", 2)
    key_addr, msg_addr, msg_len, sig_addr = batch_record(case, 1)
    case.memory.write(msg_addr + 5, bytes([case.memory.read(msg_addr + 5, 1)[0] ^ 0x01]))
    close_batch(cases, case, Status.INVALID)
    for k in range(2):
        cases.close(cases.verify_agg(f"agg_after_{k}", 2, kfmt=txn.KFMT_AFFINE_TRUSTED), Status.OK)


def mix_cases(cases):
    """Sixteen and more in flight: batches good and bad beside HASH_G2, HASH_G1, VERIFY_FAST and
    VERIFY_AGG."""
    rng = cases.rng
    affine = txn.KFMT_AFFINE_TRUSTED
    compressed = txn.KFMT_COMPRESSED
    close_batch(cases, batch_job(cases, "mix_batch_1", 1), Status.OK)
    close_batch(cases, batch_job(cases, "mix_batch_2_compressed", 2, kfmt=compressed), Status.OK)
    close_batch(cases, batch_job(cases, "mix_batch_4", 4), Status.OK)
    close_batch(cases, batch_job(cases, "mix_batch_3_msg_len_0", 3, messages=[b"", cases.message(1),
                                                                               cases.message(100)]), Status.OK)
    case = batch_job(cases, "mix_batch_signed_other_message", 3, signed_messages={2: b"other"})
    close_batch(cases, case, Status.INVALID)
    for kind in range(4):
        case, status = malformed_batch(cases, f"mix_batch_bad_{kind}", kind, 3, rng.randrange(3))
        close_batch(cases, case, status)
    close_batch(cases, batch_job(cases, "mix_batch_record_len_4097", 2, record_override={1: 4097}),
                Status.BAD_LENGTH)
    for k in range(3):
        cases.close(*cases.hash_job(f"mix_hash_g2_{k}"))
    for k in range(3):
        case, _ = cases.hash_job(f"mix_hash_g1_{k}")
        case.desc.opcode = txn.OPC_HASH_G1
        cases.close(case)
    cases.close(cases.verify_fast("mix_fast_3", [cases.secret() for _ in range(3)], kfmt=affine), Status.OK)
    cases.close(cases.verify_fast("mix_fast_2_compressed", [cases.secret() for _ in range(2)]), Status.OK)
    cases.close(cases.verify_agg("mix_agg_2", 2, kfmt=affine), Status.OK)
    cases.close(cases.verify_agg("mix_agg_1_compressed", 1), Status.OK)


def perf_cases(cases, jobs, records):
    """Good batches of trusted affine keys, the same signatures as VERIFY_AGG jobs of one record,
    and a malformed batch for each good one."""
    rng = cases.rng
    good = [close_batch(cases, batch_job(cases, f"perf_batch_{k}", records), Status.OK) for k in range(jobs)]
    for k, batch in enumerate(good):
        for r in range(records):
            agg_of_record(cases, f"perf_agg_{k * records + r}", batch, r)
    for k in range(jobs):
        case, status = malformed_batch(cases, f"perf_bad_{k}", k % 4, records, rng.randrange(records))
        close_batch(cases, case, status)


def reject_cases(cases):
    """127-record batches with a fault in the last record, for the rejection figures, and the
    HASH_G2 jobs that keep the engine busy."""
    rng = cases.rng
    last = MAX_RECORDS - 1
    compressed = txn.KFMT_COMPRESSED

    def job(name, expected, where, offset, kfmt=compressed, **options):
        case = batch_job(cases, name, MAX_RECORDS, kfmt=kfmt, **options)
        key_addr, msg_addr, msg_len, sig_addr = batch_record(case, last)
        if where == "key":
            OFFENDING_AT[name] = key_addr + offset
        elif where == "sig":
            OFFENDING_AT[name] = sig_addr + offset
        else:
            OFFENDING_AT[name] = case.desc.key_addr + BATCH_RECORD_BYTES * last + offset
        close_batch(cases, case, expected)

    for load in ("idle", "busy", "second"):
        job(f"batch127_key_not_on_curve_{load}", Status.NOT_ON_CURVE, "key", 47,
            key_override={last: key_off_curve(rng)})
    close_batch(cases, batch_job(cases, "batch127_first", MAX_RECORDS, kfmt=compressed), Status.OK)
    key = enc.g1_compress(G1.mul(G1_GEN, cases.secret()))
    job("batch127_key_bad_flags", Status.BAD_FLAGS, "key", 0, key_override={last: cn.with_flags(key, 0, enc.FLAG_C)})
    job("batch127_key_x_range", Status.X_OUT_OF_RANGE, "key", 47, key_override={last: cn.raw_x_encoding([P],
                                                                                                      enc.FLAG_C)})
    job("batch127_sig_x_range", Status.X_OUT_OF_RANGE, "sig", 95, kfmt=txn.KFMT_AFFINE_TRUSTED,
        sig_override={last: cn.raw_x_encoding([5, P], enc.FLAG_C)})
    job("batch127_record_len_4097", Status.BAD_LENGTH, "record", 17, kfmt=txn.KFMT_AFFINE_TRUSTED,
        record_override={last: 4097})
    for k in range(15):
        cases.close(*cases.hash_job(f"busy_hash_{k}"))


# WRITER


def add_offending(path):
    lines = []
    name = None
    for line in path.read_text().splitlines():
        words = line.split()
        if words and words[0] == "case":
            name = words[2]
        if words == ["end"] and name in OFFENDING_AT:
            lines.append(f"offending {OFFENDING_AT[name]:016x}")
        lines.append(line)
    path.write_text("\n".join(lines) + "\n")


FILES = {
    "top_drbg_jobs.cases": (40, drbg_cases),
    "top_batch_mix.cases": (41, mix_cases),
    "top_batch_mix_perf.cases": (42, lambda cases: perf_cases(cases, 16, 8)),
    "top_batch_mix_reject.cases": (43, reject_cases),
}


def write_files(out, seed, command, only=None):
    out = pathlib.Path(out)
    out.mkdir(parents=True, exist_ok=True)
    written = []
    for name, (offset, fill) in FILES.items():
        if only and name not in only:
            continue
        OFFENDING_AT.clear()
        cases = cs.CaseList(seed + offset)
        fill(cases)
        path = out / name
        cs.write_case_file(path, cases, command)
        add_offending(path)
        written.append((name, cases))
    return written


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python3 -m hbv_model.cases_batch_mix")
    parser.add_argument("--out", required=True, help="directory for the case files")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--only", nargs="+", metavar="FILE", help="write only these case files")
    args = parser.parse_args(argv)
    command = f"python3 -m hbv_model.cases_batch_mix --out {args.out} --seed {args.seed}"
    for name, cases in write_files(args.out, args.seed, command, args.only):
        print(f"{name}: {len(cases.cases)} cases")
    return 0


if __name__ == "__main__":
    sys.exit(main())
