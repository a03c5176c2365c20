#!/usr/bin/env python3
# Run-length packet checker

import argparse
import random
import sys
import zlib

TYPE_SHIFT = 2
TYPE_ERROR = 12
TYPE_RLSHIFT = 14

CODE_HEADER = 1
CODE_CRC = 2
CODE_LENGTH = 3
CODE_CUT = 5
CODE_ENCODING = 6

LITERAL = 0
REPEAT = 1
MAX_GROUPS = 8
MAX_DISTANCE = 32
MAX_COUNT = 1 << 16
MAX_LENGTH = 0xFFFF
ROOT_SOURCE = 0xFF


def header_check(kind, aux, length):
    """CRC-8, polynomial x^8 + x^2 + x + 1, over {type, aux, length} from the top bit down."""
    bits = (kind << 20) | (aux << 16) | length
    check = 0
    for position in range(23, -1, -1):
        feedback = ((check >> 7) ^ (bits >> position)) & 1
        check = (check << 1) & 0xFF
        if feedback:
            check ^= 0x07
    return check


def make_header(kind, aux, length):
    return (kind << 28) | (header_check(kind, aux, length) << 20) | (aux << 16) | length


def packet_crc(words):
    return zlib.crc32(b''.join(word.to_bytes(4, 'little') for word in words))


def close_packet(words):
    return words + [packet_crc(words)]


def control_word(operation, count, distance=1, reserved=0):
    return (operation << 30) | (reserved << 21) | ((distance - 1) << 16) | (count - 1)


def error_response(code, data, errors):
    source = ((errors & 0xFFFF) << 16) | (code << 8) | ROOT_SOURCE
    return close_packet([make_header(TYPE_ERROR, 0, 2), source, data])


class Expansion:
    """What one RLSHIFT gives: the words that reach the endpoints, its code and its fault."""

    def __init__(self):
        self.words = []
        self.code = None
        self.fault = None
        self.shift = None
        self.error_data = None
        self.tokens = []


def expand(sent, cut=False):
    """Decode an RLSHIFT as sent, header first, ending with its CRC word unless cut."""
    result = Expansion()
    header = sent[0]
    kind = header >> 28
    aux = (header >> 16) & 0xF
    length = header & 0xFFFF

    # Reject a header whose check fails
    if (header >> 20) & 0xFF != header_check(kind, aux, length):
        result.code = CODE_HEADER
        result.fault = 'header check'
        result.error_data = (header & 0xFFFFFF00) | CODE_HEADER
        return result
    if kind != TYPE_RLSHIFT:
        raise ValueError(f'type {kind} is not RLSHIFT')

    # Split payload and CRC word
    if cut:
        payload = sent[1:]
        crc_good = None
        if len(payload) > length:
            raise ValueError(f'{len(payload)} payload words before the cut, length {length}')
    else:
        payload = sent[1:-1]
        if len(payload) != length:
            raise ValueError(f'{len(payload)} payload words, length {length}')
        crc_good = packet_crc(sent[:-1]) == sent[-1]

    groups = aux
    length_fault = None
    encoding_fault = None
    words = []
    descriptors = []
    body = []
    total = None

    # Check the length rule of the header
    if not 1 <= groups <= MAX_GROUPS:
        length_fault = f'G = {groups}'
    elif length < 1 + 2 * groups:
        length_fault = f'length {length} below 1 + 2G'
    else:
        words.append(header)

    # Check word 0
    if length_fault is None and payload:
        word0 = payload[0]
        total = word0 & 0xFFFF
        if total < 2 * groups:
            length_fault = f'E = {total} below 2G'
        elif word0 >> 16:
            encoding_fault = 'reserved bit of word 0'

    # Pass the descriptors and expand the tokens
    if length_fault is None and encoding_fault is None and payload:
        descriptors = payload[1:1 + 2 * groups]
        words += descriptors
        target = total - 2 * groups
        index = 1 + 2 * groups
        while index < len(payload) and encoding_fault is None:
            control = payload[index]
            index += 1
            operation = control >> 30
            reserved = (control >> 21) & 0x1FF
            distance_bits = (control >> 16) & 0x1F
            distance = distance_bits + 1
            count = (control & 0xFFFF) + 1
            missing = target - len(body)
            result.tokens.append((operation, distance, count))
            if operation > REPEAT:
                encoding_fault = f'operation {operation}'
            elif reserved:
                encoding_fault = 'reserved bit of a control word'
            elif operation == LITERAL and distance_bits:
                encoding_fault = 'LITERAL with distance bits'
            elif operation == REPEAT and distance > len(body):
                encoding_fault = f'distance {distance} beyond {len(body)} body words'
            elif operation == LITERAL:
                arrived = payload[index:index + count]
                index += len(arrived)
                body += arrived[:missing]
                if count > missing:
                    encoding_fault = f'LITERAL of {count} with {missing} words missing'
                elif len(arrived) < count:
                    encoding_fault = 'payload ends inside a LITERAL'
            else:
                for _ in range(min(count, missing)):
                    body.append(body[-distance])
                if count > missing:
                    encoding_fault = f'REPEAT of {count} with {missing} words missing'
        if encoding_fault is None and len(body) < target:
            encoding_fault = f'payload ends after {len(body)} of {target} body words'
        words += body
        if encoding_fault is None and not cut:
            result.shift = close_packet([make_header(TYPE_SHIFT, groups, total)] + descriptors + body)

    # Choose the code in the order cut, CRC, length, encoding
    if cut:
        result.code = CODE_CUT
        result.fault = 'cut'
    elif not crc_good:
        result.code = CODE_CRC
        result.fault = 'CRC'
    elif length_fault:
        result.code = CODE_LENGTH
        result.fault = length_fault
    elif encoding_fault:
        result.code = CODE_ENCODING
        result.fault = encoding_fault
    if result.code is not None:
        result.shift = None
        result.error_data = header
    result.words = words
    return result


