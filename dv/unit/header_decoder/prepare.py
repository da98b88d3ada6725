#!/usr/bin/env python3
"""Write the header decoder's test vectors into OUTDIR/vectors.txt.

Codewords are encoded and received words decoded with the galois package.
Each case is one line of settings, one line of soft values and one line of
the expected result.
"""

import random
import sys
from pathlib import Path

import galois
import numpy as np

SEED = 20261220
WORDS_PER_SIZE = 300
FIELD = galois.GF(2**10, irreducible_poly="x^10 + x^3 + 1")
CODE = galois.BCH(1023, 943, extension_field=FIELD)
PARITY = 80
T = 8
INFO_LONG = 152

OK, FAIL_BCH, FAIL_ROOTS, FAIL_SYND, FAIL_CRC, FAIL_ECHO, FAIL_FIELD = range(7)
OVERFLOW_CASES = 2
OVERFLOW_TRIES = 4000

# interruptions at a chosen clock after start, after which the case runs again
NO_ACTION = 0
ACTIONS = {"clear": 1, "reset": 2, "restart": 3}

# data carriers of the signaling symbol, by log2(N)
SOFT_COUNT = {5: 22, 6: 44, 8: 176, 9: 352, 10: 704}


# field arithmetic for the failure cause, written from the decoder's specification
def field_tables():
    power = []
    value = 1
    for _ in range(1023):
        power.append(value)
        value <<= 1
        if value & 0x400:
            value ^= 0x409
    log = {value: index for index, value in enumerate(power)}
    return power, log


POWER, LOG = field_tables()


def gf_mul(a, b):
    if a == 0 or b == 0:
        return 0
    return POWER[(LOG[a] + LOG[b]) % 1023]


def gf_pow(exponent):
    return POWER[exponent % 1023]


def syndromes_of(word):
    n = len(word)
    exponents = [n - 1 - position for position, bit in enumerate(word) if bit]
    syndromes = []
    for i in range(1, 2 * T + 1):
        value = 0
        for exponent in exponents:
            value ^= POWER[(i * exponent) % 1023]
        syndromes.append(value)
    return syndromes


def locator_of(word):
    """Run the locator steps, returning the locator or None when it overflows."""
    syndromes = syndromes_of(word)
    cells = 3 * T + 1
    delta = syndromes + [0] * (cells - 2 * T)
    delta[cells - 1] = 1
    theta = list(delta)
    gamma, k = 1, 0
    for _ in range(T):
        padded_delta = delta + [0, 0]
        padded_theta = theta + [0]
        update = [gf_mul(gamma, padded_delta[i + 2]) ^ gf_mul(delta[0], padded_theta[i + 1]) for i in range(cells)]
        if delta[0] != 0 and k >= 0:
            theta = padded_delta[1 : cells + 1]
            gamma, k = delta[0], -k
        else:
            k += 2
        delta = update
    if any(delta[2 * T + 1 :]):
        return None
    return delta[T : 2 * T + 1]


def failure_cause(word):
    """Return the status of a word that galois cannot decode."""
    n = len(word)
    locator = locator_of(word)
    if locator is None:
        return FAIL_BCH
    degree = max([d for d in range(T + 1) if locator[d]], default=0)
    roots = []
    for position in range(n):
        power = n - 1 - position
        total = 0
        for d, coefficient in enumerate(locator):
            total ^= gf_mul(coefficient, gf_pow(-power * d))
        if total == 0:
            roots.append(position)
    if len(roots) != degree:
        return FAIL_ROOTS
    corrected = list(word)
    for position in roots:
        corrected[position] ^= 1
    assert any(syndromes_of(corrected))
    return FAIL_SYND


def code_length(log2n):
    return 248 if log2n >= 9 else 176


def crc16(bits):
    register = 0xFFFF
    for bit in bits:
        feedback = ((register >> 15) & 1) ^ bit
        register = (register << 1) & 0xFFFF
        if feedback:
            register ^= 0x1021
    return [(register >> (15 - b)) & 1 for b in range(16)]


def to_bits(value, width):
    return [(value >> (width - 1 - b)) & 1 for b in range(width)]


def from_bits(bits):
    value = 0
    for bit in bits:
        value = (value << 1) | int(bit)
    return value


def fft_echo(log2n):
    return log2n - 8 if log2n >= 8 else log2n - 5


def make_header(rng, log2n, guard, constellation=None, length=None, echo=None, guard_echo=None, bad_crc=False):
    k = code_length(log2n) - PARITY
    if constellation is None:
        constellation = rng.randrange(3)
    if length is None:
        length = rng.randrange(1, 256)
    if echo is None:
        echo = fft_echo(log2n)
    if guard_echo is None:
        guard_echo = guard
    bits = to_bits(constellation, 2) + to_bits(length, 8) + to_bits(echo, 2) + to_bits(guard_echo, 2)
    bits += to_bits(rng.getrandbits(16), 16)
    bits += [rng.getrandbits(1) for _ in range(k - 16 - len(bits))]
    crc = crc16(bits)
    if bad_crc:
        crc[rng.randrange(16)] ^= 1
    return bits + crc


