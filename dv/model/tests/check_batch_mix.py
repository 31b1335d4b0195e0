import pathlib
import re
import tempfile

from hbv_model import cases as cs
from hbv_model import cases_batch_mix as bm
from hbv_model import drbg as hd
from hbv_model import txn
from hbv_model.encoding import Status

from check_txn import _package, _struct_fields

CASES = pathlib.Path(__file__).resolve().parents[2] / "tests" / "cases"


def _small_list(seed):
    cases = cs.CaseList(seed)
    bm.drbg_cases(cases)
    bm.mix_cases(cases)
    return cases


def test_batch_record_layout_matches_package(rng):
    record = int.from_bytes(bm.pack_batch_record(0xA1A2A3A4A5A6A7A8, 0xB1B2B3B4B5B6B7B8, 0x0FED,
                                                 0xC1C2C3C4C5C6C7C8), "little")
    expected = {"key_addr": 0xA1A2A3A4A5A6A7A8, "msg_addr": 0xB1B2B3B4B5B6B7B8, "msg_len": 0x0FED, "reserved": 0,
                "sig_addr": 0xC1C2C3C4C5C6C7C8}
    for field, low, width in _struct_fields(_package(), "hbv_batch_rec_t"):
        assert (record >> low) & ((1 << width) - 1) == expected[field], field


def test_records_agree_with_verify_batch_model(rng):
    # Each record checked alone must give the status of the model's VERIFY_BATCH, on scalars of
    # a DRBG seeded at random here, for every batch of the small lists.
    assert txn.OPC_VERIFY_BATCH == bm.OPC_VERIFY_BATCH
    cases = _small_list(rng.randrange(1 << 16))
    batches = [case for case in cases.cases if case.desc.opcode == bm.OPC_VERIFY_BATCH]
    assert len(batches) > 20
    for case in batches:
        drbg = hd.HashDrbg()
        drbg.instantiate(rng.randbytes(hd.ENTROPY_BYTES), rng.randbytes(hd.NONCE_BYTES))
        model = txn.run_job(case.desc, case.memory, cs.DST_TABLE, True, cases.table, scalars=drbg)
        records = bm.batch_outcome(case.desc, case.memory, cs.DST_TABLE, cases.table)
        assert model.status == records.status == case.outcome.status, (case.name, model.status_name,
                                                                        records.status_name)
        assert model.scalars_drawn == (case.desc.count if model.status in (Status.OK, Status.INVALID) else 0), \
            (case.name, model.scalars_drawn)


def test_single_fault_matches_verify_agg_of_the_record(rng):
    cases = cs.CaseList(rng.randrange(1 << 16))
    for kind in range(4):
        record = rng.randrange(3)
        case, status = bm.malformed_batch(cases, f"bad_{kind}", kind, 3, record)
        bm.close_batch(cases, case, status)
        key_addr, msg_addr, msg_len, sig_addr = bm.batch_record(case, record)
        desc = txn.Descriptor(opcode=txn.OPC_VERIFY_AGG, kfmt=case.desc.kfmt, dst_slot=case.desc.dst_slot, count=1,
                              key_addr=case.desc.key_addr + bm.BATCH_RECORD_BYTES * record, sig_addr=sig_addr)
        outcome = txn.run_job(desc, case.memory, cs.DST_TABLE, True, cases.table)
        assert outcome.status == status, (kind, outcome.status_name, Status.NAMES[status])


def test_batch_descriptor_checks(rng):
    cases = cs.CaseList(rng.randrange(1 << 16))
    for field, value, status in (("count", 0, Status.INVALID), ("count", 128, Status.INVALID),
                                 ("kfmt", 2, Status.INVALID), ("dst_slot", cs.DST_UNCOMMITTED, Status.BAD_DST),
                                 ("dst_slot", 9, Status.BAD_DST)):
        case = bm.batch_job(cases, f"{field}_{value}", 1)
        setattr(case.desc, field, value)
        bm.close_batch(cases, case, status)
    case = bm.batch_job(cases, "affine_key_off_curve", 2,
                        key_override={1: bytes(47) + b"\x01" + bytes(47) + b"\x02"})
    assert bm.close_batch(cases, case).outcome.status == Status.NOT_ON_CURVE
    case = bm.batch_job(cases, "signature_infinity", 2, sig_override={0: bytes([0xC0]) + bytes(95)})
    bm.close_batch(cases, case, Status.INFINITY)


def test_case_files(rng):
    header = (CASES / "top_drbg_jobs.cases").read_text().splitlines()[0]
    seed = int(re.search(r"--seed (\d+)", header).group(1))
    command = f"python3 -m hbv_model.cases_batch_mix --out ../tests/cases --seed {seed}"
    with tempfile.TemporaryDirectory() as folder:
        for name, _ in bm.write_files(folder, seed, command):
            fresh = (pathlib.Path(folder) / name).read_text()
            assert fresh == (CASES / name).read_text(), f"{name} is not current"
