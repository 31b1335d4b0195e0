import io
import pathlib
import re
import tempfile

from hbv_model import cases as cg
from hbv_model import consts as cs
from hbv_model import encoding as enc
from hbv_model import txn
from hbv_model.curve import E2, G1, G1_GEN
from hbv_model.encoding import Status
from hbv_model.field import R_ORDER
from hbv_model.hash_to_curve import hash_to_g2

PACKAGE = pathlib.Path(__file__).resolve().parents[3] / "rtl" / "pkg" / "hbv_pkg.sv"


def _package():
    return PACKAGE.read_text()


def _struct_fields(text, name):
    """(field, low bit, width) of a packed struct of plain logic fields, first field at the top."""
    params = {k: int(v) for k, v in re.findall(r"localparam int unsigned (\w+) = (\d+);", text)}
    end = re.search(r"\}\s*" + name + ";", text).start()
    body = text[text.rindex("typedef struct packed {", 0, end):end]
    fields = []
    for match in re.finditer(r"logic\s*(?:\[(\w+)(?:-1)?:0\])?\s*(\w+);", body):
        width_text, field = match.groups()
        if width_text is None:
            width = 1
        elif width_text.isdigit():
            width = int(width_text) + 1
        else:
            width = params[width_text]
        fields.append((field, width))
    low = sum(width for _, width in fields)
    placed = []
    for field, width in fields:
        low -= width
        placed.append((field, low, width))
    return placed


def test_descriptor_layout_matches_package(rng):
    text = _package()
    desc = txn.Descriptor(
        opcode=0x11, tag=0x22, kfmt=0x33, dst_slot=0x44, count=0x5566, msg_len=0x7788,
        msg_addr=0x0102030405060708, key_addr=0x1112131415161718, sig_addr=0x2122232425262728,
        out_addr=0x3132333435363738)
    value = int.from_bytes(desc.pack(), "little")
    for field, low, width in _struct_fields(text, "hbv_desc_t"):
        got = (value >> low) & ((1 << width) - 1)
        expected = 0 if field == "reserved" else getattr(desc, field)
        assert got == expected, field
    assert txn.Descriptor.unpack(desc.pack()) == desc


def test_record_and_completion_layout_matches_package(rng):
    text = _package()
    record = int.from_bytes(txn.pack_pair_record(0xA1A2A3A4A5A6A7A8, 0xB1B2B3B4B5B6B7B8, 0x0FED), "little")
    expected = {"key_addr": 0xA1A2A3A4A5A6A7A8, "msg_addr": 0xB1B2B3B4B5B6B7B8, "msg_len": 0x0FED, "reserved": 0}
    for field, low, width in _struct_fields(text, "hbv_pair_rec_t"):
        assert (record >> low) & ((1 << width) - 1) == expected[field], field
    completion = int.from_bytes(txn.pack_completion(0x5A, 7, 0xC3), "little")
    expected = {"tag": 0x5A, "status": 7, "ring_index": 0xC3, "reserved_lo": 0, "reserved_hi": 0}
    for field, low, width in _struct_fields(text, "hbv_cpl_t"):
        assert (completion >> low) & ((1 << width) - 1) == expected[field], field


def test_codes_match_package(rng):
    text = _package()
    for name, code in re.findall(r"ST_(\w+)\s*=\s*4'd(\d+)", text):
        assert getattr(Status, name) == int(code), name
    for name, code in re.findall(r"OPC_(\w+)\s*=\s*8'h([0-9a-fA-F]+)", text):
        assert getattr(txn, f"OPC_{name}") == int(code, 16), name
    assert int(re.search(r"KFMT_AFFINE_TRUSTED = 8'd(\d+)", text).group(1)) == txn.KFMT_AFFINE_TRUSTED


def _memory_with(addr, data):
    memory = txn.HostMemory()
    memory.write(addr, data)
    return memory


