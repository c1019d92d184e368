import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[3]
TABLES = ROOT / "rtl" / "include" / "mt_gf_tables.vh"
FIELD_POLY = 0x11D


def product(a, b):
    """GF(2^8) product by shift and add, apart from the tables."""
    result = 0
    while b:
        if b & 1:
            result ^= a
        b >>= 1
        a <<= 1
        if a & 0x100:
            a ^= FIELD_POLY
    return result


def table(name):
    """Entries of a packed table, entry i in bits 8i+7 to 8i."""
    text = TABLES.read_text()
    body = text[text.index(f"localparam [2047:0] {name} = {{"):]
    body = body[:body.index("};")]
    words = re.findall(r"64'h([0-9A-F_]{23})", body)
    assert len(words) == 32, f"{name} has {len(words)} words"
    value = int("".join(word.replace("_", "") for word in words), 16)
    return [(value >> (8 * i)) & 0xFF for i in range(256)]


def test_antilog_table_holds_every_power_of_alpha():
    entries = table("GF_EXP_TABLE")
    power = 1
    for exponent in range(255):
        assert entries[exponent] == power, f"alpha^{exponent}"
        power = product(power, 2)
    assert power == 1
    assert entries[255] == 1


def test_log_table_inverts_the_powers():
    entries = table("GF_LOG_TABLE")
    power = 1
    for exponent in range(255):
        assert entries[power] == exponent, f"log of 0x{power:02X}"
        power = product(power, 2)
    assert entries[0] == 0


def test_tables_match_their_generator():
    result = subprocess.run([sys.executable, str(ROOT / "scripts" / "gen_gf_tables.py"), "--check"],
                            capture_output=True, text=True)
    assert result.returncode == 0, result.stderr
