"""Reference model of the RS(10,8) code, the address key and the RAIM decode rules."""
import galois
import numpy as np

GF = galois.GF(2**8, irreducible_poly=0x11D)
RS = galois.ReedSolomon(255, 253, field=GF, c=1)

NUM_CHANNELS = 5
DATA_CHANNELS = 4
NUM_CW = 8
NUM_DEV = 10
DATA_SYM = 8
NO_DEVICE = 0xF
CHAN_FACTOR = [0x01, 0x02, 0x04, 0x08, 0x0F]

ALPHA = GF.primitive_element
EXP = [int(ALPHA ** i) for i in range(255)]
LOG = [0] * 256
for i, value in enumerate(EXP):
    LOG[value] = i


def mul(a, b):
    if a == 0 or b == 0:
        return 0
    return EXP[(LOG[a] + LOG[b]) % 255]


def div(a, b):
    assert b != 0
    if a == 0:
        return 0
    return EXP[(LOG[a] - LOG[b]) % 255]


def locator(d):
    """X_d = alpha^(9-d): symbol 0 is the highest-degree coefficient."""
    return EXP[NUM_DEV - 1 - d]


# ---------------------------------------------------------------------------
# Address key
# ---------------------------------------------------------------------------

def addr_bits(addr):
    """Key word and dram_addr_t packing: {rank[1:0], bg[2:0], bank[1:0], row[17:0], col[6:0]}."""
    rank, bg, bank, row, col = addr
    return (rank << 30) | (bg << 27) | (bank << 25) | (row << 7) | col


def bits_addr(word):
    return ((word >> 30) & 0x3, (word >> 27) & 0x7, (word >> 25) & 0x3, (word >> 7) & 0x3FFFF,
            word & 0x7F)


def addr_hash(addr):
    """Hash byte of every codeword: nibble w of the key word above the constant w + 1."""
    word = addr_bits(addr)
    return [(((word >> (4 * w)) & 0xF) << 4) | (w + 1) for w in range(NUM_CW)]


POISON_HASH = [0] * NUM_CW


def key(h, channel, w):
    return mul(h[w], CHAN_FACTOR[channel])


# ---------------------------------------------------------------------------
# Layout: bursts as (8, 10) symbol arrays, codeword w, device d, symbol w rotated left by w
# ---------------------------------------------------------------------------