def encode(header):
    codeword = CODE.encode(galois.GF2(np.array(header, dtype=int)))
    return np.asarray(codeword, dtype=int).tolist()


def soft_values(rng, decisions, count, n, zero_sums):
    """Return count soft values whose per-position sums decide the given bits."""
    copies = [[] for _ in range(n)]
    for j in range(count):
        copies[j % n].append(j)
    values = [0] * count
    for position in range(n):
        slots = copies[position]
        if not slots:
            continue
        bit = decisions[position]
        sign = -1 if bit else 1
        if bit == 0 and position in zero_sums:
            if len(slots) == 1:
                chosen = [0]
            else:
                magnitude = rng.randrange(1, 128)
                chosen = [magnitude, -magnitude] + [0] * (len(slots) - 2)
            rng.shuffle(chosen)
        else:
            chosen = None
            for _ in range(20):
                trial = []
                for _ in slots:
                    magnitude = rng.choice([rng.randrange(1, 128), rng.randrange(1, 16), 127])
                    agree = len(slots) == 1 or rng.random() < 0.7
                    trial.append(sign * magnitude if agree else -sign * magnitude)
                total = sum(trial)
                if (total < 0) == bool(bit):
                    chosen = trial
                    break
            if chosen is None:
                chosen = [sign * rng.randrange(1, 128) for _ in slots]
            if bit and rng.random() < 0.05:
                chosen[0] = -128
        for slot, value in zip(slots, chosen):
            values[slot] = value
    return values


def decide(values, n):
    sums = [0] * n
    for j, value in enumerate(values):
        sums[j % n] += value
    return [1 if total < 0 else 0 for total in sums]


def expected(word, log2n, guard):
    n = len(word)
    k = n - PARITY
    message, found = CODE.decode(galois.GF2(np.array(word, dtype=int)), errors=True)
    if found < 0:
        return dict(status=failure_cause(word))
    corrected = encode([int(bit) for bit in message])
    distance = sum(a != b for a, b in zip(corrected, word))
    assert distance == found <= T, (distance, found)
    header = corrected[:k]
    info = header[: k - 16]
    result = dict(status=OK)
    if crc16(info) != header[k - 16 :]:
        result["status"] = FAIL_CRC
    elif from_bits(header[0:2]) == 3 or from_bits(header[2:10]) == 0 or from_bits(header[12:14]) == 3:
        result["status"] = FAIL_FIELD
    elif from_bits(header[10:12]) != fft_echo(log2n) or from_bits(header[12:14]) != guard:
        result["status"] = FAIL_ECHO
    if result["status"] != OK:
        return result
    result.update(
        constellation=from_bits(header[0:2]),
        length=from_bits(header[2:10]),
        fft=from_bits(header[10:12]),
        guard=from_bits(header[12:14]),
        count=from_bits(header[14:30]),
        info=from_bits(info + [0] * (INFO_LONG - len(info))),
        corrected=found,
    )
    return result


def make_case(rng, log2n, kind):
    n = code_length(log2n)
    guard = rng.randrange(3)
    count = SOFT_COUNT[log2n]
    action = NO_ACTION
    action_at = 0
    header = make_header(rng, log2n, guard)
    sent = header
    errors = 0
    ends = False
    if kind == "random":
        errors = rng.choice(range(T + 1))
    elif kind == "ends":
        errors = rng.randrange(1, T + 1)
        ends = True
    elif kind == "many":
        errors = rng.randrange(T + 1, 2 * T + 4)
    elif kind == "other":
        # a word within distance 8 of another codeword whose CRC is wrong
        header = make_header(rng, log2n, guard, bad_crc=True)
        errors = rng.randrange(T + 1)
    elif kind == "field":
        choice = rng.randrange(3)
        header = make_header(
            rng,
            log2n,
            guard,
            constellation=3 if choice == 0 else None,
            length=0 if choice == 1 else None,
            guard_echo=3 if choice == 2 else None,
        )
        sent = header
        errors = rng.randrange(T + 1)
    elif kind == "echo":
        if rng.random() < 0.5:
            header = make_header(rng, log2n, guard, echo=(fft_echo(log2n) + rng.randrange(1, 3)) % 3)
        else:
            header = make_header(rng, log2n, guard, guard_echo=(guard + rng.randrange(1, 3)) % 3)
        sent = header
        errors = rng.randrange(T + 1)
    elif kind in ACTIONS:
        errors = rng.randrange(T + 1)
        action = ACTIONS[kind]
        action_at = rng.randrange(1, count + 120)
    codeword = encode(header)
    if ends:
        low = rng.randrange(errors + 1)
        positions = list(range(low)) + list(range(n - (errors - low), n))
    else:
        positions = rng.sample(range(n), errors)
    decisions = list(codeword)
    for position in positions:
        decisions[position] ^= 1
    zero_sums = set()
    if rng.random() < 0.3:
        zero_sums = set(rng.sample(range(n), rng.randrange(1, 6))) - set(
            p for p in range(n) if decisions[p]
        )
    values = soft_values(rng, decisions, count, n, zero_sums)
    word = decide(values, n)
    if count < n:
        # positions with no soft value decide 0
        assert word[count:] == [0] * (n - count)
    result = expected(word, log2n, guard)
    sent_info = sent[: n - PARITY - 16]
    return dict(
        log2n=log2n,
        guard=guard,
        action=action,
        action_at=action_at,
        values=values,
        result=result,
        sent=from_bits(sent_info + [0] * (INFO_LONG - len(sent_info))),
    )


