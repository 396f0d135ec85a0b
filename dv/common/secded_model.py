# ============================================================================
# secded_model.py : reference extended Hamming code
# ============================================================================


def parity_width(data_w):
    width = 0
    while (1 << width) < data_w + width + 1:
        width += 1
    return width


def check_width(data_w):
    return parity_width(data_w) + 1


def data_positions(data_w):
    """Codeword position (from 1) of each data bit; powers of two hold parity."""
    positions = []
    position = 0
    while len(positions) < data_w:
        position += 1
        if position & (position - 1):
            positions.append(position)
    return positions


def encode(data, data_w):
    parity_w = parity_width(data_w)
    positions = data_positions(data_w)
    syndrome = 0
    ones = 0
    for bit, position in enumerate(positions):
        if (data >> bit) & 1:
            syndrome ^= position
            ones += 1
    parity = syndrome
    overall = (ones + bin(parity).count("1")) & 1
    return parity | (overall << parity_w)


def decode(data, check, data_w):
    """Return (corrected data, single_error, double_error)."""
    parity_w = parity_width(data_w)
    positions = data_positions(data_w)
    syndrome = check & ((1 << parity_w) - 1)
    for bit, position in enumerate(positions):
        if (data >> bit) & 1:
            syndrome ^= position
    odd = (bin(data).count("1") + bin(check).count("1")) & 1
    last_position = data_w + parity_w
    if not odd:
        return data, False, syndrome != 0
    if syndrome > last_position:
        return data, False, True
    if syndrome in positions:
        data ^= 1 << positions.index(syndrome)
    return data, True, False
