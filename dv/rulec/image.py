# ============================================================================
# image.py : dFA image layout with char-state compression
# ============================================================================

# ============================================================================
# Layout constants (el_img_defs.vh)
# ============================================================================
WORD_BITS          = 256
RULE_WORDS         = 16384
BANKS              = 64
GROUPS             = 16
REGION_ENTRIES     = 256
INLINE_PAIRS       = 12
WORD_PAIRS         = 16
PAIRS_MAX          = 256
ROOT_WORDS         = 8
ROOT_WORD_ENTRIES  = 32
MATCH_WORD_ENTRIES = 16
RULES_MAX          = 4096
DFAS_MAX           = 4
GENERATIONS        = 2
ACTIONS_PER_WORD   = 64

# Hot placement start bank: 16 banks per DFA number, 8 per generation slot
HOT_DFA_STRIDE     = BANKS // DFAS_MAX
HOT_GEN_STRIDE     = HOT_DFA_STRIDE // GENERATIONS

ENTRY_ACCEPT       = 0
ENTRY_PAIRS        = (1, 9)
ENTRY_MATCH        = (10, 14)
ENTRY_MORE         = (24, 14)
ENTRY_RESUME_PTR   = (38, 14)
ENTRY_RESUME       = (52, 9)
ENTRY_ROOT         = 61
ENTRY_FULL         = 62
FULL_WORDS         = 8
FULL_WORD_ENTRIES  = 32
ENTRY_INLINE_LSB   = 64

MATCH_LAST         = 15
MATCH_RULE_BITS    = 12

MAGIC              = 0x454C5249
VERSION            = 1
GEN_MAGIC          = (0, 32)
GEN_VERSION        = (32, 8)
GEN_DFAS           = (40, 3)
GEN_RULES          = (48, 13)
GEN_BASE           = (64, 14)
GEN_WORDS          = (80, 15)
GEN_ACTIONS        = (96, 7)

DFA_REGION_BITS    = 14
DFA_ROOT_SET       = (224, 14)
DFA_ROOT_ENTRY     = (238, 14)


class ImageError(Exception):
    pass


def field(value, position):
    lsb, width = position
    if value < 0 or value >> width:
        raise ImageError("value %d does not fit a %d-bit field" % (value, width))
    return value << lsb


def extract(word, position):
    lsb, width = position
    return (word >> lsb) & ((1 << width) - 1)


def words_for(count, per_word):
    return (count + per_word - 1) // per_word


def record_words(pairs):
    """Rule-memory words of a record of this many pairs: entry plus overflow.
    A list of all 256 characters is a full record: the entry and 8 words of
    32 indices in character order."""
    if pairs == PAIRS_MAX:
        return 1 + FULL_WORDS
    return 1 + (words_for(pairs - INLINE_PAIRS, WORD_PAIRS) if pairs > INLINE_PAIRS else 0)


def pack_pairs(pairs):
    word = 0
    for slot, (character, index) in enumerate(pairs):
        word |= (character << 8 | index) << (16 * slot)
    return word


# ============================================================================
# Word allocator
# ============================================================================
class Allocator:
    """Regions first, aligned to 64 words; lists fill the holes, then the end."""

    def __init__(self):
        self.used = bytearray()
        self.holes = []

    def region(self, words):
        start = len(self.used)
        self.used.extend(bytes(words))
        return start

    def mark(self, address):
        self.used[address] = 1

    def close_regions(self):
        start = None
        for address, used in enumerate(self.used):
            if not used and start is None:
                start = address
            elif used and start is not None:
                self.holes.append([start, address - start])
                start = None
        if start is not None:
            self.holes.append([start, len(self.used) - start])

    def run(self, length):
        for hole in self.holes:
            if hole[1] >= length:
                start = hole[0]
                hole[0] += length
                hole[1] -= length
                if hole[1] == 0:
                    self.holes.remove(hole)
                return start
        start = len(self.used)
        self.used.extend(b"\x01" * length)
        return start

    @property
    def extent(self):
        return len(self.used)


# ============================================================================
# Per-DFA compression
# ============================================================================
def hot_start_bank(number, gen):
    return (number * HOT_DFA_STRIDE + gen * HOT_GEN_STRIDE) % BANKS


