#!/usr/bin/env python3
# ============================================================================
# test_rulec.py : rule compiler checks against re and image scans
# ============================================================================

import os
import random
import re
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import rulec
from image import ImageError, record_words
from pattern import PatternError, sample
from simulator import Engine, LoadedImage

CASES = os.path.join(HERE, "..", "tests", "cases", "rules")
ENGINE_OPTIONS = ((False, False), (True, False), (True, True))  # (skip_self, held)


class Checker:
    def __init__(self):
        self.failures = 0
        self.checks = 0

    def expect(self, condition, message):
        self.checks += 1
        if not condition:
            self.failures += 1
            if self.failures <= 20:
                print("MISMATCH: %s" % message)


# ============================================================================
# Independent expectation from re
# ============================================================================
def python_matches(rules, data):
    expected = set()
    for rule in rules:
        body = rule.text[1:] if rule.anchored else rule.text
        compiled = re.compile(b"(?:" + body.encode("latin-1") + b")\\Z", re.S)
        probe = compiled.match if rule.anchored else compiled.search
        for end in range(len(data)):
            if probe(data, 0, end + 1):
                expected.add((end, rule.rule_id))
    return expected


# ============================================================================
# Random rules and inputs
# ============================================================================
ALPHABET = "abcxyz019"


def random_atom(generator, depth):
    choice = generator.random()
    if choice < 0.55:
        return generator.choice(ALPHABET)
    if choice < 0.63:
        return generator.choice(["\\x61", "\\.", "\\-", "\\d", "\\n"])
    if choice < 0.78:
        low, high = sorted(generator.sample("abcxyz", 2))
        negate = "^" if generator.random() < 0.3 else ""
        return "[%s%s-%s%s]" % (negate, low, high, generator.choice(["", "0", "9"]))
    if choice < 0.84:
        return "."
    if depth < 2:
        branches = [random_sequence(generator, depth + 1, 3) for _ in range(generator.randint(1, 3))]
        return "(" + "|".join(branches) + ")"
    return generator.choice(ALPHABET)


def random_sequence(generator, depth, length):
    text = ""
    for _ in range(generator.randint(1, length)):
        atom = random_atom(generator, depth)
        # Groups get no quantifier, because re backtracks exponentially on them
        choice = generator.random() if depth == 0 and not atom.startswith("(") else 1.0
        if choice < 0.1:
            atom += "*"
        elif choice < 0.2:
            atom += "+"
        elif choice < 0.28:
            atom += "?"
        elif choice < 0.34:
            low = generator.randint(0, 3)
            atom += generator.choice(["{%d}" % max(low, 1), "{%d,%d}" % (low, low + generator.randint(0, 3)),
                                      "{%d,}" % low])
        text += atom
    return text


def random_rules(generator, count):
    lines = []
    rule_id = generator.randint(0, 20)
    while len(lines) < count:
        text = random_sequence(generator, 0, 5)
        if generator.random() < 0.2:
            text = "^" + text
        try:
            rulec.parse_rules(["0 report " + text])
        except rulec.RuleError:
            continue
        lines.append("%d %s %s" % (rule_id, generator.choice(["report", "drop", "block"]), text))
        rule_id += generator.randint(1, 5)
    return rulec.parse_rules(lines)


def random_input(generator, rules, length, text):
    symbols = ALPHABET.encode() + b"-.\n"
    if text:
        words = [b"the", b"GET", b"admin", b"hello", b"world", b"Exception", b"\x90\x90", b"evil", b"cmd"]
        parts = []
        size = 0
        while size < length:
            if generator.random() < 0.3:
                part = sample(generator.choice(rules).node, generator)
            else:
                part = generator.choice(words) + generator.choice([b" ", b"/", b"\n", b""])
            parts.append(part)
            size += len(part)
        return b"".join(parts)[:length]
    return bytes(generator.choice(symbols) if generator.random() < 0.9 else generator.randrange(256)
                 for _ in range(length))


# ============================================================================
# Image checks
# ============================================================================
def state_map(compiled, number):
    owner = {}
    for state, addresses in enumerate(compiled.image.images[number].entry_addresses):
        for address in addresses:
            owner[address] = state
    return owner


def decoded_row(engine, owner):
    row = []
    for byte in range(256):
        row.append(owner.get(engine.regions[byte >> 4] + engine.live[byte], -1))
    return row


