import pathlib
import re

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


def table(name, radix):
    text = TABLES.read_text()
    body = text[text.index(f"function [7:0] {name};"):]
    body = body[:body.index("endfunction")]
    entries = {}
    for key, value in re.findall(r"8'([dh][0-9A-Fa-f]+): " + name + r" = 8'h([0-9A-F]{2});", body):
        index = int(key[1:], 10 if key[0] == "d" else 16)
        entries[index] = int(value, 16)
    default = re.search(r"default: " + name + r" = 8'([dh])([0-9A-Fa-f]+);", body)
    return entries, int(default.group(2), 10 if default.group(1) == "d" else 16)


def log_table():
    text = TABLES.read_text()
    body = text[text.index("function [7:0] gf_log;"):]
    body = body[:body.index("endfunction")]
    entries = {int(k, 16): int(v) for k, v in re.findall(r"8'h([0-9A-F]{2}): gf_log = 8'd(\d+);", body)}
    default = re.search(r"default: gf_log = 8'd(\d+);", body)
    return entries, int(default.group(1))


def test_antilog_table_holds_every_power_of_alpha():
    entries, default = table("gf_exp", 16)
    power = 1
    for exponent in range(255):
        assert entries[exponent] == power, f"alpha^{exponent}"
        power = product(power, 2)
    assert power == 1
    assert default == 1
    assert sorted(entries) == list(range(255))


def test_log_table_inverts_the_powers():
    entries, default = log_table()
    assert sorted(entries) == list(range(1, 256))
    power = 1
    for exponent in range(255):
        assert entries[power] == exponent, f"log of 0x{power:02X}"
        power = product(power, 2)
    assert default == 0


def test_tables_match_their_generator():
    import subprocess
    import sys
    result = subprocess.run([sys.executable, str(ROOT / "scripts" / "gen_gf_tables.py"), "--check"],
                            capture_output=True, text=True)
    assert result.returncode == 0, result.stderr
