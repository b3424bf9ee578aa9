"""Cell codec checks"""

import random
import zlib

import pytest

from cell_codec import (
    CELL_CREDIT, CELL_STATUS, CELL_UNICAST, IDLE_WORDS, Cell, check_cell, count_diff,
    count_newer, credit_payload, crc16_bytes, decode_cell, header_crc16, idle_word,
    parse_credit, parse_m_tuser, parse_reach, parse_status, payload_words, reach_payload,
    s_tuser, status_payload, unpack_header,
)


def crc16_bitwise(bits):
    crc = 0xFFFF
    for index in range(111, -1, -1):
        feedback = (crc >> 15 & 1) ^ (bits >> index & 1)
        crc = (crc << 1) & 0xFFFF
        if feedback:
            crc ^= 0x1021
    return crc


def test_crc16_check_value():
    print("CRC-16/CCITT-FALSE of '123456789'")
    assert crc16_bytes(b"123456789") == 0x29B1


def test_crc16_matches_bit_serial_form():
    rng = random.Random("crc16-serial")
    for _ in range(200):
        word = rng.getrandbits(128)
        assert header_crc16(word) == crc16_bitwise(word >> 16)


def test_header_field_positions():
    cell = Cell(cell_type=CELL_UNICAST, source=0xA5, dest=0x1ABC, tclass=5, seq=0xBEEF, epoch=1,
                sop=1, eop=0, poison=1, fc=2, length=0x155, port=0x13, offset2=0x81,
                offset3=0x7E, crc32=0xDEADBEEF)
    word = cell.header_word()
    assert word >> 125 == CELL_UNICAST
    assert word >> 117 & 0xFF == 0xA5
    assert word >> 104 & 0x1FFF == 0x1ABC
    assert word >> 85 & 0xFFFF == 0xBEEF
    assert word >> 79 & 3 == 2
    assert word >> 70 & 0x1FF == 0x155
    assert word >> 48 & 1 == 0
    assert word >> 16 & 0xFFFFFFFF == 0xDEADBEEF
    back = unpack_header(word)
    for name in ("source", "dest", "tclass", "seq", "epoch", "sop", "eop", "poison", "fc",
                 "length", "port", "offset2", "offset3", "crc32"):
        assert getattr(back, name) == getattr(cell, name), name


def test_idle_word():
    assert IDLE_WORDS[1] == idle_word(1)
    assert IDLE_WORDS[1] >> 79 & 3 == 1
    assert IDLE_WORDS[1] >> 16 & ((1 << 112) - 1) == 1 << 63
    assert IDLE_WORDS[0] & 0xFFFF == crc16_bytes(bytes(14))


@pytest.mark.parametrize("length", [1, 15, 16, 63, 64, 65, 100, 255, 256])
def test_cell_round_trip(length):
    rng = random.Random(f"cell-{length}")
    payload = bytes(rng.getrandbits(8) for _ in range(length))
    cell = Cell(cell_type=CELL_UNICAST, source=1, dest=2, length=length, payload=payload).seal()
    words = cell.words(fc=1)
    assert len(words) == 1 + payload_words(length)
    assert words[1] & 0xFF == payload[0]
    assert cell.crc32 == zlib.crc32(payload.ljust(16 * payload_words(length), b"\0"))
    assert check_cell(words[0], words[1:]) == []
    back = decode_cell(words[0], words[1:])
    assert back.payload == payload and back.fc == 1


def test_check_cell_finds_faults():
    cell = Cell(cell_type=CELL_UNICAST, length=100, payload=bytes(range(100))).seal()
    words = cell.words()
    assert "payload crc32" in check_cell(words[0], [words[1] ^ 4] + words[2:])
    assert check_cell(words[0] ^ (1 << 100), words[1:]) == ["header crc16"]
    assert any("payload words" in f for f in check_cell(words[0], words[1:-1]))


def test_payload_words():
    assert [payload_words(n) for n in (1, 64, 65, 80, 81, 256)] == [4, 4, 5, 5, 6, 16]


def test_control_payloads():
    pairs = [(i * 1000 + 7, i * 999) for i in range(8)]
    raw_status = status_payload(0x5A5, 0x3F8, 0xC3, pairs)
    assert len(raw_status) == 64
    status = parse_status(raw_status)
    assert status == {"first_flow": 0x5A5, "first_voq": 0x3F8, "session": 0xC3, "entries": pairs}
    value = int.from_bytes(raw_status, "little")
    assert value >> 32 & 0xFFFFFF == pairs[0][0]
    assert value >> 56 & 0xFFFFFF == pairs[0][1]
    credit = parse_credit(credit_payload(0x42, [(5, 1234), (9, 0xFFFFFF)]))
    assert credit == {"session": 0x42, "entries": [(5, 1234), (9, 0xFFFFFF)]}
    raw = int.from_bytes(credit_payload(1, [(3, 77)]), "little")
    assert raw >> 8 & 0xFF == 1 and raw >> 32 & 0x7FF == 3 and raw >> 48 & 0xFFFFFF == 77
    reach = parse_reach(reach_payload(0b1011, sender=7, from_adapter=1))
    assert reach == {"reach": 0b1011, "sender": 7, "from_adapter": 1}


def test_serial_counts():
    assert count_newer(5, 3) and not count_newer(3, 5) and not count_newer(4, 4)
    assert count_newer(2, 0xFFFFFE)
    assert count_diff(1, 0xFFFFFF) == 2 and count_diff(0xFFFFFF, 1) == -2


def test_tuser_fields():
    value = s_tuser(adapter=0x12, port=3, tclass=6, mcast=1, mc_group=0x1555, abort=1)
    assert value >> 31 == 1 and value >> 18 & 0x1FFF == 0x1555 and value >> 17 & 1 == 1
    assert value >> 14 & 7 == 6 and value >> 6 & 0xFF == 0x12 and value >> 1 & 0x1F == 3
    assert parse_m_tuser(value & 0x7FFFFFFF) == {"error": 0, "mc_group": 0x1555, "mcast": 1,
                                                 "tclass": 6, "source": 0x12, "port": 3}