def case_lines(case):
    result = case["result"]
    settings = f"{case['log2n']} {case['guard']} {len(case['values'])} {case['action']} {case['action_at']}"
    soft = " ".join(f"{value & 0xFF:02x}" for value in case["values"])
    answer = " ".join(
        str(result.get(name, 0)) for name in ("status", "constellation", "length", "fft", "guard", "count")
    )
    answer += f" {result.get('info', 0):038x} {result.get('corrected', 0)} {case['sent']:038x}"
    return [settings, soft, answer]


def main():
    out = Path(sys.argv[1]) if len(sys.argv) > 1 else Path(".")
    out.mkdir(parents=True, exist_ok=True)
    rng = random.Random(SEED)
    kinds = ["random"] * 12 + ["ends"] * 3 + ["many"] * 4 + ["other"] * 2 + ["field", "echo", "clear", "reset", "restart"]
    cases = []
    for log2n in (8, 9, 10):
        for index in range(WORDS_PER_SIZE):
            kind = kinds[index % len(kinds)] if index >= 9 else "random"
            case = make_case(rng, log2n, kind)
            if index < 9:
                # exactly 0 to 8 errors first, so each count is seen at each size
                case = None
                while case is None or case["result"].get("corrected") != index:
                    case = make_case_with_errors(rng, log2n, index)
            cases.append(case)
        for _ in range(OVERFLOW_CASES):
            cases.append(make_overflow_case(rng, log2n))
    for log2n in (5, 6):
        for _ in range(6):
            cases.append(make_case(rng, log2n, "random"))
    rng.shuffle(cases)
    lines = [str(len(cases))]
    for case in cases:
        lines += case_lines(case)
    (out / "vectors.txt").write_text("\n".join(lines) + "\n")
    statuses = {}
    for case in cases:
        key = (case["log2n"], case["result"]["status"])
        statuses[key] = statuses.get(key, 0) + 1
    print("cases", len(cases), "by size and expected status", dict(sorted(statuses.items())))


def make_case_with_errors(rng, log2n, errors):
    n = code_length(log2n)
    guard = rng.randrange(3)
    count = SOFT_COUNT[log2n]
    header = make_header(rng, log2n, guard)
    codeword = encode(header)
    decisions = list(codeword)
    for position in rng.sample(range(n), errors):
        decisions[position] ^= 1
    values = soft_values(rng, decisions, count, n, set())
    word = decide(values, n)
    info = header[: n - PARITY - 16]
    return dict(
        log2n=log2n,
        guard=guard,
        action=NO_ACTION,
        action_at=0,
        values=values,
        result=expected(word, log2n, guard),
        sent=from_bits(info + [0] * (INFO_LONG - len(info))),
    )


def make_overflow_case(rng, log2n):
    """Search many-error words for one whose locator needs more than t + 1 coefficients."""
    n = code_length(log2n)
    guard = rng.randrange(3)
    header = make_header(rng, log2n, guard)
    codeword = encode(header)
    for _ in range(OVERFLOW_TRIES):
        decisions = list(codeword)
        for position in rng.sample(range(n), rng.randrange(T + 1, 2 * T + 4)):
            decisions[position] ^= 1
        if locator_of(decisions) is None:
            break
    values = soft_values(rng, decisions, SOFT_COUNT[log2n], n, set())
    word = decide(values, n)
    info = header[: n - PARITY - 16]
    return dict(
        log2n=log2n,
        guard=guard,
        action=NO_ACTION,
        action_at=0,
        values=values,
        result=expected(word, log2n, guard),
        sent=from_bits(info + [0] * (INFO_LONG - len(info))),
    )


if __name__ == "__main__":
    main()
