from hbv_model import consts as cs
from hbv_model import encoding as enc
from hbv_model import txn
from hbv_model.curve import G1
from hbv_model.encoding import Status
from hbv_model.hash_to_g1 import hash_to_g1

DST = {2: b"BLS_SIG_BLS12381G1_XMD:SHA-256_SSWU_RO_NUL_"}
G2_ENTRIES = frozenset(range(64, 100))
G1_ENTRIES = frozenset(range(128, 185))


def _hash_job(opcode=txn.OPC_HASH_G1, msg=b"hash to g1", dst_slot=2):
    memory = txn.HostMemory()
    memory.write(0x4000, msg)
    desc = txn.Descriptor(opcode=opcode, tag=9, dst_slot=dst_slot, msg_len=len(msg), msg_addr=0x4000, out_addr=0x8000)
    return desc, memory


def _decode_result(data):
    return (int.from_bytes(data[:48], "big"), int.from_bytes(data[48:], "big"))


def test_hash_g1_result(rng):
    for length in (0, 32, 4096):
        msg = bytes(rng.randrange(256) for _ in range(length))
        desc, memory = _hash_job(msg=msg)
        outcome = txn.run_job(desc, memory, DST)
        assert outcome.status == Status.OK
        (addr, data), = outcome.writes
        assert addr == 0x8000 and len(data) == txn.RESULT_BYTES_G1 == 96
        point = _decode_result(data)
        assert point == hash_to_g1(msg, DST[2]) and G1.on_curve(point) and G1.in_subgroup(point)
        assert data[0] & enc.FLAG_MASK == 0


def test_hash_g1_descriptor_checks(rng):
    desc, memory = _hash_job()
    desc.msg_len = 4097
    assert txn.run_job(desc, memory, DST).status == Status.BAD_LENGTH
    desc, memory = _hash_job(dst_slot=3)
    assert txn.run_job(desc, memory, DST).status == Status.BAD_DST
    desc, memory = _hash_job(dst_slot=8)
    assert txn.run_job(desc, memory, DST).status == Status.BAD_DST
    desc, memory = _hash_job()
    assert txn.run_job(desc, memory, DST, consts_locked=False).status == Status.NO_CONSTANTS
    memory.read_errors.append((0x4000, 1))
    assert txn.run_job(desc, memory, DST).status == Status.BUS_ERROR
    desc, memory = _hash_job()
    memory.write_errors.append((0x8000 + 95, 1))
    outcome = txn.run_job(desc, memory, DST)
    assert outcome.status == Status.BUS_ERROR and outcome.writes == []
    memory.write_errors[0] = (0x8000 + 96, 1)
    assert txn.run_job(desc, memory, DST).status == Status.OK


def test_builds(rng):
    desc, memory = _hash_job()
    assert txn.run_job(desc, memory, DST, build="no_pairing").status == Status.OK
    assert txn.run_job(desc, memory, DST, build="no_g1").status == Status.INVALID
    # The build check comes ahead of the DST and constant checks.
    desc, memory = _hash_job(dst_slot=5)
    assert txn.run_job(desc, memory, DST, consts_locked=False, build="no_g1").status == Status.INVALID
    assert txn.run_job(desc, memory, DST, build="default").status == Status.BAD_DST


def test_constant_parts(rng):
    g1_job = _hash_job()
    g2_job = _hash_job(opcode=txn.OPC_HASH_G2)
    reserved = frozenset(range(100, 128)) | frozenset(range(185, 192))
    rows = [
        (txn.TableState(True, None), Status.OK, Status.OK),
        (txn.TableState(False, None), Status.NO_CONSTANTS, Status.NO_CONSTANTS),
        (txn.TableState(False, G2_ENTRIES | G1_ENTRIES), Status.NO_CONSTANTS, Status.NO_CONSTANTS),
        (txn.TableState(True, G2_ENTRIES | G1_ENTRIES), Status.OK, Status.OK),
        (txn.TableState(True, G2_ENTRIES | G1_ENTRIES | reserved), Status.OK, Status.OK),
        (txn.TableState(True, G2_ENTRIES), Status.NO_CONSTANTS, Status.OK),
        (txn.TableState(True, G1_ENTRIES), Status.OK, Status.NO_CONSTANTS),
        (txn.TableState(True, frozenset()), Status.NO_CONSTANTS, Status.NO_CONSTANTS),
        (txn.TableState(True, reserved), Status.NO_CONSTANTS, Status.NO_CONSTANTS),
    ]
    for index in (128, 131, 184, rng.randrange(128, 185)):
        rows.append((txn.TableState(True, (G2_ENTRIES | G1_ENTRIES) - {index}), Status.NO_CONSTANTS, Status.OK))
    for index in (64, 99, rng.randrange(64, 100)):
        rows.append((txn.TableState(True, (G2_ENTRIES | G1_ENTRIES) - {index}), Status.OK, Status.NO_CONSTANTS))
    for state, g1_status, g2_status in rows:
        assert txn.run_job(*g1_job, DST, consts_locked=state).status == g1_status, state
        assert txn.run_job(*g2_job, DST, consts_locked=state).status == g2_status, state
    # Jobs that read no constants ignore the table.
    check = txn.Descriptor(opcode=txn.OPC_CHECK_G1, key_addr=0x1000)
    memory = txn.HostMemory()
    memory.write(0x1000, enc.g1_compress(hash_to_g1(b"key", DST[2])))
    assert txn.run_job(check, memory, {}, consts_locked=txn.TableState(False, frozenset())).status == Status.OK


def test_table_from_entries(rng):
    desc, memory = _hash_job()
    derived = txn.run_job(desc, memory, DST)
    loaded = txn.run_job(desc, memory, DST, table=cs.loaded_entries())
    assert loaded.status == Status.OK and loaded.writes == derived.writes


def test_infinity_encoding(rng):
    # No message is known to hash to infinity, so the hash is replaced to reach the encoder.
    saved = txn.hash_to_g1, txn.hash_to_g2
    try:
        txn.hash_to_g1 = lambda msg, dst, table=None: None
        txn.hash_to_g2 = lambda msg, dst, table=None: None
        for opcode, length in ((txn.OPC_HASH_G1, 96), (txn.OPC_HASH_G2, 192)):
            desc, memory = _hash_job(opcode=opcode)
            outcome = txn.run_job(desc, memory, DST)
            assert outcome.status == Status.OK
            assert outcome.writes == [(0x8000, bytes([0x40]) + bytes(length - 1))]
    finally:
        txn.hash_to_g1, txn.hash_to_g2 = saved