class DfaImage:
    def __init__(self, dfa, number, gen=0):
        self.dfa = dfa
        self.number = number
        self.hot_start = hot_start_bank(number, gen)
        size = dfa.size
        rows = dfa.next_state

        entered = [set() for _ in range(GROUPS)]
        predecessor_mask = [0] * size
        for state in range(size):
            row = rows[state]
            bit = 1 << state
            for group in range(GROUPS):
                entered[group].update(row[16 * group:16 * group + 16])
            for target in set(row):
                predecessor_mask[target] |= bit
        if not any(0 in states for states in entered):
            entered[0].add(0)
        for group in range(GROUPS):
            if len(entered[group]) > REGION_ENTRIES:
                raise ImageError(
                    "DFA %d: %d states are entered through characters 0x%x0-0x%xf, the region limit is %d"
                    % (number, len(entered[group]), group, group, REGION_ENTRIES))
        self.entered = entered
        self.region_rows = [words_for(len(states), BANKS) for states in entered]
        self.place(entered)

        columns = []
        for character in range(256):
            column = {}
            for state in range(size):
                target = rows[state][character]
                column[target] = column.get(target, 0) | (1 << state)
            columns.append(column)

        # Each state stores its predecessor list or its root list, whichever
        # takes fewer words; a tie keeps the predecessor list.
        self.pairs = []
        self.resume = []
        self.rooted = []
        self.predecessor_pairs = []
        root = rows[0]
        for state in range(size):
            row = rows[state]
            mask = predecessor_mask[state]
            pairs = []
            resume = []
            for character in range(256):
                target = row[character]
                name = (character, self.index[(target, character >> 4)])
                if mask & ~columns[character][target]:
                    pairs.append(name)
                if target != root[character]:
                    resume.append(name)
            rooted = record_words(len(resume)) < record_words(len(pairs))
            self.predecessor_pairs.append(len(pairs))
            self.pairs.append(resume if rooted else pairs)
            self.resume.append(resume)
            self.rooted.append(rooted)
        self.root_set = [self.index[(root[character], character >> 4)] for character in range(256)]

    def place(self, entered):
        hot = []
        seen = set()
        for character, target in enumerate(self.dfa.next_state[0]):
            name = (target, character >> 4)
            if name not in seen:
                seen.add(name)
                hot.append(name)
        for group in range(GROUPS):
            if 0 in entered[group] and (0, group) not in seen:
                seen.add((0, group))
                hot.append((0, group))
        rest = []
        by_state = [[] for _ in range(self.dfa.size)]
        for group in range(GROUPS):
            for state in entered[group]:
                by_state[state].append(group)
        for state in range(self.dfa.size):
            for group in by_state[state]:
                if (state, group) not in seen:
                    rest.append((state, group))

        occupancy = [[0] * BANKS for _ in range(GROUPS)]
        hot_load = [0] * BANKS
        load = [0] * BANKS
        state_banks = {}
        self.index = {}
        cursor = self.hot_start
        for is_hot, names in ((True, hot), (False, rest)):
            for state, group in names:
                banks = state_banks.setdefault(state, set())
                limit = self.region_rows[group]
                best = None
                for step in range(BANKS):
                    bank = (cursor + step) % BANKS
                    if occupancy[group][bank] >= limit:
                        continue
                    score = (bank in banks, hot_load[bank] if is_hot else 0, load[bank], step)
                    if best is None or score < best[0]:
                        best = (score, bank)
                bank = best[1]
                self.index[(state, group)] = occupancy[group][bank] * BANKS + bank
                occupancy[group][bank] += 1
                load[bank] += 1
                if is_hot:
                    hot_load[bank] += 1
                banks.add(bank)
                cursor = (bank + 1) % BANKS
        self.hot_entries = len(hot)
        self.hot_banks = sum(1 for value in hot_load if value)


