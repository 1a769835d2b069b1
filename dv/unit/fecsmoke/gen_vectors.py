#!/usr/bin/env python3
"""Flit vectors for the CRC and FEC smoke test, from an independent model.

The CRC is a plain bit loop and the parity comes from reedsolo, so nothing
here shares code with the RTL.
"""

import argparse
import random
import sys

import reedsolo

FLIT = 256
CRC_BYTE = 232
PARITY_BYTE = 240
POLY = 0x42F0E1EBA9EA3693
MASK = (1 << 64) - 1

# Expected status classes, matched by the testbench
GOOD = 0
BAD = 1
CRC_BAD = 2

CODEC = reedsolo.RSCodec(4, nsize=255, fcr=0, prim=0x11D, generator=2, c_exp=8)


def crc64_we(data):
    crc = MASK
    for byte in data:
        crc ^= byte << 56
        for _ in range(8):
            crc = ((crc << 1) ^ POLY) & MASK if crc >> 63 else (crc << 1) & MASK
    return crc ^ MASK


def encode(flit):
    """Fill the CRC and parity bytes of a 256-byte flit in place."""
    crc = crc64_we(bytes(flit[:CRC_BYTE]))
    flit[CRC_BYTE:PARITY_BYTE] = crc.to_bytes(8, "big")
    return add_parity(flit)


def add_parity(flit):
    for c in range(4):
        message = bytes(flit[4 * j + c] for j in range(60))
        parity = CODEC.encode(message)[60:]
        for n in range(4):
            flit[PARITY_BYTE + 4 * n + c] = parity[n]
    return flit


def random_flit(rng):
    flit = bytearray(FLIT)
    flit[:CRC_BYTE] = bytes(rng.randrange(256) for _ in range(CRC_BYTE))
    return encode(flit)


def corrupt(flit, positions, rng):
    for byte in positions:
        flit[byte] ^= rng.randrange(1, 256)


def symbols_hit(positions):
    return len(set(positions))


def lane_burst(width, rng):
    """Flit bytes of a burst of 1 to 8 bytes on one lane at the given width."""
    lane = rng.randrange(width)
    stream = [32 * s + k for s in range(lane, 8, width) for k in range(32)]
    length = rng.randrange(1, 9)
    start = rng.randrange(len(stream) - length + 1)
    return stream[start:start + length]


def per_codeword(count_of, rng):
    positions = []
    for c in range(4):
        for j in rng.sample(range(64), count_of(c)):
            positions.append(4 * j + c)
    return positions


def hexline(flit):
    return bytes(reversed(flit)).hex()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--tx", type=int, default=200)
    parser.add_argument("--rx", type=int, default=800)
    args = parser.parse_args()
    rng = random.Random(args.seed)

    # The model checks itself against the published check value and the example flit
    if crc64_we(b"123456789") != 0x62EC59E3F1A4F00A:
        sys.exit("CRC model disagrees with the CRC-64/WE check value")
    example = bytearray(FLIT)
    example[:CRC_BYTE] = bytes(range(CRC_BYTE))
    encode(example)
    expected_tail = bytes.fromhex("d9e48a7c39e3fc3a" "38fc538b46f83a615952d67ec355cdd6")
    if bytes(example[CRC_BYTE:]) != expected_tail:
        sys.exit("model disagrees with the example flit of the interface specification")

    with open(f"{args.out}/tx_in.hex", "w") as tx_in, open(f"{args.out}/tx_exp.hex", "w") as tx_exp:
        flits = [example] + [random_flit(rng) for _ in range(args.tx - 1)]
        for flit in flits:
            bare = bytearray(flit)
            bare[CRC_BYTE:] = bytes(FLIT - CRC_BYTE)
            tx_in.write(hexline(bare) + "\n")
            tx_exp.write(hexline(flit) + "\n")

    counts = {}
    with open(f"{args.out}/rx_in.hex", "w") as rx_in, open(f"{args.out}/rx_exp.hex", "w") as rx_exp, \
            open(f"{args.out}/rx_meta.hex", "w") as rx_meta:
        for _ in range(args.rx):
            sent = random_flit(rng)
            received = bytearray(sent)
            pick = rng.random()
            if pick < 0.2:
                kind, name, positions = GOOD, "clean", []
            elif pick < 0.5:
                kind, name = GOOD, "one or two per codeword"
                positions = per_codeword(lambda c: rng.randrange(3), rng)
            elif pick < 0.7:
                kind, name = GOOD, "lane burst"
                positions = lane_burst(rng.choice([1, 2, 4, 8]), rng)
            elif pick < 0.9:
                kind, name = BAD, "three or more in a codeword"
                heavy = rng.randrange(4)
                positions = per_codeword(lambda c: rng.randrange(3, 9) if c == heavy else rng.randrange(3), rng)
            else:
                # Valid codewords around a wrong CRC
                kind, name, positions = CRC_BAD, "CRC only", []
                sent[rng.randrange(CRC_BYTE)] ^= rng.randrange(1, 256)
                add_parity(sent)
                received = bytearray(sent)
            corrupt(received, positions, rng)
            symbols = symbols_hit(positions) if kind == GOOD else 0
            counts[name] = counts.get(name, 0) + 1
            rx_in.write(hexline(received) + "\n")
            rx_exp.write(hexline(sent) + "\n")
            rx_meta.write(f"{kind:02x}{symbols:02x}\n")
    print(" ".join(f"{name}: {count}" for name, count in sorted(counts.items())))


if __name__ == "__main__":
    main()
