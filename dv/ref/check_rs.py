#!/usr/bin/env python3
"""Cross-check the reference model's RS(64,60), CRC-64/WE and CRC-32 against reedsolo and zlib."""

import sys
import zlib

try:
    import reedsolo
except ImportError as error:
    print(f"reedsolo not importable ({error})")
    print("0 passed, 1 failed")
    sys.exit(1)

CRC64_POLY = 0x42F0E1EBA9EA3693
MASK64 = (1 << 64) - 1


def crc64_we(data):
    crc = MASK64
    for byte in data:
        crc ^= byte << 56
        for _ in range(8):
            crc = ((crc << 1) ^ CRC64_POLY) & MASK64 if crc >> 63 else (crc << 1) & MASK64
    return crc ^ MASK64


def main():
    if len(sys.argv) != 2:
        print("usage: check_rs.py VECTOR_FILE")
        print("0 passed, 1 failed")
        return 1

    codec = reedsolo.RSCodec(4, nsize=255, fcr=0, prim=0x11D, generator=2, c_exp=8)
    passed = 0
    failed = 0
    counts = {}

    def result(ok, kind, line_number, detail):
        nonlocal passed, failed
        counts[kind] = counts.get(kind, 0) + 1
        if ok:
            passed += 1
        else:
            failed += 1
            if failed <= 20:
                print(f"FAIL line {line_number} {kind}: {detail}")

    # Python's own CRC-64 loop must hit the published check value first
    check = crc64_we(b"123456789")
    result(check == 0x62EC59E3F1A4F00A, "crc64_check_value", 0, f"{check:016x}")

    with open(sys.argv[1], encoding="ascii") as vectors:
        for line_number, line in enumerate(vectors, 1):
            fields = line.split()
            if not fields or fields[0] == "#":
                continue
            kind = fields[0]
            if kind == "seed":
                print(f"vector seed {fields[1]}")
            elif kind == "crc64" and len(fields) == 3:
                data = b"" if fields[1] == "-" else bytes.fromhex(fields[1])
                expected = crc64_we(data)
                result(expected == int(fields[2], 16), kind, line_number,
                       f"model {fields[2]}, python {expected:016x}")
            elif kind == "crc32" and len(fields) == 3:
                data = b"" if fields[1] == "-" else bytes.fromhex(fields[1])
                expected = zlib.crc32(data)
                result(expected == int(fields[2], 16), kind, line_number,
                       f"model {fields[2]}, zlib {expected:08x}")
            elif kind == "encode" and len(fields) == 3:
                message = bytes.fromhex(fields[1])
                codeword = bytes(codec.encode(bytearray(message)))
                result(codeword.hex() == fields[2], kind, line_number,
                       f"model {fields[2]}, reedsolo {codeword.hex()}")
            elif kind == "decode" and len(fields) == 5:
                received = bytearray.fromhex(fields[1])
                model_status, model_word, model_count = fields[2], fields[3], int(fields[4])
                try:
                    _, corrected, positions = codec.decode(received)
                    python_status = "ok"
                    python_word = bytes(corrected).hex()
                    python_count = len(positions)
                except reedsolo.ReedSolomonError:
                    python_status, python_word, python_count = "uncorrectable", "-", 0
                if python_status == "ok":
                    ok = (model_status, model_word, model_count) == ("ok", python_word, python_count)
                else:
                    ok = model_status == "uncorrectable"
                result(ok, kind, line_number,
                       f"model {model_status} {model_count} {model_word}, "
                       f"reedsolo {python_status} {python_count} {python_word}")
            else:
                result(False, "unparsed", line_number, line.strip()[:80])

    for kind in sorted(counts):
        print(f"{kind}: {counts[kind]} vectors")
    if not counts.get("encode") or not counts.get("decode"):
        result(False, "missing", 0, "no encode or decode vectors in the file")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