def test_job_statuses(rng):
    dst = {1: b"DST"}
    key = G1.mul(G1_GEN, rng.randrange(1, R_ORDER))
    memory = _memory_with(0x1000, enc.g1_compress(key))
    check = txn.Descriptor(opcode=txn.OPC_CHECK_G1, key_addr=0x1000)
    assert txn.run_job(check, memory, dst).status == Status.OK
    # Checks need no constants and no DST.
    assert txn.run_job(check, memory, {}, consts_locked=False).status == Status.OK
    hash_job = txn.Descriptor(opcode=txn.OPC_HASH_G2, dst_slot=1, msg_len=4, msg_addr=0x2000, out_addr=0x3000)
    memory.write(0x2000, b"abcd")
    outcome = txn.run_job(hash_job, memory, dst)
    assert outcome.status == Status.OK and outcome.writes[0][0] == 0x3000 and len(outcome.writes[0][1]) == 192
    assert txn.run_job(hash_job, memory, dst, consts_locked=False).status == Status.NO_CONSTANTS
    assert txn.run_job(hash_job, memory, {}).status == Status.BAD_DST
    hash_job.msg_len = 4097
    assert txn.run_job(hash_job, memory, {}).status == Status.BAD_LENGTH
    failed = txn.run_job(txn.Descriptor(opcode=txn.OPC_VERIFY_FAST, count=1), memory, dst, build="no_pairing")
    assert failed.status == Status.INVALID and failed.writes == []


def test_bus_error_charging(rng):
    memory = txn.HostMemory()
    memory.read_errors.append((0x1030, 1))
    assert memory.read(0x1000, 48) == bytes(48)
    try:
        memory.read(0x1000, 49)
    except txn.BusError:
        pass
    else:
        raise AssertionError("read of an error beat passed")


CASES = pathlib.Path(__file__).resolve().parents[2] / "tests" / "cases"
GENERATED = ("directed.cases", "unlocked.cases", "no_pairing.cases", "no_g1.cases", "hash_batch.cases",
             "map.vectors", "xmd.vectors", "pairing.vectors", "loaded_consts.hex")
REQUIRED_VERIFY_STATUSES = {"OK", "INVALID", "BAD_FLAGS", "X_OUT_OF_RANGE", "NOT_ON_CURVE", "NOT_IN_SUBGROUP",
                            "INFINITY", "BAD_LENGTH", "BAD_DST", "BUS_ERROR"}


def _expectations(path):
    """Case name to status name."""
    names = {}
    current = None
    for line in path.read_text().splitlines():
        fields = line.split()
        if fields and fields[0] == "case":
            current = fields[2]
        elif fields and fields[0] == "expect":
            names[current] = fields[3]
    return names


def test_case_files(rng):
    # The committed files are regenerated with the command in their first line and must match.
    header = (CASES / "directed.cases").read_text().splitlines()[0]
    seed = re.search(r"--seed (\d+)", header).group(1)
    with tempfile.TemporaryDirectory() as folder:
        assert cg.main(["--out", folder, "--seed", seed]) == 0
        path = pathlib.Path(folder)
        for name in GENERATED:
            fresh = (path / name).read_text().replace(folder, "../tests/cases")
            assert fresh == (CASES / name).read_text(), f"{name} is not current"
        assert (path / "loaded_consts.hex").read_text() == _consts_text()
        results = _results(path / "hash_batch.cases")
        assert len(results) == 256
        for data in results[:4]:
            words = [int.from_bytes(data[48 * k:48 * (k + 1)], "big") for k in range(4)]
            point = ((words[1], words[0]), (words[3], words[2]))
            assert E2.on_curve(point) and E2.in_subgroup(point)