def parse_words(fields):
    return [int(field.replace('_', ''), 16) for field in fields]


def format_words(words):
    return ' '.join(f'{word:08X}' for word in words)


def check_line(text):
    """Check one line and return a list of mismatches."""
    sent_text, expected_text = (part.split() for part in text.split('=', 1))
    cut = bool(sent_text) and sent_text[-1] == 'cut'
    if cut:
        sent_text = sent_text[:-1]
    result = expand(parse_words(sent_text), cut)
    problems = []

    # Compare a good packet with its plain SHIFT packet
    if expected_text[0] != 'error':
        shift = parse_words(expected_text)
        header = shift[0]
        if (header >> 20) & 0xFF != header_check(header >> 28, (header >> 16) & 0xF, header & 0xFFFF):
            problems.append(f'SHIFT header {header:08X} fails its check')
        if header >> 28 != TYPE_SHIFT or header & 0xFFFF != len(shift) - 2:
            problems.append(f'SHIFT header {header:08X} does not frame the packet')
        if packet_crc(shift[:-1]) != shift[-1]:
            problems.append(f'SHIFT CRC {shift[-1]:08X}, zlib gives {packet_crc(shift[:-1]):08X}')
        if result.code is not None:
            problems.append(f'code {result.code} ({result.fault}) for a packet that should be good')
        elif result.shift != shift:
            problems.append('expands to ' + format_words(result.shift))
        return problems, result

    # Compare a faulty packet with its code and endpoint words
    if ':' in expected_text:
        split = expected_text.index(':')
        code, endpoint = int(expected_text[1]), parse_words(expected_text[split + 1:])
    else:
        code, endpoint = int(expected_text[1]), None
    if result.code != code:
        problems.append(f'code {result.code} ({result.fault}), expected {code}')
    if endpoint is not None and endpoint != result.words:
        problems.append('endpoints receive ' + (format_words(result.words) or 'nothing'))
    return problems, result


def fault_name(fault):
    if fault.endswith('with 0 words missing'):
        return 'token behind the last body word'
    for prefix, name in FAULT_NAMES:
        if fault.startswith(prefix):
            return name
    return fault


FAULT_NAMES = [('reserved bit of word 0', 'word 0 reserved bit'),
               ('operation', 'operation 2 or 3'),
               ('reserved bit of a control word', 'control word reserved bit'),
               ('LITERAL with distance bits', 'LITERAL with distance bits'),
               ('distance', 'distance beyond the body'),
               ('LITERAL of', 'LITERAL past the body'),
               ('REPEAT of', 'REPEAT past the body'),
               ('payload ends inside', 'CRC word inside a LITERAL'),
               ('payload ends after', 'CRC word before the body is complete')]


