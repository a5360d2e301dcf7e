"""Spreading codes: GPS C/A Gold codes and random loadable codes."""
import numpy as np

# G2 output taps of each C/A PRN (1-based positions of the G2 register)
CA_TAPS = {
    1: (2, 6), 2: (3, 7), 3: (4, 8), 4: (5, 9), 5: (1, 9), 6: (2, 10),
    7: (1, 8), 8: (2, 9), 9: (3, 10), 10: (2, 3), 11: (3, 4), 12: (5, 6),
    13: (6, 7), 14: (7, 8), 15: (8, 9), 16: (9, 10), 17: (1, 4), 18: (2, 5),
    19: (3, 6), 20: (4, 7), 21: (5, 8), 22: (6, 9), 23: (1, 3), 24: (4, 6),
    25: (5, 7), 26: (6, 8), 27: (7, 9), 28: (8, 10), 29: (1, 6), 30: (2, 7),
    31: (3, 8), 32: (4, 9),
}

CA_LENGTH = 1023


def ca_code(prn):
    """C/A chips of a PRN as bits (0 or 1), chip 0 first."""
    tap_a, tap_b = CA_TAPS[prn]
    g1 = [1] * 10
    g2 = [1] * 10
    chips = np.zeros(CA_LENGTH, dtype=np.uint8)
    for index in range(CA_LENGTH):
        chips[index] = g1[9] ^ g2[tap_a - 1] ^ g2[tap_b - 1]
        g1_new = g1[2] ^ g1[9]
        g2_new = g2[1] ^ g2[2] ^ g2[5] ^ g2[7] ^ g2[8] ^ g2[9]
        g1 = [g1_new] + g1[:9]
        g2 = [g2_new] + g2[:9]
    return chips


def random_code(length, rng):
    return rng.integers(0, 2, size=length, dtype=np.uint8)


def chip_values(bits):
    """Bit 0 is +1 and bit 1 is -1."""
    return 1 - 2 * np.asarray(bits, dtype=np.int64)


def pack_words(bits, words, word_width=64):
    """Chip i goes to bit i mod 64 of word i / 64; unused chips are 0."""
    packed = [0] * words
    for index, bit in enumerate(np.asarray(bits, dtype=np.int64)):
        if bit:
            packed[index // word_width] |= 1 << (index % word_width)
    return packed
