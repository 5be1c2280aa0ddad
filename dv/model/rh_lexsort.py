"""Index order from numpy.lexsort over decoded header field values.

This check shares no code with the key builder of rh_model. It decodes every
field to its numeric value and ranks the values by the field's own ordering.
"""

import numpy as np

FLOAT_TYPES = {4: (np.float32, np.uint32, 23), 8: (np.float64, np.uint64, 52)}


def decode_field(headers, offset, size, big_endian):
    raw = np.ascontiguousarray(headers[:, offset:offset + size])
    order = ">" if big_endian else "<"
    return raw.view(np.dtype(f"{order}u{size}")).ravel().astype(np.uint64)


def unsigned_rank(values):
    _, inverse = np.unique(values, return_inverse=True)
    return inverse.ravel().astype(np.int64)


def signed_rank(bits, size):
    signed = bits.astype(np.dtype(f"u{size}")).view(np.dtype(f"i{size}")).astype(np.int64)
    _, inverse = np.unique(signed, return_inverse=True)
    return inverse.ravel().astype(np.int64)


def float_rank(bits, size):
    """Rank by IEEE 754 totalOrder, built from the decoded value."""
    float_type, uint_type, mantissa_bits = FLOAT_TYPES[size]
    with np.errstate(invalid="ignore"):
        value = bits.astype(uint_type).view(float_type).astype(np.float64)
    negative = (bits >> np.uint64(8 * size - 1)) != 0
    nan = np.isnan(value)
    mantissa = (bits & np.uint64((1 << mantissa_bits) - 1)).astype(np.int64)

    # class: negative NaN, number, positive NaN
    klass = np.where(nan, np.where(negative, 0, 2), 1)
    number = np.where(nan, 0.0, value)
    zero_sign = np.where((value == 0) & negative, 0, 1)
    # larger payload sorts later among positive NaNs and earlier among negative ones
    payload = np.where(nan, np.where(negative, -mantissa, mantissa), 0)

    number_rank = np.unique(number, return_inverse=True)[1].ravel()
    order = np.lexsort((payload, zero_sign, number_rank, klass))
    columns = np.stack([klass, number_rank, zero_sign, payload], axis=1)[order]
    change = np.ones(len(order), dtype=bool)
    change[1:] = np.any(columns[1:] != columns[:-1], axis=1)
    dense = np.cumsum(change) - 1
    rank = np.empty(len(order), dtype=np.int64)
    rank[order] = dense
    return rank


def field_rank(headers, word):
    offset = word & 0xFF
    size = 1 << ((word >> 8) & 3)
    big_endian = bool((word >> 10) & 1)
    ftype = (word >> 11) & 3
    descending = bool((word >> 13) & 1)
    bits = decode_field(headers, offset, size, big_endian)
    if ftype == 0:
        rank = unsigned_rank(bits)
    elif ftype == 1:
        rank = signed_rank(bits, size)
    else:
        rank = float_rank(bits, size)
    if descending:
        rank = rank.max(initial=0) - rank
    return rank


def lexsort_order(headers, field_words):
    """Stable index order of the headers for the given key field words."""
    count = headers.shape[0]
    if count == 0:
        return np.zeros(0, dtype=np.int64)
    ranks = [field_rank(headers, word) for word in field_words]
    # lexsort takes its primary key last, and the trace index breaks ties
    columns = [np.arange(count, dtype=np.int64)] + ranks[::-1]
    return np.lexsort(columns).astype(np.int64)
