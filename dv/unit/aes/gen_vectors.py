#!/usr/bin/env python3
"""Write random AES-128 and counter-mode vectors for the AES unit testbench.

The expected values come from the cryptography package, which is independent
of the design. Usage: gen_vectors.py OUTPUT [SEED]
"""

import random
import sys

from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes

CORE_CASES = 64
CTR_CASES = 6
BLOCKS_MIN = 8
BLOCKS_MAX = 32
MASK = (1 << 128) - 1


def encrypt(key, value):
    """AES-128 of one 128-bit big-endian block."""
    encryptor = Cipher(algorithms.AES(key.to_bytes(16, "big")), modes.ECB()).encryptor()
    out = encryptor.update(value.to_bytes(16, "big")) + encryptor.finalize()
    return int.from_bytes(out, "big")


def main():
    path = sys.argv[1]
    seed = int(sys.argv[2]) if len(sys.argv) > 2 else 1
    rng = random.Random(seed)
    words = []

    # Single blocks with random keys and texts
    words.append(CORE_CASES)
    for _ in range(CORE_CASES):
        key = rng.getrandbits(128)
        text = rng.getrandbits(128)
        words += [key, text, encrypt(key, text)]

    # Counter mode runs, one with a counter that wraps past 2^128 - 1
    words.append(CTR_CASES)
    for case in range(CTR_CASES):
        key = rng.getrandbits(128)
        counter = rng.getrandbits(128)
        blocks = rng.randint(BLOCKS_MIN, BLOCKS_MAX)
        if case == 0:
            blocks = BLOCKS_MIN
            counter = MASK - 2
        if case == 1:
            blocks = BLOCKS_MAX
        words += [key, counter, blocks]
        words += [encrypt(key, (counter + block) & MASK) for block in range(blocks)]

    with open(path, "w", encoding="ascii") as handle:
        for word in words:
            handle.write(f"{word:032x}\n")
    print(f"gen_vectors: wrote {len(words)} words to {path} (seed {seed})")


if __name__ == "__main__":
    main()