# ============================================================================
# Generation image
# ============================================================================
class GenerationImage:
    def __init__(self, dfas, actions, base, gen=0):
        if base % BANKS or not 0 <= base < RULE_WORDS:
            raise ImageError("rule-memory base %d is not a multiple of 64 below %d" % (base, RULE_WORDS))
        if not 1 <= len(dfas) <= DFAS_MAX:
            raise ImageError("%d DFAs, 1 to %d allowed" % (len(dfas), DFAS_MAX))
        if not 0 <= gen < GENERATIONS:
            raise ImageError("generation slot %d, 0 to %d allowed" % (gen, GENERATIONS - 1))
        self.base = base
        self.gen = gen
        self.actions = actions
        self.images = [DfaImage(dfa, number, gen) for number, dfa in enumerate(dfas)]
        self.layout()

    def layout(self):
        allocator = Allocator()
        for image in self.images:
            image.region_base = []
            for group in range(GROUPS):
                image.region_base.append(allocator.region(image.region_rows[group] * BANKS))
            for (state, group), index in image.index.items():
                allocator.mark(image.region_base[group] + index)
        allocator.close_regions()

        match_lists = {}
        for image in self.images:
            image.root_set_address = allocator.run(ROOT_WORDS)
            image.more_address = []
            image.resume_address = []
            for state in range(image.dfa.size):
                words = record_words(len(image.pairs[state])) - 1
                image.more_address.append(allocator.run(words) if words else None)
                resume = len(image.resume[state])
                image.resume_address.append(allocator.run(words_for(resume, WORD_PAIRS)) if resume else None)
            image.match_address = []
            for rules in image.dfa.accept:
                if rules and rules not in match_lists:
                    match_lists[rules] = allocator.run(words_for(len(rules), MATCH_WORD_ENTRIES))
                image.match_address.append(match_lists[rules] if rules else None)

        self.words = allocator.extent
        if self.base + self.words > RULE_WORDS:
            raise ImageError(
                "rule memory overflow: the image needs %d words from base %d, the rule memory ends at %d"
                % (self.words, self.base, RULE_WORDS))
        memory = [0] * self.words
        absolute = self.base

        for rules, address in match_lists.items():
            for number, rule_id in enumerate(rules):
                entry = rule_id | ((number == len(rules) - 1) << MATCH_LAST)
                memory[address + number // MATCH_WORD_ENTRIES] |= entry << (16 * (number % MATCH_WORD_ENTRIES))

        for image in self.images:
            image.region_base = [absolute + offset for offset in image.region_base]
            for word in range(ROOT_WORDS):
                value = 0
                for slot in range(ROOT_WORD_ENTRIES):
                    value |= image.root_set[word * ROOT_WORD_ENTRIES + slot] << (8 * slot)
                memory[image.root_set_address + word] = value
            image.root_set_address += absolute
            image.entry_addresses = [[] for _ in range(image.dfa.size)]
            first_entry = [None] * image.dfa.size
            for group in range(GROUPS - 1, -1, -1):
                for state in image.entered[group]:
                    first_entry[state] = image.region_base[group] + image.index[(state, group)]
            for state in range(image.dfa.size):
                pairs = image.pairs[state]
                resume = image.resume[state]
                rules = image.dfa.accept[state]
                header = field(1 if rules else 0, (ENTRY_ACCEPT, 1))
                header |= field(len(pairs), ENTRY_PAIRS)
                full = len(pairs) == PAIRS_MAX
                header |= field(1 if image.rooted[state] and not full else 0, (ENTRY_ROOT, 1))
                header |= field(1 if full else 0, (ENTRY_FULL, 1))
                if rules:
                    header |= field(image.match_address[state] + absolute, ENTRY_MATCH)
                more = image.more_address[state]
                if full:
                    header |= field(more + absolute, ENTRY_MORE)
                    for word in range(FULL_WORDS):
                        value = 0
                        for slot in range(FULL_WORD_ENTRIES):
                            character, index = pairs[word * FULL_WORD_ENTRIES + slot]
                            value |= index << (8 * (character % FULL_WORD_ENTRIES))
                        memory[more + word] = value
                elif more is not None:
                    header |= field(more + absolute, ENTRY_MORE)
                    for word in range(words_for(len(pairs) - INLINE_PAIRS, WORD_PAIRS)):
                        start = INLINE_PAIRS + word * WORD_PAIRS
                        memory[more + word] = pack_pairs(pairs[start:start + WORD_PAIRS])
                if resume:
                    pointer = image.resume_address[state]
                    header |= field(pointer + absolute, ENTRY_RESUME_PTR)
                    header |= field(len(resume), ENTRY_RESUME)
                    for word in range(words_for(len(resume), WORD_PAIRS)):
                        memory[pointer + word] = pack_pairs(resume[word * WORD_PAIRS:(word + 1) * WORD_PAIRS])
                else:
                    header |= field(first_entry[state], ENTRY_RESUME_PTR)
                entry = header | (0 if full else pack_pairs(pairs[:INLINE_PAIRS]) << ENTRY_INLINE_LSB)
                for group in range(GROUPS):
                    index = image.index.get((state, group))
                    if index is not None:
                        address = image.region_base[group] + index
                        memory[address - absolute] = entry
                        image.entry_addresses[state].append(address)
            image.root_entry = image.entry_addresses[0][0]
        self.memory = memory

    # ========================================================================
    # DRAM words
    # ========================================================================
    def rule_count(self):
        return max(self.actions) + 1 if self.actions else 0

    def dram_words(self):
        rules = self.rule_count()
        action_words = words_for(rules, ACTIONS_PER_WORD)
        header = field(MAGIC, GEN_MAGIC) | field(VERSION, GEN_VERSION)
        header |= field(len(self.images), GEN_DFAS) | field(rules, GEN_RULES)
        header |= field(self.base, GEN_BASE) | field(self.words, GEN_WORDS)
        header |= field(action_words, GEN_ACTIONS)
        words = [header]
        for image in self.images:
            value = 0
            for group, base in enumerate(image.region_base):
                value |= field(base, (group * DFA_REGION_BITS, DFA_REGION_BITS))
            value |= field(image.root_set_address, DFA_ROOT_SET)
            value |= field(image.root_entry, DFA_ROOT_ENTRY)
            words.append(value)
        actions = [0] * action_words
        for rule_id, action in self.actions.items():
            actions[rule_id // ACTIONS_PER_WORD] |= action << (4 * (rule_id % ACTIONS_PER_WORD))
        words.extend(actions)
        words.extend(self.memory)
        return words