def check_structure(checker, compiled, name, state_limit):
    loaded = LoadedImage(compiled.words)
    for number, dfa in enumerate(compiled.dfas):
        owner = state_map(compiled, number)
        states = range(dfa.size)
        if dfa.size > state_limit:
            states = sorted(random.Random(number).sample(range(dfa.size), state_limit) + [0])
        engine = Engine(loaded, number)
        engine.restart()
        checker.expect(decoded_row(engine, owner) == dfa.next_state[0], "%s dfa%d root set" % (name, number))
        for state in states:
            for address in compiled.image.images[number].entry_addresses[state]:
                engine.resume(address)
                checker.expect(decoded_row(engine, owner) == dfa.next_state[state],
                               "%s dfa%d resume state %d at %d" % (name, number, state, address))
            engine.resume(compiled.image.images[number].entry_addresses[state][0])
            base = bytes(engine.live)
            seen = set()
            for byte in range(256):
                address = engine.regions[byte >> 4] + base[byte]
                if address in seen:
                    continue
                seen.add(address)
                engine.live[:] = base
                rules = engine.step(byte)
                target = dfa.next_state[state][byte]
                checker.expect(owner.get(address) == target, "%s dfa%d edge %d/%d" % (name, number, state, byte))
                checker.expect(decoded_row(engine, owner) == dfa.next_state[target],
                               "%s dfa%d patch %d->%d" % (name, number, state, target))
                checker.expect(tuple(rules) == dfa.accept[target],
                               "%s dfa%d match list of %d" % (name, number, target))
    for number, image in enumerate(compiled.image.images):
        for state in range(image.dfa.size):
            predecessor = record_words(image.predecessor_pairs[state])
            root = record_words(len(image.resume[state]))
            checker.expect(image.rooted[state] == (root < predecessor),
                           "%s dfa%d state %d stores the longer list" % (name, number, state))
    checker.expect(loaded.actions == [({rule.rule_id: rule.action for rule in compiled.rules}).get(rule_id, 0)
                                      for rule_id in range(loaded.rules)], "%s action table" % name)


def check_scan(checker, compiled, data, generator, name):
    loaded = LoadedImage(compiled.words)
    for number, dfa in enumerate(compiled.dfas):
        owner = state_map(compiled, number)
        for skip_self, held in ENGINE_OPTIONS:
            expected = []
            found = []
            state = 0
            engine = Engine(loaded, number, skip_self, held)
            engine.restart()
            position = 0
            stream_start = 0
            while position < len(data):
                length = generator.randint(1, 64)
                piece = data[position:position + length]
                choice = generator.random()
                if choice < 0.4:
                    saved = engine.state
                    engine = Engine(loaded, number, skip_self, held)
                    engine.resume(saved)
                elif choice < 0.5:
                    engine.restart()
                    state = 0
                    stream_start = position
                checker.expect(owner.get(engine.state) == state, "%s dfa%d state before job" % (name, number))
                for offset, byte in enumerate(piece):
                    state = dfa.next_state[state][byte]
                    for rule_id in dfa.accept[state]:
                        expected.append((position + offset - stream_start, rule_id))
                    for rule_id in engine.step(byte):
                        found.append((position + offset - stream_start, rule_id))
                    checker.expect(owner.get(engine.state) == state,
                                   "%s dfa%d state at %d" % (name, number, position + offset))
                position += len(piece)
            checker.expect(found == expected, "%s dfa%d scan options %s: %d matches, %d expected"
                           % (name, number, (skip_self, held), len(found), len(expected)))


def check_against_python(checker, compiled, data, name):
    expected = python_matches(compiled.rules, data)
    found = set()
    for dfa in compiled.dfas:
        matches, _ = dfa.scan(data)
        found.update(matches)
    checker.expect(found == expected, "%s: DFA %d matches, re %d (missing %s, extra %s)"
                   % (name, len(found), len(expected), sorted(expected - found)[:4], sorted(found - expected)[:4]))
    return len(expected)


# ============================================================================
# Error cases
# ============================================================================
def check_errors(checker):
    refused = [
        ["0 report a*"],
        ["0 report (a|b?)"],
        ["0 report ab(c"],
        ["0 report a{3,2}"],
        ["0 report a**"],
        ["0 report [z-a]"],
        ["0 report \\q"],
        ["0 report a^b"],
        ["0 report a$"],
        ["0 report abc", "0 report def"],
        ["4096 report abc"],
        ["0 alert abc"],
        ["0 report a{256}"],
    ]
    for lines in refused:
        try:
            rulec.parse_rules(lines)
            checker.expect(False, "rule %r accepted" % lines)
        except rulec.RuleError:
            checker.expect(True, "")

    rules = rulec.read_rules(os.path.join(CASES, "region_overflow.rules"))
    try:
        rulec.Compiled(rules, 1, 0)
        checker.expect(False, "region overflow accepted")
    except ImageError as error:
        checker.expect("region limit" in str(error), "region overflow message: %s" % error)

    rules = rulec.read_rules(os.path.join(CASES, "basic.rules"))
    for base in (16384 - 64, 100):
        try:
            rulec.Compiled(rules, 1, base)
            checker.expect(False, "base %d accepted" % base)
        except ImageError as error:
            checker.expect(True, str(error))


