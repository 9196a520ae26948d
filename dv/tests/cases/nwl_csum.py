# =============================================================================
# nwl_csum.py : Ones' complement sum for the case file writers
# =============================================================================


def ones_sum(data):
    """Ones' complement sum of 16-bit words, an odd length padded with zero."""
    if len(data) % 2:
        data += b"\0"
    total = 0
    for i in range(0, len(data), 2):
        total += data[i] << 8 | data[i + 1]
        total = (total & 0xFFFF) + (total >> 16)
    return total
