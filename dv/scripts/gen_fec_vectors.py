#!/usr/bin/env python3

import argparse
import os
import random

import galois
import numpy as np

FLIT_BYTES = 256
PAY_BYTES = 236
LP_BYTE = 236
CRC_BYTE = 242
FEC_BYTE = 250
INTERLEAVES = 3
PAY_WORDS = 59

CRC_POLY = 0x42F0E1EBA9EA3693
CRC_INIT = (1 << 64) - 1

GF2 = galois.GF(2)
GF256 = galois.GF(2**8, irreducible_poly=0x11D, primitive_element=2)
ALPHA = GF256(2)
RS = galois.ReedSolomon(255, 253, field=GF256, alpha=ALPHA, c=0, systematic=True)
CRC_P = galois.Poly.Int((1 << 64) | CRC_POLY, field=GF2)

# case kinds, bits 7:4 of the flag byte
KIND_CLEAN = 0
KIND_SINGLE = 1
KIND_TAIL = 2
KIND_BURST = 3
KIND_DOUBLE = 4
KIND_DOUBLE_PARITY = 5
KIND_S0_ZERO = 6
KIND_ZERO = 7
KIND_ONES = 8
KIND_CRC_ONLY = 9
KIND_CRC_SINGLE = 10
KIND_RESERVED = 11
KIND_MULTI = 12
KIND_S0_PARITY = 13


# The CRC is polynomial arithmetic over GF(2) and the RS code comes from galois, so the
# vectors share no method with the constant matrices of the RTL.
def crc64(message, init=CRC_INIT):
    """CRC register after the message bytes, MSB first, from init: (I x^L + M x^64) mod P."""
    length = 8 * len(message)
    m_poly = galois.Poly.Int(int.from_bytes(bytes(message), "big"), field=GF2)
    i_poly = galois.Poly.Int(init, field=GF2)
    x_len = galois.Poly.Degrees([length], field=GF2)
    x_64 = galois.Poly.Degrees([64], field=GF2)
    return int((i_poly * x_len + m_poly * x_64) % CRC_P)


def interleave_positions(j):
    return list(range(j, FLIT_BYTES, INTERLEAVES))


def rs_parity(flit):
    """Fill bytes 250..255 from bytes 0..249, each interleave a shortened systematic code."""
    out = list(flit)
    for j in range(INTERLEAVES):
        pos = interleave_positions(j)
        message = GF256([flit[p] for p in pos[:-2]])
        codeword = RS.encode(message)
        out[pos[-2]] = int(codeword[-2])
        out[pos[-1]] = int(codeword[-1])
    return out


def protect(payload, lp):
    """Build a flit from 236 payload bytes and the 48-bit link payload."""
    flit = list(payload) + list(lp.to_bytes(6, "little")) + [0] * 14
    crc = crc64(flit[:CRC_BYTE])
    flit[CRC_BYTE:FEC_BYTE] = list(crc.to_bytes(8, "big"))
    return rs_parity(flit)


def pay_terms(payload):
    """CRC register after bytes 0..235 and the parity of the payload region alone."""
    crc = crc64(payload)
    region = list(payload) + [0] * (FLIT_BYTES - PAY_BYTES)
    parity = rs_parity(region)[FEC_BYTE:]
    return crc, parity


def decode(flit):
    """Specification decoder: syndromes S0 = c(1), S1 = c(alpha), one symbol per interleave."""
    out = list(flit)
    corrected = False
    bad = False
    for j in range(INTERLEAVES):
        pos = interleave_positions(j)
        n = len(pos)
        poly = galois.Poly(GF256([flit[p] for p in pos]))
        s0 = poly(GF256(1))
        s1 = poly(ALPHA)
        if s0 == 0 and s1 == 0:
            continue
        if s0 == 0 or s1 == 0:
            bad = True
            continue
        k = int(np.log(s1 / s0))
        if k >= n:
            bad = True
            continue
        out[pos[n - 1 - k]] ^= int(s0)
        corrected = True
        # galois' own decoder must agree on a correctable word
        fixed, errors = RS.decode(GF256([flit[p] for p in pos]), output="codeword", errors=True)
        assert errors == 1 and [int(v) for v in fixed] == [out[p] for p in pos]
    good = not bad and crc64(out[:CRC_BYTE]) == int.from_bytes(bytes(out[CRC_BYTE:FEC_BYTE]), "big")
    # a reserved used-word count (60 to 62) makes the flit bad
    good = good and not 60 <= (out[LP_BYTE] & 0x3F) <= 62
    return out, good, corrected and good


