#!/usr/bin/env python3
"""RS(10,8) and RAIM vectors of the sf_ecc/sf_raim bench, cross-checked with reedsolo."""
import argparse
import pathlib
import sys

import numpy as np
import reedsolo

import ecc_model as m

SEED = 20261220
NUM_CH = m.NUM_CHANNELS
MDB_DEPTH = 24
# Slot field of the read tag (SlotWidth in sf_pkg), which holds a maintenance line and its poison flag
SLOT_WIDTH = 8
META_WIDTH = SLOT_WIDTH + 3 + 42

RSC = reedsolo.RSCodec(2, nsize=255, fcr=1, prim=0x11D, generator=2, c_exp=8)

failures = []


def fail(text):
    failures.append(text)
    if len(failures) <= 20:
        print("FAIL:", text)


# ---------------------------------------------------------------------------
# Packing into the bench's record formats (see sf_ecc_tb.sv)
# ---------------------------------------------------------------------------

def pack_marks(marks):
    value = 0
    for r in range(4):
        for c in range(NUM_CH):
            for k in range(2):
                valid, dev = marks[r][c][k]
                value |= ((int(valid) << 4) | dev) << (((r * NUM_CH + c) * 2 + k) * 5)
    return value


def pack_meta(tag_maint, tag_kind, tag_slot, addr, erase_mask, missing_mask):
    tag = (tag_maint << (SLOT_WIDTH + 2)) | (tag_kind << SLOT_WIDTH) | tag_slot
    return (tag << 42) | (m.addr_bits(addr) << 10) | (erase_mask << 5) | missing_mask


def pack_bursts(bursts):
    value = 0
    for c in range(NUM_CH):
        value |= m.burst_to_int(bursts[c]) << (640 * c)
    return value


def pack_status(res):
    value = 0
    for w in range(m.NUM_CW):
        value |= int(res.ue[w]) << (52 + w)
        value |= int(res.corr[w]) << (44 + w)
        value |= (res.corr_dev[w] if res.corr[w] else 0) << (12 + 4 * w)
    value |= int(res.suspect) << 11
    value |= int(len(res.marks) == 2) << 10
    # Marks the decoder used, first one in the low field; an unused field reads zero
    for k, dev in enumerate(res.marks):
        value |= ((1 << 4) | dev) << (5 * k)
    return value


def read_source(maint, kind):
    """SOURCE of the error log: host 0, patrol 1, demand 2, rebuild 3."""
    return kind + 1 if maint else 0


def pack_event(source, addr, event):
    value = source
    value = (value << 32) | m.addr_bits(addr)
    field = 0
    for c in range(NUM_CH):
        field |= event["chan_result"][c] << (2 * c)
    value = (value << 10) | field
    field = 0
    for c in range(NUM_CH):
        field |= event["corr_dev"][c] << (4 * c)
    value = (value << 20) | field
    for name in ("multi_dev", "suspect", "rebuilt"):
        field = 0
        for c in range(NUM_CH):
            field |= int(event[name][c]) << c
        value = (value << 5) | field
    for name in ("mismatch", "unblamed", "ue"):
        value = (value << 1) | int(event[name])
    return value


def hexline(value, bits):
    return f"{value:0{(bits + 3) // 4}x}"


# ---------------------------------------------------------------------------
# Stimulus helpers
# ---------------------------------------------------------------------------

rng = np.random.default_rng(SEED)


def random_addr():
    return (int(rng.integers(4)), int(rng.integers(8)), int(rng.integers(4)),
            int(rng.integers(1 << 18)), int(rng.integers(128)))


def random_line():
    return [int(x) for x in rng.integers(0, 256, 256)]


def no_marks():
    return [[[(0, 0), (0, 0)] for _ in range(NUM_CH)] for _ in range(4)]


def random_tag():
    if rng.integers(4) == 0:
        return 1, int(rng.integers(3)), int(rng.integers(MDB_DEPTH))
    return 0, 0, int(rng.integers(128))