def test_verify_status_coverage(rng):
    directed = _expectations(CASES / "directed.cases")
    unlocked = _expectations(CASES / "unlocked.cases")
    for prefix in ("fast_", "agg_"):
        statuses = {status for name, status in directed.items() if name.startswith(prefix)}
        assert REQUIRED_VERIFY_STATUSES <= statuses, (prefix, REQUIRED_VERIFY_STATUSES - statuses)
        assert any(name.startswith(prefix) and status == "NO_CONSTANTS" for name, status in unlocked.items())
    named = {
        "agg_opposite_keys_same_message_infinity_signature": "INFINITY",
        "agg_keys_sum_to_infinity": "OK",
        "agg_swapped_messages": "INVALID",
        "agg_keys_swapped": "INVALID",
        "agg_wrong_message": "INVALID",
        "agg_key_x_equal_p": "X_OUT_OF_RANGE",
        "fast_keys_sum_to_infinity": "INFINITY",
        "fast_one_key_128_times": "OK",
        "fast_wrong_message": "INVALID",
        "fast_key_x_equal_p": "X_OUT_OF_RANGE",
        "fast_affine_key_x_equal_p": "X_OUT_OF_RANGE",
        "fast_key_order_11": "NOT_IN_SUBGROUP",
        "g1_x_zero_order_3": "NOT_IN_SUBGROUP",
    }
    for name, status in named.items():
        assert directed[name] == status, name


def test_no_g1_build(rng):
    dst = {1: b"DST"}
    secret = rng.randrange(1, R_ORDER)
    key = G1.mul(G1_GEN, secret)
    msg = b"no g1"
    signature = E2.mul(hash_to_g2(msg, dst[1]), secret)
    memory = txn.HostMemory()
    memory.write(0x1000, enc.g1_compress(key))
    memory.write(0x2000, enc.g1_uncompressed(key))
    memory.write(0x3000, enc.g2_compress(signature))
    memory.write(0x4000, msg)
    memory.write(0x5000, txn.pack_pair_record(0x2000, 0x4000, len(msg)))
    memory.write(0x6000, txn.pack_pair_record(0x1000, 0x4000, len(msg)))
    common = dict(dst_slot=1, msg_addr=0x4000, msg_len=len(msg), sig_addr=0x3000, count=1)
    jobs = [
        (txn.Descriptor(opcode=txn.OPC_CHECK_G1, key_addr=0x1000), Status.OK, Status.INVALID),
        (txn.Descriptor(opcode=txn.OPC_CHECK_G2, sig_addr=0x3000), Status.OK, Status.OK),
        (txn.Descriptor(opcode=txn.OPC_VERIFY_FAST, key_addr=0x1000, **common), Status.OK, Status.INVALID),
        (txn.Descriptor(opcode=txn.OPC_VERIFY_FAST, key_addr=0x2000, kfmt=1, **common), Status.OK, Status.INVALID),
        (txn.Descriptor(opcode=txn.OPC_VERIFY_AGG, key_addr=0x6000, **common), Status.OK, Status.INVALID),
        (txn.Descriptor(opcode=txn.OPC_VERIFY_AGG, key_addr=0x5000, kfmt=1, **common), Status.OK, Status.OK),
        (txn.Descriptor(opcode=txn.OPC_HASH_G2, out_addr=0x7000, **common), Status.OK, Status.OK),
    ]
    for desc, default, no_g1 in jobs:
        assert txn.run_job(desc, memory, dst).status == default, desc
        assert txn.run_job(desc, memory, dst, build="no_g1").status == no_g1, desc
        expected_no_pairing = Status.INVALID if desc.opcode in (txn.OPC_VERIFY_FAST, txn.OPC_VERIFY_AGG) else default
        assert txn.run_job(desc, memory, dst, build="no_pairing").status == expected_no_pairing, desc
    # The build check comes before the DST check.
    desc = txn.Descriptor(opcode=txn.OPC_VERIFY_AGG, key_addr=0x6000, **dict(common, dst_slot=4))
    assert txn.run_job(desc, memory, dst, build="no_g1").status == Status.INVALID
    desc.kfmt = 1
    assert txn.run_job(desc, memory, dst, build="no_g1").status == Status.BAD_DST


def _consts_text():
    stream = io.StringIO()
    cs.write_table(stream, cs.derive())
    return stream.getvalue()


def _results(path):
    results = []
    current = bytearray()
    for line in path.read_text().splitlines():
        fields = line.split()
        if fields and fields[0] == "result":
            length = int(fields[2])
            current += int(fields[3], 16).to_bytes(length, "little")
        elif fields and fields[0] == "end" and current:
            results.append(bytes(current))
            current = bytearray()
    return results