def flit_hex(flit):
    return int.from_bytes(bytes(flit), "little").to_bytes(FLIT_BYTES, "big").hex()


def random_message(rng):
    kind = rng.randrange(6)
    if kind == 0:
        return 0
    if kind == 1:  # nak
        return (1 << 18) | (rng.getrandbits(1) << 10) | rng.getrandbits(10)
    if kind == 2:  # L0p
        return (2 << 18) | (rng.randrange(1, 7) << 15) | rng.getrandbits(15) & 0x7BFF
    if kind == 3:  # credit update
        return (1 << 20) | (rng.getrandbits(3) << 16) | rng.getrandbits(16)
    if kind == 4:  # held range
        return (2 << 20) | rng.getrandbits(20)
    return rng.getrandbits(22)


def random_word(rng):
    style = rng.randrange(5)
    if style == 0:
        return 0
    if style == 1:
        return (1 << 31) | (rng.randrange(3) << 29) | (rng.getrandbits(1) << 28) | rng.getrandbits(8)
    if style == 2:
        return 0xFFFFFFFF
    return rng.getrandbits(32)


def random_flit_fields(rng, index):
    """Payload bytes and link payload of a flit that the transmitter can send."""
    choice = rng.random()
    words = [0] * PAY_WORDS
    if index == 0 or choice < 0.15:  # init
        heard = rng.getrandbits(1)
        msg = rng.choice([0, (3 << 18) | heard])
        count, seq, ack = 63, 0, 0
    elif index == 1 or choice < 0.30:  # NOP
        msg = random_message(rng)
        count, seq, ack = 0, 0, rng.getrandbits(10)
    else:
        count = PAY_WORDS if index == 2 or rng.random() < 0.3 else rng.randrange(1, PAY_WORDS + 1)
        words[:count] = [random_word(rng) for _ in range(count)]
        if index == 3:
            words = [0xFFFFFFFF] * PAY_WORDS
            count = PAY_WORDS
        seq, ack = rng.getrandbits(10), rng.getrandbits(10)
        msg = random_message(rng)
    lp = count | (seq << 6) | (ack << 16) | (msg << 26)
    payload = []
    for word in words:
        payload += list(word.to_bytes(4, "little"))
    return payload, lp


def nonzero(rng):
    return rng.randrange(1, 256)


def inject(rng, flit, kind, serial=0):
    """Return the received flit for one error case."""
    rx = list(flit)
    if kind == KIND_SINGLE:
        for j in rng.sample(range(INTERLEAVES), rng.randrange(1, 4)):
            rx[rng.choice(interleave_positions(j))] ^= nonzero(rng)
    elif kind == KIND_TAIL:
        for j in range(INTERLEAVES):
            tail = [p for p in interleave_positions(j) if p >= CRC_BYTE]
            rx[rng.choice(tail)] ^= nonzero(rng)
    elif kind == KIND_BURST:
        start = rng.randrange(FLIT_BYTES - 2)
        for p in range(start, start + 3):
            rx[p] ^= nonzero(rng)
    elif kind == KIND_DOUBLE:
        pos = interleave_positions(rng.randrange(INTERLEAVES))
        for p in rng.sample(pos, 2):
            rx[p] ^= nonzero(rng)
    elif kind == KIND_DOUBLE_PARITY:
        for p in interleave_positions(serial % INTERLEAVES)[-2:]:
            rx[p] ^= nonzero(rng)
    elif kind == KIND_S0_PARITY:
        value = nonzero(rng)
        for p in interleave_positions(serial % INTERLEAVES)[-2:]:
            rx[p] ^= value
    elif kind == KIND_S0_ZERO:
        pos = interleave_positions(rng.randrange(INTERLEAVES))
        value = nonzero(rng)
        for p in rng.sample(pos, 2):
            rx[p] ^= value
    elif kind == KIND_MULTI:
        for p in rng.sample(range(FLIT_BYTES), rng.randrange(4, 9)):
            rx[p] ^= nonzero(rng)
    return rx