def fail_device(burst, d, kind):
    """Whole-device failure over the eight codewords of one burst."""
    if kind == "random":
        burst[:, d] = rng.integers(0, 256, m.NUM_CW)
    elif kind == "stuck0":
        burst[:, d] = 0
    elif kind == "stuck1":
        burst[:, d] = 0xFF
    else:
        lane = int(rng.integers(4))
        pins = (1 << lane) | (1 << (lane + 4))
        high = rng.integers(2)
        # Symbol w reaches the pins rotated left by w bits
        for w in range(m.NUM_CW):
            mask = ((pins >> w) | (pins << (8 - w))) & 0xFF
            if high:
                burst[w, d] |= mask
            else:
                burst[w, d] &= ~mask & 0xFF
    return burst


KINDS = ["random", "stuck0", "stuck1", "lane"]


# Neighbouring line pairs: (rank, bg, bank, row, col) field and whether column 0 is fixed
NEIGHBOURS = ["col01", "col", "bank", "bg", "row", "rank"]


def neighbour_pair(pair):
    """Two lines of one group that differ by one in a single coordinate."""
    addr = list(random_addr())
    field, limit = {"col01": (4, 128), "col": (4, 128), "bank": (2, 4), "bg": (1, 8),
                    "row": (3, 1 << 18), "rank": (0, 4)}[pair]
    addr[field] = 0 if pair == "col01" else int(rng.integers(limit - 1))
    other = list(addr)
    other[field] += 1
    return tuple(addr), tuple(other)


def codeword_on(support):
    """A codeword whose nonzero symbols are exactly the given positions."""
    while True:
        cw = [0] * m.NUM_DEV
        for d in support[:-2]:
            cw[d] = int(rng.integers(1, 256))
        _, _, _, out = m.decode_codeword(cw, support[-2:])
        if out[support[-2]] and out[support[-1]]:
            return out


class Case:
    def __init__(self, category, line=None, addr=None, poison=False):
        self.category = category
        self.line = line if line is not None else random_line()
        self.addr = addr if addr is not None else random_addr()
        self.poison = poison
        self.marks = no_marks()
        self.erase = 0
        self.missing = 0
        self.tag = random_tag()
        self.bursts = None
        self.must_correct = True
        self.checks = []

    def set_marks(self, channel, devs):
        slots = [(1, d) for d in devs] + [(0, 0)] * (2 - len(devs))
        self.marks[self.addr[0]][channel] = slots


def encode_cases(cases):
    codes = m.encode_lines([c.line for c in cases], [c.addr for c in cases],
                           [c.poison for c in cases])
    for n, case in enumerate(cases):
        case.bursts = [codes[n, ch].copy() for ch in range(NUM_CH)]


# ---------------------------------------------------------------------------
# Encoder vectors
# ---------------------------------------------------------------------------

