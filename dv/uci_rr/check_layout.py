#!/usr/bin/env python3
"""Check the segment buffer layout of the UCI rate recovery chapter.

Every run of 16 consecutive y (modulo N) must meet a bank only at one
address, in different halves, for every N from 32 to 1024 and every start.
"""

import sys

SUBBLOCK_PERM = [0, 1, 2, 4, 3, 5, 6, 7, 8, 16, 9, 17, 10, 18, 11, 19,
                 12, 20, 13, 21, 14, 22, 15, 23, 24, 25, 26, 28, 27, 29, 30, 31]
INVERTED = {128: (2,), 256: (3, 4)}


def d_index(y_index, n_size):
    block = n_size // 32
    return SUBBLOCK_PERM[y_index // block] * block + y_index % block


def place(m_index, n_size):
    address = m_index // 32
    if n_size >= 512:
        return address, m_index % 16, (m_index >> 4) & 1
    bank = (m_index // 2) % 16
    if address in INVERTED.get(n_size, ()):
        bank ^= 8
    return address, bank, m_index & 1


def main():
    failures = 0
    for n_log in range(5, 11):
        n_size = 1 << n_log
        slots = {place(m, n_size) for m in range(n_size)}
        if len(slots) != n_size:
            print('N = %d: two values share an entry' % n_size)
            failures += 1
        for start in range(n_size):
            seen = {}
            for lane in range(16):
                address, bank, half = place(d_index((start + lane) % n_size, n_size), n_size)
                if bank in seen and (seen[bank][0] != address or seen[bank][1] == half):
                    print('N = %d, run from y = %d: bank %d twice' % (n_size, start, bank))
                    failures += 1
                    break
                seen[bank] = (address, half)
    print('layout: %d failures' % failures)
    return 1 if failures else 0


if __name__ == '__main__':
    sys.exit(main())