def main():
    parser = argparse.ArgumentParser(description="Write the FEC and CRC test vectors.")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--tx", type=int, default=200)
    parser.add_argument("--out", default=os.path.join(os.path.dirname(__file__), "..", "tests",
                                                      "cases", "fec"))
    args = parser.parse_args()
    rng = random.Random(args.seed)
    header = f"// Generated by dv/scripts/gen_fec_vectors.py --seed {args.seed}; do not edit.\n"

    # sanity of the CRC arithmetic against a plain shift register
    def crc_bitwise(message):
        reg = CRC_INIT
        for value in message:
            for b in range(7, -1, -1):
                feedback = ((reg >> 63) ^ (value >> b)) & 1
                reg = ((reg << 1) & CRC_INIT) ^ (CRC_POLY if feedback else 0)
        return reg

    probe = [rng.getrandbits(8) for _ in range(CRC_BYTE)]
    assert crc_bitwise(probe) == crc64(probe)

    # TRANSMIT: protected flits and payload-region terms
    tx_flits = []
    tx_lines, term_lines = [header], [header]
    for index in range(args.tx):
        payload, lp = random_flit_fields(rng, index)
        flit = protect(payload, lp)
        crc, parity = pay_terms(payload)
        full = protect(payload, 0)
        assert decode(flit)[1:] == (True, False) and decode(full)[1]
        tx_flits.append(flit)
        tx_lines.append(flit_hex(flit) + "\n")
        term_lines.append(f"{int.from_bytes(bytes(parity), 'little'):012x}{crc:016x}\n")

    # RECEIVE: received flit, expected corrected flit, flags
    plan = ([KIND_CLEAN] * 16 + [KIND_SINGLE] * 50 + [KIND_TAIL] * 12 + [KIND_BURST] * 30 +
            [KIND_DOUBLE] * 24 + [KIND_DOUBLE_PARITY] * 6 + [KIND_S0_ZERO] * 6 + [KIND_S0_PARITY] * 6 + [KIND_ZERO] +
            [KIND_ONES] + [KIND_CRC_ONLY] * 10 + [KIND_CRC_SINGLE] * 6 + [KIND_RESERVED] * 3 +
            [KIND_MULTI] * 20)
    rng.shuffle(plan)
    rx_lines, expect_lines, flag_lines = [header], [header], [header]
    seen = {}
    for kind in plan:
        serial = seen[kind] = seen.get(kind, -1) + 1
        flit = rng.choice(tx_flits)
        if kind == KIND_ZERO:
            flit = [0] * FLIT_BYTES
            rx = list(flit)
        elif kind == KIND_ONES:
            flit = [0xFF] * FLIT_BYTES
            rx = list(flit)
        elif kind == KIND_RESERVED:
            payload, lp = random_flit_fields(rng, 2)
            flit = protect(payload, (lp & ~0x3F) | rng.randrange(60, 63))
            rx = inject(rng, flit, KIND_SINGLE)
        elif kind in (KIND_CRC_ONLY, KIND_CRC_SINGLE):
            # a valid RS codeword whose CRC no longer matches
            damaged = list(flit)
            damaged[rng.randrange(CRC_BYTE)] ^= nonzero(rng)
            flit = rs_parity(damaged)
            rx = inject(rng, flit, KIND_SINGLE) if kind == KIND_CRC_SINGLE else list(flit)
        else:
            rx = inject(rng, flit, kind, serial)
        expect, good, corrected = decode(rx)
        if kind in (KIND_CLEAN, KIND_SINGLE, KIND_TAIL, KIND_BURST):
            assert good and expect == flit
        if kind in (KIND_ZERO, KIND_ONES, KIND_CRC_ONLY, KIND_CRC_SINGLE, KIND_S0_ZERO,
                    KIND_DOUBLE_PARITY, KIND_S0_PARITY, KIND_RESERVED):
            assert not good
        rx_lines.append(flit_hex(rx) + "\n")
        expect_lines.append(flit_hex(expect) + "\n")
        flag_lines.append(f"{(kind << 4) | (int(corrected) << 1) | int(good):02x}\n")

    os.makedirs(args.out, exist_ok=True)
    for name, lines in (("tx_flits.hex", tx_lines), ("tx_terms.hex", term_lines),
                        ("rx_flits.hex", rx_lines), ("rx_expect.hex", expect_lines),
                        ("rx_flags.hex", flag_lines)):
        with open(os.path.join(args.out, name), "w", encoding="ascii") as handle:
            handle.writelines(lines)
    goods = sum(int(line, 16) & 1 for line in flag_lines[1:])
    print(f"{args.tx} transmit flits, {len(plan)} receive cases ({goods} good)")


if __name__ == "__main__":
    main()
