POLY = 0xEDB88320


def _make_table():
    table = []
    for byte in range(256):
        value = byte
        for _ in range(8):
            value = (value >> 1) ^ POLY if value & 1 else value >> 1
        table.append(value)
    return tuple(table)


TABLE = _make_table()


def crc32(data: bytes, value: int = 0) -> int:
    value ^= 0xFFFFFFFF
    for byte in bytes(data):
        value = TABLE[(value ^ byte) & 0xFF] ^ (value >> 8)
    return value ^ 0xFFFFFFFF


def crc_bytes(data: bytes) -> bytes:
    return crc32(data).to_bytes(4, "little")


def check_dataword(dataword: bytes, payload_bytes: int = 4220) -> bool:
    """CRC of a dataword of code A, or of code B with payload_bytes 4124."""
    end = payload_bytes + 4
    return crc32(dataword[:payload_bytes]) == int.from_bytes(dataword[payload_bytes:end], "little")
