#!/usr/bin/env python3
# MISR cancelling distances

import sys
import time

WIDTH = 32
POLY = 0x0040_0007
MODULUS = (1 << WIDTH) | POLY
ORDER = (1 << WIDTH) - 1
ORDER_PRIMES = (3, 5, 17, 257, 65537)
CHAINS = 16
SHOWN = 8


def step(state, word):
    """One MISR step: shift left, fold in the polynomial, XOR the input word."""
    carry = state >> (WIDTH - 1)
    state = (state << 1) & ORDER
    if carry:
        state ^= POLY
    return state ^ word


def multiply(a, b):
    """Product of two field elements, bit i holding the coefficient of x^i."""
    product = 0
    while b:
        if b & 1:
            product ^= a
        b >>= 1
        a = step(a, 0)
    return product


def power(base, exponent):
    result = 1
    while exponent:
        if exponent & 1:
            result = multiply(result, base)
        base = multiply(base, base)
        exponent >>= 1
    return result


def poly_mod(a, m):
    top = m.bit_length()
    while a.bit_length() >= top:
        a ^= m << (a.bit_length() - top)
    return a


def poly_gcd(a, b):
    while b:
        a, b = b, poly_mod(a, b)
    return a


def check_primitive():
    """Rabin's test for irreducibility, then the order of x."""
    x = 0b10
    if ORDER != 3 * 5 * 17 * 257 * 65537:
        return "the order does not factor as listed"

    # x^(2^32) = x and gcd(x^(2^16) - x, P) = 1, since 2 is the only prime dividing 32
    frobenius = x
    for _ in range(WIDTH // 2):
        frobenius = multiply(frobenius, frobenius)
    if poly_gcd(MODULUS, frobenius ^ x) != 1:
        return "the polynomial has a factor of degree dividing 16"
    for _ in range(WIDTH // 2):
        frobenius = multiply(frobenius, frobenius)
    if frobenius != x:
        return "x^(2^32) differs from x"

    # x generates the whole multiplicative group
    for prime in ORDER_PRIMES:
        if power(x, ORDER // prime) == 1:
            return f"x has an order dividing (2^32 - 1) / {prime}"
    return None


def log_in_subgroup(target, generator, prime):
    """Baby-step giant-step for target = generator^k, generator of order prime."""
    stride = int(prime**0.5) + 1
    baby = {}
    element = 1
    for j in range(stride):
        baby.setdefault(element, j)
        element = multiply(element, generator)
    giant = power(generator, prime - stride)
    element = target
    for i in range(stride):
        if element in baby:
            return (i * stride + baby[element]) % prime
        element = multiply(element, giant)
    raise ValueError("no logarithm in the subgroup")


def discrete_log(target):
    """Pohlig-Hellman over the prime factors of 2^32 - 1, each to the first power."""
    x = 0b10
    residues = []
    for prime in ORDER_PRIMES:
        cofactor = ORDER // prime
        residues.append(
            (log_in_subgroup(power(target, cofactor), power(x, cofactor), prime), prime)
        )

    # Combine the residues by the Chinese remainder theorem
    result = 0
    for residue, prime in residues:
        cofactor = ORDER // prime
        result += residue * cofactor * pow(cofactor, -1, prime)
    result %= ORDER
    if power(x, result) != target:
        raise ValueError("logarithm does not check")
    return result


def input_vector(chain, both_positions=True):
    vector = 1 << chain
    if both_positions:
        vector |= 1 << (WIDTH - 1 - chain)
    return vector


def distances(both_positions):
    """Shortest d for chain a at t, chain b at t + d, with b at t, a at t + d also tried."""
    # An error stepped n more times adds x^n times its input word to the signature, so the pair
    # cancels where x^d v_a = v_b, at d = log v_b - log v_a modulo the order of x.
    logs = [discrete_log(input_vector(k, both_positions)) for k in range(CHAINS)]
    table = {}
    for a in range(CHAINS):
        for b in range(a + 1, CHAINS):
            forward = (logs[b] - logs[a]) % ORDER
            backward = (logs[a] - logs[b]) % ORDER
            if forward <= backward:
                table[(a, b)] = (forward, a, b)
            else:
                table[(a, b)] = (backward, b, a)
    return table


def cancels(first, second, distance):
    """Difference of the two errors one step after the second has entered."""
    held = multiply(power(0b10, distance - 1), input_vector(first))
    return step(held, input_vector(second)) == 0


def cancels_stepped(first, second, distance):
    """The same, stepping the register cycle by cycle."""
    state = step(0, input_vector(first))
    for _ in range(distance - 1):
        state = step(state, 0)
    return step(state, input_vector(second)) == 0


def main():
    start = time.time()
    passed = 0
    failed = 0

    def check(ok, what):
        nonlocal passed, failed
        if ok:
            passed += 1
        else:
            failed += 1
            print(f"misr_distance: FAIL: {what}")

    # Check the polynomial
    print("misr_distance: checking x^32 + x^22 + x^2 + x + 1")
    problem = check_primitive()
    check(problem is None, f"not primitive, {problem}")
    if problem:
        print(f"{passed} passed, {failed} failed")
        return 1
    print("misr_distance: primitive, x has order 2^32 - 1")

    # Check the method on a one-position map, whose pairs cancel at d = b - a
    print("misr_distance: checking the method on chain k into bit k only")
    single = distances(both_positions=False)
    for (a, b), (d, first, _) in single.items():
        check(d == b - a and first == a, f"one-position map gives {d} for chains {a} and {b}")

    # Distances of the specified map
    print("misr_distance: computing chain k into bits k and 31 - k")
    table = distances(both_positions=True)
    for (a, b), (d, first, second) in table.items():
        check(d > 0 and cancels(first, second, d), f"chains {a} and {b} do not cancel at {d}")

    # Print the table in millions of cycles, rounded down, one row per chain a
    print()
    print("Shortest cancelling distance in millions of cycles, rounded down, with chain a in rows")
    print("and chain b in columns. A * marks a pair whose error in chain b comes first.")
    print()
    print("a\\b" + "".join(f"{b:>9}" for b in range(1, CHAINS)))
    for a in range(CHAINS - 1):
        cells = []
        for b in range(1, CHAINS):
            if b <= a:
                cells.append(" " * 9)
            else:
                d, first, _ = table[(a, b)]
                cells.append(f"{d // 100_000 / 10:>8.1f}" + ("*" if first == b else " "))
        print(f"{a:>3} " + "".join(cells).rstrip())
    print()

    # List the closest pairs exactly
    print("Closest pairs, in cycles:")
    for d, first, second in sorted(table.values())[:SHOWN]:
        print(f"  chain {first:>2} then chain {second:>2}  {d:>13,}")
    print()

    # Step the closest pair cycle by cycle
    d, first, second = min(table.values())
    print(f"misr_distance: stepping chain {first} then chain {second} over {d:,} cycles")
    check(cancels_stepped(first, second, d), "the closest pair does not cancel when stepped")

    # Report the minimum, and two errors in one chain
    print(f"misr_distance: minimum over chain pairs {d:,} cycles, chain {first} then chain {second}")
    print(f"misr_distance: two errors in one chain cancel only {ORDER:,} cycles apart")
    print(f"misr_distance: done in {time.time() - start:.1f} s")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