# ============================================================================
# Hot placement rotation
# ============================================================================
def check_rotation(checker):
    # The entry that byte 0 leads to from the root is the first hot entry
    # placed, so its bank is the start bank of the DFA's hot placement.
    rules = rulec.read_rules(os.path.join(CASES, "basic.rules"))
    starts = {}
    for gen, base in ((0, 0), (1, 4096)):
        compiled = rulec.Compiled(rules, 4, base, gen)
        loaded = LoadedImage(compiled.words)
        for number in range(4):
            engine = Engine(loaded, number)
            engine.restart()
            bank = (engine.regions[0] + engine.live[0]) % 64
            expected = (16 * number + 8 * gen) % 64
            checker.expect(bank == expected, "gen %d dfa%d: byte 0 from the root reads bank %d, expected %d"
                           % (gen, number, bank, expected))
            starts[(gen, number)] = bank
        check_structure(checker, compiled, "rotation gen %d" % gen, 100)
    checker.expect(len(set(starts.values())) == len(starts),
                   "hot placements share a start bank: %s" % sorted(starts.items()))
    try:
        rulec.Compiled(rules, 1, 0, 2)
        checker.expect(False, "generation slot 2 accepted")
    except ImageError as error:
        checker.expect(True, str(error))


# ============================================================================
# Main
# ============================================================================
def run_set(checker, name, rules, dfa_count, base, generator, inputs, length, state_limit):
    compiled = rulec.Compiled(rules, dfa_count, base)
    check_structure(checker, compiled, name, state_limit)
    matches = 0
    for number in range(inputs):
        data = random_input(generator, compiled.rules, length, number % 2 == 1)
        matches += check_against_python(checker, compiled, data, "%s input %d" % (name, number))
        check_scan(checker, compiled, data, generator, "%s input %d" % (name, number))
    return compiled, matches


def main():
    checker = Checker()
    generator = random.Random(20261220)

    check_errors(checker)
    check_rotation(checker)

    basic = rulec.read_rules(os.path.join(CASES, "basic.rules"))
    for dfa_count, base in ((1, 0), (2, 4096), (4, 64)):
        _, matches = run_set(checker, "basic/%d" % dfa_count, basic, dfa_count, base, generator, 4, 1500, 400)
        checker.expect(matches > 50, "basic/%d: only %d matches in the inputs" % (dfa_count, matches))

    total = 0
    for set_number in range(60):
        rules = random_rules(generator, generator.randint(3, 8))
        dfa_count = generator.randint(1, 4)
        try:
            _, matches = run_set(checker, "random %d" % set_number, rules, dfa_count, 64 * generator.randint(0, 8),
                                 generator, 2, 500, 200)
        except (ImageError, PatternError) as error:
            checker.expect(False, "random %d did not compile: %s" % (set_number, error))
            continue
        total += matches
    checker.expect(total > 500, "random sets: only %d matches" % total)

    throughput = rulec.read_rules(os.path.join(CASES, "throughput.rules"))
    for dfa_count in (1, 4):
        compiled = rulec.Compiled(throughput, dfa_count, 0)
        check_structure(checker, compiled, "throughput/%d" % dfa_count, 150)
        data = random_input(generator, compiled.rules, 3000, True)
        check_scan(checker, compiled, data, generator, "throughput/%d" % dfa_count)
        subset = [rule for rule in compiled.rules if rule.rule_id % 10 == 0]
        found = {match for dfa in compiled.dfas for match in dfa.scan(data)[0] if match[1] % 10 == 0}
        expected = python_matches(subset, data[:1500])
        checker.expect({match for match in found if match[0] < 1500} == expected,
                       "throughput/%d: DFA and re differ" % dfa_count)

    verdict = "PASS" if checker.failures == 0 else "FAIL"
    print("test-rulec: %s (%d checks, %d mismatches)" % (verdict, checker.checks, checker.failures))
    return 0 if checker.failures == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