BURST_PERM = np.zeros(NUM_CW * NUM_DEV * 8, dtype=np.int64)
for _w in range(NUM_CW):
    for _d in range(NUM_DEV):
        for _j in range(8):
            _p = (_j + _w) % 8
            BURST_PERM[(_w * NUM_DEV + _d) * 8 + _j] = 40 * (2 * _w + _p // 4) + 4 * _d + _p % 4


def burst_to_int(symbols):
    """(8, 10) symbols -> 640-bit integer in burst bit order."""
    bits = np.unpackbits(np.asarray(symbols, dtype=np.uint8).reshape(-1, 1), axis=1,
                         bitorder="little").reshape(-1)
    burst = np.zeros(640, dtype=np.uint8)
    burst[BURST_PERM] = bits
    return int.from_bytes(np.packbits(burst, bitorder="little").tobytes(), "little")


def int_to_burst(value):
    raw = np.frombuffer(value.to_bytes(80, "little"), dtype=np.uint8)
    burst = np.unpackbits(raw, bitorder="little")
    bits = burst[BURST_PERM].reshape(NUM_CW * NUM_DEV, 8)
    return np.packbits(bits, axis=1, bitorder="little").reshape(NUM_CW, NUM_DEV).astype(int)


def line_to_channel_data(line):
    """256 line bytes -> per data channel (8, 8): byte 64k + 8w + d is symbol d of codeword w."""
    return [np.array(line[64 * k:64 * k + 64], dtype=int).reshape(NUM_CW, DATA_SYM)
            for k in range(DATA_CHANNELS)]


def channel_data_to_line(data):
    out = []
    for k in range(DATA_CHANNELS):
        out += [int(x) for x in np.asarray(data[k]).reshape(-1)]
    return out


def line_to_int(line):
    return int.from_bytes(bytes(line), "little")


# ---------------------------------------------------------------------------
# Encoder
# ---------------------------------------------------------------------------

def encode_lines(lines, addrs, poison):
    """Batch encode: returns for every line five (8, 10) bursts with keys added."""
    messages = []
    for line in lines:
        data = line_to_channel_data(line)
        parity = data[0] ^ data[1] ^ data[2] ^ data[3]
        for channel_data in data + [parity]:
            messages.append(channel_data)
    messages = np.concatenate(messages).astype(np.int64)
    codes = np.array(RS.encode(GF(messages)), dtype=int).reshape(len(lines), NUM_CHANNELS, NUM_CW, NUM_DEV)
    for n, addr in enumerate(addrs):
        h = POISON_HASH if poison[n] else addr_hash(addr)
        for c in range(NUM_CHANNELS):
            for w in range(NUM_CW):
                k = key(h, c, w)
                codes[n, c, w, DATA_SYM] ^= k
                codes[n, c, w, DATA_SYM + 1] ^= k
    return codes


# ---------------------------------------------------------------------------
# Decoder
# ---------------------------------------------------------------------------

EXP2 = EXP * 3


def syndromes(cw):
    """S1 = r(alpha), S2 = r(alpha^2) with symbol d the coefficient of x^(9-d)."""
    s1 = 0
    s2 = 0
    for d in range(NUM_DEV):
        if cw[d]:
            log_r = LOG[cw[d]]
            s1 ^= EXP2[log_r + NUM_DEV - 1 - d]
            s2 ^= EXP2[log_r + 2 * (NUM_DEV - 1 - d)]
    return s1, s2


def normalize_marks(marks):
    """marks: two (valid, dev). Out-of-range marks are ignored and a repeated device counts once."""
    out = []
    for valid, dev in marks:
        if valid and dev < NUM_DEV and dev not in out:
            out.append(dev)
    return out


def decode_codeword(cw, marks):
    """Returns (ue, corr, corr_dev, decoded). cw is key-free, marks a normalized list."""
    s1, s2 = syndromes(cw)
    out = list(cw)
    if not marks:
        if s1 == 0 and s2 == 0:
            return False, False, NO_DEVICE, out
        if s1 == 0 or s2 == 0:
            return True, False, NO_DEVICE, out
        e = (LOG[s2] - LOG[s1]) % 255
        if e >= NUM_DEV:
            return True, False, NO_DEVICE, out
        d = NUM_DEV - 1 - e
        out[d] ^= div(s1, locator(d))
        return False, True, d, out
    if len(marks) == 1:
        a = marks[0]
        xa = locator(a)
        if s2 != mul(s1, xa):
            return True, False, NO_DEVICE, out
        out[a] ^= div(s1, xa)
        return False, False, NO_DEVICE, out
    a, b = marks
    xa, xb = locator(a), locator(b)
    # Cramer's rule on  va xa + vb xb = s1,  va xa^2 + vb xb^2 = s2
    det = mul(xa, mul(xb, xb)) ^ mul(xb, mul(xa, xa))
    va = div(mul(s1, mul(xb, xb)) ^ mul(s2, xb), det)
    vb = div(mul(s1, mul(xa, xa)) ^ mul(s2, xa), det)
    out[a] ^= va
    out[b] ^= vb
    return False, False, NO_DEVICE, out


def several(bits):
    return sum(1 for b in bits if b) > 1


class ChannelResult:
    def __init__(self):
        self.received = None
        self.decoded = None
        self.out = None
        self.ue = [False] * NUM_CW
        self.corr = [False] * NUM_CW
        self.corr_dev = [NO_DEVICE] * NUM_CW
        self.suspect = False
        self.marks = []
        self.corr_devs = set()
        self.syndromes = []


def decode_channel(received, h, channel, marks):
    res = ChannelResult()
    res.marks = normalize_marks(marks)
    res.received = np.array(received, dtype=int).copy()
    for w in range(NUM_CW):
        k = key(h, channel, w)
        res.received[w, DATA_SYM] ^= k
        res.received[w, DATA_SYM + 1] ^= k
    res.decoded = res.received.copy()
    for w in range(NUM_CW):
        ue, corr, dev, out = decode_codeword(list(res.received[w]), res.marks)
        res.ue[w], res.corr[w], res.corr_dev[w] = ue, corr, dev
        res.decoded[w] = out
        res.syndromes.append(syndromes(list(res.received[w])))
        if corr:
            res.corr_devs.add(dev)
    res.suspect = any(res.ue) or len(res.corr_devs) > 1
    res.out = res.received if res.suspect else res.decoded
    return res


def decode_stripe(addr, erase_mask, missing_mask, marks, bursts):
    """marks[rank][channel] = two (valid, dev); bursts: five (8, 10) received arrays.
    Returns (channel results, line bytes, ue, event dict)."""
    h = addr_hash(addr)
    rank = addr[0]
    chans = [decode_channel(bursts[c], h, c, marks[rank][c]) for c in range(NUM_CHANNELS)]

    killed = [bool((erase_mask >> c) & 1) or bool((missing_mask >> c) & 1) for c in range(NUM_CHANNELS)]
    erased = [killed[c] or chans[c].suspect for c in range(NUM_CHANNELS)]
    two_marks = [len(chans[c].marks) == 2 for c in range(NUM_CHANNELS)]
    has_corr = [any(chans[c].corr) for c in range(NUM_CHANNELS)]

    def rebuilt_from_others(c):
        acc = np.zeros((NUM_CW, NUM_DEV), dtype=int)
        for o in range(NUM_CHANNELS):
            if o != c:
                acc ^= chans[o].out
        return acc

    rebuild = None
    mismatch = False
    blame = False
    ue = False
    if sum(erased) >= 2:
        ue = True
    elif sum(erased) == 1:
        rebuild = erased.index(True)
    else:
        total = np.zeros((NUM_CW, NUM_DEV), dtype=int)
        for c in range(NUM_CHANNELS):
            total ^= chans[c].out
        mismatch = bool(total.any())
        if mismatch:
            candidates = [c for c in range(NUM_CHANNELS) if has_corr[c] or two_marks[c]]
            if len(candidates) == 1:
                c = candidates[0]
                if two_marks[c]:
                    blame = True
                else:
                    diff = rebuilt_from_others(c) != chans[c].out
                    blame = all(int(diff[w].sum()) <= 3 for w in range(NUM_CW))
            if blame:
                rebuild = candidates[0]
            else:
                ue = True

    data = [chans[k].out[:, :DATA_SYM].copy() for k in range(DATA_CHANNELS)]
    if rebuild is not None and rebuild < DATA_CHANNELS:
        data[rebuild] = rebuilt_from_others(rebuild)[:, :DATA_SYM]
    line = channel_data_to_line(data)

    event = {"mismatch": mismatch, "unblamed": mismatch and not blame, "ue": ue,
             "chan_result": [], "corr_dev": [], "multi_dev": [], "suspect": [], "rebuilt": []}
    for c in range(NUM_CHANNELS):
        is_rebuilt = rebuild == c
        named = None
        if is_rebuilt and not killed[c]:
            # Rebuilt against received codewords, marked devices left out
            diff = rebuilt_from_others(c) != chans[c].received
            devs = {d for d in range(NUM_DEV) if diff[:, d].any() and d not in chans[c].marks}
            if len(devs) == 1:
                named = devs.pop()
        # A blamed channel that differs in one unmarked device reports a correction of it
        blamed_device = blame and is_rebuilt and named is not None
        if (missing_mask >> c) & 1:
            result = 3
        elif (erased[c] or is_rebuilt) and not blamed_device:
            result = 2
        elif has_corr[c] or blamed_device:
            result = 1
        else:
            result = 0
        if named is not None:
            corr_dev = named
        elif not erased[c] and not is_rebuilt and has_corr[c] and len(chans[c].corr_devs) == 1:
            corr_dev = next(iter(chans[c].corr_devs))
        else:
            corr_dev = NO_DEVICE
        event["chan_result"].append(result)
        event["corr_dev"].append(corr_dev)
        event["multi_dev"].append(not killed[c] and len(chans[c].corr_devs) > 1)
        event["suspect"].append((not killed[c] and chans[c].suspect) or
                                (blame and is_rebuilt and named is None))
        event["rebuilt"].append(is_rebuilt)
    return chans, line, ue, event