def cover_points(result):
    """The cover points that one checked packet hits."""
    if result is None:
        return []
    if result.code is not None:
        points = [f'code {result.code}']
        if result.code == CODE_ENCODING:
            points.append('encoding: ' + fault_name(result.fault))
        points += [f'count {MAX_COUNT}' for _, _, count in result.tokens if count == MAX_COUNT]
        return points
    points = ['good', 'good, empty body'] if not result.tokens else ['good']
    for operation, distance, count in result.tokens:
        if operation == LITERAL:
            points.append('LITERAL')
            continue
        if distance in (1, 2, 3, 31, 32):
            points.append(f'REPEAT distance {distance}')
            if count == 1:
                points.append(f'REPEAT distance {distance}, count 1')
            elif count == distance:
                points.append(f'REPEAT distance {distance}, count = distance')
            elif count > distance:
                points.append(f'REPEAT distance {distance}, count > distance')
        if count == MAX_LENGTH - 3:
            points.append('REPEAT to 65,533 body words')
    return points


REQUIRED_POINTS = (['good', 'good, empty body', 'LITERAL', 'REPEAT to 65,533 body words', f'count {MAX_COUNT}'] +
                   [f'REPEAT distance {distance}{suffix}' for distance in (1, 2, 3, 31, 32)
                    for suffix in ('', ', count 1', ', count > distance')] +
                   [f'REPEAT distance {distance}, count = distance' for distance in (2, 3, 31, 32)] +
                   [f'code {code}' for code in (CODE_HEADER, CODE_CRC, CODE_LENGTH, CODE_CUT, CODE_ENCODING)] +
                   ['encoding: ' + name for _, name in FAULT_NAMES] +
                   ['encoding: token behind the last body word'])


def check_file(path, verbose, cover):
    passed = failed = errors = 0
    with open(path) as stream:
        lines = [(number, line.split('#', 1)[0].strip()) for number, line in enumerate(stream, 1)]
    lines = [(number, line) for number, line in lines if line]
    print(f'[rl_check] {path}: {len(lines)} packets')
    for position, (number, line) in enumerate(lines, 1):
        try:
            problems, result = check_line(line)
        except (ValueError, IndexError) as error:
            problems, result = [f'unreadable line: {error}'], None
        for point in cover_points(result):
            cover[point] = cover.get(point, 0) + 1
        if result is not None and result.code is not None:
            errors += 1
            if verbose:
                response = error_response(result.code, result.error_data, errors)
                print(f'  line {number}: ERROR {format_words(response)}')
        if problems:
            failed += 1
            print(f'  FAIL line {number}: ' + '; '.join(problems))
        else:
            passed += 1
            if verbose:
                outcome = 'good' if result.code is None else f'code {result.code}, {result.fault}'
                print(f'  line {number}: {outcome}, {len(result.words)} words to the endpoints')
        if position % 500 == 0:
            print(f'  {position} of {len(lines)} checked, {failed} failed')
    return passed, failed


class Plan:
    """A good RLSHIFT built token by token, with the body each token adds."""

    def __init__(self, rng, groups, descriptors):
        self.rng = rng
        self.groups = groups
        self.descriptors = descriptors
        self.tokens = []
        self.body = []

    def literal(self, count):
        words = [self.rng.getrandbits(32) for _ in range(count)]
        self.tokens.append(([control_word(LITERAL, count)] + words, words))
        self.body += words

    def repeat(self, distance, count):
        unit = self.body[-distance:]
        words = [unit[step % distance] for step in range(count)]
        self.tokens.append(([control_word(REPEAT, count, distance)], words))
        self.body += words

    def total(self):
        return 2 * self.groups + len(self.body)

    def sent(self, token_words=None):
        tokens = token_words if token_words is not None else [word for token, _ in self.tokens for word in token]
        payload = [self.total()] + self.descriptors + tokens
        header = make_header(TYPE_RLSHIFT, self.groups, len(payload))
        return close_packet([header] + payload)

    def shift(self):
        return close_packet([make_header(TYPE_SHIFT, self.groups, self.total())] + self.descriptors + self.body)


def random_descriptors(rng, groups):
    words = []
    for _ in range(groups):
        words.append((rng.randrange(1 << 16) << 16) | (rng.randrange(1, 256) << 8) |
                     (rng.randrange(4) << 6) | rng.randrange(16))
        words.append(rng.randrange(1 << 16))
    return words


