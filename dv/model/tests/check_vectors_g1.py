import pathlib
import re
import tempfile

from hbv_model import consts_g1 as cg
from hbv_model import hash_to_g1 as h1
from hbv_model import vectors_g1 as vg
from hbv_model.curve import G1
from hbv_model.field import R_ORDER

CASES = pathlib.Path(__file__).resolve().parents[2] / "tests" / "cases"
FILES = ("map_g1.vectors", "xmd_g1.vectors")


def _vectors(text):
    """Vector name to its lines, each split into fields."""
    vectors = {}
    current = None
    for line in text.splitlines():
        fields = line.split()
        if fields and fields[0] == "vector":
            current = fields[2]
            vectors[current] = []
        elif fields and fields[0] != "end" and current is not None:
            vectors[current].append(fields)
    return vectors


def test_vector_files_current(rng):
    header = (CASES / FILES[0]).read_text().splitlines()[0]
    seed = re.search(r"--seed (\d+)", header).group(1)
    with tempfile.TemporaryDirectory() as folder:
        assert vg.main(["--out", folder, "--seed", seed]) == 0
        for name in FILES:
            fresh = (pathlib.Path(folder) / name).read_text().replace(folder, "../tests/cases")
            assert fresh == (CASES / name).read_text(), f"{name} is not current"


def test_map_vectors_reach_their_cases(rng):
    table = cg.derive()
    vectors = _vectors((CASES / "map_g1.vectors").read_text())
    kernel_u = {u for u, _, _ in h1.kernel_u_values_g1(table)}
    for name, lines in vectors.items():
        fields = {line[0]: line[1:] for line in lines}
        words = [int(line[2], 16) for line in lines if line[0] == "lb"]
        assert len(words) == 4
        u = h1.field_elements_from_words(words)
        assert u == (int(fields["u0"][0], 16), int(fields["u1"][0], 16))
        flags = [[int(bit) for bit in fields[f"flags{k}"]] for k in range(2)]
        for k in range(2):
            assert bool(flags[k][2]) == (u[k] in kernel_u)
            assert (fields[f"iso{k}"] == ["inf"]) == bool(flags[k][2])
        if name.startswith("kernel_") and name.endswith("_first"):
            assert flags[0][2] == 1
        if name.startswith("kernel_") and name.endswith("_second"):
            assert flags[1][2] == 1
        if name.startswith("exceptional_"):
            assert flags[0 if "second" not in name else 1][0] == 1
        if name.endswith("sum_infinity"):
            assert fields["sum"] == ["inf"] and fields["clear"] == ["inf"]
        if fields["clear"] != ["inf"]:
            point = tuple(int(value, 16) for value in fields["clear"])
            assert G1.on_curve(point) and G1.mul(point, R_ORDER) is None
    assert vectors["words_equal_p"][4][1] == "0" * 96


def test_xmd_vectors(rng):
    vectors = _vectors((CASES / "xmd_g1.vectors").read_text())
    assert len(vectors) == len(vg.xmd_vectors_g1(1))
    for name, msg, dst in vg.xmd_vectors_g1(1):
        lines = vectors[name]
        words = [int(line[2], 16) for line in lines if line[0] == "lb"]
        assert b"".join(word.to_bytes(32, "big") for word in words) == h1.expand_message_xmd(msg, dst, 128)
        blocks = int(next(line[1] for line in lines if line[0] == "blocks"))
        assert blocks == vg.xmd_block_count_g1(len(msg), len(dst))
    # 32-byte message and 43-byte DST: msg_prime of 143 bytes takes 3 blocks and each b_i
    # (77 bytes) takes 2.
    assert vg.xmd_block_count_g1(32, 43) == 3 + 4 * 2
