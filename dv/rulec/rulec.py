#!/usr/bin/env python3
# ============================================================================
# rulec.py : rule compiler to dFA generation images
# ============================================================================

import argparse
import json
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import automaton
from image import GenerationImage, ImageError, INLINE_PAIRS, RULES_MAX, WORD_PAIRS, DFAS_MAX, record_words
from pattern import PatternError, compile_rule, sample
from simulator import Engine, LoadedImage

ACTION_CODES = {"report": 0, "drop": 1, "block": 2}
SAMPLE_BYTES_MAX = 31


class RuleError(Exception):
    pass


class Rule:
    def __init__(self, rule_id, action, text):
        self.rule_id = rule_id
        self.action = action
        self.text = text
        try:
            self.anchored, self.node = compile_rule(text)
        except PatternError as error:
            raise RuleError("rule %d: %s" % (rule_id, error))


# ============================================================================
# Rule files
# ============================================================================
def parse_rules(lines, source="rules"):
    rules = []
    seen = set()
    for number, line in enumerate(lines, 1):
        line = line.rstrip("\r\n")
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        parts = line.split(" ", 2)
        if len(parts) != 3 or not parts[2]:
            raise RuleError("%s:%d: expected 'id action expression'" % (source, number))
        identifier, action, text = parts
        if not identifier.isdigit() or int(identifier) >= RULES_MAX:
            raise RuleError("%s:%d: rule id %r outside 0 to %d" % (source, number, identifier, RULES_MAX - 1))
        rule_id = int(identifier)
        if rule_id in seen:
            raise RuleError("%s:%d: duplicate rule id %d" % (source, number, rule_id))
        if action not in ACTION_CODES:
            raise RuleError("%s:%d: unknown action %r" % (source, number, action))
        seen.add(rule_id)
        try:
            rules.append(Rule(rule_id, ACTION_CODES[action], text))
        except RuleError as error:
            raise RuleError("%s:%d: %s" % (source, number, error))
    if not rules:
        raise RuleError("%s: no rules" % source)
    return rules


def read_rules(path):
    with open(path, encoding="latin-1") as handle:
        return parse_rules(handle.readlines(), path)


# ============================================================================
# Compilation
# ============================================================================
class Compiled:
    def __init__(self, rules, dfa_count, base, gen=0):
        if not 1 <= dfa_count <= DFAS_MAX:
            raise RuleError("DFA count %d outside 1 to %d" % (dfa_count, DFAS_MAX))
        self.rules = sorted(rules, key=lambda rule: rule.rule_id)
        self.dfa_count = dfa_count
        self.assignment = {rule.rule_id: rule.rule_id % dfa_count for rule in self.rules}
        self.dfas = []
        for number in range(dfa_count):
            members = [(rule.rule_id, rule.anchored, rule.node) for rule in self.rules
                       if self.assignment[rule.rule_id] == number]
            try:
                self.dfas.append(automaton.build(members))
            except PatternError as error:
                raise RuleError("DFA %d: %s" % (number, error))
        actions = {rule.rule_id: rule.action for rule in self.rules}
        self.image = GenerationImage(self.dfas, actions, base, gen)
        self.words = self.image.dram_words()


def reads_per_byte(compiled, number, skip_self, held, length=16384, seed=1):
    generator = random.Random(seed)
    data = bytes(generator.randrange(256) for _ in range(length))
    engine = Engine(LoadedImage(compiled.words), number, skip_self, held)
    engine.restart()
    engine.reads = 0
    engine.scan(data)
    return engine.reads / length