def random_plan(rng, distances, counts, tokens):
    """A plan whose REPEATs use the given distances and counts, each behind enough body."""
    groups = rng.randint(1, MAX_GROUPS)
    plan = Plan(rng, groups, random_descriptors(rng, groups))
    plan.literal(rng.randint(1, 4))
    for _ in range(tokens):
        if rng.random() < 0.3:
            plan.literal(rng.choice([1, 1, 2, 3, 5, 8]))
            continue
        distance = rng.choice(distances)
        if len(plan.body) < distance:
            plan.literal(distance - len(plan.body))
        plan.repeat(distance, max(1, rng.choice(counts(distance))))
    return plan


def encode_greedy(body):
    """Independent encoder: the longest REPEAT run at each word, the nearest distance on a tie."""
    tokens = []
    literal = []
    position = 0
    while position < len(body):
        best_count, best_distance = 0, 0
        for distance in range(1, min(MAX_DISTANCE, position) + 1):
            count = 0
            while (position + count < len(body) and count < MAX_COUNT and
                   body[position + count] == body[position + count - distance]):
                count += 1
            if count > best_count:
                best_count, best_distance = count, distance
        if best_count >= 2:
            if literal:
                tokens += [control_word(LITERAL, len(literal))] + literal
                literal = []
            tokens.append(control_word(REPEAT, best_count, best_distance))
            position += best_count
        else:
            literal.append(body[position])
            position += 1
    if literal:
        tokens += [control_word(LITERAL, len(literal))] + literal
    return tokens


