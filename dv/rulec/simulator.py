# ============================================================================
# simulator.py : dFA engine model over generation image words
# ============================================================================

from image import (ACTIONS_PER_WORD, DFA_REGION_BITS, DFA_ROOT_ENTRY, DFA_ROOT_SET, ENTRY_ACCEPT,
                   ENTRY_INLINE_LSB, ENTRY_MATCH, ENTRY_MORE, ENTRY_PAIRS, ENTRY_RESUME,
                   ENTRY_RESUME_PTR, ENTRY_ROOT, ENTRY_FULL, FULL_WORDS, FULL_WORD_ENTRIES, GEN_ACTIONS, GEN_BASE, GEN_DFAS, GEN_MAGIC, GEN_RULES,
                   GEN_VERSION, GEN_WORDS, GROUPS, INLINE_PAIRS, MAGIC, MATCH_LAST, MATCH_WORD_ENTRIES,
                   PAIRS_MAX, ROOT_WORD_ENTRIES, ROOT_WORDS, RULES_MAX, RULE_WORDS, VERSION, WORD_PAIRS,
                   extract)


class ImageFault(Exception):
    pass


# ============================================================================
# Generation image as the rule-image DMA sees it
# ============================================================================
class LoadedImage:
    def __init__(self, words):
        header = words[0]
        if extract(header, GEN_MAGIC) != MAGIC:
            raise ImageFault("bad magic")
        if extract(header, GEN_VERSION) != VERSION:
            raise ImageFault("bad version")
        self.dfa_count = extract(header, GEN_DFAS)
        self.rules = extract(header, GEN_RULES)
        self.base = extract(header, GEN_BASE)
        self.words = extract(header, GEN_WORDS)
        action_words = extract(header, GEN_ACTIONS)
        if not 1 <= self.dfa_count <= 4 or self.rules > RULES_MAX:
            raise ImageFault("bad header counts")
        if self.base % 64 or self.base + self.words > RULE_WORDS:
            raise ImageFault("image outside the rule memory")
        if action_words != (self.rules + ACTIONS_PER_WORD - 1) // ACTIONS_PER_WORD:
            raise ImageFault("action word count does not match the rule count")
        if len(words) != 1 + self.dfa_count + action_words + self.words:
            raise ImageFault("image length %d does not match its header" % len(words))

        self.headers = []
        for number in range(self.dfa_count):
            value = words[1 + number]
            regions = [extract(value, (group * DFA_REGION_BITS, DFA_REGION_BITS)) for group in range(GROUPS)]
            if any(base % 64 for base in regions):
                raise ImageFault("DFA %d: region base not a multiple of 64" % number)
            self.headers.append((regions, extract(value, DFA_ROOT_SET), extract(value, DFA_ROOT_ENTRY)))
        start = 1 + self.dfa_count
        self.actions = []
        for rule_id in range(self.rules):
            word = words[start + rule_id // ACTIONS_PER_WORD]
            self.actions.append((word >> (4 * (rule_id % ACTIONS_PER_WORD))) & 0xF)
        start += action_words
        self.memory = {self.base + offset: words[start + offset] for offset in range(self.words)}


# ============================================================================
# One engine context scanning one DFA
# ============================================================================
class Engine:
    """The start row of the DFA is loaded with the image, as the engines'
    root stores are, so a restart and a ROOT entry read no rule-memory word.
    Options: skip_self skips the pairs of an entry whose resume pointer (the
    state identity) equals the current one; held reuses the entry word last
    read when the lookup names it again, without a rule-memory read."""

    def __init__(self, loaded, number, skip_self=False, held=False):
        self.memory = loaded.memory
        self.regions, self.root_set, self.root_entry = loaded.headers[number]
        self.reads = 0
        self.live = bytearray(256)
        self.state = None
        self.identity = None
        self.skip_self = skip_self
        self.held = held and skip_self
        self.held_entry = None
        self.load_root()
        self.root_row = bytes(self.live)
        self.reads = 0

    def read(self, address):
        if address not in self.memory:
            raise ImageFault("read outside the image at %d" % address)
        self.reads += 1
        return self.memory[address]

    def load_root(self):
        for word_number in range(ROOT_WORDS):
            word = self.read(self.root_set + word_number)
            for slot in range(ROOT_WORD_ENTRIES):
                self.live[word_number * ROOT_WORD_ENTRIES + slot] = (word >> (8 * slot)) & 0xFF

    def apply_words(self, pointer, count):
        for number in range(count):
            if number % WORD_PAIRS == 0:
                word = self.read(pointer + number // WORD_PAIRS)
            pair = (word >> (16 * (number % WORD_PAIRS))) & 0xFFFF
            self.live[pair >> 8] = pair & 0xFF

    def restart(self):
        self.live[:] = self.root_row
        self.state = self.root_entry
        self.identity = self.root_entry
        self.held_entry = None

    def resume(self, address):
        self.live[:] = self.root_row
        entry = self.read(address)
        self.held_entry = entry
        count = extract(entry, ENTRY_RESUME)
        if count > PAIRS_MAX:
            raise ImageFault("resume count %d" % count)
        if count:
            self.apply_words(extract(entry, ENTRY_RESUME_PTR), count)
        self.state = address
        self.identity = extract(entry, ENTRY_RESUME_PTR)

    def match_list(self, pointer):
        rules = []
        for number in range(RULES_MAX):
            if number % MATCH_WORD_ENTRIES == 0:
                word = self.read(pointer + number // MATCH_WORD_ENTRIES)
            entry = (word >> (16 * (number % MATCH_WORD_ENTRIES))) & 0xFFFF
            rules.append(entry & 0xFFF)
            if entry >> MATCH_LAST & 1:
                return rules
        raise ImageFault("match list at %d has no last entry" % pointer)

    def step(self, byte):
        address = self.regions[byte >> 4] + self.live[byte]
        if self.held and self.held_entry is not None and address == self.state:
            entry = self.held_entry
        else:
            entry = self.read(address)
        count = extract(entry, ENTRY_PAIRS)
        if count > PAIRS_MAX:
            raise ImageFault("pair count %d at %d" % (count, address))
        identity = extract(entry, ENTRY_RESUME_PTR)
        if not (self.skip_self and identity == self.identity):
            if entry >> ENTRY_FULL & 1:
                if count != PAIRS_MAX:
                    raise ImageFault("full record at %d with %d pairs" % (address, count))
                pointer = extract(entry, ENTRY_MORE)
                for word_number in range(FULL_WORDS):
                    word = self.read(pointer + word_number)
                    for slot in range(FULL_WORD_ENTRIES):
                        self.live[word_number * FULL_WORD_ENTRIES + slot] = (word >> (8 * slot)) & 0xFF
                count = 0
            elif entry >> ENTRY_ROOT & 1:
                self.live[:] = self.root_row
            for slot in range(min(count, INLINE_PAIRS)):
                pair = (entry >> (ENTRY_INLINE_LSB + 16 * slot)) & 0xFFFF
                self.live[pair >> 8] = pair & 0xFF
            if count > INLINE_PAIRS:
                self.apply_words(extract(entry, ENTRY_MORE), count - INLINE_PAIRS)
        self.state = address
        self.identity = identity
        self.held_entry = entry
        if entry >> ENTRY_ACCEPT & 1:
            return self.match_list(extract(entry, ENTRY_MATCH))
        return []

    def scan(self, data, first_offset=0):
        matches = []
        for offset, byte in enumerate(data):
            for rule_id in self.step(byte):
                matches.append((first_offset + offset, rule_id))
        return matches