def summary(compiled):
    dfas = []
    for number, image in enumerate(compiled.image.images):
        pairs = [len(item) for item in image.pairs]
        words = [record_words(count) for count in pairs]
        resume = [len(item) for item in image.resume]
        entries = sum(len(addresses) for addresses in image.entry_addresses)
        dfas.append({
            "dfa": number,
            "rules": sorted(rule_id for rule_id, owner in compiled.assignment.items() if owner == number),
            "states": image.dfa.size,
            "accepting_states": sum(1 for rules in image.dfa.accept if rules),
            "entries": entries,
            "entries_per_group": [len(states) for states in image.entered],
            "region_base": image.region_base,
            "root_set": image.root_set_address,
            "root_entry": image.root_entry,
            "root_pairs": pairs[0],
            "rooted_states": sum(1 for rooted in image.rooted if rooted),
            "mean_pairs": round(sum(pairs) / len(pairs), 2),
            "max_pairs": max(pairs),
            "mean_predecessor_pairs": round(sum(image.predecessor_pairs) / len(pairs), 2),
            "max_predecessor_pairs": max(image.predecessor_pairs),
            "mean_words": round(sum(words) / len(words), 3),
            "max_words": max(words),
            "states_over_inline": sum(1 for count in pairs if count > INLINE_PAIRS),
            "mean_resume_words": round(sum((count + WORD_PAIRS - 1) // WORD_PAIRS for count in resume)
                                       / len(resume), 2),
            "hot_start_bank": image.hot_start,
            "root_successor_entries": image.hot_entries,
            "root_successor_banks": image.hot_banks,
            "reads_per_random_byte": {
                "plain": round(reads_per_byte(compiled, number, False, False), 3),
                "skip_self": round(reads_per_byte(compiled, number, True, False), 3),
                "skip_self_held": round(reads_per_byte(compiled, number, True, True), 3)},
            "entry_addresses": image.entry_addresses,
        })
    return {
        "rules": [{"id": rule.rule_id, "action": rule.action, "anchored": rule.anchored,
                   "dfa": compiled.assignment[rule.rule_id], "expression": rule.text}
                  for rule in compiled.rules],
        "rule_count": compiled.image.rule_count(),
        "base": compiled.image.base,
        "generation_slot": compiled.image.gen,
        "rule_memory_words": compiled.image.words,
        "dram_words": len(compiled.words),
        "dfas": dfas,
    }


# ============================================================================
# Output files
# ============================================================================
def write_lines(path, lines):
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def sample_words(compiled):
    """One matching string per rule for testbench payloads: length in byte 0,
    the string from byte 1, at most 31 bytes."""
    words = []
    for rule in compiled.rules:
        generator = random.Random(rule.rule_id)
        for _ in range(8):
            text = sample(rule.node, generator)
            if len(text) <= SAMPLE_BYTES_MAX:
                words.append(int.from_bytes(bytes([len(text)]) + text, "little"))
                break
    return words or [0]


def write_outputs(compiled, folder):
    os.makedirs(folder, exist_ok=True)
    write_lines(os.path.join(folder, "image.hex"), ["%064x" % word for word in compiled.words])
    for number, image in enumerate(compiled.image.images):
        dfa = image.dfa
        write_lines(os.path.join(folder, "dfa%d_next.hex" % number),
                    ["%04x" % target for row in dfa.next_state for target in row])
        states = []
        matches = []
        for rules in dfa.accept:
            states.append("%08x" % ((1 if rules else 0) << 31 | len(rules) << 16 | len(matches)))
            matches.extend("%03x" % rule_id for rule_id in rules)
        write_lines(os.path.join(folder, "dfa%d_state.hex" % number), states)
        write_lines(os.path.join(folder, "dfa%d_match.hex" % number), matches or ["000"])
        write_lines(os.path.join(folder, "dfa%d_entry.hex" % number),
                    ["%04x" % addresses[0] for addresses in image.entry_addresses])
    actions = {rule.rule_id: rule.action for rule in compiled.rules}
    write_lines(os.path.join(folder, "actions.hex"),
                ["%x" % actions.get(rule_id, 0) for rule_id in range(compiled.image.rule_count())])
    write_lines(os.path.join(folder, "samples.hex"), ["%064x" % word for word in sample_words(compiled)])
    facts = summary(compiled)
    with open(os.path.join(folder, "summary.json"), "w") as handle:
        json.dump(facts, handle, indent=1)
        handle.write("\n")
    return facts


def main():
    arguments = argparse.ArgumentParser(description="Compile a rule file to a dFA generation image.")
    arguments.add_argument("rules", help="rule file")
    arguments.add_argument("--out", required=True, help="output folder")
    arguments.add_argument("--dfas", type=int, default=1, help="number of DFAs, 1 to 4")
    arguments.add_argument("--base", type=int, default=0, help="rule-memory base word, multiple of 64")
    arguments.add_argument("--gen", type=int, default=0, help="generation slot, 0 or 1 (placement only)")
    options = arguments.parse_args()
    try:
        compiled = Compiled(read_rules(options.rules), options.dfas, options.base, options.gen)
        facts = write_outputs(compiled, options.out)
    except (RuleError, ImageError, OSError) as error:
        print("rulec: error: %s" % error, file=sys.stderr)
        return 1
    image = compiled.image
    print("rulec: %d rules, %d DFAs, states %s, %d rule-memory words from %d"
          % (len(compiled.rules), compiled.dfa_count, [dfa.size for dfa in compiled.dfas],
             image.words, image.base))
    for item in facts["dfas"]:
        print("rulec: dfa%d: %d states (%d start-relative), pairs per state mean %.2f max %d, "
              "words per state mean %.3f max %d, expected reads per byte %.3f"
              % (item["dfa"], item["states"], item["rooted_states"], item["mean_pairs"], item["max_pairs"],
                 item["mean_words"], item["max_words"], item["reads_per_random_byte"]["skip_self_held"]))
    return 0


if __name__ == "__main__":
    sys.exit(main())