def enc_vectors():
    lines = [[0] * 256, [0xFF] * 256, [0x55] * 256, [0xAA] * 256, list(range(256)),
             [(255 - i) for i in range(256)]]
    for bit in (0, 7, 511, 512, 1023, 1500, 2047):
        line = [0] * 256
        line[bit // 8] = 1 << (bit % 8)
        lines.append(line)
    lines += [random_line() for _ in range(240)]
    addrs = [(0, 0, 0, 0, 0), (3, 7, 3, (1 << 18) - 1, 127)] + [random_addr() for _ in lines[2:]]
    poison = [False] * len(lines)
    for i in range(5, len(lines), 23):
        poison[i] = True
    codes = m.encode_lines(lines, addrs, poison)

    # reedsolo cross-check of every codeword (key removed)
    for n in range(len(lines)):
        h = m.POISON_HASH if poison[n] else m.addr_hash(addrs[n])
        for ch in range(NUM_CH):
            for w in range(m.NUM_CW):
                cw = [int(x) for x in codes[n, ch, w]]
                k = m.key(h, ch, w)
                cw[8] ^= k
                cw[9] ^= k
                ref = list(RSC.encode(bytes(cw[:8])))
                if ref != cw:
                    fail(f"encode line {n} channel {ch} codeword {w}: galois {cw} reedsolo {ref}")
                data = m.line_to_channel_data(lines[n])
                parity = data[0] ^ data[1] ^ data[2] ^ data[3]
                expect = (data + [parity])[ch][w]
                if list(expect) != cw[:8]:
                    fail(f"encode line {n} channel {ch} codeword {w}: data symbols out of place")

    # Linearity: parity burst is the XOR of the four data bursts (keys included)
    for n in range(len(lines)):
        total = codes[n, 0] ^ codes[n, 1] ^ codes[n, 2] ^ codes[n, 3] ^ codes[n, 4]
        if total.any():
            fail(f"encode line {n}: parity burst is not the XOR of the data bursts")

    stim, exp = [], []
    for n, line in enumerate(lines):
        stim.append(hexline((int(poison[n]) << 2080) | (m.addr_bits(addrs[n]) << 2048) |
                            m.line_to_int(line), 2081))
        exp.append(hexline(pack_bursts([codes[n, ch] for ch in range(NUM_CH)]), 3200))
    return stim, exp


# ---------------------------------------------------------------------------
# Decode cases
# ---------------------------------------------------------------------------

def build_cases():
    cases = []

    # Clean lines, with and without marks
    edge = [[0] * 256, [0xFF] * 256, list(range(256))]
    for i in range(80):
        case = Case("clean", line=edge[i] if i < len(edge) else None)
        for ch in range(NUM_CH):
            count = int(rng.integers(3))
            devs = list(rng.choice(m.NUM_DEV, count, replace=False))
            if count:
                case.set_marks(ch, [int(d) for d in devs])
        cases.append(case)
    encode_cases(cases[-80:])

    # Every single-symbol error in every codeword: channel c has device (d + c) % 10 failing
    # in all eight codewords, with value v spread over the codewords
    group = []
    for s in range(10 * 255):
        d, v = divmod(s, 255)
        case = Case("single")
        case.sweep = (d, v)
        group.append(case)
    encode_cases(group)
    for case in group:
        d, v = case.sweep
        for ch in range(NUM_CH):
            for w in range(m.NUM_CW):
                case.bursts[ch][w, (d + ch) % 10] ^= ((v + 31 * w) % 255) + 1
    cases += group

    # One mark: error on the marked device (erasure) or elsewhere (UE, then RAIM rebuilds)
    group = []
    for ch in range(NUM_CH):
        for d in range(m.NUM_DEV):
            for other in (False, True):
                case = Case("one_mark")
                case.set_marks(ch, [d])
                case.target = (ch, (d + 1 + int(rng.integers(9))) % 10 if other else d)
                group.append(case)
    encode_cases(group)
    for case in group:
        ch, d = case.target
        fail_device(case.bursts[ch], d, KINDS[int(rng.integers(4))])
    cases += group

    # Two marked devices failing in one channel
    group = []
    for ch in range(NUM_CH):
        for a in range(m.NUM_DEV):
            for b in range(a + 1, m.NUM_DEV):
                case = Case("two_marks")
                case.set_marks(ch, [a, b] if rng.integers(2) else [b, a])
                case.target = (ch, a, b)
                group.append(case)
    encode_cases(group)
    for case in group:
        ch, a, b = case.target
        fail_device(case.bursts[ch], a, "random")
        fail_device(case.bursts[ch], b, KINDS[int(rng.integers(4))])
    cases += group

    # Address key: zero, all-ones and another address's burst, with up to one mark
    group = []
    for ch in range(NUM_CH):
        for kind in ("zero", "ones", "other"):
            for marks in (0, 1):
                for _ in range(3):
                    case = Case("key")
                    if marks:
                        case.set_marks(ch, [int(rng.integers(10))])
                    case.target = (ch, kind)
                    group.append(case)
    encode_cases(group)
    for case in group:
        ch, kind = case.target
        if kind == "zero":
            case.bursts[ch][:] = 0
        elif kind == "ones":
            case.bursts[ch][:] = 0xFF
        else:
            other = random_addr()
            while other == case.addr:
                other = random_addr()
            case.other = other
            stale = m.encode_lines([case.line], [other], [False])
            case.bursts[ch] = stale[0, ch].copy()
    cases += group

    # Poisoned line read back
    group = [Case("poison", poison=True) for _ in range(6)]
    encode_cases(group)
    for case in group:
        case.must_correct = False
    cases += group

    # Dead channel: erased by mask, garbage, zeros, missing
    group = []
    for ch in range(NUM_CH):
        for mode in ("erase_garbage", "erase_zero", "garbage", "zero", "missing"):
            for _ in range(4):
                case = Case("dead")
                case.target = (ch, mode)
                group.append(case)
    encode_cases(group)
    for case in group:
        ch, mode = case.target
        if mode in ("erase_garbage", "garbage", "missing"):
            case.bursts[ch] = rng.integers(0, 256, (m.NUM_CW, m.NUM_DEV))
        else:
            case.bursts[ch][:] = 0
        if mode.startswith("erase"):
            case.erase = 1 << ch
        if mode == "missing":
            case.missing = 1 << ch
    cases += group

    # Dead channel plus one failed device elsewhere
    group = []
    for dead in range(NUM_CH):
        for ch in range(NUM_CH):
            if ch == dead:
                continue
            for d in range(m.NUM_DEV):
                for mode in ("erase", "garbage"):
                    case = Case("dead_plus_one")
                    case.target = (dead, mode, ch, d)
                    group.append(case)
    encode_cases(group)
    for case in group:
        dead, mode, ch, d = case.target
        case.bursts[dead] = rng.integers(0, 256, (m.NUM_CW, m.NUM_DEV))
        if mode == "erase":
            case.erase = 1 << dead
        fail_device(case.bursts[ch], d, KINDS[int(rng.integers(4))])
    cases += group

    # Third failed device behind two marks
    group = []
    for ch in range(NUM_CH):
        for _ in range(20):
            a, b, p = (int(x) for x in rng.choice(m.NUM_DEV, 3, replace=False))
            case = Case("third_device")
            case.set_marks(ch, [a, b])
            case.target = (ch, a, b, p)
            group.append(case)
    encode_cases(group)
    for case in group:
        ch, a, b, p = case.target
        fail_device(case.bursts[ch], a, "random")
        fail_device(case.bursts[ch], b, "random")
        case.bursts[ch][:, p] ^= rng.integers(1, 256, m.NUM_CW)
    cases += group

    # A channel with both marks goes to garbage
    group = []
    for ch in range(NUM_CH):
        for _ in range(20):
            a, b = (int(x) for x in rng.choice(m.NUM_DEV, 2, replace=False))
            case = Case("marked_garbage")
            case.set_marks(ch, [a, b])
            case.target = ch
            group.append(case)
    encode_cases(group)
    for case in group:
        case.bursts[case.target] = rng.integers(0, 256, (m.NUM_CW, m.NUM_DEV))
    cases += group

    # Two channels with both marks, one of them garbage: no channel to blame
    group = []
    for _ in range(20):
        x, y = (int(v) for v in rng.choice(NUM_CH, 2, replace=False))
        case = Case("two_candidates")
        case.set_marks(x, [0, 1])
        case.set_marks(y, [2, 3])
        case.target = x
        case.must_correct = False
        group.append(case)
    encode_cases(group)
    for case in group:
        case.bursts[case.target] = rng.integers(0, 256, (m.NUM_CW, m.NUM_DEV))
    cases += group

    # Beyond the design: two unmarked failed devices in one channel, another channel dead
    group = []
    for _ in range(300):
        dead, ch = (int(v) for v in rng.choice(NUM_CH, 2, replace=False))
        d1, d2 = (int(v) for v in rng.choice(m.NUM_DEV, 2, replace=False))
        case = Case("beyond")
        case.target = (dead, ch, d1, d2, bool(rng.integers(2)))
        case.must_correct = False
        group.append(case)
    encode_cases(group)
    for case in group:
        dead, ch, d1, d2, erase = case.target
        case.bursts[dead] = rng.integers(0, 256, (m.NUM_CW, m.NUM_DEV))
        if erase:
            case.erase = 1 << dead
        fail_device(case.bursts[ch], d1, KINDS[int(rng.integers(4))])
        fail_device(case.bursts[ch], d2, KINDS[int(rng.integers(4))])
    cases += group

    # Every hash byte of every codeword, each with a zero, all-ones or misdirected burst on one
    # channel. The misdirected burst is the line's own data written at the address whose nibble
    # differs in that codeword alone.
    group = []
    for w in range(m.NUM_CW):
        for nibble in range(16):
            word = m.addr_bits(random_addr()) & ~(0xF << (4 * w)) | (nibble << (4 * w))
            case = Case("key_hash", addr=m.bits_addr(word))
            flip = int(rng.integers(1, 16)) << (4 * w)
            case.target = ((w + nibble) % NUM_CH, ("zero", "ones", "other")[nibble % 3])
            case.other = m.bits_addr(word ^ flip)
            if nibble % 2:
                case.set_marks(case.target[0], [int(rng.integers(10))])
            group.append(case)
    encode_cases(group)
    for case in group:
        ch, kind = case.target
        if kind == "zero":
            case.bursts[ch][:] = 0
        elif kind == "ones":
            case.bursts[ch][:] = 0xFF
        else:
            case.bursts[ch] = m.encode_lines([case.line], [case.other], [False])[0, ch].copy()
    cases += group

    # Neighbouring lines: the burst of one line read at the address of its neighbour, on one
    # channel (rebuilt from parity) or on all five (UE), with no mark and with one mark
    group = []
    for pair in NEIGHBOURS:
        for marks in (0, 1):
            for ch in list(range(NUM_CH)) + ["stripe"]:
                written, read = neighbour_pair(pair)
                case = Case("neighbour", addr=read)
                case.target = (ch, written, random_line())
                case.must_correct = ch != "stripe"
                for c in (range(NUM_CH) if ch == "stripe" else [ch]):
                    if marks:
                        case.set_marks(c, [int(rng.integers(10))])
                group.append(case)
    encode_cases(group)
    for case in group:
        ch, written, other_line = case.target
        stale = m.encode_lines([other_line], [written], [False])[0]
        for c in (range(NUM_CH) if ch == "stripe" else [ch]):
            case.bursts[c] = stale[c].copy()
    cases += group

    # Three-symbol limit: a double error miscorrected into a third symbol is blamed and
    # rebuilt, a triple error miscorrected into a fourth makes the line UE
    group = []
    for weight in (3, 4):
        for _ in range(40):
            case = Case("limit_accept" if weight == 3 else "limit_reject")
            support = [int(x) for x in rng.choice(m.NUM_DEV, weight, replace=False)]
            case.target = (int(rng.integers(NUM_CH)), int(rng.integers(m.NUM_CW)),
                           support, codeword_on(support))
            case.must_correct = weight == 3
            group.append(case)
    encode_cases(group)
    for case in group:
        ch, w, support, pattern = case.target
        for d in support[:-1]:
            case.bursts[ch][w, d] ^= pattern[d]
    cases += group

    # Random mix of marks, symbol errors, device failures and masks
    group = []
    for _ in range(1200):
        case = Case("random")
        case.must_correct = False
        for ch in range(NUM_CH):
            count = int(rng.choice(3, p=[0.6, 0.25, 0.15]))
            if count:
                case.set_marks(ch, [int(d) for d in rng.choice(m.NUM_DEV, count, replace=False)])
        if rng.integers(8) == 0:
            case.erase = 1 << int(rng.integers(NUM_CH))
        if rng.integers(16) == 0:
            case.missing = 1 << int(rng.integers(NUM_CH))
        group.append(case)
    encode_cases(group)
    for case in group:
        for _ in range(int(rng.integers(4))):
            ch, d = int(rng.integers(NUM_CH)), int(rng.integers(m.NUM_DEV))
            if rng.integers(2):
                case.bursts[ch][int(rng.integers(m.NUM_CW)), d] ^= int(rng.integers(1, 256))
            else:
                fail_device(case.bursts[ch], d, KINDS[int(rng.integers(4))])
    cases += group
    return cases


# ---------------------------------------------------------------------------
# Cross-checks and guarantees
# ---------------------------------------------------------------------------

def check_case(n, case, chans, line, ue, event):
    where = f"stripe {n} ({case.category})"
    if case.must_correct and (ue or line != case.line):
        fail(f"{where}: model does not return the written line (ue {ue})")
    if case.category == "single":
        for ch in range(NUM_CH):
            d = (case.sweep[0] + ch) % 10
            if event["chan_result"][ch] != 1 or event["corr_dev"][ch] != d:
                fail(f"{where}: channel {ch} not reported corrected at device {d}")
    if case.category == "key":
        ch, kind = case.target
        if kind == "zero" and not all(chans[ch].ue):
            fail(f"{where}: zero burst on channel {ch} decodes without UE in some codeword")
        if not chans[ch].suspect:
            fail(f"{where}: {kind} burst on channel {ch} not suspect")
    if case.category == "third_device":
        ch, a, b, p = case.target
        if not event["rebuilt"][ch] or event["corr_dev"][ch] != p or event["suspect"][ch]:
            fail(f"{where}: third device {p} behind marks {a},{b} not rebuilt and named")
    if case.category == "third_device" and event["chan_result"][case.target[0]] != 1:
        fail(f"{where}: third device not reported as a correction")
    if case.category in ("key", "key_hash") and case.target[1] == "other":
        stale_ue(where, chans[case.target[0]], case.target[0], case.other, case.addr)
    if case.category == "key_hash" and not chans[case.target[0]].suspect:
        fail(f"{where}: {case.target[1]} burst on channel {case.target[0]} not suspect")
    if case.category == "neighbour":
        ch, written, _ = case.target
        for c in (range(NUM_CH) if ch == "stripe" else [ch]):
            stale_ue(where, chans[c], c, written, case.addr)
        if ch == "stripe" and not ue:
            fail(f"{where}: stripe of the neighbouring line not UE")
    if case.category == "limit_accept" and not (event["mismatch"] and event["rebuilt"][case.target[0]]):
        fail(f"{where}: miscorrected double error not blamed")
    if case.category == "limit_reject" and not (ue and event["unblamed"]):
        fail(f"{where}: miscorrected triple error not UE")
    if case.category == "marked_garbage" and not event["rebuilt"][case.target]:
        fail(f"{where}: garbage channel with two marks not rebuilt")
    if case.category in ("poison", "two_candidates") and not ue:
        fail(f"{where}: expected UE")


def stale_ue(where, res, ch, written, read):
    """A burst written at one address and read at another is UE in exactly the codewords whose
    hash bytes differ, and in at least one."""
    differ = [a != b for a, b in zip(m.addr_hash(written), m.addr_hash(read))]
    if not any(differ):
        fail(f"{where}: {written} and {read} have the same hash")
    if list(res.ue) != differ:
        fail(f"{where}: channel {ch} UE in codewords {res.ue}, hash differs in {differ}")


def reedsolo_checks(n, case, chans):
    """Decodes of correctable codewords and syndromes agree with reedsolo."""
    for ch in range(NUM_CH):
        res = chans[ch]
        for w in range(m.NUM_CW):
            received = bytes(int(x) for x in res.received[w])
            sweep = case.category == "single" and ch == 0
            if sweep or case.category == "two_marks" or (n % 7 == 0):
                ref = reedsolo.rs_calc_syndromes(bytearray(received), 2, 1, 2)[1:]
                if list(ref) != list(res.syndromes[w]):
                    fail(f"stripe {n} channel {ch} codeword {w}: syndromes differ from reedsolo")
            if res.ue[w]:
                continue
            if sweep or (case.category == "two_marks" and ch == case.target[0]):
                erase = res.marks if res.marks else None
                try:
                    _, ref, _ = RSC.decode(bytearray(received), erase_pos=erase)
                except reedsolo.ReedSolomonError:
                    fail(f"stripe {n} channel {ch} codeword {w}: reedsolo cannot decode")
                    continue
                if list(ref) != [int(x) for x in res.decoded[w]]:
                    fail(f"stripe {n} channel {ch} codeword {w}: decode differs from reedsolo")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out", help="build folder for the vector files")
    args = parser.parse_args()
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    enc_stim, enc_exp = enc_vectors()

    cases = build_cases()
    dec_stim, dec_exp, syn_exp, raim_exp, names = [], [], [], [], []
    flagged = {}
    for n, case in enumerate(cases):
        chans, line, ue, event = m.decode_stripe(case.addr, case.erase, case.missing, case.marks,
                                                 case.bursts)
        check_case(n, case, chans, line, ue, event)
        reedsolo_checks(n, case, chans)
        stats = flagged.setdefault(case.category, [0, 0, 0, 0, 0])
        stats[0] += 1
        stats[1] += int(ue)
        stats[2] += int(any(event["rebuilt"]))
        stats[3] += int(event["mismatch"] and not event["unblamed"])
        stats[4] += int(event["unblamed"])

        maint, kind, slot = case.tag
        meta = pack_meta(maint, kind, slot, case.addr, case.erase, case.missing)
        dec_stim.append(hexline((pack_marks(case.marks) << (3200 + META_WIDTH)) | (meta << 3200) |
                                pack_bursts(case.bursts), 3400 + META_WIDTH))
        status = 0
        syn = 0
        for ch in range(NUM_CH):
            status |= pack_status(chans[ch]) << (60 * ch)
            for w in range(m.NUM_CW):
                s1, s2 = chans[ch].syndromes[w]
                syn |= ((s2 << 8) | s1) << (16 * (ch * m.NUM_CW + w))
        out_data = pack_bursts([chans[ch].out for ch in range(NUM_CH)])
        dec_exp.append(hexline((status << 3200) | out_data, 3500))
        syn_exp.append(hexline(syn, 640))
        record = (maint << 7) | slot
        record = (record << 1) | int(ue)
        record = (record << 1) | int(event["mismatch"] or any(event["suspect"]))
        record = (record << 82) | pack_event(read_source(maint, kind), case.addr, event)
        record = (record << 2048) | m.line_to_int(line)
        raim_exp.append(hexline(record, 2140))
        names.append(case.category)

    files = {"enc_stim.hex": enc_stim, "enc_exp.hex": enc_exp, "dec_stim.hex": dec_stim,
             "dec_exp.hex": dec_exp, "syn_exp.hex": syn_exp, "raim_exp.hex": raim_exp,
             "dec_names.txt": names}
    for name, lines in files.items():
        (out / name).write_text("\n".join(lines) + "\n")
    (out / "counts.txt").write_text(f"{len(enc_stim)} {len(dec_stim)}\n")

    # Field tables for the top-level reference model
    (out / "gf_exp.hex").write_text("\n".join(f"{v:02x}" for v in m.EXP) + "\n")
    (out / "gf_log.hex").write_text("\n".join(f"{v:02x}" for v in m.LOG) + "\n")

    print(f"{len(enc_stim)} encoder vectors, {len(dec_stim)} decode stripes in {out}")
    print(f"  {'case':<15} {'stripes':>7} {'UE':>5} {'rebuilt':>7} {'blamed':>6} {'unblamed':>8}")
    for category, (total, ue, rebuilt, blamed, unblamed) in flagged.items():
        print(f"  {category:<15} {total:7d} {ue:5d} {rebuilt:7d} {blamed:6d} {unblamed:8d}")
    if failures:
        print(f"{len(failures)} cross-check or model failures")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
