"""Output beat packing"""

import numpy as np

from .params import CNT_W, LLR_W, NLLR, TUSER_GAP_BIT, TUSER_LOCK_BIT, TUSER_ORDER_LSB


def pack_tdata(llr):
    """LLR rows (count, up to NLLR) to 72-bit TDATA integers (Python ints)."""
    llr = np.asarray(llr, np.int64)
    if llr.ndim == 1:
        llr = llr[None, :]
    if llr.shape[1] > NLLR:
        raise ValueError("too many LLRs per symbol")
    mask = (1 << LLR_W) - 1
    words = []
    for row in llr:
        word = 0
        for k, value in enumerate(row):
            word |= (int(value) & mask) << (LLR_W * k)
        words.append(word)
    return words


def unpack_tdata(word, count=NLLR):
    """TDATA integer to a list of signed LLRs."""
    out = []
    for k in range(count):
        field = (int(word) >> (LLR_W * k)) & ((1 << LLR_W) - 1)
        out.append(field - (1 << LLR_W) if field >> (LLR_W - 1) else field)
    return out


def pack_tuser(count, order, lock, gap):
    """Symbol count, order code, lock and gap flags to 40-bit TUSER integers."""
    count = np.broadcast_to(np.asarray(count, np.int64), np.shape(count))
    size = np.broadcast(count, np.asarray(order), np.asarray(lock), np.asarray(gap)).shape
    count = np.broadcast_to(count, size).ravel()
    order = np.broadcast_to(np.asarray(order, np.int64), size).ravel()
    lock = np.broadcast_to(np.asarray(lock, np.int64), size).ravel()
    gap = np.broadcast_to(np.asarray(gap, np.int64), size).ravel()
    words = []
    for c, o, l, g in zip(count, order, lock, gap):
        word = int(c) & ((1 << CNT_W) - 1)
        word |= (int(o) & 7) << TUSER_ORDER_LSB
        word |= (int(l) & 1) << TUSER_LOCK_BIT
        word |= (int(g) & 1) << TUSER_GAP_BIT
        words.append(word)
    return words


def unpack_tuser(word):
    word = int(word)
    return {
        "count": word & ((1 << CNT_W) - 1),
        "order": (word >> TUSER_ORDER_LSB) & 7,
        "lock": (word >> TUSER_LOCK_BIT) & 1,
        "gap": (word >> TUSER_GAP_BIT) & 1,
    }
