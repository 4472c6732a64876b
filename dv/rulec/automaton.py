# ============================================================================
# automaton.py : subset construction and DFA minimization
# ============================================================================

from pattern import Nfa, PatternError

DFA_STATES_MAX = 65536


class Dfa:
    """Complete DFA over bytes; state 0 is the root state."""

    def __init__(self, next_state, accept):
        self.next_state = next_state
        self.accept = accept

    @property
    def size(self):
        return len(self.next_state)

    def scan(self, data, state=0):
        matches = []
        for offset, byte in enumerate(data):
            state = self.next_state[state][byte]
            for rule_id in self.accept[state]:
                matches.append((offset, rule_id))
        return matches, state


# ============================================================================
# Byte classes
# ============================================================================
def byte_classes(masks):
    signature_of = {}
    class_of = [0] * 256
    for byte in range(256):
        bit = 1 << byte
        signature = tuple(bool(mask & bit) for mask in masks)
        if signature not in signature_of:
            signature_of[signature] = len(signature_of)
        class_of[byte] = signature_of[signature]
    return class_of, len(signature_of)


# ============================================================================
# Subset construction
# ============================================================================
def build(rules):
    """rules: list of (rule_id, anchored, node)."""
    nfa = Nfa()
    anchored_starts = []
    floating_starts = []
    for rule_id, anchored, node in rules:
        start = nfa.add_rule(rule_id, node)
        (anchored_starts if anchored else floating_starts).append(start)

    masks = sorted({mask for edges in nfa.edges for mask, _ in edges})
    class_of, class_count = byte_classes(masks)
    representative = [0] * class_count
    for byte in range(255, -1, -1):
        representative[class_of[byte]] = byte

    closure_cache = {}

    def closure(state):
        if state in closure_cache:
            return closure_cache[state]
        seen = {state}
        stack = [state]
        while stack:
            current = stack.pop()
            for target in nfa.epsilon[current]:
                if target not in seen:
                    seen.add(target)
                    stack.append(target)
        result = frozenset(seen)
        closure_cache[state] = result
        return result

    def closure_of(states):
        result = set()
        for state in states:
            result |= closure(state)
        return result

    moves = []
    for edges in nfa.edges:
        by_class = {}
        for mask, target in edges:
            for klass in range(class_count):
                if mask >> representative[klass] & 1:
                    by_class.setdefault(klass, []).append(target)
        moves.append(by_class)

    floating = frozenset(closure_of(floating_starts))
    root = frozenset(closure_of(anchored_starts) | floating)
    index_of = {root: 0}
    sets = [root]
    class_next = []
    following_of = {}
    pending = 0
    while pending < len(sets):
        current = sets[pending]
        pending += 1
        targets = [set() for _ in range(class_count)]
        for state in current:
            for klass, states in moves[state].items():
                targets[klass].update(states)
        row = []
        for klass in range(class_count):
            key = frozenset(targets[klass])
            following = following_of.get(key)
            if following is None:
                following = frozenset(closure_of(key) | floating)
                following_of[key] = following
            if following not in index_of:
                if len(sets) >= DFA_STATES_MAX:
                    raise PatternError("DFA above %d states" % DFA_STATES_MAX)
                index_of[following] = len(sets)
                sets.append(following)
            row.append(index_of[following])
        class_next.append(row)

    accept = []
    for states in sets:
        accept.append(tuple(sorted({nfa.accept[state] for state in states if state in nfa.accept})))
    return minimize(class_next, accept, class_of)


# ============================================================================
# Minimization
# ============================================================================
def minimize(class_next, accept, class_of):
    block_of_accept = {}
    block = []
    for rules in accept:
        block.append(block_of_accept.setdefault(rules, len(block_of_accept)))
    count = len(block_of_accept)
    while True:
        signature_block = {}
        refined = []
        for state, row in enumerate(class_next):
            signature = (block[state], tuple(block[target] for target in row))
            refined.append(signature_block.setdefault(signature, len(signature_block)))
        block = refined
        if len(signature_block) == count:
            break
        count = len(signature_block)

    # Renumber breadth first from the root
    order = {block[0]: 0}
    representative = [0]
    pending = 0
    while pending < len(representative):
        state = representative[pending]
        pending += 1
        for target in class_next[state]:
            if block[target] not in order:
                order[block[target]] = len(representative)
                representative.append(target)
    next_state = []
    accepts = []
    for state in representative:
        row = [order[block[target]] for target in class_next[state]]
        next_state.append([row[class_of[byte]] for byte in range(256)])
        accepts.append(accept[state])
    return Dfa(next_state, accepts)