def good_cases(rng, count):
    cases = []

    # Plan distances 1, 2, 3, 31 and 32 with counts 1, the distance and above it
    special = [1, 2, 3, 31, 32]
    for _ in range(count // 2):
        plan = random_plan(rng, special, lambda d: [1, d, d + 1, d + rng.randint(2, 40), 2 * d + 3],
                           rng.randint(1, 8))
        cases.append((plan.sent(), plan.shift(), 'plan'))

    # Encode random bodies with runs, frames and zero fill
    for _ in range(count - count // 2):
        groups = rng.randint(1, MAX_GROUPS)
        descriptors = random_descriptors(rng, groups)
        frame = [rng.getrandbits(32) for _ in range(rng.randint(1, MAX_DISTANCE))]
        body = []
        for _ in range(rng.randint(0, 12)):
            choice = rng.random()
            if choice < 0.3:
                body += [0] * rng.randint(1, 80)
            elif choice < 0.6:
                body += frame * rng.randint(1, 4)
            else:
                body += [rng.getrandbits(32) for _ in range(rng.randint(1, 6))]
        total = 2 * groups + len(body)
        payload = [total] + descriptors + encode_greedy(body)
        sent = close_packet([make_header(TYPE_RLSHIFT, groups, len(payload))] + payload)
        shift = close_packet([make_header(TYPE_SHIFT, groups, total)] + descriptors + body)
        cases.append((sent, shift, 'encoded'))

    # Fill the largest body, 65,533 words, with one REPEAT
    plan = Plan(rng, 1, random_descriptors(rng, 1))
    plan.literal(1)
    plan.repeat(1, MAX_LENGTH - 3)
    cases.append((plan.sent(), plan.shift(), 'largest body'))

    # Send an empty body with no token
    plan = Plan(rng, rng.randint(1, MAX_GROUPS), None)
    plan.descriptors = random_descriptors(rng, plan.groups)
    cases.append((plan.sent(), plan.shift(), 'empty body'))
    return cases


def with_header(sent, groups=None, length=None):
    header = sent[0]
    groups = (header >> 16) & 0xF if groups is None else groups
    length = header & 0xFFFF if length is None else length
    return close_packet([make_header(TYPE_RLSHIFT, groups, length)] + sent[1:-1])


def rebuild(plan, payload_tail, word0=None, groups=None):
    groups = plan.groups if groups is None else groups
    payload = [plan.total() if word0 is None else word0] + plan.descriptors + payload_tail
    return close_packet([make_header(TYPE_RLSHIFT, groups, len(payload))] + payload)


def fault_cases(rng, count):
    """Each fault with the code and the endpoint words that the fault table gives."""
    cases = []
    kinds = ['groups', 'short_length', 'small_e', 'word0', 'operation', 'reserved', 'literal_distance',
             'far_distance', 'over_repeat', 'over_literal', 'extra_token', 'early_crc', 'early_crc_literal',
             'count_65536', 'bad_crc', 'header_check', 'cut']
    for number in range(count):
        kind = kinds[number % len(kinds)]
        plan = random_plan(rng, [1, 2, 3, 31, 32], lambda d: [1, d, d + 5], rng.randint(2, 6))
        header = plan.sent()[0]
        start = [header] + plan.descriptors
        split = 1 if kind == 'far_distance' else rng.randrange(1, len(plan.tokens))
        ahead = [word for token, _ in plan.tokens[:split] for word in token]
        ahead_body = [word for _, body in plan.tokens[:split] for word in body]
        token = plan.tokens[split][0]
        behind = [word for token, _ in plan.tokens[split + 1:] for word in token]

        if kind == 'groups':
            groups = rng.choice([0] + list(range(MAX_GROUPS + 1, 16)))
            sent = with_header(plan.sent(), groups=groups)
            cases.append((sent, CODE_LENGTH, [], kind))
        elif kind == 'short_length':
            payload = [plan.total()] + plan.descriptors[:rng.randrange(2 * plan.groups)]
            sent = close_packet([make_header(TYPE_RLSHIFT, plan.groups, len(payload))] + payload)
            cases.append((sent, CODE_LENGTH, [], kind))
        elif kind == 'small_e':
            sent = rebuild(plan, ahead + token + behind, word0=rng.randrange(2 * plan.groups))
            cases.append((sent, CODE_LENGTH, [sent[0]], kind))
        elif kind == 'word0':
            word0 = plan.total() | (1 << rng.randint(16, 31))
            sent = rebuild(plan, ahead + token + behind, word0=word0)
            cases.append((sent, CODE_ENCODING, [sent[0]], kind))
        elif kind in ('operation', 'reserved', 'literal_distance', 'far_distance'):
            control = token[0]
            if kind == 'operation':
                control = (control & 0x3FFFFFFF) | (rng.choice([2, 3]) << 30)
            elif kind == 'reserved':
                control |= 1 << rng.randint(21, 29)
            elif kind == 'literal_distance':
                control = control_word(LITERAL, (control & 0xFFFF) + 1, rng.randint(2, 32))
            else:
                control = control_word(REPEAT, (control & 0xFFFF) + 1, len(ahead_body) + 1)
            sent = rebuild(plan, ahead + [control] + token[1:] + behind)
            cases.append((sent, CODE_ENCODING, [sent[0]] + plan.descriptors + ahead_body, kind))
        elif kind == 'over_repeat':
            # Replace the last token with a REPEAT of distance 1 that runs past the body
            last = sum(len(body) for _, body in plan.tokens[:-1])
            head = [word for token, _ in plan.tokens[:-1] for word in token]
            missing = plan.total() - 2 * plan.groups - last
            control = control_word(REPEAT, missing + rng.randint(1, 50), 1)
            body = [word for _, body in plan.tokens[:-1] for word in body]
            sent = rebuild(plan, head + [control])
            cases.append((sent, CODE_ENCODING, start + body + [body[-1]] * missing, kind))
        elif kind == 'over_literal':
            last_body = plan.tokens[-1][1]
            head = [word for token, _ in plan.tokens[:-1] for word in token]
            body = [word for _, body in plan.tokens[:-1] for word in body]
            extra = [rng.getrandbits(32) for _ in range(rng.randint(1, 4))]
            words = [rng.getrandbits(32) for _ in range(len(last_body))] + extra
            sent = rebuild(plan, head + [control_word(LITERAL, len(words))] + words)
            cases.append((sent, CODE_ENCODING, start + body + words[:len(last_body)], kind))
        elif kind == 'extra_token':
            extra = rng.choice([[control_word(REPEAT, 1, 1)], [control_word(LITERAL, 1), 5]])
            sent = rebuild(plan, ahead + token + behind + extra)
            cases.append((sent, CODE_ENCODING, start + plan.body, kind))
        elif kind == 'early_crc':
            sent = rebuild(plan, ahead)
            cases.append((sent, CODE_ENCODING, start + ahead_body, kind))
        elif kind == 'early_crc_literal':
            plan.literal(rng.randint(2, 6))
            last_token, last_body = plan.tokens[-1]
            head = [word for token, _ in plan.tokens[:-1] for word in token]
            body = [word for _, body in plan.tokens[:-1] for word in body]
            keep = rng.randrange(len(last_body))
            sent = rebuild(plan, head + last_token[:1 + keep])
            cases.append((sent, CODE_ENCODING, start + body + last_body[:keep], kind))
        elif kind == 'count_65536':
            sent = rebuild(plan, ahead + [control_word(REPEAT, MAX_COUNT, 1)])
            missing = plan.total() - 2 * plan.groups - len(ahead_body)
            cases.append((sent, CODE_ENCODING, start + ahead_body + [ahead_body[-1]] * missing, kind))
        elif kind == 'bad_crc':
            # Flip one bit of word 0 under the old CRC word
            sent = plan.sent()
            bit = rng.randrange(32)
            sent[1] ^= 1 << bit
            total = sent[1] & 0xFFFF
            if total < 2 * plan.groups or sent[1] >> 16:
                endpoint = [header]
            else:
                endpoint = start + plan.body[:total - 2 * plan.groups]
            cases.append((sent, CODE_CRC, endpoint, kind))
        elif kind == 'header_check':
            sent = plan.sent()
            sent[0] ^= 1 << rng.randrange(24)
            cases.append((sent, CODE_HEADER, [], kind))
        else:
            # Cut after a random word of the payload
            payload = plan.sent()[1:-1]
            keep = rng.randrange(len(payload) + 1)
            sent = [header] + payload[:keep]
            cases.append((sent, CODE_CUT, cut_words(plan, keep), kind))

        # Name the header as sent, whose length the fault may have changed
        sent, code, endpoint, kind = cases[-1]
        if endpoint and code != CODE_HEADER:
            endpoint[0] = sent[0]
    return cases


def cut_words(plan, keep):
    """Endpoint words of a plan cut after keep payload words, from the Where requests meet rows."""
    words = [plan.sent()[0]]
    if keep <= 1:
        return words
    words += plan.descriptors[:keep - 1]
    position = 1 + 2 * plan.groups
    for token, body in plan.tokens:
        if position >= keep:
            break
        arrived = keep - position
        if len(token) == 1:
            words += body
        else:
            words += body[:arrived - 1]
        position += len(token)
    return words


def write_random(path, seed, count):
    rng = random.Random(seed)
    good = good_cases(rng, count // 2)
    faults = fault_cases(rng, count - len(good))
    with open(path, 'w') as stream:
        stream.write(f'# random RLSHIFT packets, seed {seed}\n')
        for sent, shift, kind in good:
            stream.write(f'# {kind}\n{format_words(sent)} = {format_words(shift)}\n')
        for sent, code, endpoint, kind in faults:
            text = format_words(sent) + (' cut' if code == CODE_CUT else '')
            expected = f'error {code}'
            if endpoint is not None:
                expected += ' : ' + format_words(endpoint)
            stream.write(f'# {kind}\n{text} = {expected}\n')
    print(f'[rl_check] wrote {len(good)} good and {len(faults)} faulty packets to {path}, seed {seed}')


def check_example():
    """The header check example of the specification."""
    problems = []
    if make_header(1, 0, 2) != 0x1AC0_0002:
        problems.append(f'CFG header {make_header(1, 0, 2):08X}, specification 1AC00002')
    return problems


def main():
    parser = argparse.ArgumentParser(description='Check RLSHIFT packets against their expansion.')
    parser.add_argument('files', nargs='*', help='files of packets, one RLSHIFT per line')
    parser.add_argument('--random', type=int, metavar='N', help='write N random packets and check them')
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--out', default='rl_random.txt', help='file for the random packets')
    parser.add_argument('--verbose', action='store_true')
    args = parser.parse_args()

    passed = failed = 0
    for problem in check_example():
        print(f'  FAIL {problem}')
        failed += 1
    paths = list(args.files)
    if args.random:
        write_random(args.out, args.seed, args.random)
        paths.append(args.out)
    if not paths:
        print('[rl_check] no packets given')
        failed += 1
    cover = {}
    for path in paths:
        file_passed, file_failed = check_file(path, args.verbose, cover)
        passed += file_passed
        failed += file_failed

    # Report the cover points, all of which the random packets must hit
    for point in sorted(cover):
        print(f'  cover {point}: {cover[point]}')
    if args.random:
        for point in REQUIRED_POINTS:
            if point not in cover:
                print(f'  FAIL cover point {point} not hit')
                failed += 1
    print(f'{passed} passed, {failed} failed')
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
